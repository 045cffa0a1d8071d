Implementation and sign-off flow
================================

Synthesis
---------

``make synth`` synthesizes ``cbm_top_small`` (``rtl/cbm_small.f``) and then
``cbm_top_large`` (``rtl/cbm_large.f``), and ``make synth-small`` or ``make synth-large``
runs one build alone. The tool that runs each step of this flow and its version are
listed in ``tools/README.rst``, and every target writes below ``$(BUILD)``.

Both builds read the block constraints in ``syn/cbm.sdc`` (a 3000 ps clock, 600 ps port
budgets, a clock uncertainty of 60 ps for setup and 20 ps for hold, a ``BUFx2`` driving
every input and 3 fF on every output) and then
``syn/synth_margin.sdc``, which raises the setup uncertainty to 200 ps for synthesis alone.
The extra 140 ps is held back for the wires, clock skew and buffers that layout adds. The
period and the port budgets are the same in both steps, and layout and sign-off time
against ``syn/cbm.sdc`` with its 60 ps. Setup takes the jitter of the clock and the skew of
a clock tree that is not yet built. Hold compares two paths launched by the same clock
edge, so jitter cancels there, and the 20 ps cover the skew that the propagated clock of
layout does not show.
Synthesis uses the slow-corner (SS) RVT libraries of ASAP7 and the Liberty views of the
fakeram macros that ``cbm_ram_macro`` instantiates. The macro libraries are read last
because the first library sets the time unit. The period is taken from the constraints
alone and is never freed or relaxed by the synthesis step. The cells that the platform's
own flow leaves out (the ``xp`` and ``x1p`` drive strengths, scan flops and clock gates)
are not used.

The product registers of ``cbm_mul_pipe`` and the sum registers of ``cbm_add_pipe`` are
written after the arithmetic that forms them. Synthesis may move these registers into the
arithmetic (retiming), and with them the ``sum_q`` registers of the channelizer's window
and FFT, which have the same name. Because the clock is already met by the layout estimate,
a move is kept only where it also saves area. A retimed netlist behaves as the RTL once
``rst_ni`` has been held low for three clock edges, one for the input and two for the
reset synchronizer. Units synthesized alone for layout are retimed in the same way.

Each build leaves its results in ``$(BUILD)/synth/<build>/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``cbm_top_<build>.v``
     - flat gate netlist
   * - ``timing.txt``
     - worst slacks and one line per failing endpoint, the input of ``syn/timing_summary.py``
   * - ``summary.txt``
     - the same paths with the RTL module of their start and end points, and the failing
       endpoints counted per module
   * - ``paths.rpt``, ``estimate.rpt``
     - full reports of the 20 worst paths and of the layout estimate
   * - ``synth.log``
     - the synthesis log

Timing is judged in two ways. The layout estimate of the synthesis step counts wires,
the clock tree and the buffers that placement will insert, and ``make synth`` fails when
its worst slack is negative. Synthesis spends any time that the estimate leaves spare on
area, so the latest paths end close to the clock by design. The second view times the
netlist with an ideal clock and unbuffered wires, where a high-fanout net is slow. Its
failing endpoints are listed as paths to pipeline, because a path that fails
there has little margin left for layout, but they do not fail the target. ``syn/timing_summary.py`` fails the target as
well when ``timing.txt`` is missing, lacks one of its figures or holds a line that it
cannot read.

In the whole builds synthesis moved no register. It found none of these registers set by
``rst_ni`` through the reset synchronizer, with three edges of reset and again with four
in a second run, so ``make synth`` keeps these stages where the RTL writes them. The units that are
synthesized alone for layout take ``rst_ni`` at their own port, and there the stages of the
channelizer, the matched filter, the mixer, the frame sync and the transmitter moved (see
Place and route).

Results of ``make synth`` at 3000 ps, from the RTL of commit 61d5578, with these
constraints (commit 56a63ec) and retiming. The slacks are measured with the 200 ps
synthesis uncertainty, so against the sign-off clock every path has 140 ps more.
``summary.txt`` counts the endpoints that would still fail against the sign-off
uncertainty, those below -140 ps.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Worst slack, layout estimate (ps)
     - Worst slack, ideal clock (ps)
     - Failing endpoints, ideal clock
     - Failing endpoints, ideal clock at sign-off uncertainty
     - Make target
   * - small
     - 411,112
     - 97,160
     - 82,454
     - +10.6
     - -375.4
     - 423
     - 114
     - ``synth-small``
   * - large
     - 940,335
     - 230,876
     - 181,082
     - +1.6
     - -373.5
     - 554
     - 129
     - ``synth-large``

Both builds meet the clock by the layout estimate. The small build does so with 10.6 ps to
spare, on a search sum of the equalizer (``u_eq.u_sum.search_q``), and the large build with
1.6 ps on the equalizer's per-channel accumulator banks (``u_eq.u_sum.acc_q``). The paths
that fail with an ideal clock end in these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Failing endpoints (small / large)
     - At sign-off uncertainty (small / large)
     - Worst slack, ideal clock (ps, small / large)
   * - ``cbm_mul_pipe``
     - 198 / 293
     - 69 / 101
     - -276.7 / -373.5
   * - ``cbm_nco``
     - 41 / 65
     - 20 / 1
     - -253.2 / -168.5
   * - ``cbm_timing_detector``
     - 26 / 7
     - 14 / 0
     - -375.4 / -30.9
   * - ``cbm_chz_input``
     - 6 / 11
     - 4 / 7
     - -267.6 / -241.4
   * - ``cbm_timing_interp``
     - 12 / 20
     - 2 / 8
     - -162.5 / -184.9
   * - ``cbm_carrier_detect``
     - 13 / 22
     - 3 / 5
     - -208.6 / -182.1
   * - ``cbm_refsel_quality``
     - 0 / 8
     - 0 / 7
     - none / -169.0
   * - ``cbm_epoch_arith``
     - 13 / 7
     - 1 / 0
     - -146.7 / -93.5
   * - ``cbm_carrier_loop``
     - 8 / 4
     - 1 / 0
     - -142.5 / -92.9
   * - ``cbm_tx_shape``
     - 4 / 4
     - 0 / 0
     - -137.4 / -81.8
   * - ``cbm_dpll``
     - 15 / 31
     - 0 / 0
     - -91.5 / -130.4
   * - ``cbm_eq_engine_update``
     - 6 / 0
     - 0 / 0
     - -128.6 / none
   * - ``cbm_refsel_marker``
     - 12 / 16
     - 0 / 0
     - -128.6 / -124.9
   * - ``cbm_eq_engine_sums``
     - 21 / 18
     - 0 / 0
     - -77.8 / -117.4
   * - ``cbm_carrier_lock``
     - 3 / 6
     - 0 / 0
     - -103.6 / -107.0
   * - ``cbm_tx_frame``
     - 38 / 25
     - 0 / 0
     - -104.7 / -90.2
   * - ``cbm_add_pipe``
     - 3 / 1
     - 0 / 0
     - -71.7 / -65.0
   * - ``cbm_edge``
     - 0 / 10
     - 0 / 0
     - none / -30.7
   * - ``cbm_eq_sum``
     - 4 / 0
     - 0 / 0
     - -27.6 / none
   * - ``cbm_eq_engine_search``
     - 0 / 6
     - 0 / 0
     - none / -7.4

Against the sign-off uncertainty, 114 endpoints of the small build and 129 of the large one
would still fail, down to -375.4 ps and -373.5 ps. The small build's worst endpoint is the
timing detector's power decay (``u_timing.u_detector.s14_power_decay_q``), on a path from
the per-channel select of the stage-13 header into the decay's carry chain, where one
inverter drives an unbuffered net of 29 loads in 215 ps. The large build's worst is a
product of the first input's FFT (``g_chz[0].u_chz.u_fft``). The run from commit 83c0a18
counted 68 and 131, the one from commit 78402bd 69 and 77, and the one from commit 1aef797
109 and 129. The ``cbm_mul_pipe`` row includes the products of the equalizer engine's two
multipliers (``u_eq.u_engine.u_mul``), 16 endpoints in the small build and 12 in the large
one, of which 8 and 1 are below -140 ps, with the worst at -238.5 ps and -191.7 ps. The
whole builds' ideal-clock figures move by 100 to 200 ps between runs after small RTL
changes, so one run's endpoint list says little about a single path. The detector's RTL,
for example, is the same as in the run from commit 83c0a18, whose worst detector endpoint
in the small build was at -221.4 ps.

