Implementation and sign-off flow
================================

Synthesis
---------

``make synth`` synthesizes ``cbm_top_small`` (``rtl/cbm_small.f``) and then
``cbm_top_large`` (``rtl/cbm_large.f``), and ``make synth-small`` or ``make synth-large``
runs one build alone. The tool that runs each step of this flow and its version are
listed in ``tools/README.rst``, and every target writes below ``$(BUILD)``.

Both builds use the constraints in ``syn/cbm.sdc`` unchanged (a 3000 ps clock with 60 ps
uncertainty and 600 ps port budgets), the slow-corner (SS) RVT libraries of ASAP7 and the
Liberty views of the fakeram macros that ``cbm_ram_macro`` instantiates.
The macro libraries are read last because the first library sets the time unit. The
period is taken from the constraints alone and is never freed or relaxed by the
synthesis step. The cells that the platform's own flow leaves out (the ``xp`` and ``x1p``
drive strengths, scan flops and clock gates) are not used.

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

Results of ``make synth`` at 3000 ps:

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
     - 229,767
     - 50,659
     - 44,398
     - +3.3
     - -262.1
     - 501
   * - large
     - 435,079
     - 102,085
     - 87,554
     - +43.8
     - -224.0
     - 95

Both builds meet the clock by the layout estimate. The small build does so with 3 ps to
spare, on the path from the frame sync's ``in_q`` into the ToA sliding sum ``sum1_part_q``.
The paths that fail with an ideal clock end in these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Failing endpoints (small / large)
     - Worst slack, ideal clock (ps, small / large)
     - Path
   * - ``cbm_chz_cmul``
     - 46 / 42
     - -262.1 / -224.0
     - FFT twiddle products ``product_q`` from ``twiddle_q`` and ``split_twiddle_q``, through
       nets that fan out to 61 loads, then a long carry chain
   * - ``cbm_epoch_arith``
     - 7 / 1
     - -218.9 / -52.4
     - ``offset_q`` from ``conv_q``, and ``toa_range_ok_o`` from ``div_n_q``
   * - ``cbm_toa``
     - 13 / 4
     - -140.2 / -89.2
     - ``write_pointer_q`` and ``sum1_part_q`` from the frame sync's ``in_q``
   * - ``cbm_dpll``
     - 146 / 7
     - -124.0 / -88.9
     - the averages ``avg_drift_q`` and ``avg_freq_q``
   * - ``cbm_carrier``
     - 141 / 0
     - -122.8 / none
     - loop integrator ``drift_q`` from ``c9_drift_read_q``
   * - ``cbm_refsel``
     - 31 / 40
     - -119.0 / -106.7
     - ``average_step_q`` and ``average_q`` from the selected channel ``chan_q``
   * - ``cbm_mf``
     - 19 / 0
     - -117.0 / none
     - ``product_q2`` from ``coef_q1``
   * - ``cbm_nco``
     - 24 / 0
     - -57.5 / none
     - ``inc_q`` from the register block's ``nco_active_q``
   * - ``cbm_edge``
     - 4 / 1
     - -50.7 / -2.9
     - ``product_high4_q`` and ``product_low4_q`` from ``nco_active_q``
   * - ``cbm_timing``
     - 70 / 0
     - -50.4 / none
     - loop integrator ``integ_q`` from ``s19_integ_read_q``

Formal proofs
-------------

``make formal`` runs SymbiYosys on each ``.sby`` file in ``formal/`` and then runs the
same properties as concurrent assertions in the simulator (``make formal-sim``). Every
proof is in prove mode with the PDR engine, so a pass holds for every reachable state and
not only to a depth. A proof that fails, times out or ends undecided makes SymbiYosys
exit non-zero, and the target fails with it. The tasks of one file run in parallel, and
the whole target took about 6 minutes on 8 cores.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Sizes
     - Time
   * - ``seq_isolation``
     - channel isolation of the sequencer
     - 1 input and 2 channels, observing channel 0 and channel 1; 2 inputs and 3 channels,
       observing channel 1
     - 3 to 5.5 minutes each
   * - ``fifo_order``
     - order of ``cbm_fifo``, nothing lost or duplicated
     - depth 8 and depth 5, 4-bit words
     - under 20 seconds each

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

