System tests
------------

The system tests drive the small build (``cbm_top`` with one input and two channels) through
its ports only. The testbench ``tb_sys`` (``dv/sys``) holds an APB master, a stream sink with
seeded backpressure, three converter models on the PPS, 10 MHz and programmable outputs,
and two master carriers on one ADC input, built on the transmitter and ADC models. The
carriers carry the same master on bins 3 and 5 with cable delays of 200 and 240 ns, and
either can be given a failing CRC or a wrong index in chosen epochs. The channels use the
loop settings that the loop specification recommends for the symbol rate, the sync
threshold at its reset value (0x999A, 0.6 of a full match), a flywheel half-window of 4 and
a miss limit of 3. The selector's outlier
threshold is 100 ns, because single-epoch ToAs scatter by a few ns at 2.5 MBd, and this is
still far below the error of a whole epoch. A test is selected with
``+CASE``, and every test ends with a ``N passed, N failed`` line and a non-zero exit on any
failure, a protocol fault or its cycle watchdog.

The checkers take the outputs from the second clock edge on. A simulator that starts flops
at random values can leave the outputs random until the first edge inside the reset,
because most flops see the reset through the synchronizer, whose output may already start
low and then makes no edge. From the second edge until the reset is released, the three
strobes, ``rec_tvalid_o``, ``pready_o``, ``irq_o`` and ``time_valid_o`` must be low.

Local time model
^^^^^^^^^^^^^^^^

The testbench keeps its own copy of local time in units of 2^-48 ns and advances it by the
increment it expects (nominal plus the preloaded frequency word). After reset and after each
software load the copy is moved by a whole number of cycles so that the next 10 MHz edge
falls on its grid, and that number must stay within 16 cycles. The rest of the edge's
distance from the grid must be below two code steps. From then on the converter models
rebuild every edge as cycle time plus code divided by the scale and check it against the
output's grid and the spacing of its neighbours. The code is rounded, so an edge must lie
within half a code step of its grid point and a spacing within one code step of the period.
Edges of the old time scale that leave between a load and its step cycle are not checked.

After a jam the copy is set from a local time read, taken a known number of cycles before
the read ends (measured while the copy is exact), and from the frequency word read back.
Local time less master time is measured the same way, against the carrier model's master
time at the cycle of the read.