The time NCO's take-back sum (``plain_ns_q`` and ``plain_wrap_q``, a parallel sum without
the jam that ``acc_jam_q`` selects) ends 22 of the 41 ``cbm_nco`` endpoints of the small
build and 21 of the 65 of the large one, 20 and 1 of them at sign-off uncertainty and down
to -253.2 ps and -168.5 ps. The last stage's sum, which rebuilds ``time_o`` from ``time_o``
plus ``increment_o`` after a dropped jam (``published_q[4]``), ends 6 endpoints of the small
build, down to -55.2 ps and none at sign-off uncertainty, and none of the large build. The
other ``cbm_nco`` endpoints lie in the time accumulator and the seconds count, and none of
them fails at sign-off uncertainty. The edge generators' code products
(``g_edge[*].u_edge.u_code_product``), counted in the ``cbm_mul_pipe`` row, end 15
endpoints in each build, 6 and 8 of them at sign-off uncertainty and down to -234.1 ps and
-248.5 ps. The NCO's layout meets timing with +272.9 ps of setup slack
(``make pnr-small-nco``), because the ideal-clock view times these long carry chains before
any repair and with wires estimated by fan-out. The same view of the NCO's own netlist for
that layout, with the 200 ps synthesis uncertainty, fails the take-back sum by 96.5 ps and
the last stage's sum by 7.7 ps.

No failing endpoint lies on a path that crosses a unit boundary with logic on both sides
(see Paths between units). The start module in ``summary.txt`` is that of the register
that synthesis kept, and synthesis joins registers that hold equal values in different
units. The detector's dot product (``s13_dot_q``, 4 endpoints of the small build), its power
decay (``s14_power_decay_q``, 10 of the small build and 3 of the large) and its shared
reciprocal product (``s15_shared_q``, 6 and 3) start at its own registers of stages 12 to
14, the stage-12 copy of the equalized sample (``s12_value_im_q``) and the slot header of
stages 13 and 14. These equal the carrier's copies of the equalized token
(``u_carrier.eq_q[1]`` to ``eq_q[3]``), which the summary names as the start. In the same
way the carrier loop's frequency part (``u_carrier.u_loop.c12_freq_part_q``, 4 endpoints of
the small build and 1 of the large) starts at the timing filter's copy of the slot header
(``u_timing.u_filter.header_q[22]``), and in the large build the carrier's floor step
(``u_carrier.u_lock.c7_base_q``) starts at the timing lock's header
(``u_timing.u_lock.header_q[17]``), which equals the carrier's stage-6 token. In the large
build the products of the first input's FFT start at twiddle registers joined with those of
the second input's. The paths that start at ``u_eq.eq_q`` (``eq_o``, into the detector's
cross product) and at the register block's active NCO configuration
(``u_regs.u_shadow.nco_active_q``, into an edge generator of the large build) leave their
unit straight from a register. The detector's subtraction of the equalized real part
(``s11_diff_re_q``), which the equalizer's per-slot select feeds in the same cycle, is not
among the failing endpoints with an ideal clock in either build.

The timing and carrier loops share their multipliers over the two cycles of a slot. The
area of each unit before and after the change was measured by synthesizing the unit
alone, with eight channels and the same constraints, not by ``make synth`` of a whole
build:

.. list-table::
   :header-rows: 1

   * - Unit
     - Area before sharing (um²)
     - Area after sharing (um²)
     - Change
   * - ``cbm_timing``
     - 5,048
     - 4,330
     - -14.2%
   * - ``cbm_carrier``
     - 3,552
     - 3,262
     - -8.1%

Place and route
---------------

The small build holds about 411,000 cells and the large one about 940,000, so ``make pnr``
lays them out unit by unit. A unit is one module instance directly below ``cbm_top``. It
is synthesized on its own as the top, with the build's ``NumInputs`` and ``NumChannels``
where the module takes them, and then placed and routed from that netlist to GDS by the
stock OpenROAD-flow-scripts flow for ASAP7. Every unit uses the same settings,
``flow/config.mk``, and the same constraints, ``flow/unit.sdc``.

``flow/unit.sdc`` puts the block clock (3000 ps, with 60 ps setup and 20 ps hold
uncertainty) on ``clk_i`` and the
block's port budgets on every other port: 600 ps maximum and 50 ps minimum delay on
inputs and outputs alike. The ports on paths between units that have logic on both sides
get budgets of their own (see Paths between units). A unit's ports meet other units'
ports inside the block, so they get no driving cell or load of their own. The unit's
``rst_ni`` is timed like any other input, because
inside the block it comes from the reset synchronizer. Synthesis of a unit also reads
``syn/synth_margin.sdc``, as for the builds, while layout and the checks use
``flow/unit.sdc`` alone.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - corners
     - WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C), both timed in every step
   * - RAM macros
     - the fakeram macros that the unit's netlist instantiates, with their LEF and Liberty
       views at both corners, a 2 um halo and empty GDS cells allowed
   * - floorplan
     - 45% core utilization, placement density 0.60, pins on every track, and a core
       twice as tall as wide for units that hold the 167 um tall 2048-word macro
   * - hold repair
     - the flow's own repair after the clock tree and after global routing, with a 10 ps
       margin

With 20 ps of hold uncertainty the flow's own repair, which stops once it has added
buffers for 20% of the instances, meets hold at both corners in every unit that was run.
The checker counts the hold buffers in the final netlist (the instances that the repair
names ``hold1``, ``hold2`` and so on).

After the final report of the flow, ``flow/signoff_report.tcl`` writes ``6_signoff.rpt``
with the worst setup and hold path at each corner, the slew, capacitance and fanout
violations, and the number of signal nets that have two or more pins and no wire.
``flow/check_pnr.py`` reads this report, the router's DRC report and DRC count and the
final metrics. It fails the unit on any of these:

- negative setup or hold slack at either corner,
- a DRC error left by the router, or a DRC count that differs from the report,
- an unrouted net,
- a slew, capacitance or fanout violation,
- a missing report, section, figure, final netlist or GDS, or a line that it cannot read.

The checker writes ``pnr_result.txt`` into the unit's folder
``$(BUILD)/pnr/<build>/<unit>/``, and ``make pnr-small`` and ``make pnr-large`` end by
printing the table of that build's units from these files. A unit alone is run by
``make pnr-<build>-<unit>`` (for example ``make pnr-small-timing``), which synthesizes,
lays out and checks it, and runs the checker after a failed step too. Units without size
parameters (``chz``, ``chz_frame``, ``record``, ``dpll``, ``nco`` and ``tx``) are identical
in both builds and are laid out with the small build only. Each layout run takes 4 cores
(``PNR_CORES``).

Two parts of the block are not laid out as units. The reset synchronizer
``cbm_rst_sync`` holds two flip-flops and no logic, and its input is the asynchronous
``rst_ni``, which the unit constraints do not describe. The glue in ``cbm_top`` itself (the
per-channel event merge and the lock flags) is a few registers per channel. The units are
not assembled into one layout of the block, so the wires between them are timed only
through the port budgets.

Paths between units
~~~~~~~~~~~~~~~~~~~

A port budget bounds a path between two units only where one side of the boundary is a
register, an output straight from a flop or an input straight into one. Where both sides
hold logic, each unit's sign-off allows its own part up to the period less 600 ps, and
the two parts together are never timed. The paths of this kind were found by a structural
pass that traces each unit's outputs back to registers and inputs and each input forward,
once over the small build's RTL read by Yosys and once over the netlists of both builds
synthesized with the units kept in place, where buffers and inverters count as wire. Both
give the list below, and no path passes through three units. The delays are those of the
same netlists, under ``make synth``'s constraints and an ideal clock. On each of these
ports the driving unit must settle its output by a stated time after the clock edge, with
its own clock tree, and the reading unit takes the value at that time, with its own tree,
so the driver's output delay and the reader's input delay add up to the period. The
drivers' trees are taken at the synthesis estimate, 180 to 280 ps at the slow corner.

