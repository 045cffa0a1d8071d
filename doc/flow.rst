Implementation and sign-off flow
================================

Synthesis
---------

``make synth`` synthesizes ``cbm_top_small`` (``rtl/cbm_small.f``) and then
``cbm_top_large`` (``rtl/cbm_large.f``), and ``make synth-small`` or ``make synth-large``
runs one build alone. The tool that runs each step of this flow and its version are
listed in ``tools/README.rst``, and every target writes below ``$(BUILD)``.

Both builds read the block constraints in ``syn/cbm.sdc`` (a 3000 ps clock with 60 ps
uncertainty and 600 ps port budgets) and then ``syn/synth_margin.sdc``, which raises the
clock uncertainty to 200 ps for synthesis alone. The extra 140 ps is held back for the
wires, clock skew and buffers that layout adds. The period and the port budgets are the
same in both steps, and layout and sign-off time against ``syn/cbm.sdc`` with its 60 ps.
Synthesis uses the slow-corner (SS) RVT libraries of ASAP7 and the Liberty views of the
fakeram macros that ``cbm_ram_macro`` instantiates. The macro libraries are read last
because the first library sets the time unit. The period is taken from the constraints
alone and is never freed or relaxed by the synthesis step. The cells that the platform's
own flow leaves out (the ``xp`` and ``x1p`` drive strengths, scan flops and clock gates)
are not used.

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

Results of ``make synth`` at 3000 ps on the release RTL. The slacks are measured with
the 200 ps synthesis uncertainty, so against the sign-off clock every path has 140 ps more.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Worst slack, layout estimate (ps)
     - Worst slack, ideal clock (ps)
     - Failing endpoints, ideal clock
   * - small
     - 235,468
     - 55,194
     - 45,848
     - +0.3
     - -387.1
     - 239
   * - large
     - 442,674
     - 109,239
     - 90,183
     - +3.8
     - -170.9
     - 132

Both builds meet the clock by the layout estimate. The small build does so with 0.3 ps
to spare, on the epoch arithmetic's ``part_q``, and the large build with 3.8 ps on the
DPLL's ``freq_diff_q``. The paths that fail with an ideal clock end in these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Failing endpoints (small / large)
     - Worst slack, ideal clock (ps, small / large)
     - Worst path
   * - ``cbm_mul_pipe`` (FFT twiddle, mixer, NCO code and other products)
     - 134 / 84
     - -387.1 / -111.4
     - ``product_q`` of the FFT's complex multipliers, from the twiddle ``factor_q``
   * - ``cbm_chz_input``
     - 5 / 4
     - -216.1 / -90.2
     - ``estimate_q`` from ``dc_shift2_q``
   * - ``cbm_carrier``
     - 24 / 15
     - -211.3 / -133.4
     - ``c6_shared_q`` from ``c5_scale_q`` (small), ``c3_product_q`` from the input token (large)
   * - ``cbm_epoch_arith``
     - 15 / 3
     - -195.5 / -20.4
     - ``offset_q`` from the multiplier operand ``mul_b_q``
   * - ``cbm_timing``
     - 21 / 10
     - -184.2 / -53.1
     - ``s8_m1_q`` from ``s7_mu_q`` (small), ``s13_dot_q`` from the carrier loop's token (large)
   * - ``cbm_dpll``
     - 18 / 6
     - -124.0 / -170.9
     - ``avg_drift_next_q`` from ``avg_drift_q`` (small), ``freq_diff_q`` from ``avg_freq_q`` (large)
   * - ``cbm_refsel``
     - 11 / 3
     - -90.2 / -32.0
     - ``sec_diff_q`` from ``work_q`` (small), ``excess_q`` from ``state_q`` (large)
   * - ``cbm_add_pipe``
     - 2 / 0
     - -52.2 / none
     - the carrier loop's ``u_drift_sum`` from ``c9_drift_q``
   * - ``cbm_nco``
     - 2 / 4
     - -41.7 / -85.0
     - ``sec_q`` from ``aligned_q``
   * - ``cbm_toa``
     - 7 / 0
     - -30.6 / none
     - ``write_pointer_q`` from ``s1_q``
   * - ``cbm_mf``
     - 0 / 3
     - none / -10.3
     - ``group_q4`` from the product pipeline ``product_q``

