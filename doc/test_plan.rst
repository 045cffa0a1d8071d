Test plan
=========

The block is verified at the top level against one transaction-level, double-precision
reference model written from the specification, with directed and seeded random tests on
fixed seeds. The channelizer and the discipline loop, the hardest units numerically, also
have testbenches of their own, and a few units have unit checks where a top-level test
cannot reach a case. Every test is registered in a ``tests.mk`` file under ``dv/`` and run
by ``make test``, which runs them side by side and ends with a ``N passed, N failed`` line.
Each test runs the simulator on one thread, which costs less processor time in a full pool
than the simulator's default threads with the same results (93 s against 106 s for
``twoway_5ns_10db_s1``, with an identical log).
A test that fails and is listed in ``dv/known_failing.txt`` is reported but does not fail
the run, and each such test is described in the known issues.

Every testbench prints its own ``N passed, N failed`` line and exits non-zero on a failed
check, a failed assertion or its cycle watchdog. Assertions are on in every run.

Unit tests
----------

Each unit testbench drives one unit or a short chain of units through its ports and checks
it against a model of the specification. A test whose name ends in ``_random``,
``_random_start`` or ``_random_state`` repeats a case with every register of the named
unit started from a random value before the reset. The figures in the tables below are from
the release run of ``make test``.

Channelizer
^^^^^^^^^^^

The testbench ``tb_chz`` (``dv/chz``) compares every used bin with a double-precision model
of the same bank, judged against the ADC's quantization noise of 18.22 LSB RMS per bin.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``chz_tone_fs``, ``chz_tone_m40``
     - added RMS error of every used bin at least 12 dB below the quantization noise, with a
       full-scale and a -40 dBFS tone, and no bin off by more than a gross limit
   * - ``chz_noise``
     - the same with white noise, and the run replayed bit for bit through the fixed-point
       model (10,152 bins, none differs)
   * - ``chz_sweep``
     - swept tones against the response of ``scipy.signal.freqz`` (1,760 tone and bin
       points, none outside the bounds)
   * - ``chz_saturation``
     - window and FFT saturation and overflow flags on an overdriven input, the flags
       quiet again on a quiet input, a rounding overflow without saturation
   * - ``chz_events``
     - invalid and overrange pulses one cycle after the port, invalid samples taken as
       zero, bins flowing throughout
   * - ``chz_ram``
     - coefficient RAM access in the first cycle after reset, read-back of every tap, an
       error past the last tap and while running, the store unchanged by refused writes
       and a soft reset
   * - ``chz_soft_reset``
     - output back within four frames of a soft reset and on the frame grid, no bins while
       disabled, history kept over a disable, accuracy held across soft resets
   * - ``chz_reset_edge``
     - the block reset low over a single rising edge four times in white noise, with the
       assertions on: bins resume on the model restarted at the reset and every tap reads
       back
   * - ``chz_ram_random_start``, ``chz_soft_reset_random_start``
     - ``chz_ram`` and ``chz_soft_reset`` from a random start of ``cbm_chz``
   * - ``chz_group_delay``
     - delay of every used bin on the bit-level model at DC shifts 10 and 16, 255.5
       samples with a spread of 0.0002 (limit 0.005)

``make chz-report`` runs ``chz_tone_fs``, ``chz_tone_m40`` and ``chz_noise`` and prints the
error of every bin.

Front end
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``front_seq``
     - sequencer against a model on two inputs: slot timing and fixed latency of every
       bin, tokens of cut frames without data, disabled channelizers, and random retunes
       and resets of one channel with the other channels bit-identical to a second copy
   * - ``front_seq_random``
     - ``front_seq`` from a random start of ``cbm_seq``
   * - ``front_seq_offset``
     - ``front_seq`` with the first input frame delayed by 22 and by 23 cycles
   * - ``front_sfdr``
     - sine table against double precision (largest error 1.46 LSB over 65,536 phases),
       exact quadrant points, and the SFDR below
   * - ``front_demod``
     - mixer and matched filter against a model of the same arithmetic, with overdriven
       channels that set each saturation flag

.. list-table:: Sine table SFDR (``make test-front_sfdr``)
   :header-rows: 1

   * - Output
     - SFDR
     - Limit
   * - sine
     - 120.4 dBc
     - 90 dBc
   * - cosine
     - 120.2 dBc
     - 90 dBc
   * - cosine + j sine
     - 120.3 dBc
     - 90 dBc
   * - window floor, double-precision tone
     - 185.0 dBc
     - 150 dBc

The window floor is the analysis window's own floor on an exact tone. It shows that the
measurement can resolve spurs far below the limit.

