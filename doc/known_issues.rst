Known issues
============

Every failing test, missed target, unbuilt feature and known weakness of the block is listed
here with its reason. A failing test stays in the suite and is named in
``dv/known_failing.txt``, so that CI reports it without failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``twoway_500ns_10db``, ``twoway_500ns_20db``
     - The two-way exchange meets its RMS target at all four points (the block within 0.95
       to 1.06 of the double-precision models' stamps, ``twoway_*_ratio``) and its means
       against the truth on the 5 ns cable, but not on the 500 ns cable with the equalizer
       off, in block and models alike. The echo 1 us late at 0.1 lies in quadrature with the
       bin 3 carrier and 30 degrees from the bin 5 carrier, so the ToA of B's frames at A
       comes out 5.4 to 5.8 ns late while that of A's frames at B stays within 0.3 ns. The
       offset moves by about -2.9 ns and the delay by +2.6 to +2.9 ns.
   * - ``twoway_500ns_eq_20db``
     - The same exchange with the equalizer on in both blocks. At 20 dB the offset's mean is
       0.460 ns (standard error 0.057 ns) and the delay's 0.471 ns (0.056 ns), and the
       double-precision models give 0.335 and 0.537 ns, so the cause is the equalized path
       (its timing lock point, below), not the RTL. At 10 dB the point passes (offset
       0.078 ns and delay 0.481 ns, standard errors 0.213 ns, 597 epochs from six runs).
   * - ``rx_eq_harm``, ``rx_eq_harm_rates``
     - Without an echo, with no track started and the gain at zero, the mean ToA moves by
       +0.672 ns at 10 dB and +0.579 ns at 20 dB at 2.5 MBd (limits 0.128 and 0.114 ns),
       and at 1.25 MBd in ``rx_eq_harm_rates``, in the block and the model alike. The RMS
       ratio is 0.983 and 0.970. The cause is the timing loop's lock point (below).
   * - ``rx_eq_converge``, ``rx_eq_converge_6db_0``, ``rx_eq_converge_6db_m20``
     - 6 of 48 channels reach 20 dB below the echo within 5,000 adapted symbols. Residuals
       are -30.7 to -18.4 dB at 20 dB, -22.6 to -13.9 dB at 10 dB and -16.5 to 0 dB at
       6 dB, the block within 0.8 dB of the model (2.7 dB at 6 dB). Judged alone, at 6 dB
       channel 0's search has not found its echo at 1.5 symbols after 5,000 adapted symbols
       at the nominal level and 20 dB below it, and 20 dB below it channels 2 and 4 end
       with delays 0.027 and 0.025 symbol from the model's.
   * - ``rx_eq_outside``
     - An echo half a symbol late at 270 degrees leaves +1.487 ns against the sizing
       document's stated bias, with a limit of 1.107 ns, and the sizing document states no
       bias for the 14-symbol cases, so they cannot be judged.
   * - ``rx_eq_two_echoes``
     - With echoes of 0.1 and 0.05, the search needs nine windows to find the stronger echo,
       and the channel, settled before it, leaves settled when its track starts.
   * - ``eq_large_acq_1m25``, ``eq_large_acq_5m``, ``eq_acq_5m``, ``eq_acq_step1``,
       ``eq_reset_channel``, ``eq_reset_retune``, ``eq_reset_lockloss``, ``eq_reset_block``,
       ``eq_race_reset``, ``eq_race_retune``, ``eq_race_lockloss``, ``eq_race_clear``,
       ``eq_race_write``
     - These compare the block's estimate with the model's at the top level, where the
       model's equalizer runs on the double-precision receiver's own interpolants and locks.
       Its blocks end up to 3 symbols away from the block's (the pipeline alone gives 26 to
       40 cycles), so the amplitude differs by 1 to 2% and the delay by up to 0.13 symbol,
       beyond the tests' tolerances, which were set without a rule of the specification. The
       delay also differs where the blocks align, near an octave of the gain's
       normalization. ``eq_large_acq_1m25`` finds no echo on channel 1 in the block where the
       model tracks one at 1.121 symbols, ``eq_large_acq_5m`` tracks channel 4's echo at
       4.88 symbols where the model finds none, ``eq_acq_5m`` finds no echo on channel 0
       where the model tracks one at 5.125 symbols,
       ``eq_reset_lockloss`` sees one record's slip flag differ after the relock, and
       ``eq_acq_step1`` finds the steps below 4 counted as changes where the step of 4 is
       not. The unit bench, whose block and model share their input, matches every output
       in all its cases.
   * - ``eq_saturation``
     - In the saturation case at 5 MBd, at the read after the delay limit, channel 1's delay
       stands 0.0004 symbol below its 12.5-symbol limit with the echo state tracking, where
       the check wants the limit's word and state. The estimate agrees with the model's.
   * - ``rx_onset_5m_eq_s1124``
     - A 5 MBd onset with the echo and the equalizer on (channel 7, +152.6 kHz, echo 0.1 at
       3.378 symbols) falls 104 symbols into its epoch, so the testbench's limit is the third
       epoch after it. Carrier lock comes 416 symbols after the onset and symbol lock at 492,
       but symbol lock is lost again, and the block's first four records from carrier lock
       on fail their CRC where the model's pass. Its first record with all three locks is in
       the fourth epoch after the onset, where the model's is in the second.