Cases
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``sys_agents``
     - the three agents against small behavioural peers
     - byte strobes, wait states and PSLVERR; records under 40% ready; a 3.0029 ns edge period
       at a 3.0015 ns increment gives saturated codes, and a wrapped code is caught
   * - ``sys_outputs``
     - reset, APB access in the first cycle after the synchronized release, software load
       10 us before a second
     - ID and reset values; all three outputs strobe with code 0 at the start of local time;
       10 MHz and programmable edges on their grids; twelve local time reads increase and stay
       within 8 cycles of the model; exactly one PPS edge at the loaded second; TIME_VALID low
   * - ``sys_saturation``
     - frequency word preloaded to 3e-5 ns per cycle (10 ppm), local time loaded so that the
       next second falls 3 + 1.5e-5 ns into its cycle
     - the frequency word follows the preload; all three outputs give 0xFFFF at that second;
       edges keep their grid; the saturated edge lies within one code step of the second
   * - ``sys_rollover_commit``
     - epoch period 50 us; nine loads 20 us before a second, a commit armed, and a shadow
       write of the programmable period whose last edge falls 3 cycles before to 5 cycles
       after the PPS strobe
     - the PPS strobe at the predicted cycle; the shadow keeps the value; the active value is
       the old or the new one; one boundary between writes that land and writes that wait,
       placed where the register specification puts the commit edge when the epoch tick is
       high in the PPS strobe's cycle at a rollover; the next commit takes
       the value; the programmable output stays on its old grid, or falls silent until the
       next second when its period changed
   * - ``sys_resets``
     - channelizer and both channels running on a 5 MBd signal; each soft reset alone, then
       the global reset asserted between edges
     - an ID read right after each soft reset with no wait state; the 10 MHz output runs on
       through every soft reset; configuration kept; after the global reset an access in the
       first cycle after the synchronized release, reset values, local time restarted
   * - ``sys_random_init``
     - ``sys_outputs`` from the simulator's random two-state start of ``cbm_top``, and in
       the coverage run from Verilator's random start of the whole testbench
     - as ``sys_outputs``
   * - ``sys_jam``
     - 2.5 MBd, 2,500-symbol epochs (1,000 per second), master epochs from index 990; the loop
       is enabled between the markers of epochs 998 and 999; a commit is armed at every
       epoch tick until the jam
     - both channels locked by epoch 998; the jam on the pair 998 and 999; the last armed
       commit not applied before the second and applied at it; no edge from the jam to the
       next whole second, where all three outputs resume with one code; TIME_VALID in the
       cycle after that PPS strobe; reference on channel 0; local time within 10 us of the
       master; no outlier, index mismatch or CRC error on either channel; every valid ToA
       on the local time scale in force when its record arrives
   * - ``sys_switch``
     - 5 MBd, 250-symbol epochs (20,000 per second), master 1 ppm fast and preloaded as the
       settled frequency; jam at the start-of-second epoch; carrier 0 stopped 40 us into
       epoch 17, after its last CRC symbol; a wrong index on carrier 1 in epoch 28
     - jam; tracking channel 0; holdover within two epochs; reference lost,
       holdover and switch flagged; tracking channel 1; local time less master time moves
       by at most 2 ns between the four epochs before the loss and the four after the
       switch; the wrong index counted once and the reference kept
   * - ``sys_crc_bad``
     - 5 MBd, 250-symbol epochs, master at the nominal rate, the second cable's extra delay
       taken out by channel 1's group delay register; jam at the start-of-second epoch;
       carrier 0 fails three CRCs in four from epoch 12 to 35
     - exactly one switch, to channel 1, which stays the reference to epoch 39; channel 0
       counts every failed CRC, channel 1 none
   * - ``sys_reset_stream``
     - 5 MBd, 250-symbol epochs; records held back for two epochs before each soft reset, then
       TREADY high; then the global reset with records waiting
     - records flowing by epoch 8; a beat transfers in the first cycle after each soft reset
       and the waiting records arrive whole; both channels locked again within six epochs;
       no record left after the global reset
   * - ``sys_buildout``
     - 5 MBd, 250-symbol epochs, master 1 ppm fast and preloaded, loop natural frequency
       10 Hz, build-out step 1 ns; carrier 1 off and channel 1 disabled; carrier 0 stopped
       after the CRC of epoch 17; in holdover the integrator preloaded 100 ppm fast for
       200,000 cycles and then back to 1 ppm; carrier 0 returns in a PN fill
     - drift in holdover within 3 ns of the 60 ns the preload predicts; back in track on
       channel 0; local time moves by at most 2 ns at the takeover; build-out at the
       takeover equal to the drift within 10 ns; build-out moves toward zero by at most one
       step per epoch and reaches zero; local time less master time comes within half the
       drift of its value before the loss, and within a quarter of it 400 epochs after the
       takeover; no outlier or index mismatch
   * - ``sys_buildout_switch``
     - as ``sys_buildout``, with channel 1 enabled and its delay matched; carrier 1 stopped
       after the CRC of epoch 15 and carrier 0 after that of epoch 17; only carrier 1
       returns
     - as ``sys_buildout``, with channel 1 taken at the takeover and a switch flagged
   * - ``sys_drift_half_epoch``
     - 5 MBd, 250-symbol epochs (P = 50 us); both carriers stopped; in holdover the nominal
       increment raised to 3.0075 ns until local time has drifted 20 us, then both channels
       soft-reset and the carriers returned; the same again with 10 us more (30 us in all)
     - each drift within 1 us of its target; after 20 us no index mismatch or outlier, back
       in track on channel 0 and a build-out within 50 ns of the drift; after 30 us both
       channels locked, at least three index mismatches on each, no outlier, and the loop
       back in track with a reference
   * - ``sys_outlier_ref``
     - 5 MBd, 250-symbol epochs, the second cable's extra delay taken out by channel 1's
       group delay; carrier 0's cable one symbol (200 ns) longer for epoch 14 only, changed
       in the PN fill on both sides
     - channel 0's ToA of epoch 14 valid and 200 ns late against channel 1's; one outlier on
       channel 0 and none on channel 1; no index mismatch or CRC error; no switch, loss or
       holdover; local time moves by at most 2 ns
   * - ``sys_outlier_holdover``
     - 5 MBd, 250-symbol epochs, CRC window 15 and averaging shift 2; carrier 1 fails its CRC
       in epochs 16 and 20, which keeps channel 1 ineligible up to its record of epoch 35;
       carrier 0 stopped after the CRC of epoch 17; in holdover the integrator preloaded
       300 ppm fast from epoch 19 to epoch 29, then to zero
     - local time drifts more than 120 ns, beyond the 100 ns threshold; no reference at
       epoch 34; channel 1 taken and tracked by epoch 38 with a switch flagged; on channel 1
       no outlier or index mismatch and two CRC errors; no outlier on channel 0
   * - ``sys_reseed``
     - 5 MBd, 250-symbol epochs, the second cable's extra delay taken out; carrier 1's cable
       one symbol longer for epochs 14 to 16, then from epoch 21 to 30, each change in a PN
       fill
     - three outliers on channel 1 and no reseed, so channel 1 stays eligible; seven
       outliers by epoch 29, the fourth in a row having reseeded the average, so channel 1
       is no longer eligible (one symbol from the reference); eleven after the return and
       eligible again; channel 1's ToA 200 ns late against channel 0's while shifted; no
       outlier on channel 0, no index mismatch or CRC error; no switch, loss or holdover;
       build-out zero; local time moves by at most 2 ns
   * - ``sys_retune_pending``
     - 5 MBd, 250-symbol epochs; channel 1 retuned by a committed one-LSB change of its
       tuning word 42 us into epochs 12 and 20, after the last CRC symbol and before the
       record leaves; epoch 12 carries a wrong index and epoch 20 reaches channel 1 one
       symbol late
     - both records leave after their retune with the old ``gen``, a valid CRC and a valid
       ToA (the second 200 ns late against channel 0); later records carry the next ``gen``;
       no index mismatch, outlier or request overrun on either channel; no switch, loss or
       holdover; tracking channel 0
   * - ``sys_sync_reset``
     - 2.5 MBd, 2,500-symbol epochs (1,000 per second); the loop enabled after the markers
       of epoch 6 are served; both channels soft-reset ten symbols into the sync word of
       epoch 7
     - markers of epoch 6 on both channels; no record of epoch 7 from either channel; both
       channels give a marker before the first pair; the jam follows the record that
       completes the first pair of consecutive markers of one channel by 1,000 to 1,100
       cycles; reference on channel 0; local time within 10 us of the master; no CRC error
   * - ``sys_gap_reacquire``
     - 5 MBd, 250-symbol epochs; both carriers stopped after the CRC of epoch 10 and returned
       160 epochs (8 ms) later
     - both channels locked, with a record, within five epochs of the return
   * - ``sys_time_valid_4k``
     - 15 ns nominal increment, 1 MBd, 250-symbol epochs (4,000 per second), master epochs
       from n = 3994; jam at the start-of-second epoch
     - jam; TIME_VALID low and no PPS strobe until the next whole second, then one PPS strobe
       and TIME_VALID in the cycle after it, with the interrupt; local time read just after
       it lies in that second; three index wraps on each channel and the second's rollover,
       with a marker from every epoch and no gap; no index mismatch, outlier, switch, loss or
       holdover; tracking channel 0; local time less master time within 50 ns of its value
       after the jam
   * - ``sys_loop_reenable``
     - 5 MBd, 250-symbol epochs, master epochs from n = 19,994 and 1 ppm fast and preloaded,
       carrier 1 off and channel 1 disabled; every acquisition step at twice the tracking
       gains with a dwell longer than the run; jam at the start-of-second epoch; the loop
       disabled for two epochs while acquiring, then enabled again
     - jam count 2 (the load and the jam) and acquiring on channel 0; while disabled the
       loop idle with the reference kept, and integrator and frequency word unchanged over
       two markers; after the enable each of the next four markers applied with the
       acquisition gains, integrator and frequency word read after the record + 1,088
       cycles as the loop equations give them with e = p - b; no jam interrupt, the jam
       count unchanged, still acquiring on channel 0; local time less master time moves by
       at most 2 ns across the disable and enable
   * - ``sys_jam_release``
     - local time at 15 ns a cycle (as in ``sys_time_valid_4k``), 1,000-symbol epochs, so
       the block sees 1 MBd and 1 ms epochs and every pair of markers asks for the jam;
       carrier 1 off and channel 1 disabled; a software load in the cycle before, in and
       after the cycle in which the selector releases a held jam, then the loop's soft reset
       in the cycle before and in it, each on a new pair
     - 3,000 cycles after each pulse: the jam count up by one for a load (its own step) and
       unchanged for a soft reset; the loop acquiring without a reference; TIME_VALID low;
       local time within half an increment of the loaded value, or of the time before the
       soft reset
   * - ``sys_held_updates``
     - 5 MBd, 250-symbol epochs, master epochs from n = 19,994; carrier 1's cable 1,500 ns
       longer, taken out by channel 1's group delay, so its records come about 500 cycles
       after channel 0's; after the jam and two tracked updates, channel 1 raised above
       channel 0 by a commit between two records; then channel 0 the reference again and
       barred by a commit whose write ends 212 cycles after its record
     - switch: flagged, channel 1 tracked, exactly two changes of the frequency word, one
       at each record + 1,088 cycles, channel 0's update as the loop equations give it with
       e = p - b and channel 1's following it with the build-out set so that its error is
       the last one given to the loop;
       loss: flagged, channel 1 taken and tracked, channel 0's held update at its record +
       1,088 cycles, an update for channel 1's record exactly when its marker was used at
       the take (the build-out changed), no other change of the frequency word
   * - ``sys_nco_load_jam``
     - 5 MBd, 250-symbol epochs, master epochs from n = 19,994, channel 1 disabled, the sink
       always ready; a jam at each start-of-second marker, the master's next second moved
       three epochs on about 2,000 cycles after each record; two jams with ``irq_o`` enabled
       for the jam alone to find the jam's step cycle from the start-of-second record, then a
       software load presented 0 to 5 and 10 to 12 cycles after ``jam_i``, each twice with
       reads of either parity, its value 5 to 55 us before a second and chosen so that the
       next jam's time without the jam has an epoch boundary in a given cycle (below)
     - the step cycle 10 cycles after the loop's request, two cycles before ``irq_o`` rises;
       for a load 0 to 5 cycles after ``jam_i``, every read of local time's nanoseconds, one
       every two cycles from ``jam_i`` + 12 at the latest, on the model, which steps only with
       the load, and one jam count increment; for a load 10 to 12 cycles after ``jam_i``, the
       reads between the two step cycles off the model and one increment apart per cycle, the
       loaded time after the load's, and two increments; every strobe from 40 cycles before
       ``jam_i`` to the first step cycle on the model's grid with its code, none from there
       to the loaded time's next second, where all three strobe; ``NCO_EPOCH_COUNT`` up by
       the model's epoch boundaries before the first step cycle and the loaded time's from
       the first one more than 1,023 ns after it; TIME_VALID low after that PPS strobe; the
       jam interrupt; the jam's step cycle at the same distance from the record at the end;
       no generator strobes twice within three cycles
   * - ``sys_nco_load_jam_late``
     - as ``sys_nco_load_jam``, with the loads presented 6 to 9 cycles after ``jam_i``
     - as ``sys_nco_load_jam`` for a load 0 to 5 cycles after ``jam_i``, except that strobes
       and epoch ticks follow the model only up to the jam's step cycle, and none comes from
       there to the loaded time's next second
   * - ``sys_nco_step_spacing``
     - no carrier; local time loaded so that an edge of the old time falls one or two
       cycles before a load's step cycle and the new time is 0, 1, 2 or 4 ns before a
       second in the cycle after the step cycle
     - every edge on its grid; each generator's old edge kept, or dropped where the new
       second falls less than three cycles after it; the new second strobed once after the
       step, or no strobe in the six cycles after the step where the new time is the second
       itself; no generator strobes twice within three cycles
   * - ``sys_nco_inc_scale``
     - no carrier, a 16 ns programmable period, local time 0.05 ns past whole nanoseconds;
       the nominal increment set to 2.9 and to 2.98 ns with the matching ``NCO_CODE_SCALE``
       and back to 3.0 ns, each pair committed with ``GLOBAL_COMMIT.NOW``, 0, 5 and 10
       cycles after a time read
     - ``NCO_INCREMENT`` reads the written increment; local time advances by one increment
       and then the other, switching once; every edge of the three outputs strobed in its
       cycle with a code formed from the scale that matches the increment of its interval,
       within half a code step or saturated and at most one step early; no generator
       strobes twice within three cycles
   * - ``sys_nco_second_wrap``
     - no carrier; local time loaded to 2^48 - 1 s and 999,991,000 to 999,997,000 ns in
       steps of 1,000 ns
     - each load read back; exactly one PPS strobe, at the wrap to 0 s, with the 10 MHz and
       programmable outputs strobing in the same cycle and every code within the edge
       tolerance of 0 s; local time read after the wrap goes on from 0 s modulo 2^48 s

