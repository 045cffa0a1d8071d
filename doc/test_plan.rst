Test plan
=========

The block is verified at the top level against one transaction-level, double-precision
reference model written from the specification, with directed and seeded random tests on
fixed seeds. The channelizer and the discipline loop, the hardest units numerically, also
have testbenches of their own, and a few units have unit checks where a top-level test
cannot reach a case. Every test is registered in a ``tests.mk`` file under ``dv/`` and run
by ``make test``, which runs them side by side and ends with a ``N passed, N failed`` line.
A test that fails and is listed in ``dv/known_failing.txt`` is reported but does not fail
the run, and each such test is described in the known issues.

Every testbench prints its own ``N passed, N failed`` line and exits non-zero on a failed
check, a failed assertion or its cycle watchdog. Assertions are on in every run.

Unit testbenches and checks
---------------------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Unit
     - What it measures or checks
   * - ``dv/chz``
     - channelizer
     - added RMS error per used bin against a double-precision model of the same bank with
       full-scale and -40 dBFS tones and white noise (``make chz-report``), the response
       against ``scipy.signal.freqz``, bit-exact agreement with a fixed-point model,
       saturation and overflow flags, invalid and overrange pulses, coefficient RAM access
       rules, soft reset in traffic, random start state, the group delay of every used bin
       (``chz_group_delay``)
   * - ``dv/front``
     - sequencer, sine table, mixer, matched filter
     - slot timing and fixed latency for every bin, tokens of cut frames without data,
       retune and reset of one channel with bit-identical tokens on the others, sine and
       cosine SFDR, the mixer and matched filter against a model of the same arithmetic
       with an overdriven input that sets each saturation flag (``front_demod``)
   * - ``dv/loops``
     - timing and carrier recovery
     - acquisition and tracking on synthetic matched-filter samples at three symbol rates,
       the interpolator bit for bit against its sizing model, channel isolation
   * - ``dv/frame``
     - frame sync, ToA estimator, epoch unit
     - detection, flywheel, slip, CRC, ToA intercept against a double-precision fit, Es/N0,
       queue wait and overrun, channel reset inside a sync word, every event and lock state
       against a model of the relative threshold, candidate and CRC-gated lock rules
       (``frame_sync_rules``), the threshold's miss and false-hit rates
       (``frame_sync_rates``)
   * - ``dv/nco``
     - time NCO and edge generators
     - time continuity, codes against an independent prediction, rollover, saturation,
       jam and load
   * - ``dv/dpll``
     - discipline loop
     - the steady-state time error target at 0.1, 1 and 10 Hz against a double-precision
       loop (``make dpll-report``), update arithmetic, acquisition steps, saturation,
       preload, holdover
   * - ``dv/regs``
     - register block and record stream
     - every register's reset value and access type from the register header, PSLVERR
       cases, the collisions that cannot be timed from the ports (shadow write in the commit
       cycle, counter clear with an increment, W1C clear with an event), stream backpressure
       and drops, resets in traffic

``dv/kill`` holds directed tests written for rows of the mutant table that no other test
reaches. The formal proofs (``make formal``) and the mutation runs are described in the
flow and mutation documents.

Coverage
--------

Line, branch and cover-point coverage is measured by Verilator on the same testbenches,
because the simulator counts none. ``make coverage`` builds every testbench named in
``dv/coverage/runs.txt``, runs its cases with their seeds and plusargs, merges the data and
writes ``coverage.txt`` with one row per RTL file (a unit) below ``$(BUILD)/coverage``. The
runs are the receive and system cases of ``tb_rx`` and ``tb_sys`` and the unit testbenches
of ``dv/chz``, ``dv/loops``, ``dv/front``, ``dv/frame``, ``dv/dpll``, ``dv/nco`` and
``dv/regs``. The large and twin receive benches are not built, because none of their cases
reached a line, branch or cover point that the other runs miss, and each costs as much to
build as ``tb_rx``.

Verilator converts every testbench to C++, and make compiles the models side by side. All
compiles draw their jobs from one jobserver of ``JOBS`` jobs (the number of cores by
default), so a large model is compiled file by file in parallel while the small ones fill
the gaps, and every run starts as soon as its model is built. A generated file above 8 MB
is compiled at -O0 instead of Verilator's -Os. Only ``tb_sys`` has one. Its test cases are
inlined into one coroutine of about 400,000 lines of C++ (27 MB), which runs the test
sequence and not the design, and which took most of the step's time at -Os.

A cover point is a ``CBM_COVER`` property, counted once however many instances the unit has.
The target fails when any of the following holds:

* a unit has less than 90% of its lines or less than 90% of its branches covered,
* a cover point is not hit and is not listed with a reason in
  ``dv/coverage/exclusions.txt``, or a listed cover point is hit or no longer exists,
* a testbench does not build, or a run ends without its ``N passed, N failed`` line or
  without coverage data.