Targets and checks not met
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Acquisition within four epochs at 6 dB
     - Met by every acquisition run of both builds in ``make test`` but
       ``rx_onset_5m_eq_s1124`` (above). The testbench judges the limit by the record's
       completion, 176 symbols after its epoch's on-time point, before the onset plus four
       epoch periods, which for an onset early in its epoch is the third epoch after it.
       ``make rx-onset-5m-sweep`` (1,000 onsets at 5 MBd in each form, outside CI) gave no
       late onset without the echo and two with it, both locked in the fourth epoch after an
       onset early in its epoch. The loop testbench's seed sweep (``make loops-acq-seeds``,
       outside CI) fails one of 31 runs: on seed 25 the 2.5 MBd drift channel's mean phase
       error is 1.23 degrees against its 1.0 degree limit, about two standard deviations of
       that mean over 2,180 symbols. In ``make loops-onset-study`` (outside CI) five of 2,560
       onsets at 1.25 MBd and one at 2.5 MBd lock later than 600 symbols, the latest at 1,447
       symbols, each after a drop (weaknesses below).
   * - Two-way exchange, means against the truth
     - Met on the 5 ns cable and missed on the 500 ns cable with its echo (above). At 5 ns
       and 20 dB the delay's mean is -0.127 ns against a limit of 0.171 ns
       (``make test-twoway_5ns_20db``), a small margin.
   * - Equalizer, no harm, and the mean of the equalized path
     - Missed at 2.5 MBd: with the equalizer on, no echo and the gain held at zero, the mean
       ToA moves by +0.546 ns at 20 dB against three standard errors of 0.165 ns, in the
       block and the model alike (+0.547 ns). The equalized path is then the interpolants
       delayed by three symbols exactly, and the move comes from the timing loop, whose lock
       point depends on its loop delay: its proportional path moves the next strobes by an
       amount correlated with the current Gardner output through the pulse overlap, and the
       three symbols of delay change that correlation. In the model the same move follows
       from a delay of the loop's correction alone without the equalizer (+0.754 ns with the
       stimulus of the probe, in both cases), grows linearly with the proportional gain,
       changes sign with the symbol rate (-0.11 to -0.18 ns at 1.25 MBd) and does not
       depend on the rate or carrier offset or on noise. The same shift sits in the mean of
       every equalized channel, so it also moves the echo-removal means against the truth
       and the two-way exchange with the equalizer on. Giving the timing loop the same
       delay on both paths removes the move in the model (0.000 +- 0.001 ns), but changes
       the lock point of every channel with the equalizer off. Feeding the loop the
       undelayed Gardner error plus the delayed difference of the two paths' errors, which
       is zero while the gain is zero, would not, but needs a second Gardner product per
       channel. Neither was built.
   * - Equalizer, convergence at 6 dB
     - The search and tracking reach 20 dB below the echo within 5,000 adapted symbols at 20
       dB in every study run, at 10 dB in 17 of 20 and at 6 dB in 11 of 20 (worst -11.2
       dB, ``make eq-study``). At 6 dB even an ideal least-squares estimate of gain and delay
       from the about 2,800 symbols left after the search averages -21.5 dB with a 95th
       percentile of -17.3 dB, so the target is out of reach of any estimator in that time.
   * - Equalizer at the ends of its range and beyond them
     - An echo at exactly 1.0 symbol is tracked with its delay held at the limit and leaves
       +1.34 ns and -0.80 ns of ToA bias in the study. An echo at 0.5 symbol is made worse
       by the equalizer (+0.44 ns in phase and +1.16 ns in quadrature, tracked at the 1.0
       limit), and echoes at 0.5 and 14 symbols start and lose tracks again and again (17 and
       8 in 44,500 symbols), so their channels never stay settled. The study proposes
       starting a track only when its start gain clears the floor, which was not built. A
       cable whose double reflection lies under one symbol at the rate in use is outside the
       equalizer's range, and the sizing document gives the bias of such an echo.
   * - CI time
     - A clean-clone run of ``.ci/run`` of commit 632104d on 8 cores passed in 2,115 s (35
       minutes) against the aim of 30 minutes, with the coverage step the longest at 2,115 s
       from its start and the test step at 1,496 s. The tests and the coverage step count
       13,392 CPU seconds between them, so a run held to 2 cores needs at least 112 minutes,
       and more with the proofs and the mutant rows, past the limit of 110 minutes. No whole
       run was timed on 2 cores. The proofs end by k-induction, the simulator runs one
       thread a test, the coverage step compiles at cheaper levels and keeps only the runs
       that reach something the others miss, and the receive, equalizer and two-way runs end
       at their last measured epoch. The rest of the cost is the simulated design itself: the
       two-way runs, the long system runs, whose epochs are set by their targets, and the
       system testbench's coverage build.
   * - Estimate written into a running channel
     - A probe of the equalized ToA runs stopped adaptation on a tracking channel, wrote an
       estimate at the true echo over APB and restarted adaptation. The block's settle count
       then ran one 32-symbol block ahead of the model's (5,158 against 5,126) and its
       amplitude read 2,495.58 against the model's 2,460.23, past the 1% that the run
       allows, so one of the three steps landed in different blocks in the block and the
       model. The cause was not found, and the ToA runs still start from a clear. The
       estimate writes of ``regs_top``, on channels without a signal, match the model, and
       ``eq_race_write`` is among the failing control tests above.
   * - Coverage of the step's own runs
     - The coverage step keeps 36 runs, each of which reaches something that the others
       miss, so a change of the design can lose a line or a cover point of the step more
       easily than before. The step fails when it does. The system testbench's cases are
       inlined by Verilator into one function of about 590,000 lines, which is compiled at
       -O0 together with the per-cycle sampling of the assertions and makes the system runs
       slower under Verilator than they need to be.
   * - Equalizer settle threshold
     - The reset value of ``SEL_EQ_SETTLE`` is 5,000 symbols. The study finds the start
       transient of a track still leaving 0.114 ns of ToA bias at 5,000 symbols and 0.030 ns
       at 12,000, and recommends 12,000.
   * - Timing with an ideal clock
     - ``make synth`` meets 3.0 ns by the synthesis step's layout estimate in both builds
       (small +10.6 ps, large +1.6 ps, from the RTL of commit 61d5578). Timed with an ideal
       clock, unbuffered wires and the 60 ps sign-off uncertainty, 114 endpoints of the small
       build and 129 of the large build fail, worst -375.4 ps on the timing detector's power
       decay in the small build and -373.5 ps on a product of the first input's FFT in the
       large one. Most are products of the shared pipelined multiplier (69 and 101), among
       them the equalizer engine's and the time NCO's edge generators', and 20 and 1 are the
       time NCO's take-back sum, whose layout meets timing. The rest end in the timing
       detector and interpolator, the channelizer's DC estimate, the carrier detector and
       loop, the selector's quality unit and the epoch arithmetic (``doc/flow.rst`` lists them
       per module). None lies on a path that crosses a unit boundary with logic on both
       sides. The whole builds' ideal-clock figures move by 100 to 200 ps between runs after
       small RTL changes. Every unit meets timing after layout (``make pnr``).
   * - Absolute time of arrival
     - A record's ToA carries the timing loop's residual offset on the frame, -0.30 ns with
       the transmitter's tapered pulse and -0.29 ns with the plain root-raised cosine at
       2.5 MBd and 40 dB (``make test-rx_toa_model_pulse``, ``make test-rx_toa_model_rrc``).
       Other symbol rates were not measured after the timing loop's lock-point change. The
       specification states the linear path's delay and leaves this offset to calibration.