Timing and carrier recovery
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench ``tb_loops`` (``dv/loops``) feeds synthetic matched-filter samples at 6 dB
Es/N0 to the timing and carrier units on eight channels: two each at 1.25, 2.5 and 5 MBd
with carrier offsets of +-200 kHz and +-5 ppm, one of the 2.5 MBd carriers ramping at
200 kHz per ms, a seventh channel at 2.5 MBd that is reset during the run, and an idle
eighth channel. Channel 0 is compared with a second pair of units whose other channels
carry different data.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``loops_acq_0`` to ``loops_acq_7``
     - seeds 0 to 7: lock within 600 symbols, phase RMS below 10 degrees, timing RMS below
       0.05 symbol, frequency error below 3 kHz, no lock loss, no strobes from the idle
       channel, soft symbols and interpolants bit for bit against the level rule and the
       Lagrange model, fixed latencies, isolation of channel 0
   * - ``loops_acq_random_timing``, ``loops_acq_random_carrier``
     - the same from a random start of ``cbm_timing`` and of ``cbm_carrier``
   * - ``loops_farrow_exact``
     - every interpolant of seed 0 against the bit-exact model in Python (46,081, none
       differs)
   * - ``loops_acq_level_low``, ``loops_acq_level_high``, ``loops_acq_level_m30``
     - the acquisition checks with the input scaled to 13,000, 21,299 and 518 against the
       nominal 16,384
   * - ``loops_onset_5m``
     - 640 carrier onsets at 5 MBd and 6 dB, each after 250 to 550 symbols of noise alone
       from a channel reset, 150 to 200 kHz from the bin centre with either sign: carrier and
       symbol lock within 600 symbols of every onset. It fails on the RTL before the
       quarter-cycle turn with the earlier 5 MBd words (26 onsets late, the latest at 907
       symbols)

Frame sync, ToA and epoch unit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The chain testbenches (``dv/frame``) drive frame sync, the ToA estimator and the epoch unit
with soft symbols and strobes from scripted scenarios, and check every event and record.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``frame_chain``
     - five channels: detection, flywheel window edges, slip, lost sync words, a stronger
       candidate replacing a weaker one, a CRC error in lock, a candidate failing its CRC
       and confirmed by the next sync word, a reset inside a sync word, symbol lock dropped
       inside a sync word, the ToA against a least-squares intercept, Es/N0
       saturated and zero, a block reset in traffic
   * - ``frame_chain_random``
     - ``frame_chain`` from a random start of ``cbm_framesync``
   * - ``frame_chain_small``
     - the chain with the small build's two channels
   * - ``frame_chain_reset``
     - clean channels with a block reset while channel 0 collects a timecode
   * - ``frame_epoch_queue``
     - epoch unit: a burst of eight requests served in time, record fields, a second
       request while one is pending dropped and counted as an overrun, a request in the
       cycle its channel's record leaves
   * - ``frame_sweep``
     - word lengths of the ToA and Es/N0 arithmetic against double precision over 400
       cases, within one LSB
   * - ``frame_sync_rates``
     - miss and false-hit rates of the reset sync threshold at 6 dB from the binomial
       distribution, checked by simulating the integer rule at lower thresholds, and the
       time to frame lock, checked by applying the lock rules to 1,000 simulated
       acquisitions at 3 dB
   * - ``frame_sync_rules``
     - every event, counter pulse and lock state of eight channels against a model of the
       relative threshold, the candidate's replacement, lock on its passing CRC or on a
       confirming hit in its window, its drop at the window's end and the flywheel, each
       rule reached on the stream (390,431 checks)
   * - ``frame_sync_edges``
     - detection exactly at the threshold, the flywheel window at its limit, confirmation
       at the edges of a candidate's window, and a waiting candidate replaced (104 checks)
   * - ``frame_toa_window``
     - the ToA estimator's 64-strobe window, its restarts and the frame counter's wrap

``frame_sync_rates`` also gives the CRC failure rate of ideal BPSK at 6 dB, 23.5% of frames.

Time NCO and edge generators
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench ``tb_nco`` (``dv/nco``) keeps local time as one number and predicts every
strobe and code from it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``nco_edges``
     - directed sequence: first strobes at local time zero with code 0, the increment from
       the loop word, second rollover, increment clamps, saturated codes, jams forward and
       backward, TIME_VALID, a clear from the loop, a reset in traffic, a software load in
       the first cycle after reset
   * - ``nco_random_2``, ``nco_random_3``
     - random loop words, loads near seconds, jams and period changes on seeds 2 and 3
   * - ``nco_random_state``
     - ``nco_edges`` from a random start of ``cbm_nco``
   * - ``nco_start_live_5``, ``nco_start_live_6``
     - a random power-up state running one clock edge before the reset, then every
       generator's first strobe after the reset and 400 cycles of checks
   * - ``nco_load_jam``
     - a software load from eight cycles before to 17 cycles after a loop jam, with four jam
       steps: one step, to the loaded value, one jam count and local time as without the jam
       until the load's step cycle for a load in the cycle of ``jam_i`` or in the nine cycles
       after it, both steps for any other, each in its own step cycle (10 cycles after
       ``jam_i``, 7 after ``load_i``), a jam held high for two cycles taken once, and
       TIME_VALID at the next second only where the jam follows the load. For a load six to
       nine cycles after ``jam_i`` no generator strobes from the jam's step cycle to the
       load's, and a strobe in the cycle before the jam's step cycle is missing exactly when
       the jammed time's first edge falls in the cycle after it. Eight more such loads, with
       a 16 ns programmable period, put local time without the jam across a second in the
       cycle before the jam's step cycle and the jammed time 1 or 2.25 ns before a second in
       the cycle after it, so that PPS, 10 MHz and the programmable output give way there.
       The run counts the strobes silenced and given way at each of the four offsets and
       fails if any count is zero (9 to 11 silenced and 6 given way at each offset)
   * - ``nco_step_edge``
     - 48 loads and 48 jams to a new time 1 or 2 ns before a second, each with an edge of
       the old time near the step cycle, and a 16 ns programmable period: a generator's
       strobe in the cycle before the step cycle is missing exactly when its first edge of
       the new time falls in the cycle after the step cycle, and such a strobe gives way on
       every output, after loads and after jams
   * - ``nco_inc_scale``
     - 64 changes of the nominal increment to 2.9 or 2.98 ns with the matching code scale
       and back to 3.0 ns, with edges 0.95, 1.95 and 2.95 ns into their cycles: both take
       effect after 10 cycles, so every code is formed with the scale of its own increment
       and no clip assertion fires
   * - ``nco_sec_wrap``
     - loads of 2^48 - 1 s and 999,991,000 to 999,997,000 ns: seconds wrap to 0 s with
       local time going on modulo 2^48 s and exactly one PPS strobe at the wrap