Carrier loss
^^^^^^^^^^^^

A carrier that stops before the last CRC symbol of an epoch gives a record that fails its
CRC. That makes the reference ineligible, and the selector switches to the other channel at
once, without holdover. ``sys_switch`` therefore stops the carrier after the CRC, so that
the lock loss takes the reference away and the loop holds over until the other channel's
next marker.

.. list-table:: Reference switch results
   :header-rows: 1

   * - Measure
     - Result
     - Limit
     - Target
   * - local time less master time, mean of the four epochs before the loss
     - -1,695.381 ns
     -
     - ``make test-sys_switch``
   * - local time less master time, mean of the four epochs after the switch
     - -1,695.346 ns
     -
     - ``make test-sys_switch``
   * - move of local time less master time across the switch
     - 0.035 ns
     - 2 ns
     - ``make test-sys_switch``
   * - local time step at the takeover, holdover to channel 1
     - 0.006 ns
     - 2 ns
     - ``make test-sys_buildout_switch``
   * - local time step at the takeover, holdover to channel 0
     - 0.004 ns
     - 2 ns
     - ``make test-sys_buildout``

Index wrap after the jam
^^^^^^^^^^^^^^^^^^^^^^^^

At more than 1,024 epochs per second n is known before the jam only at the start-of-second
epoch, so the first jam falls at a second, and the first index wrap comes 1,024 epochs
later (51.2 ms at 20,000 epochs per second, 102.4 ms at 10,000). ``sys_index_wrap_20k`` and
``sys_index_wrap_10k`` run 250-symbol epochs at 5 and 2.5 MBd from the jam across that wrap.
Both channels must record every epoch with consecutive indexes through 1023 and 0, count no
index mismatch or outlier, keep channel 0 as the reference without a switch, loss or
holdover, and hold local time less master time within 10 ns of its value after the jam.
The selector takes n from local time from the jam on, so the rule under test does not
depend on TIME_VALID.

TIME_VALID above 1,024 epochs per second
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

TIME_VALID rises at the first PPS strobe after the jam's step cycle. Above 1,024 epochs
per second the jam follows the start-of-second marker, so it rises almost a whole second
later, which is 333 million cycles at 3 ns. ``sys_time_valid_4k`` therefore runs local time
at a nominal increment of 15 ns (code scale 0x1111_1111), which the specification allows,
and one second of local time takes 66.7 million cycles.

Every time in the carrier models is stretched by the same factor of five. The sample
stream is then the same as in a 5 MBd run at 3 ns, and the block sees 1 MBd symbols, 250 us
epochs and 4,000 epochs per second. Channel and NCO epoch periods are 250,000 ns, the
second cable's extra delay, the outlier threshold and the loop's natural frequency are
scaled to match, and the loop gains, which depend on the product of natural frequency and
epoch period and on the ratio of increment to epoch period, come out as in the 3 ns runs.
The block works in cycles and in nanoseconds of local time, and every rule that this test
checks (n from the index after the jam, the index wrap, the second rollover, TIME_VALID at
the PPS strobe) is stated in nanoseconds and epochs, so the scaled run exercises the same
logic. The ToA scatter in nanoseconds grows by five, so local time less master time is
held to 50 ns instead of 10 ns.

Holdover, build-out and drift
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A preload in holdover loads the holdover value as well as the integrator, so
``sys_buildout`` and ``sys_outlier_holdover`` steer the holdover frequency through it. The
frequency word reaches at most 651 ppm, so a drift of half an epoch would take about 38 ms.
``sys_drift_half_epoch`` therefore raises the nominal increment by 0.25 % instead. The code
scale stays at 3.0 ns, and an edge code then stays below the 65,792 codes at which the NCO's
saturation assertion fails. A software time load is not used, because it clears TIME_VALID
and drops the reference.

In ``sys_drift_half_epoch`` both channels are soft-reset just before the carriers return
after each 8 ms gap. The reset clears the channels' averages, so no outlier is expected
there. ``sys_gap_reacquire`` checks a return after a gap of the same length without a reset,
and channel 0 was locked, with a record, from epoch 171 on, the first epoch after the
return, and channel 1 from epoch 172.

The takeover in ``sys_buildout`` is the first of the reads, one per epoch, that finds the
loop in track. The 2 ns bound applies between it and the last read in holdover.
``sys_buildout_switch`` stops carrier 1 two epochs before carrier 0, so that channel 1 is
no longer eligible when the reference is lost and cannot be taken before the holdover.
Its build-out is then set from channel 1's phase and the error last passed to the loop
from channel 0.

``sys_reseed`` moves channel 1 by one symbol (200 ns), twice the outlier threshold. Three
outliers followed by an agreeing marker must leave the average alone. Four in a row
reseed it, which the test sees twice: channel 1 drops out of the eligible set, because its
average is then 200 ns from the reference's, and the return to the old delay gives four
outliers more.

Jam, loads and held updates
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``jam_i`` cannot be seen at the ports, so ``sys_nco_load_jam`` and ``sys_nco_load_jam_late``
bracket the jam's step cycle in two calibration jams with reads of ``NCO_TIME_NS`` of either
parity and place every later load from its start-of-second record. In the calibration jams
``irq_o`` is enabled for the jam interrupt alone, so it rises two cycles after the loop's
request, and the step cycle must follow that request by the jam latency of the time
specification. In ``make test-sys_nco_load_jam`` the step cycle fell 1,031 cycles after the
record, which puts ``jam_i`` 1,021 cycles after it, and the start-of-second records came
50,000 cycles apart. Each of the six loads 0 to 5 cycles after ``jam_i`` dropped its jam in
both runs, and each of the three loads 10 to 12 cycles after it stepped local time twice.

Each load runs twice, with reads of either parity. The first read of a run waits one cycle
when its latch would have the other parity, so every cycle from ``jam_i`` + 11, the first
that could show the jammed time, to 20 cycles after the last step is read in one of the two
runs, and every load before the jam's step cycle is read from ``jam_i`` + 12 at the latest.

No step comes between a load and the next jam, so each load's value sets the time without
the jam at the next one. The value is raised from 7 s 999,945,000 ns by less than the
50 us epoch period, so that an epoch boundary of that time falls 1 ns into a chosen cycle
of the next trial. The programmable period is also 50 us in these runs, so the boundary is
an edge of all three outputs and an epoch tick at once. The cycle is the jam's step cycle in
runs of parity 0, or two cycles before the load's step cycle where that comes first, and the
cycle before the load's step cycle in runs of parity 1. The second run of the load 6 cycles
after ``jam_i`` has it in the cycle before the jam's step cycle instead, where every output
must still strobe. The placement relies on the 50,000-cycle spacing of the records found in
the calibration, and every trial checks that the boundary lies where it was put. The loaded
time then lies 5 to 55 us before a second, so the three outputs resume at that second within
the trial, and TIME_VALID must still be low after that PPS strobe. ``NCO_EPOCH_COUNT`` is
read after the record and after that second, and no epoch boundary of the model lies within
two cycles of either read.

