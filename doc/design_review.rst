Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through the plan and recomputed its budgets. Rows 11 to 15 are five further
cases raised against the plan after design work had started. Rows 16 to 23 come from the
review of the transmit path, frame lock by confirmation and the lock detectors on noise,
which was held before that work was designed. Rows 24 to 28 come from the review of the
equalizer's first plan, a linear canceller on the interpolants with its cursor fixed, and
rows 29 to 33 from the review of the revised plan, in which the taps are tied to one echo's
gain and delay. Every row below is a fault that was shown with a failing case, together
with the fix now in the design and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 10,000 epochs per second the 10-bit index wraps ten times a second. Taking
       seconds + index x period puts epoch 1,500 102.4 ms early on every channel alike,
       so outlier rejection passes it and the loop sees a step at every wrap.
     - high
     - The epoch period divides one second. Before TIME_VALID n is known only at 1024
       epochs per second or fewer, or at the start-of-second epoch. After it, n is chosen
       from local time and must agree with the index modulo 1024, or the marker is dropped
       and counted.
     - ``sys_index_wrap_20k`` and ``sys_index_wrap_10k`` across the index wrap after the jam; ``sys_switch`` (a wrong index counted once)
   * - 2
     - Two channels detect the same epoch. The first is served, jams local time, and the
       second is then converted from pre-jam stamps and marked valid. Converting with the
       increment in force at service time also makes one channel's ToA depend on the
       other channels' queue traffic.
     - high
     - The detection snapshot holds the frame stamp, the increment, the epoch count and the
       jam count, and the ToA is converted from it alone. A jam inside the window makes the
       ToA invalid. Records leave the epoch unit a fixed time after their last CRC symbol.
     - ``sys_jam`` (two channels on one master through the first jam); ``rx_isolation`` (a channel's records bit for bit with other traffic changed)
   * - 3
     - With the increment settled above nominal, an edge late in its cycle gives a code
       above 65,535 that wraps to zero, so the converter fires a cycle early.
     - high
     - The code saturates at 0xFFFF and an assertion watches it. The rebuilt edge is then
       early by at most one code step plus the increment's excess over nominal.
     - ``nco_edges`` and ``sys_saturation`` (increment above nominal, edge late in its cycle); the bound is one code step plus the increment's excess, as the time NCO section states
   * - 4
     - Only epoch markers reached the selector, so a reference failing three CRCs in four
       looked perfect and kept being lost and retaken.
     - medium
     - Every record's CRC result, lock flags and Es/N0 feed the quality tracker, and only
       markers update offsets and the loop.
     - ``sys_crc_bad``
   * - 5
     - At 5 MBd the half-symbol interval is 2.083 samples, below a 2.1 minimum, so the top
       symbol rate could not be configured.
     - high
     - The interval register and every limit cover 2.0 to 8.5 samples.
     - ``rx_acq_5m`` and ``rx_acq_1m25``
   * - 6
     - The first jam moves local time by decades. Every pending edge is then in the past,
       so the outputs stop or burst and an armed commit never lands.
     - high
     - No strobe in the jam cycle. Every edge generator re-seeds to the next whole second
       of the new time, TIME_VALID is set there, and a commit armed across the jam lands on
       the first epoch tick after it.
     - ``sys_jam``
   * - 7
     - A channel reset ten symbols into a sync word leaves a correlator that still peaks
       and sums that hold reset values, so a valid-looking ToA far off can jam local time.
     - high
     - Detection needs 64 symbols since the channel's reset, a valid ToA needs 64 strobes
       since reset with symbol lock held, and the jam needs two agreeing markers from one
       channel.
     - ``frame_chain`` (reset inside a sync word), ``sys_sync_reset`` and ``rx_chreset``
   * - 8
     - A 16-bit sample history leaves too few fraction bits, and rounding the DC stage alone
       uses the whole 12 dB channelizer budget.
     - high
     - The history keeps one headroom bit and four fraction bits (20 bits) and the budget is
       split by stage.
     - ``chz_tone_fs``, ``chz_tone_m40`` and ``chz_noise`` (``make chz-report``); the channelizer's word-length sweep
   * - 9
     - The ToA target needs millions of cycles per point and a settled 0.1 Hz loop tens of
       thousands of epochs, far past the test budget.
     - medium
     - Long measurements are split into seeded runs side by side, the loop's own testbench
       issues epochs back to back, and switch and holdover tests start from a preloaded
       frequency. The test plan keeps a cycle budget.
     - the cycle-budget tables of the receive and system test plans; the CI run time
   * - 10
     - The time accumulator's fraction add, nanosecond add, wrap compare, subtract and
       seconds increment form a one-cycle recurrence of about 5.9 ns.
     - high
     - Carry-select nanosecond candidates beside the fraction add, a registered seconds
       increment, and edge generators that compare against predicted time.
     - ``make synth`` at 3.0 ns at the slow corner: met by the layout estimate, and no endpoint of ``cbm_nco`` fails with an ideal clock at the sign-off uncertainty (others do, see the known issues)
   * - 11
     - A reference lost for 100 s in holdover returns 100 ns off. A build-out that keeps
       the loop's phase error continuous absorbs the 100 ns and keeps it forever.
     - high
     - After every takeover the build-out ramps to zero at a programmed, bounded rate, so
       the switch stays hitless and the loop then removes the error.
     - ``sys_buildout``
   * - 12
     - After a long holdover local time has drifted by more than half an epoch, so the
       epoch nearest the ToA disagrees with the index on every marker and the block never
       leaves holdover.
     - high
     - Among the values of n that agree with the index modulo 1024, the one that puts the
       master time nearest the ToA is taken, and a marker more than half a period from that
       epoch is counted but not dropped. This tolerates drift up to half of 1024 epochs.
     - ``sys_drift_half_epoch``
   * - 13
     - Outliers were judged against the reference alone. A reference shifted by
       interference made every good channel an outlier, and in holdover a stale reference
       offset rejected every channel.
     - high
     - Every marker, the reference's included, is tested against its own channel's recent
       offsets, and channels are compared only with other live channels.
     - ``sys_outlier_ref`` and ``sys_outlier_holdover``
   * - 14
     - The loop update ran a fixed time after sync detection, but the CRC ends 112 symbols
       later, which at 1.25 MBd is longer than a whole epoch at 5 MBd.
     - medium
     - The fixed latency starts at the reference's last CRC symbol and is longer than the
       worst queue wait.
     - ``frame_epoch_queue`` (records leave a fixed 4,096 cycles after the last CRC symbol, beyond the worst queue wait); ``rx_acq_1m25`` and ``rx_acq_5m``
   * - 15
     - A retune while a channel's completed request waits in the shared queue had no
       defined outcome, and either natural reading broke isolation or let the old carrier
       update the new one's history.
     - medium
     - A request whose CRC finished before the reset token is always delivered, unfinished
       frames are discarded, and records carry a generation count that the selector checks.
     - ``sys_retune_pending``
   * - 16
     - Frame lock waited for a frame with a passing CRC. At 6 dB about 35% of the frames
       decoded with both loops locked fail their CRC, so acquisition within four epochs was
       a matter of chance on some channels.
     - high
     - A detection in hunt is a candidate. It locks on its own passing CRC or on the next
       sync word inside its window one epoch later, a stronger detection outside the window
       replaces it, and a candidate with neither returns to hunt. No epoch marker is issued
       without a valid CRC.
     - ``frame_sync_rules``, ``frame_sync_edges``, ``frame_sync_rates``, ``rx_crc_bad``
       (every CRC wrong: lock, counted errors, no marker, no jam), ``rx_false_hit_crc`` and
       ``rx_false_hit_crc_far`` (lock on the real word's confirmation, never on the false
       hit), ``rx_false_hit``, ``rx_level_*``
   * - 17
     - A pulse starts six symbols before its center, but the frame was latched at the tick
       of its own epoch, so its first samples ran without their leading symbols or on old
       registers. With a negative offset the on-time point fell in the previous epoch and
       the timecode named the wrong epoch.
     - high
     - The framer runs one epoch ahead. Tick e latches the frame whose on-time point is tick
       e+1 plus the offset, the frame is named by tick e+1, and the offset is bounded to less
       than half an epoch.
     - ``tx_unit_offset_zero``, ``tx_unit_offset_neg``, ``tx_unit_offset_pos`` and
       ``tx_unit_offset_clamp`` at 1.25 MBd with 250-symbol epochs, first frame after enable
       and after a jam decoded whole and named by its tick; ``tx_offset_*``
   * - 18
     - A block's own carrier, looped back or relayed, ranked best and was taken as
       reference. Its offset moves with local time, so the loop held a stale frequency while
       reporting lock and later rejected the true master as an outlier.
     - high
     - Each channel has a reference-enable bit, set at reset. While the transmitter is
       enabled the selector never takes a channel whose reference ID equals the transmit
       reference ID, and a reference that stops qualifying is treated as lost.
     - ``sys_own_carrier``, ``sys_tx_own_loop`` (the block's own carrier looped into a
       channel beside the master's, never selected, local time following the master through
       a 1e-9 frequency step)
   * - 19
     - After a jam the epoch tick waited for the next whole second, so commits and the
       transmitter stopped for up to one second.
     - medium
     - The epoch tick resumes at the first epoch boundary of the new time. PPS, 10 MHz, the
       programmable output and TIME_VALID keep the whole second.
     - ``nco_edges``, ``sys_switch`` (an armed commit lands within one epoch),
       ``sys_transmit_jam``, ``sys_tx_jam``
   * - 20
     - Linear interpolation needs two table points per term, so twelve terms needed 24 reads
       per sample from a one-port table, and a product per term for its argument.
     - medium
     - Each table word holds a point and its slope, and the argument is formed once per
       sample and stepped by whole symbols. The argument keeps at least 20 fraction bits of
       a symbol and the reciprocal at least 24 significant bits.
     - ``tx_sweep`` (word-length sweep), ``tx_wave_*`` and ``tx_unit_wave_*`` at 1.25, 2.5
       and 5 MBd with both roll-offs
   * - 21
     - With the frequency-locked aid free on noise its estimate could sit far from zero
       when a carrier started and alias past the detector's range at 1.25 MBd. A 64-symbol
       lock average with a 0.4 threshold false-asserted about 3e-6 per decision on noise.
     - medium
     - Carrier lock averages 128 strobes and symbol lock 64 transitions of a metric with
       zero mean on noise, each with a stated false-assert probability below 1e-9 per
       decision. The carrier loop is held at zero while no signal is present and released
       from zero when the channel's power steps above its floor, or for a trial after 1024
       held strobes, so a new carrier is acquired from zero and none stays held for good.
     - ``loops-lock-noise``, ``rx_noise_onset`` and ``rx_noise_onset_m20db`` (20 epochs of
       noise, no lock flag, then onset at +200 and -200 kHz), ``loops_acq_*``,
       ``rx_onset_*`` and ``rx_fade_in`` (onsets within the reset's trial and a slow fade-in),
       ``kill_carrier_*``
   * - 22
     - The pin delay was given in nominal cycles, but at a 5 ppm steered increment 90 cycles
       differ by 1.35 ps, which does not cancel in the two-way offset.
     - low
     - The on-time point at the pins is the scheduled one plus the stated number of cycles
       of the increment in force.
     - ``twoway_steer`` (two-way exchange with the discipline loop's frequency word at a
       steered value)
   * - 23
     - A disable committed at a tick still sends that epoch and its tails, so a pulse-table
       write accepted as soon as the enable cleared could corrupt a frame already announced
       by its record.
     - low
     - The pulse table accepts APB only while the transmitter is idle (disabled and
       ``tx_on_o`` low), else PSLVERR.
     - ``regs_unit_small``, ``regs_top``, ``sys_tx_table`` (writes in every phase of a
       disable)
   * - 24
     - On a clean channel with correct timing and zero taps, the interpolant half a symbol
       before the cursor holds 0.63 of the current symbol and noise correlated with the
       cursor's, so a linear canceller on the interpolants whitens noise and trades gain for
       delay. In double precision at 20 dB its first tap reached -0.10 after 40,000 symbols
       and moved the Gardner null by -17 ns. A canceller on past decisions alone leaves the
       echo of the current and next symbols, about 4.5 ns of bias for an echo of 0.1 three
       symbols late at 2.5 MBd.
     - high
     - The equalizer subtracts an echo rebuilt from decisions at every half-symbol point with
       a look-ahead of three symbols, its taps tied to one complex gain and one delay through
       the channel's composite pulse, and adapts against the direct wave rebuilt from the
       same decisions. The carrier loop stays on the undelayed path. Free taps at
       half-symbol lags, built first, were too poorly conditioned in the roll-off band to
       meet the targets and were replaced.
     - ``rx_eq_harm`` (40,000 adapted symbols at 10 and 20 dB, no track started),
       ``rx_eq_echo`` (1.5, 2.5 and 4 symbols at four phases, 1 us at 5 MBd, against the
       truth), the double-precision study ``make eq-study``
   * - 25
     - The update was written with the sign that climbs the error, so with an echo the tap
       error grew by (1 + mu) a symbol and saturated within about 1,200 symbols. A model
       that followed the same equations would have matched the block while both diverged.
     - medium
     - The gain, delay and amplitude updates are stated with the descent sign for
       y = x - sum h d, and the convergence target is judged against the test channel's
       true echo.
     - ``rx_eq_converge`` (from a clear at 6, 10 and 20 dB and two input levels, the
       residual and the estimated gain and delay against the true echo, not against the
       model)
   * - 26
     - The equalizer is switched on for the current reference after the jam. Kept, its
       unsettled ToA slides by the echo's bias into the loop. Dropped and retaken through
       build-out, the bias stays in local time for good. With restored taps and adapt off,
       a lock-loss clear made the channel eligible at once with the full bias.
     - medium
     - A settle count of symbols since the channel's last equalizer change gates
       eligibility while the equalizer is on. A change on the reference puts the loop into
       holdover, and the same channel is resumed without build-out once settled. The
       selector uses a marker of such a channel only when its record says settled.
     - ``sys_eq_reference``, ``sys_eq_restore``, the selector bench's ``refsel_eq_*``
       cases, ``eq_reset_lockloss``
   * - 27
     - At 5 MBd on-time outputs are four tokens apart. An output on two tokens left only two
       for its update, which needed 48 multipliers, and squeezing it into fewer pushed the
       update across the next output, which then used half-updated taps.
     - medium
     - The decisions are +1 or -1, so an output and its error are signed sums of taps with
       no product, formed in the compute token and accumulated in the update token. The
       products of the adaptation run once per block of 32 symbols on one shared engine,
       and a channel takes its new taps at its next block boundary.
     - ``eq_unit_track_5m`` and ``eq_unit_track_8`` (5 MBd, eight channels, against the
       model), the equalizer's mutant rows
   * - 28
     - A tap write, a clear or a commit landing between the two tokens of one output
       computed that output with half the old taps and half the new, which neither tap set
       gives and a transaction-level model cannot place.
     - low
     - Every control change, clear and estimate write takes effect at a boundary, the start
       of a channel token that is not an update token, in the block and the model alike.
     - ``eq_unit_race``, ``eq_unit_adapt_off``, ``eq_commit``, ``regs_top`` (estimate
       window, clear and commit)
   * - 29
     - Echo taps over tau plus and minus W with a look-ahead of three symbols cap W at three.
       An echo four symbols late at 2.5 MBd, roll-off 0.25, then keeps its tail at the
       half-symbol lags next to the direct pulse, which the Gardner detector reads: 3.1 ns
       of ToA bias, where the same echo uncancelled leaves none. The residual-power target
       does not see it.
     - high
     - The echo taps run from the newest decision to W symbols past tau, so the part of the
       echo ahead of tau is cancelled up to the look-ahead. W is chosen by the ToA bias it
       leaves, and the pulse table spans every lag that the taps use.
     - ``rx_eq_echo`` and ``rx_eq_echo_wide`` (1.5, 2.5, 4 and 5 symbols, 1 us at 5 MBd,
       four phases, both roll-offs, against the truth), ``rx_eq_edge``, the study's bias
       against delay in ``make eq-study``
   * - 30
     - A direct rebuild over only three symbols each side leaves the direct pulse's own tail
       (0.041 of the amplitude at 3.5 symbols) in the error, so the search starts a phantom
       echo on a clean channel and moves its ToA by -1.9 ns. On a clean channel at 5 MBd the
       search repeats 5,000 times a second, so even a false-alarm probability of 1e-6 per
       search starts a track every 200 s, and nothing ends it.
     - high
     - The reference rows cover every lag that the accumulators use. A track starts only
       after two consecutive detections at the same lag within one, the false-start rate
       is stated per hour at 6 dB and 5 MBd, a track whose gain stays below a floor for a
       stated number of blocks returns to no echo, and the delay's step is frozen below
       that floor.
     - ``rx_eq_harm`` and ``rx_eq_harm_rates`` (no track on a clean channel),
       ``eq_unit_clean``, ``eq_unit_false_start`` and ``eq_false_start`` (a written false
       start decays to no echo), the false-start rate in ``make eq-study``
   * - 31
     - Switching the equalizer on or off in mid-run moves the soft symbols, strobes and ToA
       sums from the interpolants to the outputs L symbols later, so strobes would repeat or
       go missing, a 64-strobe fit would be off while still flagged valid, and the flywheel
       would count three symbols off.
     - medium
     - The move to the equalized path leaves a gap of 2L interpolants with no output, never
       a repeat or drop, strobes keep their own positions, and switching off keeps the
       delayed path with a zero gain until the next reset or retune.
     - ``eq_commit`` (commits of on and off at eight symbols of an epoch, frames, ToA
       validity and values against the model), ``eq_unit_off``, ``eq_unit_zero``
   * - 32
     - A channel's block ends and its update waits in the shared engine. A retune then
       resets the channel, and the late update writes the old carrier's echo into the
       retuned channel, which the next search tracks. A lock-loss clear, the clear command
       and an estimate written after an adapt-off meet the same race, and taps that change
       when the engine finishes make a channel's outputs depend on the other channels'
       queue.
     - medium
     - Updates are formed into a second tap bank that the channel takes at its next block
       boundary. Every request carries the channel's clear generation and a stale result is
       dropped. An adapt-off takes effect at a block boundary with no update pending.
     - ``eq_race_*`` (retune, reset, lock loss, clear and estimate write at each channel's
       own phase of a pending update, against the model), ``eq_unit_race``,
       ``eq_unit_adapt_off``, ``eq_isolation`` and ``eq_large_isolation`` (every other
       channel adapting on other echoes, bit-identical records)
   * - 33
     - The two-way target covers cables of 5 to 500 ns, whose double reflection lies 10 ns
       to 1 us late, but echoes under one symbol are outside the delay's range. An echo of
       0.1 half a symbol late biases the ToA by up to 12.6 ns with a sign set by the carrier
       phase, which differs between the two bins of an exchange.
     - medium
     - No target is eased. The specification states the bias of an uncancelled echo under
       one symbol against delay and phase, and the known issues list the cables whose double
       reflection is under one symbol at the rate in use as outside the equalizer's range.
     - ``rx_eq_outside`` (half a symbol and 14 symbols, stable, the stated bias), the
       study's bias table in ``make eq-study``