A run whose checks fail still counts, because ``make test`` judges it. Files under
``rtl/models`` are excluded, because they are behavioral stand-ins for the RAM macros.

Directed tests for coverage
^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests were added where the earlier runs left a branch or a cover point unreached, or
where a fault could pass every other test. Their expected values come from the
specification, not from the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - What it checks
   * - ``frame_sync_edges``
     - frame sync
     - A noise-free sync word whose power is four times its squared amplitude meets
       C^2 x 2^26 = T^2 x E exactly at T = 0x8000, so it must be detected at both
       polarities, lock on its CRC, and must not be detected at T = 0x8001. With
       ``fly_window`` equal to ``epoch_len`` (250 and 255) a sync word right after the
       frame and one ending exactly at count L + W are accepted, and the misses fall at
       counts 2L and, after the count drops by L, 2L again, where frame lock is lost.
   * - ``frame_toa_window``
     - ToA estimator
     - Sums, newest position, stamp, ``window_valid`` and the oldest strobe's jam count
       of each snapshot against a model of the 64-strobe window: a restart after a gap of
       33 bin samples and after a step backwards, no restart after a repeated position or
       a spacing of one unit below 32 bin samples, a run cleared by a strobe without
       symbol lock, and a window across the wrap of the frame counter.
   * - ``dpll_limits``
     - discipline loop
     - Both clamps of the loop term with the widest gain word and the most positive and
       most negative error, the integrator reaching its low limit exactly without a
       saturation event and clipping at its high limit, the frequency word held at both
       limits, holdover running into the integrator's low limit, a preload dropping an
       update in progress, disable from holdover and from tracking, and holdover entered
       from acquisition before any update.
   * - ``front_seq_offset``
     - sequencer
     - The sequencer test with the first input frame delayed by 22 and 23 cycles. It was
       added for the token held back at an off-grid realignment, which the sequencer no
       longer has since its output frame follows the shared frame counter, and it stays
       as a check of other start offsets.

``front_demod`` is built for coverage as well, which reaches the saturation of the mixer and
the matched filter.

Cases without a unit test
^^^^^^^^^^^^^^^^^^^^^^^^^

Two cases of the same kind have no directed test, because no testbench in ``dv/frame``,
``dv/front`` or ``dv/dpll`` can drive them. The first Gardner error after a channel reset
needs the timing loop behind the matched filter. The matched filter's part of it, a delay
line that is zero after the reset token, is checked by ``front_demod``, and
``kill_timing_reset`` checks the first strobe and the idle loop steps after a reset token,
but neither compares the first Gardner error with one formed from post-reset samples only.
A loop jam in the cycles in which the reference selector pairs a marker with the previous
one needs the selector, which only the system testbenches drive. ``kill_sys_soft_reset_pair``
places a loop soft reset between two markers, which clears the same history, but not a jam
during the pairing itself. The timing loop's correction and integrator clamps are driven to
their limits by ``kill_timing_clamp`` and ``kill_timing_integ``.

Results
^^^^^^^