.. list-table::
   :header-rows: 1

   * - Driver
     - Reader
     - Logic on the driving side
     - Logic on the reading side
     - Settled by (ps)
   * - ``cbm_timing`` ``interp_next_o`` bits 18:1 (imaginary interpolant)
     - ``cbm_eq`` ``interp_next_i``
     - the interpolator's rounding and saturation, about 1,850 ps
     - the history and output register's select, under 300 ps
     - 2,400
   * - ``cbm_eq`` ``eq_next_o`` bits 36:19 (real part)
     - ``cbm_timing`` ``eq_next_i``
     - the per-slot select, about 1,300 ps behind the interpolator's header (large build)
     - the Gardner detector's subtraction into ``s11_diff_re_q``, about 850 ps
     - 2,200
   * - ``cbm_eq`` ``state_o``
     - ``eq_state_i`` of ``cbm_carrier``, ``cbm_refsel`` and ``cbm_regs``
     - the settled flag's comparison with ``settle_thresh_i``, about 500 ps after that
       input (large build)
     - up to about 1,300 ps (the reference selector's rank)
     - 1,500
   * - ``cbm_tx`` ``state_o``
     - ``cbm_regs`` ``tx_state_i``
     - the idle and framing flags, about 500 ps
     - the read multiplexer, about 400 ps
     - 900
   * - ``cbm_regs`` RAM requests (``*_ram_req_o``, ``eq_est_req_o``, ``eq_table_req_o``)
     - ``ram_req_i``, ``est_req_i``, ``table_req_i``
     - the target decode of ``req``, under 300 ps
     - up to about 1,100 ps (the pulse shaper's table access)
     - 700
   * - ``cbm_chz`` ``events_o``
     - ``cbm_regs`` ``chz_events_i``
     - an OR of flags, about 150 ps
     - the event counters, under 900 ps
     - 600
   * - ``cbm_framesync`` ``chan_events_o``, ``cbm_carrier`` ``lock_loss_o``
     - ``chan_events_i`` of ``cbm_refsel`` and ``cbm_regs``, through the glue's OR
     - none in the unit, one gate in the glue
     - up to about 1,300 ps
     - 550 at the driver, 600 at the reader

Every other bit of ``interp_next_o`` comes straight from a flop and keeps the flat budget.
The imaginary part that passes the equalizer to ``eq_next_o`` is not timed to that output,
because the timing unit reads only the real part of ``eq_next_i``. The readers of the
channelizer's events and the glue's events keep their flat 600 ps, to which the drivers
are held. The glue's OR gate itself is timed by ``make synth`` alone.

The interpolator's header, strobe and the fields that are zero off a strobe leave it from
flops, and the Gardner detector looks up its per-channel state by the interpolator's own
stage-10 header, which the equalized token repeats. So the only logic between the
interpolator's registers and the detector's subtraction (``s11_diff_re_q``) is the
equalizer's select above, which does not fail with an ideal clock in either build (see
Synthesis).

For hold, the flat 50 ps minimum input delay lets an input change 50 ps after an ideal
clock edge, while the reader's registers are clocked later by its own tree, so hold repair
pads the reader's inputs for a delay that the driver's tree gives as well. On
``interp_next`` and ``eq_next`` the reader takes 100 ps, the driver's own tree at the fast
corner (about 90 ps for the timing unit, half the synthesis estimate at the slow corner, as
the libraries' buffer delays are) and a clock-to-output of about 35 ps. The driver is held
to 80 ps by a minimum output delay of -60 ps, so that the two minimum delays add up to the
40 ps of hold uncertainty on both sides. Every other port keeps the 50 ps, which no
driver's sign-off checks.

The cells are those of the placed netlist without fillers (hold and repair buffers and tap
cells included), and the area is their area with the macros. The worst setup slack at BC
and the worst hold slack at WC are larger than those shown and are checked as well. With
60 ps of hold uncertainty and a second, uncapped hold repair, every unit of both builds
passed the checker, and hold buffers were a large share of each (about 9,700 of the NCO's
25,307 cells).

Results of ``make pnr-small``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Utilization (%)
     - Worst setup slack, WC (ps)
     - Worst hold slack, BC (ps)
     - DRC errors
     - Unrouted nets
     - Result
     - RTL
     - Make target
   * - chz
     - 86,531
     - 2,638
     - 18,735
     - 47.4
     - 249.5
     - 8.2
     - 0
     - 0
     - pass
     - 44943e4
     - ``pnr-small-chz``
   * - timing
     - 19,575
     - 1,417
     - 3,011
     - 49.7
     - 386.6
     - 7.7
     - 0
     - 0
     - pass
     - deabdd5
     - ``pnr-small-timing``
   * - carrier
     - 19,898
     - 1,564
     - 2,952
     - 50.0
     - 312.9
     - 8.6
     - 0
     - 0
     - pass
     - deabdd5
     - ``pnr-small-carrier``
   * - mf
     - 31,990
     - 1,619
     - 4,835
     - 49.2
     - 616.4
     - 8.7
     - 0
     - 0
     - pass
     - a20dbeb
     - ``pnr-small-mf``
   * - mixer
     - 8,897
     - 979
     - 1,235
     - 51.7
     - 725.3
     - 9.5
     - 0
     - 0
     - pass
     - 82c8871
     - ``pnr-small-mixer``
   * - framesync
     - 18,290
     - 664
     - 2,708
     - 48.7
     - 333.6
     - 8.7
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-framesync``
   * - toa
     - 14,071
     - 3,138
     - 2,606
     - 54.9
     - 253.7
     - 8.4
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-toa``
   * - nco
     - 18,490
     - 2,869
     - 2,664
     - 53.9
     - 315.6
     - 9.0
     - 0
     - 0
     - pass
     - deabdd5
     - ``pnr-small-nco``
   * - dpll
     - 9,483
     - 698
     - 1,281
     - 52.7
     - 277.9
     - 12.1
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-dpll``
   * - refsel
     - 13,206
     - 1,156
     - 1,892
     - 51.2
     - 261.0
     - 13.9
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-refsel``
   * - epoch
     - 20,896
     - 3,548
     - 3,004
     - 54.5
     - 261.5
     - 14.4
     - 0
     - 0
     - pass
     - a1921ab
     - ``pnr-small-epoch``
   * - regs
     - 19,918
     - 1,581
     - 2,762
     - 53.8
     - 1242.2
     - 17.1
     - 0
     - 0
     - pass
     - a1921ab
     - ``pnr-small-regs``
   * - seq
     - 2,454
     - 476
     - 356
     - 58.5
     - 1722.2
     - 11.6
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-seq``
   * - record
     - 9,461
     - 1,039
     - 1,246
     - 52.5
     - 1715.2
     - 18.9
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-record``
   * - chz_frame
     - 243
     - 2
     - 27
     - 57.7
     - 1704.2
     - 20.3
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-small-chz_frame``

Results of ``make pnr-large``, for the units with size parameters:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Utilization (%)
     - Worst setup slack, WC (ps)
     - Worst hold slack, BC (ps)
     - DRC errors
     - Unrouted nets
     - Result
     - RTL
     - Make target
   * - timing
     - 30,713
     - 1,817
     - 4,747
     - 49.4
     - 264.9
     - 8.5
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-large-timing``
   * - carrier
     - 28,696
     - 1,827
     - 4,302
     - 50.1
     - 343.4
     - 8.8
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-large-carrier``
   * - mf
     - 72,495
     - 5,318
     - 10,906
     - 49.4
     - 439.7
     - 9.0
     - 0
     - 0
     - pass
     - 44943e4
     - ``pnr-large-mf``
   * - mixer
     - 10,564
     - 954
     - 1,440
     - 52.8
     - 484.9
     - 9.0
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-large-mixer``
   * - framesync
     - 45,191
     - 1,078
     - 6,692
     - 48.4
     - 343.4
     - 7.9
     - 0
     - 0
     - pass
     - a1921ab
     - ``pnr-large-framesync``
   * - toa
     - 32,309
     - 4,750
     - 7,928
     - 49.6
     - 280.7
     - 7.8
     - 0
     - 0
     - pass
     - a1921ab
     - ``pnr-large-toa``
   * - refsel
     - 28,143
     - 2,525
     - 4,063
     - 51.0
     - 224.5
     - 16.5
     - 0
     - 0
     - pass
     - 79d5fa1
     - ``pnr-large-refsel``
   * - epoch
     - 45,002
     - 7,618
     - 6,401
     - 53.4
     - 326.6
     - 12.4
     - 0
     - 0
     - pass
     - 79d5fa1
     - ``pnr-large-epoch``
   * - regs
     - 49,088
     - 6,023
     - 6,666
     - 54.1
     - 1130.9
     - 20.7
     - 0
     - 0
     - pass
     - a1921ab
     - ``pnr-large-regs``
   * - seq
     - 7,109
     - 1,226
     - 1,046
     - 55.8
     - 1978.1
     - 11.5
     - 0
     - 0
     - pass
     - a59e99d
     - ``pnr-large-seq``

Every unit of both builds passes the checker. Their hold buffers
are 56,524 of their 642,713 cells. The worst slacks are +224.5 ps for setup at
WC (the large build's ``refsel``) and +7.7 ps for hold at BC (the small build's ``timing``).

Synthesis moved product or sum stages into the arithmetic in the small build's ``chz``,
the small build's ``mf``, the small build's ``mixer``, the small build's ``framesync``,
the large build's ``mf`` and the large build's ``mixer``. In the small build's ``timing``,
the small build's ``carrier``, the small build's ``nco``, the large build's ``timing``,
the large build's ``carrier`` and the large build's ``framesync`` it found no move that
saved area, and the stages stay where the RTL writes them.

The units were laid out one by one with ``make pnr-<build>-<unit>``, from the release RTL.
Each run took the unit's RTL from the commit at its start (the RTL column), and the
``rtl/`` tree is the same in every one of those commits.

Units laid out again after the transmit path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmitter (``tx``, the same in both builds) is a new unit, and the register block,
the record stream, the time NCO, the selector, the sequencer and the frame sync changed with
the transmit path and with frame lock by confirmation. These units were laid out again with
``make pnr-<build>-<unit>`` and proved with ``make equivalence-<build>-<unit>`` from the
commits in the RTL column, whose RTL of each unit is that of the current tree. The timing
and carrier units were split into modules and their lock detectors changed after the runs
above. They were laid out again in the same way, each as one unit with its modules inside
it, and neither was retimed. The carrier unit changed once more when its loop came to be
held at zero until the channel's presence test passes, and its two rows give the figures
of that RTL, again without retiming.
The timing unit changed again when its lock point was moved. Under symbol lock it now
averages its own power over 256 strobes, and each channel keeps its gains for the first
1,024 strobes and then tracks with half of them, which adds a settling count per channel.
Its two rows give the figures of that RTL, again without retiming. The selector's rows
were laid out again after its marker unit came to drop a start-of-second marker with a
nonzero index before the jam and to keep dropped markers out of the pair history.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Setup WC (ps)
     - Hold BC (ps)
     - Equivalence
     - RTL
     - Make target
   * - small
     - tx
     - 33,053
     - 4,543
     - 8,014
     - +362.6
     - +7.0
     - equivalent
     - 005eebf
     - ``pnr-small-tx``
   * - small
     - regs
     - 22,637
     - 1,851
     - 3,098
     - +1263.1
     - +18.9
     - equivalent
     - 2ead2fa
     - ``pnr-small-regs``
   * - small
     - refsel
     - 13,827
     - 1,508
     - 1,948
     - +280.9
     - +14.6
     - equivalent
     - 2a3faff
     - ``pnr-small-refsel``
   * - small
     - record
     - 12,067
     - 1,969
     - 1,538
     - +1650.4
     - +16.4
     - equivalent
     - cb9b3f0
     - ``pnr-small-record``
   * - small
     - nco
     - 21,544
     - 3,393
     - 3,089
     - +339.8
     - +8.7
     - equivalent
     - ac41bfd
     - ``pnr-small-nco``
   * - small
     - framesync
     - 18,309
     - 752
     - 2,713
     - +361.1
     - +7.7
     - equivalent
     - ac41bfd
     - ``pnr-small-framesync``
   * - small
     - seq
     - 2,448
     - 468
     - 357
     - +1673.8
     - +11.5
     - equivalent
     - 8f9d1b0
     - ``pnr-small-seq``
   * - large
     - regs
     - 49,635
     - 4,215
     - 6,854
     - +1117.4
     - +18.8
     - equivalent
     - fb19e3f
     - ``pnr-large-regs``
   * - large
     - refsel
     - 28,094
     - 1,742
     - 4,110
     - +322.0
     - +14.2
     - equivalent
     - 2a3faff
     - ``pnr-large-refsel``
   * - large
     - framesync
     - 45,204
     - 1,066
     - 6,704
     - +365.8
     - +9.2
     - equivalent
     - fb19e3f
     - ``pnr-large-framesync``
   * - large
     - seq
     - 7,013
     - 1,204
     - 1,037
     - +1941.8
     - +12.1
     - equivalent
     - 8f9d1b0
     - ``pnr-large-seq``
   * - small
     - timing
     - 20,282
     - 1,589
     - 3,091
     - +312.8
     - +8.0
     - equivalent
     - c337b61
     - ``pnr-small-timing``
   * - small
     - carrier
     - 21,863
     - 1,944
     - 3,292
     - +369.8
     - +9.3
     - equivalent
     - 081189a
     - ``pnr-small-carrier``
   * - large
     - timing
     - 31,404
     - 1,620
     - 4,887
     - +273.5
     - +8.6
     - equivalent
     - c337b61
     - ``pnr-large-timing``
   * - large
     - carrier
     - 31,815
     - 1,999
     - 4,841
     - +350.8
     - +9.2
     - equivalent
     - 081189a
     - ``pnr-large-carrier``

Every one of these units has all nets routed and no DRC error. The record unit's FIFO
holds the record fields rather than the three beats, so that no register is always written
as zero. Its proof was still undecided with that change alone, and its diagnosis showed
``tdata_o`` differing when the beat counter held its unused fourth value, for which the RTL
selected bits beyond the record. That value now reads a zero beat, and
``make equivalence-small-record`` passed in 4 s.

Units laid out again after the equalizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer (``eq``) is a new unit. It takes ``NumChannels`` and is laid out in both
builds. Its canceller runs on twelve shared multipliers of 28 by 19 bits and a thirteenth
of 24 by 19 bits for the reference, each a two-stage ``cbm_mul_pipe``. The timing,
carrier, frame sync, epoch, selector, register, record and transmit units changed with the
equalizer. The matched filter, mixer, sequencer and time-of-arrival units kept their own
files, but their ports carry the channel configuration or the symbol and frame events,
which gained the equalizer's fields. The equalizer and all of these units were laid out
again with ``make pnr-<build>-<unit>`` and proved with ``make equivalence-<build>-<unit>``,
in the small build and, for each one with size parameters, in the large build. The runs took the commits in the RTL
column, and the ``rtl/`` tree is the same in all of them. The channelizer, its frame unit,
the NCO and the DPLL were not laid out again, because neither their files nor the types at
their ports changed with the equalizer. Their rows above keep the figures of the commits
given there.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - RTL
     - Make target
   * - small
     - eq
     - 70,595
     - 7,081
     - 10,395
     - +380.2
     - +7.9
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-eq``
   * - large
     - eq
     - 174,810
     - 30,096
     - 25,279
     - +306.5
     - +7.1
     - 0
     - 0
     - equivalent
     - 5c70e9b
     - ``pnr-large-eq``
   * - small
     - timing
     - 21,441
     - 2,474
     - 3,192
     - +293.0
     - +8.1
     - 0
     - 0
     - equivalent
     - 5c70e9b
     - ``pnr-small-timing``
   * - small
     - carrier
     - 23,356
     - 2,367
     - 3,493
     - +317.2
     - +9.1
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-carrier``
   * - small
     - framesync
     - 18,281
     - 731
     - 2,719
     - +342.6
     - +8.9
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-framesync``
   * - small
     - epoch
     - 20,978
     - 3,593
     - 3,011
     - +299.5
     - +15.6
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-epoch``
   * - small
     - refsel
     - 13,680
     - 1,346
     - 1,943
     - +296.8
     - +10.8
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-small-refsel``
   * - small
     - regs
     - 26,209
     - 2,211
     - 3,592
     - +1293.3
     - +14.9
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-regs``
   * - small
     - record
     - 11,919
     - 1,758
     - 1,531
     - +1631.9
     - +14.8
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-record``
   * - small
     - tx
     - 33,801
     - 4,032
     - 8,013
     - +372.5
     - +7.5
     - 0
     - 0
     - equivalent
     - e987f9b
     - ``pnr-small-tx``
   * - small
     - toa
     - 14,324
     - 3,286
     - 2,593
     - +261.7
     - +9.4
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-small-toa``
   * - small
     - mf
     - 31,924
     - 1,547
     - 4,812
     - +464.5
     - +8.5
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-small-mf``
   * - small
     - mixer
     - 8,928
     - 998
     - 1,231
     - +538.6
     - +9.3
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-small-mixer``
   * - small
     - seq
     - 2,454
     - 484
     - 356
     - +1624.5
     - +10.1
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-small-seq``
   * - large
     - timing
     - 32,820
     - 2,561
     - 5,002
     - +221.0
     - +9.1
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-timing``
   * - large
     - carrier
     - 32,770
     - 2,148
     - 5,028
     - +353.9
     - +7.7
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-carrier``
   * - large
     - framesync
     - 45,764
     - 1,031
     - 6,726
     - +293.2
     - +8.1
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-framesync``
   * - large
     - epoch
     - 46,181
     - 8,512
     - 6,490
     - +344.9
     - +14.8
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-epoch``
   * - large
     - refsel
     - 28,498
     - 2,108
     - 4,140
     - +316.2
     - +12.8
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-refsel``
   * - large
     - regs
     - 64,126
     - 5,780
     - 8,815
     - +1119.0
     - +16.2
     - 0
     - 0
     - equivalent
     - 4ef3f1f
     - ``pnr-large-regs``
   * - large
     - toa
     - 32,368
     - 4,964
     - 7,951
     - +397.8
     - +9.2
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-large-toa``
   * - large
     - mf
     - 72,114
     - 4,858
     - 10,886
     - +588.2
     - +7.6
     - 0
     - 0
     - equivalent
     - 73ca848
     - ``pnr-large-mf``

Every unit in this table passes the checker, with all nets routed and no DRC error. The
worst slacks are +221.0 ps for setup at WC, in the large build's timing interpolator
(``u_interp.s8_m1_q`` to ``u_interp.s9_scaled_q``), and +7.1 ps for hold at BC, in the
large build's equalizer. The large equalizer is the largest unit laid out so far, with
174,810 cells in 25,279 um², and 30,096 of those cells are hold buffers. In both builds the
equalizer's worst setup path at WC runs from an operand register of the canceller
(``u_filter.b_q``) into the first product stage of its multiplier
(``u_filter.g_mul[*].u_mul.product_q[0]``), with +380.2 ps in the small build and
+306.5 ps in the large one. Its worst hold path at BC runs between the two product stages
of one multiplier. The small build's timing unit has its worst setup path from the
equalized input ``eq_i`` into the Gardner detector (``u_detector.s13_cross_q``).

The large build's ``mixer`` and ``seq`` first stopped at pin placement, before any report
was written. Each takes the configuration of all eight channels, and with the equalizer's
fields the large mixer had 4,490 pins for 4,416 positions on its die and the large
sequencer 4,264 pins for 3,652. ``flow/config.mk`` then gave these two units a core
utilization of 30% instead of 45%, so that the perimeter held their pins. Laid out again
at 5c448c3, the large mixer has 10,699 cells in 1,451 um2 at 35.3% utilization, +421.8 ps
setup at WC and +9.5 ps hold at BC, and the large sequencer 7,814 cells in 1,072 um2 at
38.5%, +1934.8 ps and +11.6 ps, both with every net routed and no DRC error, and both are
proved equivalent (``make pnr-large-mixer``, ``make pnr-large-seq`` and their
``equivalence`` targets). Both units have since been given only the configuration fields
that they read, and are placed on the common core (see the next section).

Synthesis moved registers in the small build's ``eq`` (971 removed and 291 made),
``framesync``, ``tx``, ``mf`` and ``mixer`` and in the large build's ``mf``, so their proofs
took four steps. It moved none in the large build's ``eq`` or in any other unit of the
table.

Both equalizer builds were also laid out and proved from commit d6de62a, before the
history unit came to take each output's own decision from its place among the on-time
points. Both passed the checker (+450.4 ps and +294.5 ps setup at WC, +8.0 ps and +7.5 ps
hold at BC) and both were proved equivalent in four steps. That large build had been
retimed, and its first proof step took more than 900 s of the 1,200 s that the check
allows a step, so a retimed large equalizer is close to that limit.

On the shared machine a small unit took 1 to 8 minutes to lay out, a large one 2 to
4 minutes apart from the equalizer, and the equalizer 6 to 8 minutes in the small build
and 11 to 19 minutes in the large one.

Units laid out again after the one-echo equalizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mixer and the sequencer now take only the configuration fields that they read
(``tune`` for the mixer, and ``enable``, ``input_sel`` and ``bin`` for the sequencer). With
these ports the large mixer has 882 pins for 4,420 positions on its die and the large
sequencer 456 for 3,652, and both are placed on the common core of ``flow/config.mk`` at
45% utilization. The register block gained the equalizer's new windows and the record its
echo-state bits, and the selector's rule for a settled channel changed. These units were
laid out again with ``make pnr-<build>-<unit>`` and proved with
``make equivalence-<build>-<unit>`` from the commits in the RTL column. The ``rtl/`` trees of
those commits differ only in the equalizer's files, and each is the same as that of commit
1aef797 for every unit but the equalizer. The equalizer was laid out from commit 1aef797,
the same RTL as the whole-build synthesis above.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Utilization (%)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - RTL
     - Make target
   * - large
     - mixer
     - 10,619
     - 930
     - 1,442
     - 52.5
     - +476.3
     - +9.3
     - 0
     - 0
     - equivalent
     - 8fe4d79
     - ``pnr-large-mixer``
   * - large
     - seq
     - 7,018
     - 1,185
     - 1,036
     - 55.9
     - +1944.1
     - +10.3
     - 0
     - 0
     - equivalent
     - 8fe4d79
     - ``pnr-large-seq``
   * - small
     - mixer
     - 8,835
     - 966
     - 1,222
     - 51.6
     - +462.5
     - +9.5
     - 0
     - 0
     - equivalent
     - 289112b
     - ``pnr-small-mixer``
   * - small
     - seq
     - 2,442
     - 469
     - 356
     - 58.5
     - +1593.2
     - +10.5
     - 0
     - 0
     - equivalent
     - 289112b
     - ``pnr-small-seq``
   * - small
     - regs
     - 24,405
     - 2,011
     - 3,286
     - 53.8
     - +1363.7
     - +18.9
     - 0
     - 0
     - equivalent
     - 7c43524
     - ``pnr-small-regs``
   * - large
     - regs
     - 54,753
     - 5,582
     - 7,540
     - 53.8
     - +1045.2
     - +19.6
     - 0
     - 0
     - equivalent
     - 7c43524
     - ``pnr-large-regs``
   * - small
     - record
     - 12,140
     - 1,964
     - 1,553
     - 54.9
     - +1613.2
     - +16.1
     - 0
     - 0
     - equivalent
     - 018758a
     - ``pnr-small-record``
   * - small
     - refsel
     - 13,894
     - 1,470
     - 1,958
     - 51.9
     - +252.8
     - +13.6
     - 0
     - 0
     - equivalent
     - ab06beb
     - ``pnr-small-refsel``
   * - large
     - refsel
     - 28,715
     - 2,194
     - 4,159
     - 50.4
     - +324.0
     - +11.9
     - 0
     - 0
     - equivalent
     - ab06beb
     - ``pnr-large-refsel``
   * - small
     - eq
     - 177,952
     - 12,500
     - 30,086
     - 49.4
     - +329.5
     - +9.4
     - 0
     - 0
     - equivalent
     - 1aef797
     - ``pnr-small-eq``
   * - large
     - eq
     - 561,941
     - 29,757
     - 88,806
     - 49.7
     - +164.9
     - +7.8
     - 0
     - 0
     - equivalent
     - 1aef797
     - ``pnr-large-eq``

Every unit in this table passes the checker, with all nets routed and no DRC error, and
every one is proved equivalent. The proof of the large equalizer took about 720 s of the
1,200 s that a step is allowed. The worst slacks are +164.9 ps for setup at WC and +7.8 ps for hold at BC, both in the large
build's equalizer. Apart from the equalizer, the worst setup slack at WC is +252.8 ps, in
the small build's selector, on the path from the configuration port ``cfg_i`` into
``u_rank.ramped_q``, and the worst hold slack at BC is +9.3 ps, in the large build's mixer,
between two stages of its sample delay (``sample_delay_q[1]`` to ``sample_delay_q[2]``).
Synthesis moved registers in the mixer of
both builds (152 removed and 40 made in the large build, 148 and 32 in the small one), so
its proofs took four steps. It moved none in the other units, whose proofs took one step.

The equalizer now adapts one echo per channel. Its engine shares two three-stage
multipliers of 28 by 36 bits (``u_engine.u_mul``) among the channels, and its output and
error sums (``u_sum``) hold per-channel banks of accumulators. The small build's equalizer
has 177,952 cells in 30,086 um², against 70,595 cells and 10,395 um² for the first
equalizer, and 12,500 of its cells are hold buffers. Its worst setup path at WC runs from
the engine's look-ahead sums (``u_engine.u_sums.ahead_sum_im_q``) into the slope of its
update step (``u_engine.u_update.slope_im_q``) with +329.5 ps. Its worst hold path at BC
runs between two stages of the tag that travels beside the engine's products
(``u_engine.u_mul.tag_q[1]`` to ``tag_q[2]``) with +9.4 ps.

The large build's equalizer is the largest unit laid out so far, with 561,941 cells in
88,806 um², and 29,757 of those cells are hold buffers. Its worst setup path at WC does not
end in a register. It runs from the input ``interp_next_i`` through the unit to the output
``eq_next_o`` with +164.9 ps, and about 600 ps of it are hold buffers. The repair placed
them on nets that this path shares with paths from the inputs into registers, which the
50 ps minimum input delay leaves short for hold against the clock tree's latency. Its worst
hold path at BC runs
between two product stages of the engine's second multiplier
(``u_engine.u_mul.u_mul1.product_q[1]`` to ``product_q[2]``) with +7.8 ps. After the clock
tree the flow's hold repair found 7,069 endpoints short of hold, the worst by 409 ps at
``u_engine.u_table.odd_q``, and its padding took the worst setup slack from +311.7 ps to
+20.7 ps before the repair after global routing recovered it. Synthesis moved no register
of the equalizer in either build, so each proof takes one step.

With two cores each on the shared machine, ``make pnr-small-eq`` took 30 minutes from
synthesis to the checker and ``make pnr-large-eq`` 68 minutes, of which synthesis took
about 10 and 18.

Units laid out again after the reset, time and crossing changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The discipline loop, the selector, the time NCO, the register block, the transmitter, the
channelizer, the equalizer and the timing unit changed in their RTL, and the carrier, the
frame sync and the matched filter gained port budgets of their own (see Paths between
units). Each of these units was laid out again with ``make pnr-<build>-<unit>`` from the
commit in the RTL column and proved with ``make equivalence-<build>-<unit>``. The ``rtl/``
trees of commits 56a63ec, 57be66e and 42c77ae are the same, and the loop's RTL at commit
479cbd4 is the same as at 56a63ec. The loop was laid out under the earlier
``flow/unit.sdc``, and the budgets added to it since apply to none of its ports.
The time NCO and the carrier unit changed again in their RTL after these runs. The NCO now
drops a loop jam when a load comes up to nine cycles after ``jam_i``, and the carrier loop
turns its phase by a quarter cycle when the lock level falls below minus half of
``car_lock_off``. Their rows give the layouts of commits f8efd8f (NCO) and 61d5578
(carrier) under the current ``flow/unit.sdc``, and the ``rtl/`` trees of these two commits
differ only in the carrier's files. Synthesis moved no register in either unit, so each
proof took one step.
The sequencer and record units keep the layouts above. The mixer, ToA, epoch and frame
units were laid out again (see Units laid out again on the current RTL).

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Utilization (%)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC errors
     - Unrouted nets
     - Equivalence
     - RTL
     - Make target
   * - small
     - dpll
     - 9,637
     - 824
     - 1,288
     - 53.1
     - +292.1
     - +18.7
     - 0
     - 0
     - equivalent
     - 479cbd4
     - ``pnr-small-dpll``
   * - small
     - nco
     - 23,638
     - 3,869
     - 3,368
     - 53.8
     - +272.9
     - +8.8
     - 0
     - 0
     - equivalent
     - f8efd8f
     - ``pnr-small-nco``
   * - small
     - refsel
     - 14,387
     - 1,354
     - 2,054
     - 51.3
     - +247.5
     - +10.5
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-small-refsel``
   * - small
     - regs
     - 23,867
     - 1,761
     - 3,249
     - 53.3
     - +273.3
     - +21.8
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-small-regs``
   * - small
     - timing
     - 21,142
     - 2,213
     - 3,171
     - 50.6
     - +76.6
     - +9.1
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-small-timing``
   * - small
     - carrier
     - 23,198
     - 2,128
     - 3,482
     - 50.0
     - +218.7
     - +9.1
     - 0
     - 0
     - equivalent
     - 61d5578
     - ``pnr-small-carrier``
   * - small
     - framesync
     - 18,468
     - 729
     - 2,736
     - 48.8
     - +212.1
     - +9.5
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-small-framesync``
   * - small
     - mf
     - 31,957
     - 1,869
     - 4,838
     - 49.2
     - +584.8
     - +8.4
     - 0
     - 0
     - equivalent
     - 42c77ae
     - ``pnr-small-mf``
   * - small
     - tx
     - 32,512
     - 4,029
     - 7,965
     - 48.7
     - +179.7
     - +7.6
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-small-tx``
   * - small
     - chz
     - 87,324
     - 3,807
     - 18,825
     - 47.5
     - +141.6
     - +7.4
     - 0
     - 0
     - inconclusive (exit 2)
     - 42c77ae
     - ``pnr-small-chz``
   * - small
     - eq
     - 171,582
     - 9,472
     - 29,450
     - 49.1
     - +193.2
     - +9.2
     - 0
     - 0
     - equivalent
     - 42c77ae
     - ``pnr-small-eq``
   * - large
     - refsel
     - 33,173
     - 2,457
     - 4,899
     - 50.1
     - +282.4
     - +9.1
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-large-refsel``
   * - large
     - regs
     - 54,836
     - 5,773
     - 7,492
     - 53.7
     - +171.3
     - +15.7
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-large-regs``
   * - large
     - timing
     - 33,063
     - 2,771
     - 5,010
     - 50.4
     - +171.8
     - +7.9
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-large-timing``
   * - large
     - carrier
     - 33,604
     - 2,652
     - 5,090
     - 50.6
     - +174.2
     - +9.2
     - 0
     - 0
     - equivalent
     - 61d5578
     - ``pnr-large-carrier``
   * - large
     - framesync
     - 45,823
     - 1,246
     - 6,747
     - 48.4
     - +156.0
     - +8.9
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-large-framesync``
   * - large
     - mf
     - 71,272
     - 4,093
     - 10,849
     - 49.0
     - +557.1
     - +8.6
     - 0
     - 0
     - equivalent
     - 57be66e
     - ``pnr-large-mf``
   * - large
     - eq
     - 560,671
     - 26,965
     - 88,382
     - 49.5
     - +164.3
     - +9.9
     - 0
     - 0
     - equivalent
     - 56a63ec
     - ``pnr-large-eq``

Every unit passed the checker. The worst setup slack at WC is +76.6 ps in the small build's
timing unit and the worst hold slack at BC +7.4 ps in the small build's channelizer.
Synthesis moved registers in the small build's frame sync, matched filter, transmitter and
channelizer and in the large build's matched filter, so their proofs take four steps, the
first from reset (see Equivalence). The small transmitter's proof needed a budget of 2,400 s
per step (``EQUIVALENCE_WALL_S=2400``). The small channelizer's first step ended without an
answer at 1,200 s and at 2,400 s per step, both from power-up and from reset, and both units
were laid out and proved again on the current RTL. On a machine shared with the test suite,
each unit took 1 to 15 minutes from synthesis to the checker on two to four cores, and the large
equalizer 36 minutes on four. The NCO and the two carrier units of the later commits took
52 to 64 s each on four cores, and each of their proofs 7 to 10 s.

Units laid out again on the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ToA and epoch units of both builds and the channelizer's frame unit had been laid out
before the last change of ``rtl/common/cbm_pkg.sv``, whose types they read. They were laid
out again with ``make pnr-<build>-<unit>`` and proved with
``make equivalence-<build>-<unit>``. The units that synthesis retimes were laid out and
proved again in the same way, because the first step of a retimed unit's proof is now guided by the
synthesis stages (see Equivalence). These are the small build's channelizer, matched filter,
mixer, frame sync and transmitter and the large build's matched filter and mixer. The runs
took the commits in the RTL column, whose ``rtl/`` trees differ only in the time NCO and the
carrier's lock detector, and none of these units holds either. Every proof ran with the
default budget of 1,200 s per step, and the proof column gives the wall time of all its
steps together.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Cells
     - Hold buffers
     - Area (um²)
     - Utilization (%)
     - Setup WC (ps)
     - Hold BC (ps)
     - DRC errors
     - Unrouted nets
     - Registers removed / made by retiming
     - Equivalence
     - Proof (s)
     - RTL
     - Make target
   * - small
     - chz
     - 87,324
     - 3,807
     - 18,825
     - 47.5
     - +141.6
     - +7.4
     - 0
     - 0
     - 3,205 / 1,137
     - equivalent (four steps, exit 0)
     - 247
     - 28d93e7
     - ``pnr-small-chz``
   * - small
     - mf
     - 31,957
     - 1,869
     - 4,838
     - 49.2
     - +584.8
     - +8.4
     - 0
     - 0
     - 1,128 / 330
     - equivalent (four steps, exit 0)
     - 36
     - 28d93e7
     - ``pnr-small-mf``
   * - small
     - mixer
     - 8,835
     - 966
     - 1,222
     - 51.6
     - +462.5
     - +9.5
     - 0
     - 0
     - 148 / 32
     - equivalent (four steps, exit 0)
     - 28
     - 3d6877e
     - ``pnr-small-mixer``
   * - small
     - framesync
     - 18,468
     - 729
     - 2,736
     - 48.8
     - +212.1
     - +9.5
     - 0
     - 0
     - 179 / 83
     - equivalent (four steps, exit 0)
     - 27
     - 28d93e7
     - ``pnr-small-framesync``
   * - small
     - tx
     - 32,512
     - 4,029
     - 7,965
     - 48.7
     - +179.7
     - +7.6
     - 0
     - 0
     - 661 / 247
     - equivalent (four steps, exit 0)
     - 79
     - 28d93e7
     - ``pnr-small-tx``
   * - small
     - toa
     - 14,341
     - 3,310
     - 2,613
     - 55.0
     - +287.8
     - +10.5
     - 0
     - 0
     - none
     - equivalent (one step, exit 0)
     - 7
     - 2f2c37d
     - ``pnr-small-toa``
   * - small
     - epoch
     - 20,937
     - 3,532
     - 3,017
     - 54.6
     - +267.4
     - +18.7
     - 0
     - 0
     - none
     - equivalent (one step, exit 0)
     - 47
     - 2f2c37d
     - ``pnr-small-epoch``
   * - small
     - chz_frame
     - 243
     - 2
     - 27
     - 57.7
     - +1704.2
     - +20.3
     - 0
     - 0
     - none
     - equivalent (one step, exit 0)
     - 2
     - 2f2c37d
     - ``pnr-small-chz_frame``
   * - large
     - mf
     - 71,272
     - 4,093
     - 10,849
     - 49.0
     - +557.1
     - +8.6
     - 0
     - 0
     - 1,152 / 433
     - equivalent (four steps, exit 0)
     - 88
     - 28d93e7
     - ``pnr-large-mf``
   * - large
     - mixer
     - 10,619
     - 930
     - 1,442
     - 52.5
     - +476.3
     - +9.3
     - 0
     - 0
     - 152 / 40
     - equivalent (four steps, exit 0)
     - 43
     - 28d93e7
     - ``pnr-large-mixer``
   * - large
     - toa
     - 31,992
     - 4,503
     - 7,898
     - 49.4
     - +356.2
     - +10.7
     - 0
     - 0
     - none
     - equivalent (one step, exit 0)
     - 20
     - 2f2c37d
     - ``pnr-large-toa``
   * - large
     - epoch
     - 45,299
     - 7,683
     - 6,455
     - 53.4
     - +383.9
     - +11.8
     - 0
     - 0
     - none
     - equivalent (one step, exit 0)
     - 114
     - 2f2c37d
     - ``pnr-large-epoch``

Every unit in this table passes the checker, with all nets routed and no DRC error, and
every one is proved equivalent. The worst slacks are +141.6 ps for setup at WC and +7.4 ps
for hold at BC, both in the small build's channelizer. The retimed units repeat the figures
of their rows above, from the same RTL and constraints. The small ToA unit has 17 cells
more and the large one 376 fewer than their layouts of commit 73ca848, and the small and
large epoch units 41 and 882 fewer than those of commits e987f9b and 4ef3f1f.

The files of every unit that is not in this table are the same at commit 61d5578 as at the
commit of its latest row above. ``flow/unit.sdc`` gained its port budgets after the layouts
of the sequencer, the record unit and the discipline loop, and none of those budgets applies
to their ports. The time NCO and the carrier units are laid out from commits f8efd8f and
61d5578, as given above.

On a machine shared with other simulations, each unit took 1.5 to 6 minutes from synthesis
to the checker on four cores. The small channelizer's proof took 247 s, of which 212 s went
to its first step while a second proof ran, and every other proof took under 2 minutes.

Equivalence
-----------

``make equivalence`` proves each routed unit netlist (``6_final.v`` of the flow) equal to
its RTL, with the same parameters, and ``make equivalence-<build>-<unit>`` proves one.
``make pnr`` synthesizes each unit from the committed RTL (``git archive HEAD``) and keeps
that copy in the unit's folder with the commit in ``rtl/commit.txt``. The proof reads the
same copy, so that later edits of the RTL cannot make the two differ. The reference is
written from the RTL with the RAM macros as black boxes, which are compared at their
pins. The synthesis stages of the unit guide the proof. The job compares the designs from
power-up with registers matched freely, and an unknown value of the RTL
may take any value. Where synthesis moved registers, the proof takes more steps. The RTL
is first proved equal to the unit's netlist before the moves, from a reset held for three
clock edges, because the moves hold only from that reset and registers that synthesis
joined from reset on have no partner in a free start. That netlist is then proved equal to
the netlist after the moves from the same reset, guided by the record of the moves, and on
to the synthesized and the routed netlist register by register. The first step is guided by
the synthesis stages, which end at the netlist before the moves. Only an exit code of 0 from
every step is a pass. Each run leaves its
jobs, logs and exit code in ``$(BUILD)/pnr/<build>/<unit>/equivalence/``.

Results of ``make equivalence``:

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Retimed
     - Result
     - RTL
     - Make target
   * - small
     - chz
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-small-chz``
   * - small
     - timing
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-small-timing``
   * - small
     - eq
     - no
     - equivalent (one step, exit 0)
     - 42c77ae
     - ``equivalence-small-eq``
   * - small
     - carrier
     - no
     - equivalent (one step, exit 0)
     - 61d5578
     - ``equivalence-small-carrier``
   * - small
     - mf
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-small-mf``
   * - small
     - mixer
     - yes
     - equivalent (four steps, exit 0)
     - 3d6877e
     - ``equivalence-small-mixer``
   * - small
     - framesync
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-small-framesync``
   * - small
     - toa
     - no
     - equivalent (one step, exit 0)
     - 2f2c37d
     - ``equivalence-small-toa``
   * - small
     - nco
     - no
     - equivalent (one step, exit 0)
     - f8efd8f
     - ``equivalence-small-nco``
   * - small
     - dpll
     - no
     - equivalent (one step, exit 0)
     - 479cbd4
     - ``equivalence-small-dpll``
   * - small
     - refsel
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-small-refsel``
   * - small
     - epoch
     - no
     - equivalent (one step, exit 0)
     - 2f2c37d
     - ``equivalence-small-epoch``
   * - small
     - regs
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-small-regs``
   * - small
     - seq
     - no
     - equivalent (one step, exit 0)
     - 289112b
     - ``equivalence-small-seq``
   * - small
     - record
     - no
     - equivalent (one step, exit 0)
     - 018758a
     - ``equivalence-small-record``
   * - small
     - chz_frame
     - no
     - equivalent (one step, exit 0)
     - 2f2c37d
     - ``equivalence-small-chz_frame``
   * - small
     - tx
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-small-tx``
   * - large
     - timing
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-large-timing``
   * - large
     - eq
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-large-eq``
   * - large
     - carrier
     - no
     - equivalent (one step, exit 0)
     - 61d5578
     - ``equivalence-large-carrier``
   * - large
     - mf
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-large-mf``
   * - large
     - mixer
     - yes
     - equivalent (four steps, exit 0)
     - 28d93e7
     - ``equivalence-large-mixer``
   * - large
     - framesync
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-large-framesync``
   * - large
     - toa
     - no
     - equivalent (one step, exit 0)
     - 2f2c37d
     - ``equivalence-large-toa``
   * - large
     - refsel
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-large-refsel``
   * - large
     - epoch
     - no
     - equivalent (one step, exit 0)
     - 2f2c37d
     - ``equivalence-large-epoch``
   * - large
     - regs
     - no
     - equivalent (one step, exit 0)
     - 56a63ec
     - ``equivalence-large-regs``
   * - large
     - seq
     - no
     - equivalent (one step, exit 0)
     - 8fe4d79
     - ``equivalence-large-seq``

Every routed unit of both builds is proved equivalent to its RTL. Each row is the proof of
the unit's latest layout under Place and route, from the commit in the RTL column. A unit whose
RTL changes between its synthesis and the check can end not equivalent or undecided, which
is why each check reads the copy kept by ``make pnr``.

Gate-level simulation
---------------------

``make gate`` runs the small build's synthesized netlist, ``$(BUILD)/synth/small/cbm_top_small.v``
from ``make synth-small``, in the simulator with the ASAP7 platform's cell models and
the project's fakeram models, with timing off. The netlist stands in for ``cbm_top`` by
``flow/gate/cbm_top_netlist.sv``.

``make gate-sys`` runs the system testbench's ``outputs`` case (``tb_sys``, ``+CASE=outputs``)
on the netlist. ``make gate-reset`` runs ``flow/gate/tb_gate_reset.sv``, which starts the
netlist with every register unknown and first checks that some control output is unknown
before reset. It then holds ``rst_ni`` low for 16 cycles and checks in each of the 2,000
cycles after the synchronized release that every control output (``pready_o``,
``pslverr_o``, ``rec_tvalid_o``, ``rec_tlast_o``, the three strobes, ``tx_on_o``,
``time_valid_o`` and ``irq_o``) is known. The data outputs are counted but not checked, because registers
without reset may hold unknown data until they are first written.

Results of ``make gate`` on the netlist of ``make synth-small`` from the RTL of commit
61d5578. The two targets took 20 s together, and the synthesis before them 67 s on eight
cores.

.. list-table::
   :header-rows: 1

   * - Target
     - Testbench
     - Cycles
     - Result
   * - ``gate-sys``
     - ``tb_sys``, case ``outputs``
     - 22,643
     - 127 passed, 0 failed
   * - ``gate-reset``
     - ``tb_gate_reset``
     - 2,000 after the release
     - 2,000 passed, 0 failed

The control outputs were unknown before the first reset, as expected. After the
release some data output held unknown bits in each of the 2,000 checked cycles, which the
testbench counts without checking. The record data registers have no reset, and
``rec_tvalid_o`` stays low while no record is sent.

Formal proofs
-------------

``make formal`` runs SymbiYosys on each ``.sby`` file in ``formal/`` and then runs the
same properties as concurrent assertions in the simulator (``make formal-sim``). Every
proof is in prove mode, so a pass holds for every reachable state and not only to a depth.
A proof that fails, times out or ends undecided makes SymbiYosys exit non-zero, and the
target fails with it. The proofs and their tasks run in parallel.

The four sequencer isolation proofs run two engines side by side, k-induction with
``smtbmc yices`` at a depth of 28 and ``abc pdr``, and the first to finish decides. Their
properties are inductive within 19 to 21 cycles (one frame and the pipeline), so the
induction ends each proof, while PDR reports a counterexample deeper than 28 cycles. The
FIFO order proof runs PDR alone, because k-induction fails on it at step 0 from memory
states that cannot be reached.

The times below were measured with ``make formal-<proof>``, one task at a time on a loaded
machine, and vary by about 30% with the load. With PDR alone the isolation tasks took 79 to
334 s of CPU time each.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Sizes
     - Time per task, CPU / wall (s)
   * - ``seq_isolation``
     - channel isolation of the sequencer
     - 1 input and 2 channels, observing channel 0 and channel 1; 2 inputs and 3 channels,
       observing channel 1
     - 19.8 / 22 (``small_ch0``), 18.9 / 29 (``small_ch1``), 90.9 / 91 (``large_ch1``)
   * - ``seq_isolation_stop``
     - the same, with one input's channelizer stopping in copy b only
     - 2 inputs and 3 channels, observing channel 1 with input 0 stopped and channel 0 with
       input 1 stopped
     - 41.5 / 36 (``large_ch1_stop0``), 41.2 / 22 (``large_ch0_stop1``)
   * - ``seq_isolation_from_reset``
     - the same, with the stop allowed from reset
     - 2 inputs and 3 channels
     - 48.5 / 45
   * - ``seq_isolation_other_cut``
     - the same, with the other input cutting its frames in copy b only
     - 2 inputs and 3 channels
     - 47.4 / 23
   * - ``fifo_order``
     - order of ``cbm_fifo``, nothing lost or duplicated
     - depth 8 and depth 5, 4-bit words
     - 2 and 8 s of wall time in the release run of ``make formal``

Channel isolation
~~~~~~~~~~~~~~~~~

``formal/cbm_seq_isolation.sv`` holds two ``cbm_seq`` instances that start from the same
reset. They share the frame grid of every input (valid, frame number and bin index), and
the observed channel has the same configuration and reset pulses in both. Every other
channel's configuration and resets are free in each copy, and every bin sample is free in
each copy except the one that the observed channel captures. The proof asserts that

- both copies issue the same slot and channel in every cycle,
- every token of the observed channel is bit-identical in both copies, and
- the observed channel's generation count is the same in both.

The shared-grid proof lets both copies see every input's valid alike. The three further
proofs let one input stop in copy b only, under the channelizers' frame contract (every
input follows the one frame counter, and a channelizer starts and resumes with the first
pair of a frame), and the system test plan gives their cases.

FIFO order
~~~~~~~~~~

``formal/cbm_fifo_order.sv`` keeps a reference count of ``cbm_fifo`` and follows one entry,
chosen freely at its push, through the queue. It asserts that the FIFO's count and its
full and empty flags match the reference, that the tracked entry stays inside the FIFO
until its turn, and that it leaves with its own data exactly when every entry ahead of it
has left. Since any entry can be the tracked one, this proves order and that no entry is
lost or duplicated. The inputs follow the FIFO's contract (no push while full, no pop
while empty).

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The property wrappers carry each property twice: as immediate assertions under
``FORMAL`` and as concurrent assertions otherwise, with the formal assumptions checked as
concurrent assumptions on the testbench's stimulus. ``formal/tb_seq_isolation.sv`` runs the
large configuration, and with ``SMALL`` defined the small one, for 40,000 cycles with a
block reset half way. It counts the observed channel's tokens, and fails unless some
carried data and a reset flag and some tokens of the other channels differed between the
copies. ``formal/tb_fifo_order.sv`` runs depth 8 and depth 5 side by side against a queue
model for 20,000 cycles, with bursts that fill and drain both. Both testbenches also run
under Verilator.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Result of ``make formal-sim``
   * - ``tb_seq_isolation``
     - 4998 passed, 0 failed
   * - ``tb_seq_isolation`` (``SMALL``)
     - 5002 passed, 0 failed
   * - ``tb_fifo_order``
     - 10673 passed, 0 failed
   * - ``tb_seq_isolation`` (``STOP``)
     - 4998 passed, 0 failed