Because the frame grid is shared, the proof does not cover an input whose channelizer
stops or changes its frame numbering in one copy only. Those are properties of the
channelizer, not of other channels.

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
     - 5000 passed, 0 failed
   * - ``tb_seq_isolation`` (``SMALL``)
     - 5006 passed, 0 failed
   * - ``tb_fifo_order``
     - 10673 passed, 0 failed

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

``make coverage`` builds the top-level testbenches (``tb_rx``, ``tb_rx_twin`` and
``tb_rx_large`` from ``dv/rx``, ``tb_sys`` from ``dv/sys``) under Verilator with line and
user coverage and without toggle coverage. It runs the cases listed in
``dv/coverage/runs.txt``, which are the receive and system tests' own cases with their
seeds and plusargs, merges the data with ``verilator_coverage`` and reports every RTL file.
The ToA accuracy runs and the 2.5 MBd acquisition case are left out because they repeat
the frame cases at other noise levels and rates. The harness ``dv/coverage/coverage_main.cpp`` lets a run continue after
``$error``, as the simulator does, and writes the coverage of a run that ends on
``$fatal``. A run whose checks fail still counts towards coverage, because ``make test``
judges it, and the report lists its result.

The figures are defined as follows:

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
   * - lines
     - source lines inside procedural blocks that ran at least once, merged over all
       instances of a module (Verilator gives continuous assignments no line points)
   * - branches
     - arms of ``if``, ``else`` and ``case`` items that ran at least once
   * - covers
     - ``CBM_COVER`` properties that were hit at least once

The target is 90% of lines and 90% of branches over all RTL files. The target fails when
either figure is lower, when a testbench does not build, or when a run ends without its
``passed`` and ``failed`` line or without coverage data. Every exclusion is listed with its
reason in ``dv/coverage/exclusions.txt``. The only one is ``rtl/models/``, which holds the
behavioral stand-ins for the RAM macros. ``make coverage`` writes ``coverage.txt`` and an
annotated copy of every source below ``$(BUILD)/coverage``, and
``dv/coverage/run_coverage.py --report-only`` merges the data of the last runs again.

Results of ``make coverage`` over 19 runs:

.. list-table::
   :header-rows: 1

   * - Figure
     - Covered
     - Total
     - Percent
     - Target
   * - lines
     - 3,093
     - 3,249
     - 95.2
     - 90
   * - branches
     - 779
     - 833
     - 93.5
     - 90
   * - covers
     - 25
     - 37
     - 67.6
     - none

Both targets are met. Three of the 19 runs end with failed checks (``rx_wrap_5m``,
``sys_random_init`` and ``sys_jam``), and their coverage counts up to the end of the run.
The files under 90% in either figure are:

.. list-table::
   :header-rows: 1

   * - File
     - Lines (%)
     - Branches (%)
     - Not reached
   * - ``rtl/time/cbm_dpll.sv``
     - 82.0
     - 77.1
     - clipping of the integrator, frequency and holdover terms, the later acquisition
       steps, and a jam by a whole number of seconds or nanoseconds
   * - ``rtl/regs/cbm_regs_counter.sv``
     - 75.0
     - 100.0
     - clear of a counter
   * - ``rtl/chz/cbm_chz_round.sv``
     - 88.9
     - 100.0
     - positive saturation
   * - ``rtl/regs/cbm_regs.sv``
     - 90.1
     - 85.3
     - reads of the interrupt enable, frame counter and channelizer flag registers
   * - ``rtl/demod/cbm_mixer.sv``
     - 96.8
     - 87.5
     - output saturation