Discipline loop
^^^^^^^^^^^^^^^

The testbench ``tb_dpll`` (``dv/dpll``) drives the loop with phase errors and compares it
with a double-precision twin and with bit-exact update terms written from the loop
equations.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``dpll_target``
     - steady-state RMS time error against the double-precision loop at 0.1, 1 and 10 Hz
   * - ``dpll_functions``
     - exact update arithmetic, the acquisition steps, the jam step, sticky integrator
       saturation, holdover on the averaged frequency and drift, the new word 64 cycles
       after an update, soft reset during an update
   * - ``dpll_random_state``
     - ``dpll_functions`` from a random start of ``cbm_dpll``
   * - ``dpll_limits``
     - clamps, integrator limits, preload and disable cases, a disable that keeps the jam
       and a software load while disabled that clears it (see Directed tests for coverage)
   * - ``dpll_reenable``
     - the jam kept over a disable from tracking with no update taken while disabled,
       acquisition from step 0 after the enable with the table's gains and no new jam, an
       update in the cycle of the enable taken at step 0, a reference loss in the cycle of
       a software load (acquiring, no jam, no holdover), and an acquisition update in the
       cycle of a load applied before the loop returns to step 0 and jams on the next
       agreeing pair
   * - ``dpll_product_sweep``
     - word lengths of the gain terms, the selector's index times period and the ToA
       sliding sums, every chosen width within its limit

.. list-table:: Steady-state time error (``make dpll-report``)
   :header-rows: 1

   * - Bandwidth
     - Block RMS
     - Double-precision RMS
     - Ratio
     - Limit
   * - 0.1 Hz
     - 4.512 ps
     - 4.512 ps
     - 1.0000
     - 0.95 to 1.05
   * - 1 Hz
     - 12.358 ps
     - 12.358 ps
     - 1.0000
     - 0.95 to 1.05
   * - 10 Hz
     - 44.207 ps
     - 44.207 ps
     - 1.0000
     - 0.95 to 1.05

Register block and record stream
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The register testbenches (``dv/regs``) take the register map from ``sw/cbm_regs.h`` (106
registers).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``regs_unit_small``, ``regs_unit_large``
     - register block and stream of each build: every register's reset value and access
       type, strobes, PSLVERR cases, coefficient RAM access, shadow registers and commit,
       soft resets, counters, saturation flags, interrupts, wide reads, status, loads,
       stream backpressure and drops, a reset in traffic, and the collisions that cannot
       be timed from the ports (a shadow write in the commit cycle, a counter clear with an
       increment, a W1C clear with an event)
   * - ``regs_unit_random``
     - ``regs_unit_small`` from a random start of ``cbm_regs`` and of ``cbm_record``
   * - ``regs_top``
     - the same map at the small build's top: reset and access, errors, commit, stream, a
       reset in traffic, an access before the reset release, and the equalizer's registers
       below
   * - ``regs_top_table_reset``
     - transmit and equalizer pulse table and window coefficient writes, each cut by the
       block reset 0.5 ns before or 0.1 ns after one of the three edges after its setup
       edge: no input of a RAM macro moves inside its setup or hold window, the word
       written holds its old or its new value, and every other word of the table reads
       back
   * - ``regs_header_doc``
     - the header against the register tables of the specification (106 registers, no
       difference)

In ``regs_top`` each record injected into the stream is set up at the falling edge before
the rising edge that takes it. Under Verilator a record injected in the cycle after another
record's last beat was lost when the valid was lowered and raised again in one time step.
With this set-up ``regs_top`` passes under Verilator and in the simulator (10,332 checks).

Equalizer control
^^^^^^^^^^^^^^^^^

``regs_top`` checks the equalizer's registers without a signal. One reference model
equalizer per channel follows every access, commit, clear and reset, and every estimate or
pulse table word read and every PSLVERR is compared with the model's. The reset values and
access types of ``CHAN_EQ_CTRL``, ``CHAN_EQ_SEARCH``, ``CHAN_EQ_STATUS``, ``CHAN_EQ_CLEAR``,
``CHAN_FLAGS`` and ``SEL_EQ_SETTLE`` must equal both the specification's and the header's,
the estimate must read zero on every channel, and offsets 0x68, 0x6C, 0x78 and 0x7C must be
unmapped. The recommended table of 2.5 MBd is written to both channels first, because the
table has no reset value. Estimate words 5 to 63 must give PSLVERR on every channel, an
absent one included, and so must a write with a partial strobe to either window.

An estimate write must be accepted with the equalizer off, with ``ON`` and ``ADAPT`` set in
the shadow only, with ``ON`` alone and with ``ADAPT`` alone, and refused while both are
applied. It stays refused after a commit that clears ``ADAPT`` on a channel without outputs,
because that channel's block never ends. A read after the clear command and after a commit
that turns ``ON`` off must return zero. A pulse table write of an even word must only stage
it, and the odd word must write the point with the staged value, also for another point.
The staged value must survive a partial or refused write, and every access, reads included,
must be refused while the channel's ``ON`` is applied.