Planted faults
~~~~~~~~~~~~~~

To show that the proofs can fail, two deliberate test bugs were applied to copies of the
RTL outside the source tree and run through the proofs and the testbenches above.

.. list-table::
   :header-rows: 1

   * - File
     - Original text
     - Planted text
     - Proof
     - Testbench
   * - ``rtl/demod/cbm_seq.sv``
     - ``token_d.channel_reset = out_first && slot_pending[out_slot];``
     - ``token_d.channel_reset = out_first && |slot_pending;``
     - fails with a counterexample in all seven tasks of the isolation proofs
     - fails
   * - ``rtl/common/cbm_fifo.sv``
     - ``rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? ...``
     - ``rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 2)) ? ...``
     - fails at depth 8 (counterexample at step 13); at depth 5 the engine finds a
       counterexample but the conversion of its trace stops with an error, which also
       fails the target
     - fails

A third deliberate test bug in a copy of the sequencer, which leaks between the copies only
while an input is stopped, gave counterexamples from PDR in the four tasks of the stop,
from-reset and other-cut proofs.

Coverage
--------

``make coverage`` builds the top-level testbenches and the unit testbenches under
Verilator with line and user coverage, runs the cases of ``dv/coverage/runs.txt``, merges
the data and reports lines, branches and cover points for every RTL file. It fails when a
file is under 90% of lines or of branches, or when a cover point is neither hit nor listed
with its reason in ``dv/coverage/exclusions.txt``. The runs, the directed tests added for
coverage and the measured figures are given in the test plan's Coverage section.