Against the sign-off uncertainty, 49 of the small build's endpoints would still fail
(33 in ``cbm_mul_pipe``, 5 in ``cbm_carrier``, 4 each in ``cbm_epoch_arith`` and
``cbm_timing`` and 3 in ``cbm_chz_input``), down to -247.1 ps, and 2 of the large
build's, both in ``cbm_dpll``.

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

The small build holds about 235,000 cells and the large one about 443,000, so ``make pnr``
lays them out unit by unit. A unit is one module instance directly below ``cbm_top``. It
is synthesized on its own as the top, with the build's ``NumInputs`` and ``NumChannels``
where the module takes them, and then placed and routed from that netlist to GDS by the
stock OpenROAD-flow-scripts flow for ASAP7. Every unit uses the same settings,
``flow/config.mk``, and the same constraints, ``flow/unit.sdc``.

``flow/unit.sdc`` puts the block clock (3000 ps, 60 ps uncertainty) on ``clk_i`` and the
block's port budgets on every other port: 600 ps maximum and 50 ps minimum delay on
inputs and outputs alike. The unit's ``rst_ni`` is timed like any other input, because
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
     - 10 ps margin, and a second repair after the clock tree (``flow/hold_repair.tcl``)

The 60 ps uncertainty of the block constraints also applies to hold. At the fast corner
nearly every short register-to-register path then needs padding, and the flow's own
repair stops once it has added buffers for 20% of the instances. ``flow/hold_repair.tcl``
therefore repeats the hold repair after the clock tree without that cap. Hold buffers are
a large share of every unit. The NCO, for example, has 12,777 cells after synthesis and
25,307 after layout, of which about 9,700 are hold buffers.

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
parameters (``chz``, ``chz_frame``, ``record``, ``dpll`` and ``nco``) are identical in both
builds and are laid out with the small build only. Each layout run takes 4 cores
(``PNR_CORES``).

Two parts of the block are not laid out as units. The reset synchronizer
``cbm_rst_sync`` holds two flip-flops and no logic, and its input is the asynchronous
``rst_ni``, which the unit constraints do not describe. The glue in ``cbm_top`` itself (the
per-channel event merge and the lock flags) is a few registers per channel. The units are
not assembled into one layout of the block, so the wires between them are timed only
through the port budgets.

Every unit of both builds passes the checker. The cells are those of the placed netlist
without fillers (hold and repair buffers and tap cells included), and the area is their
area with the macros. The worst setup slack at BC and the worst hold slack at WC are
larger than those shown and are checked as well.

Results of ``make pnr-small``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Utilization (%)
     - Worst setup slack, WC (ps)
     - Worst hold slack, BC (ps)
     - DRC errors
     - Unrouted nets
     - Result
     - Make target
   * - chz
     - 125,885
     - 22,691
     - 54.7
     - 462.2
     - 6.7
     - 0
     - 0
     - pass
     - ``pnr-small-chz``
   * - timing
     - 26,645
     - 3,621
     - 59.7
     - 308.2
     - 6.6
     - 0
     - 0
     - pass
     - ``pnr-small-timing``
   * - carrier
     - 25,355
     - 3,440
     - 58.3
     - 273.2
     - 9.3
     - 0
     - 0
     - pass
     - ``pnr-small-carrier``
   * - mf
     - 44,243
     - 6,115
     - 58.0
     - 301.0
     - 8.2
     - 0
     - 0
     - pass
     - ``pnr-small-mf``
   * - mixer
     - 11,683
     - 1,484
     - 60.0
     - 526.9
     - 8.5
     - 0
     - 0
     - pass
     - ``pnr-small-mixer``
   * - framesync
     - 25,146
     - 3,288
     - 58.3
     - 322.1
     - 7.9
     - 0
     - 0
     - pass
     - ``pnr-small-framesync``
   * - toa
     - 19,852
     - 3,128
     - 65.9
     - 242.0
     - 7.6
     - 0
     - 0
     - pass
     - ``pnr-small-toa``
   * - nco
     - 25,307
     - 3,256
     - 65.9
     - 256.4
     - 8.2
     - 0
     - 0
     - pass
     - ``pnr-small-nco``
   * - dpll
     - 11,969
     - 1,486
     - 61.2
     - 229.7
     - 8.7
     - 0
     - 0
     - pass
     - ``pnr-small-dpll``
   * - refsel
     - 17,724
     - 2,254
     - 61.0
     - 205.9
     - 7.8
     - 0
     - 0
     - pass
     - ``pnr-small-refsel``
   * - epoch
     - 28,766
     - 3,697
     - 67.0
     - 259.0
     - 7.6
     - 0
     - 0
     - pass
     - ``pnr-small-epoch``
   * - regs
     - 27,283
     - 3,347
     - 65.3
     - 1066.9
     - 8.2
     - 0
     - 0
     - pass
     - ``pnr-small-regs``
   * - seq
     - 3,581
     - 440
     - 72.2
     - 1665.5
     - 9.8
     - 0
     - 0
     - pass
     - ``pnr-small-seq``
   * - record
     - 14,393
     - 1,722
     - 72.5
     - 1598.1
     - 9.8
     - 0
     - 0
     - pass
     - ``pnr-small-record``
   * - chz_frame
     - 320
     - 33
     - 71.0
     - 1634.9
     - 10.4
     - 0
     - 0
     - pass
     - ``pnr-small-chz_frame``