A load presented 6 to 9 cycles after ``jam_i`` comes after the generators have taken the
jammed time, and no generator may strobe from the jam's step cycle to the load's. In seven of
the eight runs of ``sys_nco_load_jam_late`` the boundary placed above lies in that window,
so a generator that went on with the time without the jam there fails the test. In
``make test-sys_nco_load_jam_late`` each of the four loads dropped its jam in both runs, with
local time on the model, one jam count increment and no strobe or epoch tick in the window.

The time specification (Jam and software load) also keeps dropped a strobe that gave way in
the cycle before the jam's step cycle because the jammed time's first edge fell in the cycle
after it. That can only happen when the jammed time lies within one increment of a whole
second. The jam follows the start-of-second marker, so in these runs the jammed time lies
about 50.8 us after a second (50,800 to 50,809 ns read between the two steps of the loads
10 to 12 cycles after ``jam_i``), and neither test can place it there. That case is not
tested at the system level.

In ``make test-sys_held_updates`` channel 1's record came 514 cycles after channel 0's at the
switch, and each change of the frequency word was seen within two cycles of its record +
1,088 cycles. At the loss channel 1's marker was not used at the take (the build-out kept
its value), so the one change at channel 0's record + 1,088 cycles was the only one
expected. The run therefore checks a held update across a loss, and ``refsel_held_loss``
checks the second update after it at the selector. In ``make test-sys_loop_reenable`` local
time less master time was -1,694.577 ns before the disable and -1,694.556 ns after the
enable, a move of 0.021 ns (limit 2 ns).

Sequencer isolation with a stopped channelizer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``formal/seq_isolation_stop.sby`` runs the isolation properties of the sequencer with two
inputs and three channels while one input's channelizer stops in copy b only:
``large_ch1_stop0`` observes channel 1 and stops input 0, and ``large_ch0_stop1`` observes
channel 0 and stops input 1. The stopped input's pairs are held back in copy b from any
pair on and come back with a whole frame, which is how a disabled or soft-reset
channelizer behaves, and the observed channel is never routed to that input. Because the
copies no longer share every input's valid, the channelizers' contract is assumed: every
input follows one frame counter that steps every cycle, valid inputs show the same pair,
and a channelizer starts delivering only with the first pair of a frame. The three
assertions are those of the shared-grid proof.

Both tasks are unbounded proofs. The sequencer's slot grid runs from the shared frame
counter alone, starting at reset, and a channel's sample is issued as data only when its
own input completed the frame, so neither a stop nor the other input's frames can move the
observed channel's tokens.

Two more conditions of the stop contract have proofs of their own without them, and both
prove unbounded.

.. list-table::
   :header-rows: 1

   * - Condition
     - Proof without it
     - Case it covers
   * - the stop comes after both copies have seen a whole frame
     - ``seq_isolation_from_reset``
     - Input 0 delivers the first frame after reset in copy a but stops halfway through it
       in copy b. Both copies must issue the same slots.
   * - the other input ends its frames whole
     - ``seq_isolation_other_cut``
     - The observed channel takes its bin from input 1. Input 1 is cut at pair 7 in both
       copies, and input 0 at the same pair in copy b only. Both copies must issue the
       observed token without data.

An earlier sequencer realigned its output frame on the first frame that any input completed
and issued a sample as data when any input completed the frame. Both proofs ended in a
counterexample on it (steps 26 and 38).