Weaknesses
----------

- A unit whose files have not changed since its last layout keeps that layout, from an
  earlier commit (``doc/flow.rst`` gives each unit's commit). Which files belong to a unit
  was found by their names, not from the elaborated design.
- The large equalizer's hold repair is near its limit: in its layout before the crossing
  budgets, after the clock tree 7,069 endpoints were short of hold, the worst by 409 ps at
  the pulse table's ``odd_q``. Its layout took 68 minutes on two cores then and 36 minutes
  on four now. An indexed read of 4,408 of the accumulators' 35,264 bits in ``cbm_eq_sum``
  is about 30% of the unit's gates.
- ``make pnr`` lays out each build unit by unit, because each is far past 40,000 cells,
  and the units are never assembled into one layout. The wires between them are timed only
  through the port budgets, which give no driving cell or load to a unit's ports, so the
  slew and load of those wires are not timed either. The reset synchronizer and the glue
  logic of ``cbm_top`` are not laid out.
- After reset the synthesized netlist's record data holds unknown bits while
  ``rec_tvalid_o`` is low, because the record data registers have no reset
  (``make gate-reset``).
- Symbol lock can toggle on noise alone during a signal gap, because the eye level then sits
  between the lock thresholds, and a strong return can set carrier lock for a few strobes
  before the power average settles.
- The frame sync's level average follows the signal with a time constant of 64 symbols, so
  a step in input level moves the effective sync threshold until it has settled.
- The discipline loop's ``third_enable`` is reserved and does nothing, and the timecode's
  leap field is passed to software but not acted on.
- The timing loop's integrator clamp limits the symbol-rate offset to about 29 ppm at an
  8.5-sample half-symbol interval.
- A coefficient RAM access waits for the unit's acknowledge without a time-out. Every unit
  acknowledges within a few cycles.
- The inverted-polarity receive cases cannot force the detected polarity, because the
  carrier loop picks its lock point. Each run logs the polarity it saw.
- The false sync word of ``rx_false_hit`` is the sync word with six symbols inverted, not
  random noise, so it crosses the threshold every time.
- The ToA unit's assertion on token spacing checks a strobe that follows another strobe of
  its channel too closely, but not one that follows a reset token. A strobe within three
  cycles after its channel's reset token would read the fill count before the reset clears
  it. The token spacing of the specification rules this out, and the proof of mutant M39
  relies on that spacing. This was found by reading the RTL and not run.
- One branch of ``cbm_chz_round.sv`` and one of ``cbm_chz_sdf.sv`` are reached only by
  ``sys_random_init`` from its random start values. Without that run these files fall to
  50.0% and 85.7% of branches in ``make coverage``.
- The sequencer's slot grid is set from the channelizer's delay constant. The
  ``c_off_grid`` cover point, which guards a mismatch of the two, cannot be reached in the
  block and is excluded from coverage with that reason.
- On noise alone the carrier loop runs from zero in 1024-strobe trial windows between
  holds of 1024 strobes, so the carrier corrections move on noise half of the time. A
  carrier that starts in a trial window while the loop has walked so far that its power
  stays below the presence test waits for the window's drop, up to 1024 strobes, before it
  passes. At 1.25 MBd with 250-symbol epochs that can leave too little time for lock within
  four epochs. This follows from the rule and was not seen in a run.
- A carrier that the floor holds, because it was already there when the floor was seeded
  and did not lock in the reset's trial, or because it faded in more slowly than the floor
  follows, is released by the next trial, up to 1024 held strobes after the drop, which
  can be more than four epochs after its onset. A noise level that rises 2.5 times while a
  signal is present passes the presence test again after every drop, so the floor never
  learns the new level and the loop keeps cycling through windows. A carrier that returns
  within 1024 strobes of losing lock is acquired from the state the loop reached on the
  noise.
- No run reaches a trial that follows the drop of a window opened by a power step (a
  signal that passes and goes away before lock), and no cover point watches for it.
- Of the signal onset tests, only ``rx_onset_1m25`` and ``rx_fade_in`` fail on the block
  before the trial rule. ``rx_onset_2m5_p0`` to ``_p6`` and ``rx_onset_sweep_s40`` to ``_s47``
  pass on both, although failures of the same kind were reported at about one in 64 onsets,
  and the onset case of ``rx_onset_1m25`` fails there only with seed 116 of 56 seeds tried.
  Lock margins at the four-epoch limit are thin: one of the 64 sweep onsets locks in the last
  allowed epoch.
- In 1.9% to 3.1% of onsets, noise passes the presence test in the reset's trial window
  before the carrier starts, because the floor is seeded from a single 16-strobe mean and
  stands still while the loop is released. The loop then walks on noise until the carrier
  arrives, and the carrier's own step cannot pass again in that window, so it is acquired
  from the walked state or after the window's drop. Three of the six late onsets of ``make
  loops-onset-study`` were of this kind. The other three, at 1.25 MBd, did not lock within
  1024 strobes of their own pass and locked after the drop, up to 1,447 symbols after the
  onset. No test in CI runs onsets at 1.25 or 2.5 MBd in numbers that show either.
- The quarter-cycle turn clears the carrier lock average on noise alone about once in
  1,350 strobes, which lifts the level's mean on noise to +0.012. The bound of the loops
  specification covers it, and ``make loops-lock-noise`` measures it.
- A false candidate stronger than the real sync word holds a channel in the candidate
  state for up to L + W strobes, so a weaker real sync word outside its window can be lost
  for up to about two epochs.
- The pulse table has no reset value. Enabling the transmitter before software has written
  it drives unknown values through the shaper in simulation, where assertions fire.
- The transmitter's pulse is the root-raised cosine under a Hann taper over eight symbols,
  not the plain root-raised cosine, because truncation alone misses the waveform target at
  5 MBd. After the receiver's plain matched filter it leaves about -27 dB (roll-off 0.25)
  and -31 dB (0.35) of intersymbol interference. The table holds half a symmetric pulse, so
  software can load only symmetric pulses.
- The transmitter's targets are specified at a gain of 1.0 or below. With the specified
  pulse even the largest gain does not saturate the output, so the saturation test loads a
  flat pulse. Emission is measured in plain 10.42 MHz bands, not through the channelizer's
  own response.
- A transmitter soft reset in the same cycle as an epoch tick is not tested.
- A retimed unit matches its RTL only after ``rst_ni`` has been low over three clock edges.
  The block's reset synchronizer gives its units that as long as ``rst_ni`` is low over at
  least one edge, which the specification states as the minimum reset.
- The ToA change-of-mean checks pass on both builds, but with eight runs per point a
  channel without a real difference fails them about 1% of the time. In one intermediate
  tree the large build's channel 3 failed at 0.017 ns against a limit of 0.016 ns. The
  floor of the timing correction in the interpolation step (``W`` in the loop
  specification) biases the block against the model's exact step by about 0.009 ns at
  10 dB. Rounding it removed that bias but moved the first clear of the carrier restart
  test (``kill_carrier_restart``), so the floor was kept.
- Under symbol lock the timing loop's own power average spans 256 strobes, so it follows a
  step of the input level 16 times more slowly than before, and after its first 1,024
  strobes the loop tracks at half its gain words. No test steps the level or the delay
  while a channel is locked.
- The equalized stream of a channel on the undelayed path is the interpolator's stream
  passed through the equalizer's per-slot select in the same cycle. Only that select lies
  between the interpolator's stage-10 registers and the Gardner detector's subtraction, and
  the two crossings carry port budgets that add up to the cycle (``flow/unit.sdc``), which
  the units' sign-off checks on each side. The assembled path is timed only by ``make
  synth``.
- The structural pass that found the paths between units with logic on both sides
  (``doc/flow.rst``) was run by hand and is not one of the project's make targets, so
  nothing checks that a later RTL change adds no such path. Its per-bit budgets name bit
  positions of ``interp_token_t`` that a change of the type would move.
- A loop jam adds the increment in force two cycles before its add stage, so a change of
  the loop word in those two cycles puts the jam's step off by that change. The loop word
  does not change at a jam unless a preload falls there. Found by reading the RTL.
- The loss case of ``sys_held_updates`` does not reach a used marker of the newly taken
  reference while the lost one's update is held, so two updates held across a loss are
  checked only in the selector's unit bench (``refsel_held_loss``).
- ``eq_unit_table_reset``, a reset 0.5 ns before an edge while a slope write waits on the
  equalizer engine's table reads, passes on the tree before the reset change as well,
  because that tree's table cleared its own access state asynchronously and hid the race.
  It guards the engine's registers, which take the reset at an edge now. The same change of
  the applied ``ON`` bits in ``cbm_eq_control`` was reasoned and is not tested.
- The behavioural macro model flags a request input that changes inside its window around
  an edge, but does not corrupt the memory, so a test sees the hazard by the flag alone.
- The ToA unit's history RAM in the large build is driven by registers on the asynchronous
  reset. Its contents are not kept through a reset, and after one the window restarts and
  ignores the words it reads, so a reset inside a write does not matter there.
- At a steady half-symbol interval below 2.0 samples, outside the specified range, the
  equalizer drops a fraction 1 - T/2 of the interpolants (``eq_unit_hold``). A single short
  interval is held without a drop, but no test drives isolated short intervals.
- The units that synthesis does not retime are proved equal to their RTL in one step, with
  the registers matched freely from power-up, and the retimed ones from reset. The
  equivalence step does not check the control of clock gates or crossings
  (``doc/flow.rst``).
- The equalizer keeps its state in flops, about 93 kbit in the large build (taps and
  reference rows in two banks, accumulators in two banks, search sums), more area than
  the whole small build before it. A RAM would need a write mask or free port cycles that
  the token schedule does not have.
- In the receive testbenches the model's equalizer runs on the double-precision
  receiver's own interpolants and locks, so its blocks can end a few symbols away from the
  block's, and estimates compared between them differ by 1 to 2% in the amplitude. Frames
  and records are compared exactly, and the unit bench, whose block and model share their
  input, compares every output.
- The delay step is normalized by the largest power of two not above the gain's power, so
  it halves or doubles where that power crosses an octave, and block and model can take
  different steps near such a crossing. The table rule jumps by up to 1.2e-3 of the gain
  where the nearest point changes.
- The search decides its peak and detection on sums scaled to 14 significant bits, so a
  detection within that precision of the threshold can differ from one on exact sums. The
  model scales the same way.
- The engine's 55-bit sums are plain adders without retiming, so the engine keeps little
  margin with an ideal clock (worst -132.7 ps of the 200 ps synthesis uncertainty when
  synthesized alone).
- The equalizer's study receiver leaves out carrier recovery with its offset, the ADC and
  the matched filter's rounding, and its decisions use the true carrier phase.
- A tracking estimate written while ``ON`` is off on the equalized path, and a track that
  starts at lag 2 or 25, are not tested.
- A window detects when its peak's power times 2^12 is at least the threshold times the
  noise, so an input of exact zeros detects with both at zero and starts a track with a
  zero gain, which never ends because its power is not below the floor's zero either. Any
  noise prevents it, and no real input is exactly zero (``eq_unit_zero_input``).
- The first estimate access after the block reset waits for the channels' first tokens,
  so it takes up to 41 cycles where every later access takes at most 33.