Results of ``make pnr-large``, for the units with size parameters:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Utilization (%)
     - Worst setup slack, WC (ps)
     - Worst hold slack, BC (ps)
     - DRC errors
     - Unrouted nets
     - Result
     - Make target
   * - timing
     - 42,349
     - 5,723
     - 59.5
     - 250.1
     - 8.3
     - 0
     - 0
     - pass
     - ``pnr-large-timing``
   * - carrier
     - 37,616
     - 5,062
     - 59.0
     - 289.5
     - 8.7
     - 0
     - 0
     - pass
     - ``pnr-large-carrier``
   * - mf
     - 99,498
     - 13,258
     - 58.8
     - 468.8
     - 9.1
     - 0
     - 0
     - pass
     - ``pnr-large-mf``
   * - mixer
     - 13,740
     - 1,732
     - 61.0
     - 479.8
     - 9.4
     - 0
     - 0
     - pass
     - ``pnr-large-mixer``
   * - framesync
     - 64,881
     - 8,339
     - 60.4
     - 328.0
     - 8.6
     - 0
     - 0
     - pass
     - ``pnr-large-framesync``
   * - toa
     - 44,049
     - 8,970
     - 56.1
     - 281.9
     - 9.4
     - 0
     - 0
     - pass
     - ``pnr-large-toa``
   * - refsel
     - 36,663
     - 4,803
     - 60.1
     - 185.7
     - 7.7
     - 0
     - 0
     - pass
     - ``pnr-large-refsel``
   * - epoch
     - 62,135
     - 8,059
     - 67.2
     - 284.9
     - 7.9
     - 0
     - 0
     - pass
     - ``pnr-large-epoch``
   * - regs
     - 65,665
     - 8,079
     - 65.6
     - 599.2
     - 9.1
     - 0
     - 0
     - pass
     - ``pnr-large-regs``
   * - seq
     - 10,319
     - 1,273
     - 68.0
     - 1841.7
     - 10.0
     - 0
     - 0
     - pass
     - ``pnr-large-seq``

Summed over the units, the small build has 60,002 um². The large build, with the
size-independent units of the small build added and its second channelizer counted, has
117,177 um². The worst slacks of either build are +185.7 ps for setup at WC (the large
build's ``refsel``) and +6.6 ps for hold at BC (the small build's ``timing``).

Every unit of both builds was laid out in one run of ``make pnr`` from the release RTL.
The run took each unit's RTL from the commit at its start, and the ``rtl/`` tree is the
same in every one of those commits.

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
may take any value. Only an exit code of 0 is a pass. Each
run leaves its job, log and exit code in ``$(BUILD)/pnr/<build>/<unit>/equivalence/``.