With the channelizer and both channels running on a zero input, the settle count must rise
at the symbol rate, also with the equalizer off, set the settled bit at a threshold of 16,
and keep rising across a commit that changes nothing of the equalizer. It must restart
within two blocks at a clear, an estimate write, a table write, a commit of ``ON``,
``ADAPT``, each step and each search field, a channel reset and a retune. A channel reset
and a retune must also clear the estimate without touching the other channel. Estimate
writes, clears and table writes are then started at each of 32 cycle phases. Every estimate
access must finish within 33 wait cycles (two of the channel's tokens and the acknowledge)
and every table access within 257. The first access after the block reset's synchronized
release and after a channel reset must meet the same limits, and the pulse table must keep
its contents across the block reset. ``EQ_SAT`` and ``EQ_LIMIT`` cannot be raised without a
signal. Both flags, with the channel's error interrupt, are checked on the register block's
own testbench (``regs_unit_small``, ``regs_unit_large``).

The first estimate access after the block reset's synchronized release may wait 41
cycles, the limit that the equalizer specification gives for it, because the channels' first
tokens come after the front end's latency. Every later estimate access of the run must meet
the 33 cycles.

``eq_unit_table_reset`` runs on the equalizer's unit testbench ``tb_eq`` (``dv/eq``). Four
times, a write of a point's slope word to channel 1's pulse table waits for the port while
the engine reads channel 0's table, and the block reset falls 0.5 ns before the next edge.
No input of the table's RAM macro may move inside its setup or hold window, and every word
of both channels' tables must read back afterwards. The test guards the race between a
waiting write and the engine's reads. It passes as well on a table whose registers take the
block reset asynchronously, because that clear also keeps the macro's inputs still, so the
reset's timing at the macros is checked by ``regs_top_table_reset``.

The equalizer's receive and control tests on ``tb_rx``, its twin and its large build are
described with their results in the receive test plan, under Equalizer. Their cycle budgets
are below. The cycles and checks are those of one run of the whole of ``make test``, and the
wall times those of one run of each, three at a time on a shared machine whose load stayed
near four runs per core. The cycles of a run are its budget, and each run's watchdog in
``dv/eq/rx_tests.mk`` and ``dv/eq/ctrl_tests.mk`` lies about 1.35 to 2 times above them.
The equalized ToA runs and the two-way exchanges end at their last measured epoch, and
their wall times at that end were not measured.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Checks passed
     - Checks failed
     - Wall time (s)
   * - ``eq_acq_1m25``
     - 810,529
     - 79
     - 0
     - 53
   * - ``eq_acq_2m5``
     - 405,624
     - 92
     - 0
     - 29
   * - ``eq_acq_5m``
     - 199,041
     - 88
     - 0
     - 15
   * - ``eq_large_acq_1m25``
     - 1,231,352
     - 459
     - 2
     - 122
   * - ``eq_large_acq_2m5``
     - 592,061
     - 463
     - 3
     - 74
   * - ``eq_large_acq_5m``
     - 303,213
     - 446
     - 10
     - 36
   * - ``eq_acq_step1``
     - 281,953
     - 191
     - 2
     - 30
   * - ``eq_isolation``
     - 424,739
     - 202
     - 0
     - 36
   * - ``eq_large_isolation``
     - 442,879
     - 209
     - 0
     - 103
   * - ``eq_reset_channel``
     - 296,111
     - 190
     - 1
     - 26
   * - ``eq_reset_channel_search``
     - 218,607
     - 124
     - 2
     - 17
   * - ``eq_reset_retune``
     - 296,111
     - 189
     - 1
     - 28
   * - ``eq_reset_retune_search``
     - 218,607
     - 123
     - 2
     - 23
   * - ``eq_reset_lockloss``
     - 316,632
     - 202
     - 2
     - 28
   * - ``eq_reset_lockloss_search``
     - 239,864
     - 144
     - 2
     - 19
   * - ``eq_reset_block``
     - 300,432
     - 114
     - 1
     - 25
   * - ``eq_reset_block_search``
     - 222,903
     - 113
     - 0
     - 22
   * - ``eq_race_reset``
     - 556,365
     - 1490
     - 1
     - 83
   * - ``eq_race_retune``
     - 556,365
     - 1490
     - 1
     - 86
   * - ``eq_race_lockloss``
     - 522,541
     - 1211
     - 1
     - 72
   * - ``eq_race_clear``
     - 551,965
     - 1645
     - 3
     - 80
   * - ``eq_race_write``
     - 562,877
     - 1714
     - 1
     - 94
   * - ``eq_commit``
     - 361,229
     - 1116
     - 0
     - 45
   * - ``eq_false_start``
     - 350,667
     - 334
     - 1
     - 28
   * - ``eq_saturation``
     - 171,706
     - 60
     - 0
     - 20
   * - ``rx_eq_toa_near_10db_s1``
     - 2,950,941
     - 4,886
     - 0
     - not measured
   * - ``rx_eq_toa_near_10db_s2``
     - 2,942,413
     - 4,901
     - 0
     - not measured
   * - ``rx_eq_toa_near_20db_s1``
     - 2,946,701
     - 4,922
     - 0
     - not measured
   * - ``rx_eq_toa_near_20db_s2``
     - 2,942,413
     - 4,917
     - 0
     - not measured
   * - ``rx_eq_toa_far_10db_s1``
     - 2,950,941
     - 4,886
     - 0
     - not measured
   * - ``rx_eq_toa_far_20db_s1``
     - 2,950,941
     - 4,922
     - 0
     - not measured
   * - ``rx_eq_toa_fast_10db_s1``
     - 1,491,053
     - 4,919
     - 0
     - not measured
   * - ``rx_eq_toa_fast_20db_s1``
     - 1,495,309
     - 4,928
     - 0
     - not measured
   * - ``rx_eq_toa_wide_10db_s1``
     - 2,946,541
     - 4,889
     - 0
     - not measured
   * - ``rx_eq_toa_wide_20db_s1``
     - 2,950,813
     - 4,916
     - 0
     - not measured
   * - ``rx_eq_toa_fastwide_10db_s1``
     - 1,493,181
     - 4,906
     - 0
     - not measured
   * - ``rx_eq_toa_fastwide_20db_s1``
     - 1,480,381
     - 4,913
     - 0
     - not measured
   * - ``rx_eq_toa_edge_20db_s1``
     - 2,950,941
     - 4,920
     - 0
     - not measured
   * - ``rx_eq_toa_outside_20db_s1``
     - 3,117,341
     - 4,601
     - 0
     - not measured
   * - ``rx_eq_harm_10db_s3``
     - 2,357,853
     - 3970
     - 0
     - 44
   * - ``rx_eq_harm_20db_s3``
     - 2,353,453
     - 3993
     - 0
     - 45
   * - ``rx_eq_harm_1m25_025``
     - 2,419,021
     - 1758
     - 0
     - 97
   * - ``rx_eq_harm_5m_025``
     - 624,765
     - 1793
     - 0
     - 56
   * - ``rx_eq_harm_1m25_035``
     - 2,419,021
     - 1758
     - 0
     - 126
   * - ``rx_eq_harm_2m5_035``
     - 1,210,088
     - 1752
     - 0
     - 73
   * - ``rx_eq_harm_5m_035``
     - 620,616
     - 1800
     - 0
     - 39
   * - ``rx_eq_converge_6db_0``
     - 929,960
     - 860
     - 1
     - 80
   * - ``rx_eq_converge_6db_m20``
     - 929,960
     - 871
     - 3
     - 76
   * - ``rx_eq_converge_10db_0``
     - 915,672
     - 1095
     - 0
     - 81
   * - ``rx_eq_converge_10db_m20``
     - 919,960
     - 1099
     - 0
     - 62
   * - ``rx_eq_converge_20db_0``
     - 919,944
     - 1111
     - 0
     - 65
   * - ``rx_eq_converge_20db_m20``
     - 907,917
     - 1114
     - 0
     - 58
   * - ``rx_eq_two_echoes``
     - 735,137
     - 580
     - 11
     - 41
   * - ``rx_eq_late_echo``
     - 389,471
     - 399
     - 0
     - 24
   * - ``regs_top``
     - 97,004
     - 10,332
     - 0
     - 6
   * - ``refsel_eq_unsettled``
     - 17,097
     - 86
     - 0
     - 1
   * - ``refsel_eq_resume``
     - 13,177
     - 67
     - 0
     - 1
   * - ``refsel_eq_other``
     - 9,887
     - 50
     - 0
     - 1
   * - ``refsel_eq_jam``
     - 6,999
     - 36
     - 0
     - 1
   * - ``refsel_eq_record``
     - 11,117
     - 55
     - 0
     - 1
   * - ``refsel_eq_record_off``
     - 9,056
     - 42
     - 0
     - 1
   * - ``refsel_eq_track_start``
     - 13,177
     - 58
     - 0
     - 1
   * - ``sys_eq_reference``
     - 20,940,275
     - 32,058
     - 0
     - 217
   * - ``sys_eq_restore``
     - 7,463,651
     - 32,641
     - 0
     - 121
   * - ``sys_eq_marker``
     - 763,421
     - 2,497
     - 0
     - 17
   * - ``twoway_500ns_eq_10db_s1``
     - 5,282,494
     - 6,374
     - 0
     - not measured
   * - ``twoway_500ns_eq_10db_s2``
     - 5,149,160
     - 6,286
     - 0
     - not measured
   * - ``twoway_500ns_eq_10db_s3``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_10db_s4``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_10db_s5``
     - 576,335
     - 3,401
     - 1
     - not measured
   * - ``twoway_500ns_eq_10db_s6``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s1``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s2``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s3``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s4``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s5``
     - 4,882,494
     - 6,110
     - 0
     - not measured
   * - ``twoway_500ns_eq_20db_s6``
     - 4,882,494
     - 6,110
     - 0
     - not measured

The rows from ``regs_top`` on are the equalizer's register, selector, system and two-way
runs, whose wall times were measured two at a time with ``make test-NAME``.

The wall time summed over the 54 receive runs is not given, because the ToA runs' wall
times were not measured at their end. The judging steps (``rx_eq_echo``, ``rx_eq_echo_wide``,
``rx_eq_edge``, ``rx_eq_outside``, ``rx_eq_harm``, ``rx_eq_harm_rates`` and
``rx_eq_converge``) take a second or two each.

Directed tests for mutants
^^^^^^^^^^^^^^^^^^^^^^^^^^

The tests in ``dv/kill`` were written for rows of the mutant table that no other test
reached. The last column names the rows whose first failing test in ``make mutants`` was
this one.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Rows
   * - ``kill_mf``
     - matched filter against its formula bit for bit, odd samples on the rounding step,
       reset tokens into full delay lines, refused accesses, absent channel windows
     - M10, M43, M46
   * - ``kill_chz_soft_reset``
     - every channelizer bin exactly zero for a zero input after a soft reset
     - M33
   * - ``kill_timing_reset``
     - timing unit after reset tokens: first strobe on time, kinds alternating, idle loop
       steps, ``sym_lock`` cleared
     - M13, M28
   * - ``kill_timing_clamp``
     - full-scale timing gains, every strobe step a clamp value, both correction limits
       and the one-sample floor reached
     - none
   * - ``kill_timing_integ``
     - the integral gain alone, reaching the integrator limit from one LSB of error
     - M19, M27
   * - ``kill_timing_eye_closed``
     - no timing gain and symbol edges on the on-time strobes, so the eye level stays
       negative and ``sym_lock`` never sets
     - M18
   * - ``kill_carrier_restart``
     - carrier loop on noise alone, never locked: a trial from the reset's first ready
       strobe with the floor seeded at its 32nd strobe, the drop 1,024 strobes after the
       release, 1,024 held strobes at zero and the next trial, three trials in all, every
       correction and the floor after every strobe against a model of the rule
     - M63
   * - ``kill_carrier_onset``
     - a signal step within the reset's trial, after the seed, restarting the loop from zero
       at its own pass, then the drop after 1,024 strobes without lock and the pass at the
       held strobe that follows it, because the floor stood still
     - none
   * - ``kill_carrier_saturate``
     - full-scale integral and aid gains on noise, the frequency word at both limits and
       the aid's shift held at 31 far from lock and at 0 near it
     - none
   * - ``kill_carrier_near_lock``
     - lock level at exactly half the lock-off threshold (full aid gain) and one above
       it (half gain), every frequency step against the gain rule, with the signal's step
       passing from a held channel after the reset's trial has dropped
     - M61
   * - ``kill_sys_priority_up``
     - system testbench: a channel of higher priority enabled after the jam becomes the
       reference
     - M52
   * - ``kill_sys_priority_over_esn0``
     - system testbench: priority ranks ahead of a higher Es/N0
     - M53
   * - ``kill_sys_soft_reset_pair``
     - system testbench: a loop soft reset between the last marker of a second and the
       start-of-second marker leaves the latter unpaired, so the loop does not jam on it
     - M15

The watchdogs of ``kill_sys_priority_up``, ``kill_sys_priority_over_esn0`` and
``kill_sys_soft_reset_pair`` lie at about twice each case's end.

The formal proofs (``make formal``) and the mutation runs are described in the flow and
mutation documents.

Coverage
--------

Line, branch and cover-point coverage is measured by Verilator on the same testbenches,
because the simulator counts none. ``make coverage`` builds every testbench named in
``dv/coverage/runs.txt``, runs its cases with their seeds and plusargs, merges the data and
writes ``coverage.txt`` with one row per RTL file (a unit) below ``$(BUILD)/coverage``. The
list holds 41 runs: six system cases of ``tb_sys``, the equalizer's ``eq_saturation`` on
``tb_rx`` and the unit testbenches of ``dv/chz``, ``dv/loops``, ``dv/front``, ``dv/kill``,
``dv/frame``, ``dv/dpll``, ``dv/nco``, ``dv/regs``, ``dv/refsel``, ``dv/tx`` and ``dv/eq``.

Runs that add nothing to the others are listed apart in ``dv/coverage/runs_extra.txt``, which
holds 77. They reach no line, branch or cover point that the runs of ``runs.txt`` miss, as
merged reports with and without them showed, with the same table. Among them are every
receive case of ``tb_rx``, the cases of the large and twin receive benches, whose two builds
cost more than the rest of the step, the long system runs ``sys_jam``, ``sys_tx_stream``,
``sys_reset_stream`` and ``sys_eq_reference``, the equalizer's acquisition and reset cases of
``tb_rx`` and most cases of the unit testbenches. ``make coverage`` therefore builds neither
``tb_frame_small`` nor ``tb_frame_reset``, nor the large build of ``tb_regs``
(``tb_regs_15``). Run names must be unique across both lists, so the extra list holds
``eq_unit_off`` once and names its seed-7 saturation case of the equalizer unit
``eq_unit_saturation_7``. ``make coverage-extra``, which is not part of ``make ci``, runs
the extra list together with the runs of ``runs.txt`` below ``$(BUILD)/coverage_extra`` and
judges the merged data by the same targets.

Verilator converts every testbench to C++, and make compiles the models side by side.
Every verilation, compile job and run holds one of ``JOBS`` slots (the number of cores by
default), which make's jobserver shares, so a large model is compiled file by file in
parallel while the small ones fill the gaps. Under ``make ci`` the slots are taken from the
pool that every step shares. Every run starts as soon as its model is built and a slot is
free. Waiting work is served in the order of ``runs.txt``, which lists the longest runs
first, so that ``tb_sys`` and ``tb_rx`` are built first and their long runs start early.

The C++ is compiled at the following levels.

.. list-table::
   :header-rows: 1

   * - Code
     - Level
     - Reason
   * - Model code
     - -O1
     - Verilator's default -Os took up to 2.6 times as long per file for runs of the same
       speed.
   * - Verilator's runtime library
     - -O3
     - Its assertion-control lookups, which took 24 to 26% of a system run's CPU time at
       -Os, are inlined.
   * - A generated file above 4 MB
     - -O0
     - ``tb_sys`` has such a file. Its test cases are inlined into one coroutine of about
       590,000 lines of C++ (40 MB), which runs the test sequence and not the design, and
       which took most of the step's time when it was compiled at -Os.
   * - The model of a run line that names a level (``-O0``)
     - that level
     - ``regs_top`` names -O0 for ``tb_regs_top``, which saves about 340 CPU s of compile
       for a run that costs about 17 s more.

A run is limited to 1,800 CPU seconds, so that a run on a busy machine is not stopped for
the time it waited for a core. A run that stops using CPU is ended after four times as many
wall seconds. Either limit ends the run as a time-out, which fails the step. The step prints
a line for every build with its verilation and compile CPU seconds, a line for every run with
its CPU seconds, and the CPU seconds of all builds and runs together. When the merge fails,
the run lines and the problems found are printed ahead of the merge's error.

The APB master of ``dv/common`` writes the bus from one process, to which its tasks hand
each new value. Under Verilator a nonblocking write inside an inlined task gets its own
flag at every call site, and the system testbench had about 4,400 of them, all tested at
every edge. In a profile of ``sys_tx_jam`` they took half of the run time, and its first
300,000 cycles took 33.4 s with them and 11.3 s without them on the same loaded machine. The
whole case (16.1 million cycles) had exceeded the run limit of 1,800 s, and it now passes
all 1,851,438 checks, the count of ``make test``.

A cover point is a ``CBM_COVER`` property, counted once however many instances the unit has.
The target fails when any of the following holds:

* a unit has less than 90% of its lines or less than 90% of its branches covered,
* a cover point is not hit and is not listed with a reason in
  ``dv/coverage/exclusions.txt``, or a listed cover point is hit or no longer exists,
* a testbench does not build, or a run times out or ends without its ``N passed, N failed``
  line or without coverage data.

A run whose checks fail still counts, because ``make test`` judges it. Files under
``rtl/models`` are excluded, because they are behavioral stand-ins for the RAM macros.

Directed tests for coverage
^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests reach branches and cover points that the other runs leave, or faults that could
pass every other test. Their expected values come from the specification, not from the
RTL.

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
       counts 2L and, after the count drops by L, 2L again, where frame lock is lost. A
       candidate whose CRC fails is confirmed by the next sync word ending at count L - 4,
       L or L + 4 (with W = 4, inverted at L + 4 and taken without a slip), an equally
       strong one at L - 5 is ignored and the candidate dropped without a miss, and one at
       L + 5 is a new candidate that locks on its CRC. A weak candidate is replaced by a
       whole sync word 200 symbols later, outside its window, which the next sync word
       confirms.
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
       update in progress, disable from holdover and from tracking, which keeps the jam, a
       software load while disabled, which clears it, and holdover entered from acquisition
       before any update.
   * - ``front_seq_offset``
     - sequencer
     - The sequencer test with the first input frame delayed by 22 and 23 cycles, which
       checks that the output frame follows the shared frame counter from other start
       offsets.
   * - ``refsel_markers``
     - reference selector
     - One channel's markers driven into ``cbm_refsel`` at epoch periods of 1 ms and 50 us,
       with the loop's jam played by the testbench. Before the jam, an index with n P of a
       second or more and, at 50 us, a start-of-second marker with a nonzero index are
       counted as index mismatches and dropped, and no jam is asked for by markers two
       epochs apart, by a spacing 150 ns beyond the period, by epoch 0 without the
       start-of-second flag, by unnumbered markers at 50 us, or by a pair split by a new
       generation or a software load. An agreeing pair across the second asks for the jam
       with its offset and makes the channel the reference. After the jam, epoch numbers
       1054, 20000 and -1 and a ToA two seconds after its timecode are dropped and counted,
       a ToA 0.6 periods late is counted and rejected as an outlier, and the index is
       resolved modulo 1024 up to epoch 19999. Three outliers leave the average and the
       fourth reseeds it, and a second jam and a new generation clear it. Every update is
       released 1024 cycles after its record, with the offset and phase of its marker.
   * - ``refsel_sos_index``
     - reference selector
     - At 1 ms, a start-of-second marker with index 3 before the jam must be counted as an
       index mismatch and dropped, and the dropped marker leaves the pair history as it was,
       so the marker of epoch 4 after it asks for no jam.
   * - ``refsel_eq_unsettled``, ``refsel_eq_resume``, ``refsel_eq_other``, ``refsel_eq_jam``
     - reference selector
     - Channel 0 with its equalizer on and a higher priority than channel 1, whose equalizer
       is off, each record carrying the equalizer state of its sync detection. An unsettled
       channel 0 asks for no jam and is never taken, and changes of an equalizer that stays
       off leave the reference alone. A change on the reference drops it in the next cycle,
       the loop holds over while the channel settles, and the same channel is resumed with
       the build-out kept, unless another channel is taken first or the loop jams, after
       which the next reference goes through the build-out.
   * - ``refsel_eq_record``, ``refsel_eq_record_off``
     - reference selector
     - Channel 0 settles, or is switched on already settled, while its record in flight
       says unsettled or equalizer off, and channel 1's record resumes it. That record's
       marker must release no update and leave the build-out, and the next marker whose
       record says settled must be used with the kept build-out.
   * - ``refsel_eq_track_start``
     - reference selector
     - A track start on the reference, a change that restarts the settle count, drops the
       reference although the record in flight still says settled, whose marker is not
       used. The channel is resumed without build-out once settled.
   * - ``refsel_release_pulse``
     - reference selector
     - A software load and a soft reset, each in the release cycle of a held update (its
       record + 1,024 cycles), before the jam with a jam request held and after it with a
       loop update held. Each pulse drops the held update, so nothing is released, and
       leaves no reference.
   * - ``refsel_held_switch``
     - reference selector
     - Channels 0 and 1 seeded after a jam on channel 0, and channel 1 raised above it, so
       that the ranking after channel 0's marker takes channel 1 while that marker's update
       is held. Channel 1's record 300 cycles later gives an update of its own. Both are
       released, each at its record + 1,024 cycles with channel 0's phase error, because the
       build-out takes up the difference of channel 1.
   * - ``refsel_held_loss``
     - reference selector
     - Channel 0 is barred 212 cycles after its record, which loses the reference while
       its update is held. Channel 2's record takes channel 1, and channel 1's record
       within 1,024 cycles of channel 0's gives an update as well. Both updates are
       released, each at its record + 1,024 cycles.
   * - ``refsel_held_order``
     - reference selector
     - Records of channels 0, 2 and 1 within a few cycles, with two switches that leave
       channel 1's update held before channel 2's, which is due first. The records are
       served in channel order, updates are held per channel, and each is released at the
       later of its record + 1,024 cycles and 64 cycles after the release of the update
       held before it.

``front_demod`` is built for coverage as well, which reaches the saturation of the mixer and
the matched filter.

Three runs are in the list for a cover point that no other run reaches. ``eq_saturation``
runs at the test's 5 MBd, where the gain reaches its range but no clear meets a block
boundary, so ``eq_unit_race`` is the only run that does (``c_clear_at_block_boundary`` of
``cbm_eq_control.sv`` and of ``cbm_eq_estimate.sv``). ``eq_unit_settle`` runs two channels
until their settle counts reach the limit of 65,535 (``c_settle_saturated``), which among
the top-level runs only ``sys_eq_reference`` does, so that run is in the extra list.
``sys_eq_restore`` is the only run in which a resumption ends with the reference live
(``resume_ended_live`` of ``cbm_refsel_rank.sv``).

Five runs are in the list for the held updates, the loop's jam over a disable and the NCO's
steps: ``refsel_held_order``, ``dpll_reenable``, ``nco_load_jam``, ``nco_step_edge`` and
``nco_sec_wrap``. Run alone with ``dv/coverage/run_coverage.py --only``, they hit
``two_updates_held`` (1,043 times) and ``release_delayed`` (twice) of
``cbm_refsel_rank.sv`` in ``refsel_held_order``, ``edge_given_way`` of ``cbm_edge.sv`` (21
times) in ``nco_step_edge`` and ``time_wrap`` of ``cbm_nco.sv`` (7 times) in
``nco_sec_wrap``. ``dpll_reenable`` and ``nco_load_jam`` hit none of these four. What lines
and branches the five add to the other runs has not been measured.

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

The figures below come from ``make coverage`` in the last clean-clone ``make ci`` run on 8
cores, in which every step shared one pool of 8 slots. That run had 36 runs and 116 cover
points. The five runs above and the cover points ``two_updates_held``,
``release_delayed``, ``edge_given_way`` and ``time_wrap`` were not part of it. The coverage
step's builds and runs used 3,754 CPU s and ended 2,473 s after the step started, sharing the
pool with the tests.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Verilation (CPU s)
     - Compile (CPU s)
   * - ``tb_rx``
     - 62.5
     - 862.3
   * - ``tb_sys``
     - 55.4
     - 378.4
   * - ``tb_regs_top``
     - 11.3
     - 118.0

The longest runs were ``sys_tx_jam`` (824.7 CPU s, 1,123 s of wall time),
``sys_eq_restore`` (359.4 CPU s), ``eq_unit_settle`` (148.9 CPU s) and ``sys_tx_own_loop``
(130.3 CPU s).

Coverage of that run with ``eq_unit_race`` added is given below. Every file reaches 90% of
its lines and branches. The lowest are ``cbm_eq_table.sv`` at 92.1% of lines and
``cbm_tx_frame.sv`` and ``cbm_eq_estimate.sv`` at 90.5% and 90.9% of branches. The figures
of every file are written to ``coverage.txt``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Covered (%)
   * - Lines
     - 5,952 of 5,998
     - 99.2
   * - Branches
     - 1,574 of 1,614
     - 97.5

Of that run's 116 cover points 114 were hit. The block has 120, and the same two are
listed in ``dv/coverage/exclusions.txt`` as unreachable in the block. ``c_off_grid`` of ``cbm_seq.sv``
cannot occur because every channelizer labels its pairs from the shared frame counter and
the sequencer's grid is set from the same channelizer delay. ``c_absent`` of ``cbm_eq_estimate.sv`` cannot occur because the register block passes
an equalizer estimate access on only for a channel below ``NumChannels`` and answers an
absent channel itself.

Three points are reached only by ``sys_random_init``, from its random initial state: the arm
of ``cbm_chz_round.sv`` for a value that does not fit before rounding, one arm of the FFT
stage's clip in ``cbm_chz_sdf.sv`` and the saturated integrator shift of
``cbm_timing_filter.sv``.

.. include:: test_plan_rx.rst
.. include:: test_plan_sys.rst
.. include:: test_plan_tx.rst