Results of ``make coverage`` over 40 runs on the committed tree, all targets met:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Lines (%)
     - Branches
     - Branches (%)
     - Cover points
   * - ``cbm_chz.sv``
     - 24 of 24
     - 100.0
     - 2 of 2
     - 100.0
     - 1 of 1
   * - ``cbm_chz_cmul.sv``
     - 23 of 23
     - 100.0
     - 6 of 6
     - 100.0
     - 0 of 0
   * - ``cbm_chz_coef.sv``
     - 58 of 59
     - 98.3
     - 14 of 14
     - 100.0
     - 2 of 2
   * - ``cbm_chz_fft.sv``
     - 38 of 38
     - 100.0
     - 4 of 4
     - 100.0
     - 0 of 0
   * - ``cbm_chz_frame.sv``
     - 8 of 8
     - 100.0
     - 4 of 4
     - 100.0
     - 0 of 0
   * - ``cbm_chz_hist.sv``
     - 31 of 31
     - 100.0
     - 6 of 6
     - 100.0
     - 0 of 0
   * - ``cbm_chz_input.sv``
     - 71 of 71
     - 100.0
     - 18 of 18
     - 100.0
     - 0 of 0
   * - ``cbm_chz_round.sv``
     - 9 of 9
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - ``cbm_chz_sdf.sv``
     - 44 of 44
     - 100.0
     - 13 of 14
     - 92.9
     - 0 of 0
   * - ``cbm_chz_twiddle.sv``
     - 10 of 10
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - ``cbm_chz_window.sv``
     - 42 of 42
     - 100.0
     - 12 of 12
     - 100.0
     - 1 of 1
   * - ``cbm_add_pipe.sv``
     - 11 of 11
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - ``cbm_fifo.sv``
     - 14 of 14
     - 100.0
     - 12 of 12
     - 100.0
     - 0 of 0
   * - ``cbm_mul_pipe.sv``
     - 11 of 11
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - ``cbm_rst_sync.sv``
     - 5 of 5
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - ``cbm_carrier.sv``
     - 379 of 380
     - 99.7
     - 133 of 140
     - 95.0
     - 3 of 3
   * - ``cbm_framesync.sv``
     - 208 of 208
     - 100.0
     - 54 of 56
     - 96.4
     - 5 of 5
   * - ``cbm_mf.sv``
     - 114 of 114
     - 100.0
     - 42 of 42
     - 100.0
     - 2 of 2
   * - ``cbm_mixer.sv``
     - 80 of 81
     - 98.8
     - 31 of 32
     - 96.9
     - 1 of 1
   * - ``cbm_seq.sv``
     - 88 of 89
     - 98.9
     - 28 of 28
     - 100.0
     - 2 of 3
   * - ``cbm_sincos.sv``
     - 58 of 58
     - 100.0
     - 8 of 8
     - 100.0
     - 0 of 0
   * - ``cbm_timing.sv``
     - 432 of 432
     - 100.0
     - 150 of 158
     - 94.9
     - 4 of 4
   * - ``cbm_record.sv``
     - 33 of 33
     - 100.0
     - 6 of 6
     - 100.0
     - 2 of 2
   * - ``cbm_regs.sv``
     - 416 of 417
     - 99.8
     - 69 of 70
     - 98.6
     - 3 of 3
   * - ``cbm_regs_counter.sv``
     - 12 of 12
     - 100.0
     - 4 of 4
     - 100.0
     - 1 of 1
   * - ``cbm_dpll.sv``
     - 225 of 225
     - 100.0
     - 53 of 54
     - 98.1
     - 2 of 2
   * - ``cbm_edge.sv``
     - 62 of 62
     - 100.0
     - 16 of 16
     - 100.0
     - 2 of 2
   * - ``cbm_epoch.sv``
     - 86 of 86
     - 100.0
     - 18 of 18
     - 100.0
     - 2 of 2
   * - ``cbm_epoch_arith.sv``
     - 223 of 224
     - 99.6
     - 41 of 42
     - 97.6
     - 1 of 1
   * - ``cbm_nco.sv``
     - 163 of 163
     - 100.0
     - 32 of 32
     - 100.0
     - 2 of 2
   * - ``cbm_refsel.sv``
     - 324 of 335
     - 96.7
     - 58 of 62
     - 93.5
     - 2 of 2
   * - ``cbm_toa.sv``
     - 121 of 121
     - 100.0
     - 32 of 32
     - 100.0
     - 2 of 2
   * - ``cbm_top.sv``
     - 16 of 16
     - 100.0
     - 2 of 2
     - 100.0
     - 0 of 0
   * - total
     - 3439 of 3456
     - 99.5
     - 878 of 904
     - 97.1
     - 40 of 41

Of the 41 cover points 40 are hit. ``c_off_grid`` of ``cbm_seq.sv`` is listed in
``dv/coverage/exclusions.txt`` as unreachable in the block, because every channelizer labels
its pairs from the shared frame counter and the sequencer's grid is set from the same
channelizer delay. Every run passes all of its checks. The arm of ``cbm_chz_round.sv`` for a
value that does not fit before rounding, and one arm of the FFT stage's clip in
``cbm_chz_sdf.sv``, are reached only by ``sys_random_init``. Without its data these two
files fall to 50.0% and 85.7% of their branches.

The step was timed before and after its compiles were moved onto the shared jobserver with
the large file at -O0. Before, up to ``JOBS`` models were built at once, each compiled by a
single job at -Os. Both runs used ``JOBS`` = 8 on the shared 8-core machine while other work
was running, and the later run overlapped the earlier one throughout, so the load averages
are given with the times. Both gave the figures above. In the earlier run, which still had
the previous system testbench, ``sys_random_init`` failed 2 of its 127 checks.

.. list-table::
   :header-rows: 1

   * - Measure
     - Before
     - After
   * - Wall time of ``make coverage``
     - 3,949 s
     - 800 s
   * - Build of ``tb_sys``
     - 3,727 s
     - 469 s
   * - Build of ``tb_rx``
     - 2,000 s
     - 538 s
   * - Run of ``sys_jam``
     - 221 s
     - 329 s
   * - Processor time, user and system
     - 4,076 s
     - 2,378 s
   * - Load average, mean of one-minute samples (lowest and highest)
     - 16.8 (2.0 and 40.6)
     - 18.8 (9.3 and 26.8)

The large file of ``tb_sys`` took 32 minutes of processor time at -Os in the earlier run.
At -O1 it had taken 13 minutes when the trial was stopped, and a 24 MB version of it from
an older tree took 72 s at -O0, compiled alone. Run side by side from the two models,
``sys_jam`` took 221 s from the -Os model and 254 s from the -O0 one. The step now ends with
``sys_jam``, so the build of ``tb_sys`` and that run set its length.

.. include:: test_plan_rx.rst
.. include:: test_plan_sys.rst