A deliberate test bug applied to a copy of ``cbm_seq``, which completes frames on input 0
alone (the frame tracking's loop over the inputs starts at 0 instead of ``NumInputs`` - 1), is
caught by ``large_ch1_stop0`` at step 38, while the shared-grid task ``large_ch1`` still
proves on it.

``make formal-sim`` runs the same properties as concurrent assertions with ``STOP``
defined, where input 0 of copy b stops at random pairs once the output frame is aligned
and returns with whole frames. That run passed 4,998 comparisons of the observed channel's
tokens, with input 0 held back for 14,347 pairs and restarted 345 times.

Readings of the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tests expect these outcomes, which follow from the selector specification although it
does not state them as cases.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
   * - local time has drifted more than P / 2 in holdover
     - Every marker is counted as an index mismatch, because its ToA lies more than P / 2
       from the master time of n, but it is not dropped. It seeds or meets its channel's
       average, so the channel becomes eligible and the loop leaves holdover through the
       build-out.
   * - a record that left the epoch unit after its channel's retune
     - It is delivered on the stream with the old ``gen`` and the selector ignores it, so it
       neither counts an index mismatch nor seeds the average that the retune cleared.
   * - a marker of the reference beyond the outlier threshold
     - It counts as an outlier on the reference's channel. The other channels and the
       reference choice are not affected.
   * - "two agreeing markers from one channel" before the jam
     - a pair in the selector's sense, the channel's markers of two consecutive epochs;
       markers of two channels in one epoch do not jam

Cycle budget
^^^^^^^^^^^^

Cycles are simulated cycles of ``clk_i`` as each test prints them. The wall time is that of
the test in ``make test``, which runs every test of the suite side by side.

Every test's length is set by its own waits on the carrier models' time, so it takes the
same number of cycles in any simulator, and its ``+WATCHDOG`` must exceed that number. The
watchdogs of ``sys_outputs``, ``sys_random_init``, ``sys_saturation``, ``sys_resets``,
``sys_rollover_commit``, ``sys_transmit_jam``, ``sys_tx_resets``, ``sys_tx_stream`` and
``sys_eq_marker`` are set below twice their cycles, so that a run that stalls ends soon.
``sys_jam`` has a watchdog of 5,000,000 cycles in ``dv/sys/tests.mk`` and in the extra
coverage run list (``dv/coverage/runs_extra.txt``), and it ends after 4,400,092 cycles. It passed all
148,549 checks in ``make test``, with the jam in cycle 3,029,155 and local time less master
time -1,693.077 ns after it. Under Verilator 5.052 in ``dv/coverage/run_coverage.py`` it
passed on an earlier tree, with the jam in the same cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Epochs
     - Cycles
     - Checks passed
     - Wall time (s)
   * - ``sys_agents``
     - none
     - not printed
     - 132
     - 0
   * - ``sys_outputs``
     - none
     - 22,643
     - 127
     - 2
   * - ``sys_saturation``
     - none
     - 28,075
     - 33
     - 1
   * - ``sys_rollover_commit``
     - 20 ticks of 50 us
     - 247,945
     - 221
     - 3
   * - ``sys_resets``
     - 2 of 50 us
     - 39,868
     - 620
     - 3
   * - ``sys_random_init``
     - none
     - 22,643
     - 127
     - 3
   * - ``sys_jam``
     - 14 of 1 ms
     - 4,400,092
     - 148,549
     - 25
   * - ``sys_switch``
     - 31 of 50 us
     - 516,756
     - 67,388
     - 6
   * - ``sys_crc_bad``
     - 40 of 50 us
     - 665,076
     - 726
     - 7
   * - ``sys_reset_stream``
     - 42 of 50 us
     - 701,928
     - 658
     - 7
   * - ``sys_index_wrap_20k``
     - 1,036 of 50 us
     - 17,266,757
     - 644
     - 63
   * - ``sys_index_wrap_10k``
     - 1,036 of 100 us
     - 34,533,423
     - 644
     - 108
   * - ``sys_buildout``
     - 437 of 50 us
     - 7,290,075
     - 5,908
     - 29
   * - ``sys_drift_half_epoch``
     - 285 of 50 us
     - 4,740,102
     - 12,296
     - 20
   * - ``sys_outlier_ref``
     - 21 of 50 us
     - 356,745
     - 663
     - 5
   * - ``sys_outlier_holdover``
     - 38 of 50 us
     - 640,082
     - 5,694
     - 4
   * - ``sys_retune_pending``
     - 32 of 50 us
     - 533,433
     - 648
     - 4
   * - ``sys_sync_reset``
     - 10 of 1 ms
     - 3,031,171
     - 347,853
     - 16
   * - ``sys_gap_reacquire``
     - 178 of 50 us
     - 2,981,759
     - 718
     - 15
   * - ``sys_reseed``
     - 42 of 50 us
     - 690,078
     - 726
     - 5
   * - ``sys_buildout_switch``
     - 437 of 50 us
     - 7,290,075
     - 5,918
     - 23
   * - ``sys_time_valid_4k``
     - 4,008 of 250 us
     - 66,806,753
     - 663
     - 182
   * - ``sys_loop_reenable``
     - 18 of 50 us
     - 300,961
     - 756
     - 6
   * - ``sys_jam_release``
     - 10 of 1 ms
     - 687,172
     - 705
     - 12
   * - ``sys_held_updates``
     - 17 of 50 us
     - 284,827
     - 1,393
     - 5
   * - ``sys_nco_load_jam``
     - 67 of 50 us
     - 1,117,500
     - 2,145
     - 10
   * - ``sys_nco_load_jam_late``
     - 37 of 50 us
     - 617,500
     - 1,507
     - 6
   * - ``sys_nco_step_spacing``
     - none
     - 6,645
     - 135
     - 1
   * - ``sys_nco_inc_scale``
     - none
     - 4,254
     - 3,400
     - 1
   * - ``sys_nco_second_wrap``
     - none
     - 15,501
     - 182
     - 1

The rows from ``sys_loop_reenable`` on were measured with ``make test-NAME``, at most two
tests at a time, not in the full suite. Their watchdogs in ``dv/sys/tests.mk`` lie 1.45 to
1.65 times above their cycles.

Two-way exchange
^^^^^^^^^^^^^^^^

The two-way testbench ``tb_twoway`` (``dv/twoway``) holds two small builds
(``cbm_top_small``) on one clock, each with its own APB master and stream sink. Block A is
the master. Its discipline loop stays disabled, and its local time is loaded by software
to 10 epochs before a whole second and then runs free at the nominal 3.0 ns. It transmits
its timecode on bin 3 (reference ID 0x0A01) and receives B's carrier on channel 0 for its
ToA only. Block B receives A's carrier on channel 0 (bin 3) and disciplines its local time
to it. Its nominal increment is 4 ppm above 3.0 ns, with the code scale to match, so that
its loop's frequency word must settle near -4 ppm of 3.0 ns (-3,377,699,721). The loop
tracks with natural frequency wn and damping one, where wn T = 0.0158 at the 100 us epoch
period. That puts the proportional gain word near its largest value, and every acquisition
step has a dwell of zero. B can only jam at A's start-of-second epoch, because A has more
than 1,024 epochs per second. Once the jam interrupt is seen, B's transmitter is enabled
on bin 5 (reference ID 0x0B02).

Both blocks run at 2.5 MBd with 250-symbol epochs (P = 100,000 ns), roll-off 0.25, a gain of
1.0, an on-time offset of zero and the pulse table built as the transmitter specification
states. The receive channels use the recommended loop settings and matched filter of the
loop specification, the sync threshold at its reset value and a ``group_delay`` of zero, so
each ToA includes the receive delay.

Signal path
"""""""""""

The DAC code of each block in cycle m, less mid-scale and divided by 1,024, is one unit of
baseband. It enters one direction of a reciprocal cable model, whose output is scaled to
the far carrier's level, and the far ADC sees in the same cycle the sum of the cable's
output, its own block's DAC signal at 0.2 of full scale per unit (the leakage) and white
Gaussian noise of 0.0611 of full scale. The ADC model then rounds and clips it to 14 bits.
The far level for an Es/N0 is sqrt(4 sigma^2 Es/N0 / S) with S = 133.3 samples per symbol,
as in the receive tests.

The cable's delay is a bulk delay of whole cycles and a 16-tap fractional-delay filter
fitted in least squares to exp(-j w D) over 2.5 MHz either side of bins 3 and 5, with a
weight of 10^-7 over the rest of the band. A windowed sinc would need half its length as
latency, which a 5 ns cable cannot give. The bulk delay puts the fractional part near the
filter's center when the delay allows. The testbench computes the filter's group delay at
both carriers and requires it within 5 ps of the set delay (the fits reach 0.5 ps at 5 ns
and 0.1 ps at 500 ns). The 500 ns cable has one echo, the double reflection between its
ends, which arrives 1,000 ns after the direct wave at 0.1 of its amplitude. The 5 ns cable
has none.

The same noise, cable and leakage are applied in a second chain, in which the
double-precision transmitter model produces each block's DAC value unrounded from the
frames that the block's transmit records announce, and the receive reference model
decodes both ADC streams. Its clocks follow the blocks: A's is linear in the cycle count
from a read of A's time, and B's adds the measured offset of B from A, linear between the
truth reads below.

Stamps and formula
""""""""""""""""""

Each epoch gives four stamps: T1, the scheduled on-time point of A's frame from A's transmit
record, T2, B's ToA of that frame, T3, the scheduled on-time point of B's frame of the same
epoch number from B's transmit record, and T4, A's ToA of that frame. With D_tx the
transmit pin delay (108 cycles, 324 ns) and D_rx the receive delay of 1,489.5 ns, the offset
of B's local time from A's and the cable delay are

    offset = ((T2 - T1) - (T4 - T3)) / 2

    delay = ((T2 - T1) + (T4 - T3)) / 2 - D_tx - D_rx

The truth is the cable delay that was set and the offset read over APB from both blocks'
``NCO_TIME`` registers in one cycle, when A's local time is 1,500 ns past the epoch boundary.
A second read per epoch, 90 us past the boundary and after B's loop update, keeps B's
offset linear between reads for the model chain.

Every run also checks that each block's transmit records name its own epochs and
reference ID, that every timecode decoded with a valid CRC in a measured epoch equals the one
in the far end's transmit record of that epoch, that no ADC sample clips, and that no single
epoch's offset or delay error reaches 50 ns. A frame can fail its CRC at 10 dB in the block
and in the model alike, and its epoch is left out of both chains. A run fails when the block
loses more than two ToAs more than the model. That comparison alone passes when the model
decodes nothing, so the block and the model must also both stamp at least nine in ten of the
measured epochs.

The errors are taken against the truth, with no mean removed. The block's RMS error of
each quantity must be at most 1.25 times the model chain's over the same epochs, and its
mean error must lie within three standard errors of zero. The receivers' loops correlate
neighbouring epochs, so the standard error is that of the means of batches of 10
consecutive epochs of one run. ``dv/twoway/twoway_target.py`` pools the runs of one point
and makes both checks.

Runs
""""

Each run resets both blocks, acquires, waits 6 epochs after B's first frame and then
measures 100 epochs. It ends 20 us into the epoch after the last measured one, because the
records of every measured epoch are out by then (88.6 us into the epoch in the block and
76 us in the model). A run of the 5 ns cable or of the plain 500 ns cable takes 4,013,519
cycles, and its watchdog is 5,800,000. ``twoway_5ns_20db_s1`` passes 4,493 checks with 100
complete epochs of 100. Each point has six seeded runs that go side by side, 600 epochs.
The figure of each point is its own make target, which needs at least 570 epochs (95% of
600, because frames lost to CRC failures leave their epochs out), and a second target checks
the ratio and the block's mean against the model's alone.

Results
"""""""

Errors in ns against the truth over the pooled epochs, block (B) and double-precision model
(M), with the standard error (SE) of the block's mean. The difference is the block's mean
less the model's, with its own standard error.

.. list-table::
   :header-rows: 1

   * - Point and target
     - Quantity
     - B mean (SE)
     - B RMS
     - M mean
     - M RMS
     - Ratio
     - B less M (SE)
   * - 5 ns, 10 dB, ``make test-twoway_5ns_10db``
     - offset
     - 0.214 (0.221)
     - 3.716
     - 0.278
     - 3.495
     - 1.063
     - -0.064 (0.191)
   * -
     - delay
     - -0.183 (0.203)
     - 3.335
     - -0.159
     - 3.218
     - 1.036
     - -0.024 (0.168)
   * - 5 ns, 20 dB, ``make test-twoway_5ns_20db``
     - offset
     - -0.011 (0.053)
     - 1.123
     - -0.024
     - 1.156
     - 0.971
     - 0.013 (0.062)
   * -
     - delay
     - -0.128 (0.057)
     - 1.127
     - -0.118
     - 1.186
     - 0.950
     - -0.009 (0.055)
   * - 500 ns with echo, 10 dB, ``make test-twoway_500ns_10db``
     - offset
     - -2.831 (0.180)
     - 4.525
     - -3.112
     - 4.649
     - 0.973
     - 0.281 (0.183)
   * -
     - delay
     - 2.579 (0.226)
     - 4.426
     - 2.846
     - 4.535
     - 0.976
     - -0.268 (0.161)
   * - 500 ns with echo, 20 dB, ``make test-twoway_500ns_20db``
     - offset
     - -2.904 (0.070)
     - 3.150
     - -2.945
     - 3.178
     - 0.991
     - 0.041 (0.068)
   * -
     - delay
     - 2.866 (0.063)
     - 3.061
     - 2.895
     - 3.100
     - 0.987
     - -0.028 (0.058)

Every ratio is within 1.25 and every block mean is within three standard errors of the
model's (``make test-twoway_5ns_10db_ratio`` and the other three ``_ratio`` targets pass).
On the 5 ns cable the means against the truth are met at both levels, so
``twoway_5ns_10db`` and ``twoway_5ns_20db`` pass. The delay's margin at 20 dB is small
(-0.128 ns against a limit of 0.171 ns), because the timing loop's residual offset of
about -0.3 ns at 40 dB (``make test-rx_toa_model_pulse``) is common to both directions and
only mostly cancels. On the 500 ns cable the means are not met. The echo arrives 1 us late
at 0.1 of the direct wave, in quadrature with the bin 3 carrier and 30 degrees from the
bin 5 carrier, so the ToA of A's frames at B stays within 0.3 ns of the truth while that
of B's frames at A comes out 5.4 ns (10 dB) and 5.8 ns (20 dB) late, in block and model
alike (each run prints both one-way errors). That moves the offset by about -2.9 ns and
the delay by +2.6 to +2.9 ns. No receiver without an equalizer removes it, and the two
500 ns points are listed as known failures.

Equalized points
""""""""""""""""

``twoway_500ns_eq_10db`` and ``twoway_500ns_eq_20db`` run the 500 ns cable with the
equalizer on and adapting in both blocks. The recommended pulse table of 2.5 MBd and
roll-off 0.25 is written to each block's channel 0 before the first commit, and the receive
models take the same words. A's equalizer is on from the start. B's is switched on after
B's jam, because a channel whose equalizer is on is eligible as reference only once settled,
and B's loop holds over until the channel is settled. The settle threshold keeps its reset
value of 5,000 symbols. The measurement starts two epochs after the epoch at which both
blocks' ``CHAN_EQ_STATUS`` show the equalizer adapting, settled and tracking an echo, which
must come within 80 epochs of B's jam, and every record of a measured epoch must show both
equalizers settled. At 20 dB both tracked and settled 31 epochs after B's jam in every
run, and at 10 dB after 31 to 43 epochs. The runs take 4,882,494 cycles at 20 dB and 4.88
to 5.28 million at 10 dB, and their watchdog is 9,000,000. The run of seed 305 at 10 dB
never jams and ends after 576,335 cycles.

.. list-table::
   :header-rows: 1

   * - Point and target
     - Quantity
     - B mean (SE)
     - B RMS
     - M mean
     - M RMS
     - Ratio
     - B less M (SE)
   * - equalized, 10 dB, ``make test-twoway_500ns_eq_10db``
     - offset
     - -0.009 (0.210)
     - 3.406
     - 0.150
     - 3.416
     - 0.997
     - -0.160 (0.181)
   * -
     - delay
     - 0.594 (0.213)
     - 3.419
     - 0.367
     - 3.364
     - 1.016
     - 0.227 (0.198)
   * - equalized, 20 dB, ``make test-twoway_500ns_eq_20db``
     - offset
     - 0.460 (0.056)
     - 1.179
     - 0.335
     - 1.151
     - 1.025
     - 0.125 (0.058)
   * -
     - delay
     - 0.471 (0.056)
     - 1.160
     - 0.537
     - 1.217
     - 0.954
     - -0.065 (0.057)

Neither target passes. At 20 dB the equalizer takes the offset from -2.904 ns to 0.460 ns
and the delay from 2.866 ns to 0.471 ns, but both stay beyond three standard errors of the
truth, in block and model alike. The ToA of A's frames at B, on the bin 3 carrier, comes out
0.931 ns late (model 0.872 ns) against 0.3 ns or less without the equalizer, and B's frames
at A 0.011 ns (model 0.202 ns). The first and the last 50 epochs of the runs give the same
A to B error (1.009 ns and 0.853 ns), so it is a residual of the canceller and not a slow
convergence. The ratios and the block's means against the model's pass
(``make test-twoway_500ns_eq_20db_ratio``). At 10 dB the run of seed 305 fails, because B
does not jam at A's start-of-second epoch, while B's equalizer is still off. The run of the
plain point with the same seed jams, and the table writes move the noise against the signal.
The five other runs put both means within three standard errors of the truth, but give 498
epochs where the target needs 570, so ``twoway_500ns_eq_10db`` and its ``_ratio`` target fail.

The stated delays and the testbench's path are not the cause. The transmitter's DAC samples
match the ideal waveform with its pin delay of 108 cycles within 0.2 ps (``make
test-tx_unit_wave_2m5_a35``), every run checks the cable filter's group delay at both
carriers as above, and the receive model's linear path delays a lone tapered pulse by
1,489.51 ns at bin 3 and 1,489.53 ns at bin 5 (``make test-rx_delay_bin3``,
``rx_delay_bin5``). The DAC value and the ADC value of a cycle are both taken at that
cycle's local time in the specifications, as in the testbench.

B's frequency word carries the proportional term of the latest epoch's error, about
0.32 ppm per ns, and single-epoch errors scatter by nanoseconds, so the steered value is
judged on the integrator's top 40 bits. After the jam the integrator gathers the phase
error of the 4 ppm step and reaches 1 - (1 + wn t) exp(-wn t) of its final value, 52% after
110 epochs and 98% after 370. ``twoway_steer`` runs the 500 ns point at 20 dB for 350
measured epochs, about 370 after the jam, and requires that part within 10% of
-3,377,699,721. It passed with -3,271,775,981 (-3.875 ppm, 3.1% short), while the
frequency word read -4.315 ppm at the same time. The run takes 12,346,852 cycles, and its
watchdog is 16,000,000.

Loopback
""""""""

``twoway_loopback`` feeds block A's DAC through the 5 ns cable model into its own ADC at
20 dB Es/N0, with channel 0 on A's own bin 3 and B idle. Every decoded frame must pass its
CRC with the timecode of A's transmit record of the same epoch, and its ToA less the
scheduled on-time point must equal D_tx + D_rx + 5 ns = 1,818.5 ns. The tolerance is
derived from the timing bound of the 64-symbol sync word at this Es/N0, sigma = T /
sqrt(8 pi^2 xi N Es/N0) = 1.916 ns with xi = 0.0863 and N = 64. Each epoch must lie within
5 sigma and the mean of 20 epochs within 3 sigma / sqrt(20) = 1.285 ns. The run passed
with a mean of 0.256 ns below 1,818.5 ns and an RMS error of 1.689 ns, every frame decoded.
It takes 913,470 cycles, and its watchdog is 1,600,000.

Transmit path
^^^^^^^^^^^^^

The transmit cases load the pulse table with the root-raised-cosine pulse of roll-off 0.25,
built as the transmitter specification gives it, and run the transmitter at a gain of 1.0
and L x T = P, so the symbol stream is continuous and ``tx_on_o`` stays high while frames
follow one another. The offset is zero unless a case sets it. The carrier is placed on bin 9, which no master uses,
except in ``sys_tx_own_loop``. At every clock edge the testbench checks that ``dac_data_o``
is at mid-scale (0x2000) whenever ``tx_on_o`` is low, and it logs every record on the stream
in arrival order with its beat count, its reference ID and the local time of the arrival.

In ``sys_tx_own_loop`` the testbench adds the DAC code less 8192, divided by 8192, to the ADC
input. A unit baseband at a gain of 1.0 (1,024 codes) then has about the level of the
master's carrier at 20 dB Es/N0. The master's carrier is on bin 3 only, and the
transmitter is tuned to bin 5 (``TX_TUNE`` 0x2800_0000), where channel 1 receives it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``sys_tx_own_loop``
     - 5 MBd, 250-symbol epochs, master epochs from n = 19,980 and 1 ppm fast with the
       integrator preloaded to match; the block's own carrier (reference ID 0x0C0C) looped
       back into channel 1, which has the higher priority; local time loaded 400 us before a
       second, so the own carrier's start-of-second pair comes before the master's (epoch
       20); at epoch 30 channel 1's group delay set from the mean offsets of epochs 25 to 29
       so that its offset agrees with channel 0's; the master's frequency stepped by 1e-9 at
       epoch 60
     - the own carrier's start-of-second marker arrives before the jam, and the loop jams
       only after the master's start-of-second marker; ``GLOBAL_STATUS`` read once per epoch
       from epoch 4 to 169 never shows channel 1 as the reference, and shows channel 0
       tracked from epoch 26; channel 1 locked, with at least 140 markers carrying 0x0C0C
       and an Es/N0 above the selector's minimum, and its mean offset within 10 ns of channel
       0's after the matching, so that only the own-carrier rule keeps it out; only channel
       0 eligible; no lock loss on channel 0; local time less master time, averaged over
       epochs 80 to 169, within 2 ns of its average over epochs 40 to 59, and every epoch
       from 80 on within 5 ns of it
   * - ``sys_own_carrier``
     - 5 MBd, 250-symbol epochs at 40 dB Es/N0, local time five times faster than the
       models' time (4,000 epochs per second), the discipline loop at its widest (16 rad/s,
       damping one); the block's own carrier (reference ID 0x0C0C) on channel 1, which has
       the higher priority; the master's frequency stepped by 1e-9 at epoch 60; the same
       seed run twice, with ``+step=0`` and with the step, and the step response taken from
       the difference of the two runs' per-epoch dumps (``dv/sys/step_response.py``)
     - the two runs identical up to the step; channel 1 never the reference and channel 0
       tracked at every epoch to the end of the window; only channel 0 eligible, no
       reference change; the frequency integrator's mean over epochs 2,060 to 2,259 (eight
       time constants after the step) within 1 +- 0.05 of the step; local time less master
       time over that window moved at most 2 ns in the mean and 5 ns at any epoch by the
       step; with channel 0's reference-enable bit cleared, lost and holdover with the own
       carrier the only candidate; channel 1 taken once the transmitter is disabled
   * - ``sys_tx_jam``
     - 2.5 MBd, 2,500-symbol epochs (1,000 per second), master epochs from n = 990, transmit
       offset -300,000.5 ns; the loop enabled after epoch 5, so it jams about 4 ms before the
       master's second, with a commit of a new ``TX_TC_STATUS`` armed at every tick; then the
       loop disabled and local time loaded 300 us, 1,024 ns and 1,023 ns before a tick and
       500 ns before a second, each right after a commit and with the next one armed, at
       offsets of -300,000.5 ns, -1 ms (clamped), +499,999.5 ns (two latched frames wait at
       the load) and +1 ms (clamped)
     - for the jam and each load: ``tx_on_o`` falls in the window of the step and the bus
       stays at mid-scale until the new frame's first pulse, which brings ``tx_on_o`` back
       within 600 ns of its start; the first transmit record after the step names the
       successor of the first epoch boundary at least 1,024 ns after the new time (for a
       load, from the loaded time exactly), with its on-time point at that tick plus the
       offset, clamped to half an epoch less 2^-16 ns where the written one is beyond it,
       the new jam count and the status in force before the armed commit, and the
       next record carries the armed status; the armed commit lands within one epoch of the
       jam and, after a load, within 60 cycles after the first tick; local time read after a
       load agrees with the loaded value; PPS, 10 MHz and the programmable output give no
       edge until the next whole second, and their first edges are at it; TIME_VALID rises
       in the cycle after the PPS strobe after the jam, and a load clears it and it stays
       low
   * - ``sys_tx_table``
     - 5 MBd, 250-symbol epochs, transmitter only; pulse table accesses while enabled, after
       the disable is written and armed but before its tick, after the tick while the last
       frame and its tails leave (a write every 1,500 cycles), and in the first access after
       ``tx_on_o`` falls; a write with a byte strobe clear while idle; a second disable
       ended by the transmitter's soft reset while the last frame is sent
     - every access before the fall ends with PSLVERR and a read returns zero; the first
       access after the fall is accepted and reads back, and ``TX_STATE`` reads 0x4; the
       refused writes changed nothing; ``tx_on_o`` falls two epochs and the tails (at most
       3 us) after the disable's tick, and the last frame is named by the tick after it;
       ``TX_STATE``, read back to back until the fall, goes from 0x3 to 0x2 and shows no
       other value; the access right after the soft reset is accepted, ``TX_STATE`` reads
       0x4 and the table is kept; every table access is answered within five wait cycles
   * - ``sys_tx_resets``
     - 5 MBd, 250-symbol epochs, both channels receiving under 70% ready; the transmitter's
       soft reset 20 us into a frame, then the block reset 20 us into a later frame; each is
       followed at once by a write of ``GLOBAL_COMMIT.NOW``
     - soft reset: ``tx_on_o`` low and the bus at mid-scale from the second cycle after the
       write's setup edge; the commit lands with no wait state; ``TX_CTRL`` kept; both
       channels stay locked with no lock or frame lock loss, the same generation and no
       missing record; the first transmit record after it names the successor of the next
       tick; block reset: bus idle throughout the reset and after it, the commit in the first
       cycle after the synchronized release has no wait state and lands, ``TX_STATE`` 0x4 and
       ``TX_CTRL`` zero
   * - ``sys_tx_stream``
     - 5 MBd, 250-symbol epochs, both channels and the transmitter; 16 epochs at 30% ready;
       the transmit offset swept in 6 ns steps over 33 epochs across the issue time of
       channel 0's record; then the stream stalled for six epochs
     - records leave in the order of their issue times, estimated from each record's own
       time stamp and its source's lead measured at full ready, wherever two estimates
       differ by more than the largest spread of a lead plus 60 ns; no record lost and no
       drop before the stall; in the sweep, transmit records within 20 cycles of a receive
       record on both sides, and every on-time point at its tick plus a written offset, exact
       to 2^-16 ns; every transmit record carries 0x0C0C and the start-of-second flag of its
       tick; after the stall ``REC_DROP_COUNT`` has grown by exactly the number of records
       missing from the three sources' index sequences, the stream-drop interrupt is set,
       every record has three beats, and the record after the eight held through the stall
       was issued more than an epoch after them

The first tick after a step is found from the testbench's copy of local time, anchored on a
time read after the step. The step cycle of a loop jam is not visible at the ports, so the
fall of ``tx_on_o`` is accepted from 6 cycles before to 14 cycles after the interrupt
status read that first shows the jam. For a software load it is accepted from the cycle
after the load's write to 14 cycles later, and it was seen 7 cycles after it.

The cases read the specification as follows where it leaves room.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
   * - the frame latched at the first tick after a step
     - Its record names the successor of that tick, as the frame schedule names every frame
       latched at tick e by tick e+1.
   * - a new time less than 1,024 ns before a second
     - The first tick is the first boundary at least 1,024 ns after the new time, 1 ms into
       the next second for the load 500 ns before it, although the phrase "or the next
       second when that multiple reaches 10^9" could be read as the second itself. The
       block agrees.
   * - an edge just before a cycle boundary while the increment is above nominal
     - Its code saturates at 0xFFFF and the edge is rebuilt up to one code step early. The
       increment was 1e-9 ns above nominal during the loads, so the converter models hold
       the edges to one code step there instead of half a step.
   * - the first access after ``tx_on_o`` falls at the end of a disable
     - It is accepted, because the shaper's window has emptied before the last active
       sample leaves the interpolator.

A frequency step of 1e-9 moves local time by 1 ps per millisecond if the loop does not
follow it, so ``sys_tx_own_loop``, which runs 5.4 ms after its step, shows only that local
time stays on the master while the own carrier is received and never taken.
``sys_own_carrier`` shows the loop following the step. Its integrator took up 0.26, 0.58,
0.77 and 0.90 of the step after one to four time constants and 1.0136 over the window, and
the mean of local time less master time moved 0.004 ns, with the worst epoch 0.121 ns off
(``make test-sys_own_carrier``). The window's mean passes on this one fixed seed, and single
epochs of the difference scatter by about a tenth of the step.

.. list-table:: Transmit path results
   :header-rows: 1

   * - Measure
     - Result
     - Limit
     - Target
   * - local time less master time, mean of epochs 40 to 59
     - -1,693.402 ns
     -
     - ``make test-sys_tx_own_loop``
   * - local time less master time, mean of epochs 80 to 169
     - -1,693.337 ns
     -
     - ``make test-sys_tx_own_loop``
   * - move of the mean across the 1e-9 step
     - 0.065 ns
     - 2 ns
     - ``make test-sys_tx_own_loop``
   * - largest distance of one epoch from 80 on to the mean before the step
     - 0.100 ns
     - 5 ns
     - ``make test-sys_tx_own_loop``
   * - channel 1's mean offset less channel 0's after the matching
     - 2.193 ns
     - 10 ns
     - ``make test-sys_tx_own_loop``
   * - commit armed at the jam, cycles from the status read that showed the jam
     - 304,746
     - 333,716
     - ``make test-sys_tx_jam``
   * - first transmit record after the jam, cycles after ``tx_on_o`` fell
     - 537,542
     -
     - ``make test-sys_tx_jam``
   * - first transmit record after the load 300 us before a tick, cycles after ``tx_on_o``
       fell
     - 332,816
     -
     - ``make test-sys_tx_jam``

Whether a transmit record and a receive record were ever issued in the same cycle, the case
in which the receive record enters the FIFO first, cannot be seen at the ports. In the
sweep the transmit record came directly ahead of a receive record 22 times and directly
behind one 11 times, with no record lost.

.. list-table:: Transmit path runs
   :header-rows: 1

   * - Test
     - Epochs
     - Cycles
     - Checks passed
     - Wall time (s)
   * - ``sys_tx_own_loop``
     - 169 of 50 us
     - 2,826,752
     - 2,171
     - 52
   * - ``sys_tx_jam``
     - 48 of 1 ms
     - 16,101,530
     - 1,851,438
     - 134
   * - ``sys_tx_table``
     - 13 of 50 us
     - 226,735
     - 15,814
     - 6
   * - ``sys_tx_resets``
     - 19 of 50 us
     - 316,293
     - 1,196
     - 10
   * - ``sys_tx_stream``
     - 74 of 50 us
     - 1,243,874
     - 272,806
     - 19

The wall times were measured with ``make test-NAME``, two tests at a time, not in the full
suite.

Equalizer on the reference
^^^^^^^^^^^^^^^^^^^^^^^^^^

Carrier 0 has an echo of 0.1 at 992 ns on its cable (2.48 symbols at 2.5 MBd). The delay
is a whole number of periods of the bin 3 carrier, so the echo lies in phase with the direct
wave and biases the ToA the most. Carrier 1 carries the same master without an echo.
``SEL_REF_ENABLE`` is 1, so only channel 0 can be the reference. The ToA of channel 0 less
that of channel 1 in the same epoch moves by the bias that the equalizer removes, so channel
1 measures it. The tests run at 2.5 MBd with 250-symbol epochs. The loop's natural frequency
is 2π x 20 rad/s, close to the largest that the gain words hold, so that the loop settles
within the run. The recommended pulse table of 2.5 MBd and roll-off 0.25 is written to
channel 0's pulse table window while its equalizer is off, and ``SEL_EQ_SETTLE`` keeps its
reset value of 5,000 symbols (20 epochs).

After the jam on channel 0 and a time constant of tracking, the equalizer is switched on
with ``ADAPT`` and the reset steps. It searches, starts a track, and settles 5,000 symbols
after the track start. Each later change is made on the tracking reference: a clear with
adaptation on, which searches again, a commit with ``ADAPT`` clear, and the five estimate
words written back with the values read after it. For every change the tests check the
following.

* Holdover is flagged within 42 cycles of the end of the change's write (the channel's next
  token boundary, the selector's next cycle and the polling read), with the reference loss.
  The commit with ``ADAPT`` clear takes effect at the next block boundary, so it is given
  64 symbols more.
* The loop stays in holdover while ``CHAN_EQ_STATUS`` shows the channel not settled.
* Channel 0 is the reference again within four epochs of its settle, the switch bit is
  set, the build-out differs from its value before the change by at most one
  ``SEL_BUILDOUT_STEP``, and local time is within 1 ns of the last read in holdover.
* After the switch-on and the clear the echo state is tracking at the resumption.
* Every local time read is later than the one before it.

``sys_eq_marker`` checks that a marker detected before the channel settled is never used
after the channel is resumed. Channel 1's frames run 20 us ahead of channel 0's, and the
settle threshold is 1,000 symbols. ``ON`` is committed without ``ADAPT``, so the count runs
from the commit and no track start restarts it, at the cycle that puts the settle 4 us
before channel 1's record of an epoch. The ranking after that record resumes channel 0,
whose own record of the same epoch was detected before the settle and arrives next.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``sys_eq_reference``
     - the switch-on, then five loop time constants, then the clear, the stop and the restore
     - A bias of at least 2 ns is removed. Local time stays within 0.25 of the bias and
       0.5 ns of the critically damped loop's step response at every half time constant and
       moves by the bias to within 1 ns and 5 %. It stays within 1.5 ns of that after the
       clear and after the restore, the restored words read back, and a write while
       adapting ends with PSLVERR.
   * - ``sys_eq_restore``
     - the same changes, each as soon as the previous one has resumed
     - The checks of every change and the restored words. Local time is not compared across
       the changes, because the loop is still settling.
   * - ``sys_eq_marker``
     - ``ON`` without ``ADAPT`` on the reference, timed to settle just before channel 1's
       record
     - Channel 0 is settled before channel 1's record and resumed after it. Its next record
       carries a valid marker with ``eq.on`` set and ``eq.settled`` clear, and the following
       one ``eq.settled`` set. The loop's integrator is unchanged 1,524 cycles after the
       first of them (the release delay of 1,024 cycles and a margin) and has moved 1,524
       cycles after the second.

The cycles, checks and wall times of the three runs are in the cycle budget of Test plan,
Equalizer control.

All three tests pass. In ``make test-sys_eq_reference`` the estimate at the resumption after
the switch-on holds a delay of 2.4935 symbols and a gain of 0.098 of the amplitude, with the
echo state tracking. The switch-on removes a bias of 8.853 ns from channel 0's ToA less
channel 1's. Local time follows the loop's step response within 0.523 ns, from -1,700.888 ns
against master time in holdover to -1,692.361 ns after five time constants, 8.836 ns from
its value before the switch-on. At every resumption local time steps by at most 0.001 ns,
and from the resumption after the clear to that after the restore it stays within 0.164 ns.
In ``make test-sys_eq_marker`` channel 0's record of index 15 arrived 8,097 cycles after the
settle with ``eq.settled`` clear and left the integrator as it was, and the record of index
16 moved it.