Results of ``make equivalence``:

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Result
     - Make target
   * - small
     - chz
     - equivalent (exit 0)
     - ``equivalence-small-chz``
   * - small
     - timing
     - equivalent (exit 0)
     - ``equivalence-small-timing``
   * - small
     - carrier
     - equivalent (exit 0)
     - ``equivalence-small-carrier``
   * - small
     - mf
     - equivalent (exit 0)
     - ``equivalence-small-mf``
   * - small
     - mixer
     - equivalent (exit 0)
     - ``equivalence-small-mixer``
   * - small
     - framesync
     - equivalent (exit 0)
     - ``equivalence-small-framesync``
   * - small
     - toa
     - equivalent (exit 0)
     - ``equivalence-small-toa``
   * - small
     - nco
     - equivalent (exit 0)
     - ``equivalence-small-nco``
   * - small
     - dpll
     - equivalent (exit 0)
     - ``equivalence-small-dpll``
   * - small
     - refsel
     - equivalent (exit 0)
     - ``equivalence-small-refsel``
   * - small
     - epoch
     - equivalent (exit 0)
     - ``equivalence-small-epoch``
   * - small
     - regs
     - equivalent (exit 0)
     - ``equivalence-small-regs``
   * - small
     - seq
     - equivalent (exit 0)
     - ``equivalence-small-seq``
   * - small
     - record
     - equivalent (exit 0)
     - ``equivalence-small-record``
   * - small
     - chz_frame
     - equivalent (exit 0)
     - ``equivalence-small-chz_frame``
   * - large
     - timing
     - equivalent (exit 0)
     - ``equivalence-large-timing``
   * - large
     - carrier
     - equivalent (exit 0)
     - ``equivalence-large-carrier``
   * - large
     - mf
     - equivalent (exit 0)
     - ``equivalence-large-mf``
   * - large
     - mixer
     - equivalent (exit 0)
     - ``equivalence-large-mixer``
   * - large
     - framesync
     - equivalent (exit 0)
     - ``equivalence-large-framesync``
   * - large
     - toa
     - equivalent (exit 0)
     - ``equivalence-large-toa``
   * - large
     - refsel
     - equivalent (exit 0)
     - ``equivalence-large-refsel``
   * - large
     - epoch
     - equivalent (exit 0)
     - ``equivalence-large-epoch``
   * - large
     - regs
     - equivalent (exit 0)
     - ``equivalence-large-regs``
   * - large
     - seq
     - equivalent (exit 0)
     - ``equivalence-large-seq``

Every routed unit of the release is equivalent to its RTL. A unit whose RTL changes
between its synthesis and the check can end not equivalent or undecided, which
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
``pslverr_o``, ``rec_tvalid_o``, ``rec_tlast_o``, the three strobes, ``time_valid_o`` and
``irq_o``) is known. The data outputs are counted but not checked, because registers
without reset may hold unknown data until they are first written.

Results of ``make gate`` on the netlist of ``make synth-small`` from the release RTL:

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
proof is in prove mode with the PDR engine, so a pass holds for every reachable state and
not only to a depth. A proof that fails, times out or ends undecided makes SymbiYosys
exit non-zero, and the target fails with it. The proofs and their tasks run in parallel,
and in the release run the proofs took about 4 minutes on 8 cores.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Sizes
     - Time in the release run
   * - ``seq_isolation``
     - channel isolation of the sequencer
     - 1 input and 2 channels, observing channel 0 and channel 1; 2 inputs and 3 channels,
       observing channel 1
     - 81 to 139 s each
   * - ``seq_isolation_stop``
     - the same, with one input's channelizer stopping in copy b only
     - 2 inputs and 3 channels, observing channel 1 with input 0 stopped and channel 0 with
       input 1 stopped
     - 177 and 178 s
   * - ``seq_isolation_from_reset``
     - the same, with the stop allowed from reset
     - 2 inputs and 3 channels
     - 244 s
   * - ``seq_isolation_other_cut``
     - the same, with the other input cutting its frames in copy b only
     - 2 inputs and 3 channels
     - 199 s
   * - ``fifo_order``
     - order of ``cbm_fifo``, nothing lost or duplicated
     - depth 8 and depth 5, 4-bit words
     - 2 and 8 s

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
     - fails (counterexample)
     - fails
   * - ``rtl/common/cbm_fifo.sv``
     - ``rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? ...``
     - ``rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 2)) ? ...``
     - fails at depth 8 (counterexample at step 13); at depth 5 the engine finds a
       counterexample but the conversion of its trace stops with an error, which also
       fails the target
     - fails

Coverage
--------

``make coverage`` builds the top-level testbenches and the unit testbenches under
Verilator with line and user coverage, runs the cases of ``dv/coverage/runs.txt``, merges
the data and reports lines, branches and cover points for every RTL file. It fails when a
file is under 90% of lines or of branches, or when a cover point is neither hit nor listed
with its reason in ``dv/coverage/exclusions.txt``. The runs, the directed tests added for
coverage and the measured figures are given in the test plan's Coverage section.
