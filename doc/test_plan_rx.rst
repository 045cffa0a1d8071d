Receive tests
-------------

The receive tests drive ``cbm_top`` through its ports with modelled master carriers and
compare every epoch record with the transmitted frames and with a double-precision reference
model that receives the same ADC samples and the same settings. The testbench ``tb_rx``
(``dv/rx``) holds the APB master and the stream sink of ``dv/common``, one transmitter and
one ADC model per input, and the reference model. The small build is ``tb_rx`` itself
(``NumInputs`` 1, ``NumChannels`` 2), ``tb_rx_large`` instantiates it with 2 and 8, and
``tb_rx_twin`` holds two small builds fed by the same ADC samples, and ``tb_rx_large_twin``
two large builds. A test is selected with
``+CASE`` and ends with a ``N passed, N failed`` line and a non-zero exit on any failure,
protocol fault or its cycle watchdog.

``tb_rx``, ``tb_rx_large`` and ``tb_rx_large_twin`` also build under Verilator 5.052.
``make coverage`` runs only the equalizer's ``eq_saturation`` on ``tb_rx``, at 5 MBd. The
receive cases ``rx_frames``, ``rx_acq_5m``, ``rx_acq_1m25``, ``rx_slip``, ``rx_wrap_5m``,
``rx_chreset``, ``rx_early_access`` and ``rx_retune``, the level, sync threshold and false
hit runs on ``tb_rx``, the three large-build acquisition runs on ``tb_rx_large`` and the two
large retune runs on ``tb_rx_large_twin`` are listed in ``dv/coverage/runs_extra.txt`` and
run by ``make coverage-extra``, because the other runs reach every line, branch and cover
point that they reach. The level, sync threshold, false hit and large-build runs, nineteen
in all, were run once on an earlier tree with ``dv/coverage/run_coverage.py --only``. Each
gave the same count of passed and failed checks as in the simulator, and only
``rx_large_acq_5m`` failed, on the same late channel.

Signal models
^^^^^^^^^^^^^

The transmitter (``dv/common/cbm_tx_model.sv``) builds each carrier's symbols from the
signal format of the interface specification: sync word, timecode, CRC-16 and PN fill, with
the epoch index and seconds derived from the master epoch count. The symbols are shaped by a
unit-energy root-raised-cosine pulse truncated to 8 symbols each side and tabulated at 1/256
symbol. Symbol timing runs on the master time scale, which the testbench maps to its own
time through a rate offset in ppm, a cable delay that drifts in ppm, and an offset that
places the master's epoch 0. The carrier sits at a bin centre plus an offset, and one echo
with its own delay and gain is added. The samples of all carriers on an input are summed
with white Gaussian noise and quantized by the ADC model (``dv/common/cbm_adc_model.sv``:
14 bits, offset binary, clipping with overrange, a valid that can be dropped on chosen
samples, junk data on dropped samples).

The carrier amplitude for a given Es/N0 is sqrt(4 sigma^2 Es/N0 / Ns), where sigma is the
noise RMS per ADC sample and Ns the ADC samples per symbol. Every carrier records the true
on-time point of each epoch, the centre of symbol 0, in master time and in testbench time.
The testbench time of ADC sample n is 3n ns.

A case can replace chosen symbols of one carrier. The testbench then adds the difference
between the edited and the transmitted symbols to that carrier's input, shaped, delayed,
mixed and echoed as the carrier itself is. The pulse of the difference is computed directly
where the transmitter interpolates its table, so an edited symbol is exact only to that
interpolation.

.. list-table:: Default conditions
   :header-rows: 1

   * - Quantity
     - Value
   * - noise RMS
     - 0.05 of full scale
   * - roll-off
     - 0.25
   * - epoch length
     - 250 symbols
   * - carrier offset
     - +-200 kHz, sign alternating over channels
   * - symbol-rate offset
     - +-5 ppm, sign alternating over channels
   * - cable delay and drift
     - 50 to 150 ns, +-0.1 ppm
   * - echo
     - 40 ns, gain 0.05
   * - signal onset
     - at a random symbol of the epoch before the master's epoch 0

Channel c uses input c mod ``NumInputs`` and bin 3 + 4 floor(c / ``NumInputs``).

Reference model
^^^^^^^^^^^^^^^

The model (``dv/common/cbm_refmodel.sv``) follows the equations of the specification in
double precision without their roundings: the channelizer's bank with the stored prototype
(``dv/chz/cases/prototype.hex``) and DC removal, the fine mixer and the 33-tap matched filter
with the programmed words, the interpolation schedule, Lagrange interpolator, Gardner loop
and symbol lock detector of timing recovery, the Costas loop with its frequency-locked aid,
its quarter turn on a negative lock level, its signal presence test, its release at a power step or for a trial, its drop after a
long loss and its lock detector, the power normalization by a power of two, the loop
delays (timing correction from the second token, carrier corrections from the third), frame
sync with its candidate, confirmation and flywheel, the least-squares intercept and the conversion of a position to time. The one
rounding it keeps is that of the normalized detector outputs, which it rounds to the
nearest Q3.12 value with halves up as the specification does, because a rounding there
moves the timing loop's lock point. Its gains,
thresholds and matched-filter words are the specification's recommended settings, and the
testbench writes the same words to the block. The model starts its frame grid with the
sample of frame 0, which is taken as the sample presented two cycles after ``rst_ni`` rises
(the two synchronizer stages).

The sync threshold is a fraction of a full match relative to the channel's measured signal
level (unsigned Q0.16). The testbench programs 0.5 (0x8000) and gives the model the same
word. The cases that test the reset value leave ``CHAN_SYNC`` unwritten, read it back as
0x0304999A and give the model 0x999A. In the same way the level cases leave every loop gain
and lock threshold at its reset value, check each against the register specification and
give the model those values.

Comparison
^^^^^^^^^^

A record arrives with the handshake of its last beat, at the time of the ADC sample on the
bus in that cycle. It is assigned to the epoch whose on-time point precedes its arrival by
at least 170 symbols. For each channel the block must give a record with carrier, symbol and
frame lock within four epochs of signal onset, that is, for an epoch whose record completes
before onset plus four epoch periods. The frame's own CRC does not enter this judgment,
because frame lock can also come from a confirming sync word one epoch after a candidate.
From that epoch on every epoch must have a record with all three locks, and the polarity may
change only with ``slip`` set, exactly where the transmitter inverted the signal. A record
whose CRC passes must carry the transmitted timecode and, after the first epoch, a valid
ToA. A CRC failure is allowed only where the model's frame fails as well or was decided
without margin (below).

From the later of the block's and the model's first locked records on, both must have a
record for every epoch with equal lock flags. ``polarity`` is not compared, because each
carrier loop chooses its own lock point, and neither is ``toa_valid`` of that first epoch,
whose 64-strobe window can begin within a strobe of symbol lock.

A soft symbol near zero can be decided differently in fixed point and in double precision.
The model therefore records, for every frame, the smallest magnitude among its 112 timecode
and CRC symbols relative to the frame's mean soft-symbol magnitude. Where that margin is
above 0.2, ``timecode``, ``crc_rx``, ``crc_ok``, ``slip`` and ``toa_valid`` must equal the
model's, so the block's CRC must pass wherever the model's does. The record carries status
bits 6:0 of the timecode only, so the model's other status bits are left out of the
comparison, which matters only for a frame collected from fill symbols. A wrong decision at
6 dB can still lie above the margin, and then the CRC fails in the block and the model with
the same bits. Where the margin is not reached, or the
model has no record, a CRC failure of the block is allowed, and frames that differ from the
model are counted in the log. At 6 dB most frames fall below the margin, at 10 dB a few percent, and at 15 dB and
above none were seen.

Time of arrival
^^^^^^^^^^^^^^^

With the discipline loop disabled local time advances by exactly 3 ns per cycle. Every edge
generator strobes in the first cycle of local time, so the first PPS strobe after reset gives
the testbench time of local time zero, and a ToA converts to testbench time by adding it.
The channel's group delay register holds the nominal delay from an on-time point at the ADC
to the position grid, (16 x 16 + 255.5 - 15) x 3 ns = 1,489.5 ns, which the model subtracts
as well. The channelizer's delay is the same in every bin. The error of an epoch is its ToA
less the transmitter's on-time point.

Each ToA run measures the first 25 epochs with a valid ToA in both the block and the model on
every channel from the tenth epoch after onset. An epoch with a CRC failure carries no valid
ToA and is passed over. The run stops once the 25th pair of every channel is in, and at the
latest three epochs beyond that count, and frames are compared with the model up to each
channel's last measured epoch. Eight
seeded runs per Es/N0 point make 200 epochs per channel, on the two channels of the small
build and again on the eight channels of the large build. The runs use a noise RMS of 0.0611
of full scale, which puts the average on-time interpolant power near 2^19.4 at 10 dB and
2^22.6 at 20 dB.

A user calibrates each channel once, through its group delay register, and the target is
measured the same way. ``dv/rx/toa_target.py`` gives the block and the model one constant
per channel each, the mean of their errors over both Es/N0 points with equal weight, and
takes the RMS error about that constant at each point. The target holds when, at each point,
the RMS over all channels of the block is at most 1.25 times the model's. A mean error that
moves with Es/N0 therefore counts against the block, because one group delay cannot remove
it. The script reports every channel's mean error against the transmitter at both points,
and the ratio of the block's RMS error to the modified Cramer-Rao bound of
``dv/rx/mcrb.py``: the bound for a delay common to 64 known symbols, and the bound over the
1 / (2 BL T) = 200 symbols that the timing loop averages at its tracking bandwidth of
0.0025. The ToA takes its positions from the timing loop, so its error can lie below the
64-symbol bound.

The same target requires, for every channel, that the change of the block's mean error from
10 dB to 20 dB equals the model's within three standard errors of their difference. The
standard error is taken from the run means of the block's error less the model's, over the
eight runs at each point, because the epochs of one run are correlated through the loops.
Because each standard error comes from eight run means, a channel whose block and model
move alike still fails this check in about 1% of measurements, and the eight-channel target
in about 7%. A missing result file, an unparsed line, or a channel without 200 epochs at
both points fails the target.

``rx_toa_model_bins`` checks the model alone against the transmitter. Four carriers in bins
3, 7, 11 and 15 of one input run at 10 dB without the echo, whose delay differs by bin, and
each channel's mean error over the records after the tenth must lie within 4 ns of the
on-time point, about three standard errors of a mean over 25 epochs. The means are
0.36, -0.71, 1.26 and 1.03 ns. A model whose timing detectors took the scale of the strobe's own
average fails the check, with means of -5.7 to -7.2 ns.

``rx_delay_bin3`` and ``rx_delay_bin5`` measure the delay of the model's linear path
against the stated one. The transmitter model sends one tapered pulse alone (the frame from
symbol 100 on, less the same frame from symbol 101 on) without noise, and the carrier loop's
gains are zero so that the mixer's phase stays fixed. The energy centroid of the bin samples
and of the matched filter's output, in the time of each frame's stamp, less the pulse's
center must be within 0.1 ns of 721.5 ns and 1,489.5 ns. Both bins give 721.53 ns and
1,489.51 to 1,489.53 ns.

``rx_toa_model_pulse`` and ``rx_toa_model_rrc`` run the transmitter's frames in bin 3 at
40 dB without the echo, the first with the transmitter's tapered pulse and the second with
the untapered root-raised-cosine, and also average the error of every on-time strobe by
its symbol in the frame. Both check the mean ToA error within 4 ns, as above. The mean ToA
error is -0.297 ns with the tapered pulse and -0.282 ns without the taper. The strobe
error averages -0.40 ns over the sync word, -0.32 ns over the timecode and 0.08 ns over the
fill with the tapered pulse, and -0.44, -0.32 and 0.09 ns without the taper. This is the
timing loop's residual offset on the frame that the loops specification describes, and
the same in both directions of the two-way exchange.

ToA results
^^^^^^^^^^^

Measured by ``make test-rx_toa_target`` on the small build. The block and the model share
the loop rules of the specification, so their errors follow each other closely.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Channel (bin)
     - Block RMS
     - Model RMS
     - Ratio
     - Block mean
     - Model mean
     - MCRB, 64 symbols
     - MCRB, 200 symbols
   * - 10 dB
     - 0 (3)
     - 5.46 ns
     - 5.47 ns
     - 0.998
     - 0.32 ns
     - 0.32 ns
     - 6.06 ns
     - 3.43 ns
   * - 10 dB
     - 1 (7)
     - 4.75 ns
     - 4.75 ns
     - 0.999
     - 0.91 ns
     - 0.92 ns
     - 6.06 ns
     - 3.43 ns
   * - 20 dB
     - 0 (3)
     - 1.84 ns
     - 1.84 ns
     - 1.003
     - -0.22 ns
     - -0.22 ns
     - 1.92 ns
     - 1.08 ns
   * - 20 dB
     - 1 (7)
     - 1.58 ns
     - 1.58 ns
     - 0.998
     - 1.28 ns
     - 1.29 ns
     - 1.92 ns
     - 1.08 ns

Over both channels the ratio is 0.999 at 10 dB and 1.001 at 20 dB, within the target of
1.25. The block's error is 1.49 times the bound over the timing loop's 200 symbols at 10 dB
and 1.58 times at 20 dB. From 10 dB to 20 dB the block's mean moves by -0.540 and 0.377 ns
and the model's by -0.536 and 0.365 ns. The differences of -0.004 and 0.011 ns lie within
three standard errors (0.039 and 0.030 ns), so the target passes. The block's mean lies
0.00 to 0.01 ns below the model's at every point.

On the eight channels of the large build, ``make test-rx_toa_large_target`` measures a pooled
block RMS of 5.26 ns against the model's 5.26 ns at 10 dB (ratio 0.999) and 1.83 ns against
1.83 ns at 20 dB (ratio 0.998). The change of the mean passes on every channel, so the target
passes. ``rx_toa_large_ratio`` reads the same runs and judges the ratio alone.

.. list-table::
   :header-rows: 1

   * - Channel (bin)
     - Block mean, 10 dB
     - Model mean, 10 dB
     - Block mean, 20 dB
     - Model mean, 20 dB
     - Change, block less model
     - Three standard errors
   * - 0 (3)
     - 0.33 ns
     - 0.32 ns
     - -0.21 ns
     - -0.21 ns
     - -0.002 ns
     - 0.056 ns
   * - 1 (3)
     - -0.25 ns
     - -0.25 ns
     - -0.03 ns
     - -0.02 ns
     - -0.008 ns
     - 0.053 ns
   * - 2 (7)
     - 1.08 ns
     - 1.09 ns
     - 1.27 ns
     - 1.29 ns
     - -0.011 ns
     - 0.034 ns
   * - 3 (7)
     - 1.62 ns
     - 1.63 ns
     - 1.39 ns
     - 1.38 ns
     - 0.014 ns
     - 0.055 ns
   * - 4 (11)
     - -2.92 ns
     - -2.91 ns
     - -2.38 ns
     - -2.39 ns
     - 0.014 ns
     - 0.054 ns
   * - 5 (11)
     - -2.39 ns
     - -2.40 ns
     - -1.93 ns
     - -1.93 ns
     - -0.004 ns
     - 0.030 ns
   * - 6 (15)
     - -0.76 ns
     - -0.74 ns
     - -0.28 ns
     - -0.27 ns
     - 0.015 ns
     - 0.034 ns
   * - 7 (15)
     - 0.35 ns
     - 0.35 ns
     - -0.30 ns
     - -0.31 ns
     - 0.001 ns
     - 0.034 ns

Every channel's block RMS lies between 4.78 and 5.62 ns at 10 dB and between 1.70 and
2.00 ns at 20 dB, within 2.4% of its model's. The block's mean lies within 0.021 ns of the
model's at every point. Rounding the normalized detector outputs down instead put the
block's mean 0.10 to 0.14 ns below the model's and moved it with Es/N0 by up to 0.033 ns
more, beyond three standard errors on channels 0, 4 and 6.

The mean error depends on the bin through the 40 ns echo, whose phase relative to the direct
path is 2 pi f 40 ns at carrier frequency f. In bins 3 and 15 that phase is near 90 degrees
and the echo adds no delay. In bin 7 it is near -30 degrees and in bin 11 near 210 degrees,
which moves the mean by about +1.7 and -1.7 ns. The model's means follow this at both points.
The error is in the signal and the same for the block and the model, and a channel's group
delay removes it.

Cases
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``rx_model``
     - the models alone, two carriers at 15 dB, 2.5 MBd, offsets +-180 kHz, echo 0.1
     - CRC-16/CMS check value; every frame with a valid CRC carries the transmitted timecode;
       at least four frames per channel; every valid ToA within 100 ns of the on-time point
   * - ``rx_frames``
     - small build, two channels, 15 dB, 2.5 MBd, 8 epochs, eight bursts of three samples
       with valid low
     - acquisition, the block against the transmitted frames and the model, the invalid
       sample counter
   * - ``rx_acq_1m25``, ``rx_acq_2m5``, ``rx_acq_5m``
     - 6 dB at 1.25, 2.5 and 5 MBd, +-200 kHz, +-5 ppm, 6 epochs
     - carrier, symbol and frame lock within four epochs of onset and held after it
   * - ``rx_toa_10db_s1`` to ``_s8``, ``rx_toa_20db_s1`` to ``_s8``
     - 10 and 20 dB, 2.5 MBd, seeds 1 to 8, 25 measured epochs each
     - as ``rx_frames``, 25 ToA pairs per channel written to the build folder
   * - ``rx_toa_target``
     - the sixteen result files
     - 200 epochs per channel and point, block RMS about one constant per channel at most 1.25
       times the model's, and the change of each channel's mean from 10 to 20 dB within three
       standard errors of the model's
   * - ``rx_toa_large_10db_s1`` to ``_s8``, ``rx_toa_large_20db_s1`` to ``_s8``,
       ``rx_toa_large_target``
     - the same on the large build, eight channels over two inputs
     - as ``rx_toa_*`` and ``rx_toa_target``
   * - ``rx_toa_large_ratio``
     - the sixteen result files of the large build
     - the ratio of block RMS to model RMS alone, at most 1.25 at each point
   * - ``rx_toa_model_bins``
     - the model alone, four carriers in bins 3, 7, 11 and 15 at 10 dB, no echo, 36 epochs
     - every channel's mean ToA error from the eleventh record on within 4 ns of the
       transmitter's on-time point
   * - ``rx_delay_bin3``, ``rx_delay_bin5``
     - the model alone, one tapered pulse in bin 3 or 5 without noise, carrier loop gains
       zero
     - delays to the bin and to the position grid within 0.1 ns of 721.5 and 1,489.5 ns
   * - ``rx_toa_model_pulse``, ``rx_toa_model_rrc``
     - the model alone, bin 3 at 40 dB (noise RMS 0.002), no echo, 100 epochs, tapered and
       untapered pulse
     - mean ToA error from the eleventh record on within 4 ns, strobe errors along the
       frame printed
   * - ``rx_slip``
     - 12 dB, the transmitter inverts channel 0 from symbol 200 of an epoch on
     - the next record has ``slip`` and the other polarity, no slip after it, the cycle slip
       counter reads 1
   * - ``rx_wrap_5m``, ``rx_wrap_5m_mid``
     - 5 MBd (interval 2.083 samples), +-5 ppm, 12 dB, 16 epochs, so the interpolation
       fraction crosses every sample boundary; noise RMS 0.05 and 0.0558 of full scale, which
       put the on-time power at 2^20.2 and 2^20.5
     - every epoch after lock decoded, no sync miss, agreement with the model
   * - ``rx_chreset``
     - 12 dB, soft reset of channel 0 thirty symbols into a sync word
     - no record from that sync word from the block or the model, channel 0 locked again
       within four epochs, channel 1 undisturbed
   * - ``rx_retune``
     - 12 dB, a third carrier in bin 11; channel 1 moved to it by a committed route change
     - channel 0 undisturbed, channel 1 on the new reference ID within four epochs
   * - ``rx_isolation``
     - twin build; in the second block channel 1 is routed to bin 11 and soft-reset every
       1.37 epochs
     - channel 0's records bit-identical in both blocks, and correct against the model
   * - ``rx_large``
     - large build, eight channels over two inputs, 15 dB, 6 epochs
     - as ``rx_frames`` on every channel
   * - ``rx_early_access``
     - a window coefficient write whose setup phase is in the first cycle after the
       synchronized reset release
     - the write completes without error and reads back
   * - ``rx_level_m4`` to ``rx_level_p4``
     - 6 dB, 2.5 MBd, the whole input scaled by 2^(k/4) for k = -4 to 4, loop and sync
       registers at reset
     - as ``rx_acq_2m5``, and the reset values read back
   * - ``rx_sync_0db``, ``rx_sync_0db_inv``, ``rx_sync_m20db``, ``rx_sync_m20db_inv``
     - 6 dB, 2.5 MBd, the input at the default level and 20 dB below, ``CHAN_SYNC`` at
       reset, sync word sent normal or inverted
     - as ``rx_acq_2m5``
   * - ``rx_false_hit``
     - 12 dB, channel 0 hunting with both loops locked, a false sync word 100 symbols
       before the sync word of a target epoch
     - that epoch decoded, no record from the false word, agreement with the model
   * - ``rx_false_hit_crc``, ``rx_false_hit_crc_far``
     - as ``rx_false_hit`` with the false word 100 and 200 symbols ahead, and the CRCs of
       the target epoch and the next one inverted
     - the target's record a candidate (frame lock clear, CRC failing), frame lock from the
       next epoch's confirming sync word with its CRC failing, no frame lock before, the
       CRC error counter equal to the failing records, no sync miss, slip or frame lock loss
   * - ``rx_false_hit_crc_flip``
     - as ``rx_false_hit_crc``, with the signal inverted from 50 symbols before the next
       epoch's sync word
     - as ``rx_false_hit_crc``, and the confirming record takes the other polarity with
       ``slip`` clear
   * - ``rx_crc_bad``
     - 15 dB, 2.5 MBd, 2,500-symbol epochs (1 ms), every CRC of both carriers inverted, the
       discipline loop enabled
     - all three locks within four epochs, every record with ``crc_ok`` and ``toa_valid``
       clear, the CRC error counter one higher at every epoch, local time never jammed
   * - ``rx_crc_bad_control``
     - as ``rx_crc_bad`` with the CRCs intact
     - the jam count is at least 1, so the jam checks of ``rx_crc_bad`` can fail
   * - ``rx_noise_onset``, ``rx_noise_onset_m20db``
     - 20 epochs of noise alone at the 6 dB level, then carriers at +200 kHz (channel 0) and
       -200 kHz (channel 1), at the default input level and 20 dB below
     - no lock flag on noise in the status register, read at least once a symbol, in the
       counters, the records and the model; then all three locks within four epochs
   * - ``rx_onset_1m25``
     - one channel, 1.25 MBd, noise RMS 1,800 codes, no echo, a carrier at 6 dB and
       -190 kHz starting 781 symbols after the enable
     - all three locks within four epochs of onset in the block and the model, status
       ``111`` at the end, agreement with the model
   * - ``rx_onset_2m5_p0`` to ``_p6``
     - one channel, 2.5 MBd, no echo, equalizer off, a carrier at 6 dB and -184 kHz
       starting 300 symbols after the enable, carrier phase k/7 cycle in ``_pk``, the same
       noise in all seven
     - as ``rx_onset_1m25``
   * - ``rx_onset_sweep_s40`` to ``_s47``
     - large build, 2.5 MBd, 6 dB, each channel's carrier starting at a random point of the
       first 1,100 symbols after the enable, 150 to 200 kHz of random sign, 64 onsets in all
     - as ``rx_onset_1m25`` on every channel
   * - ``rx_onset_5m_s1000`` to ``_s1110``, ten runs
     - large build, 5 MBd, noise RMS 1,800 codes, no echo, equalizer off, each channel's
       carrier at 6 dB starting at a random point from 250 to 550 symbols after the enable,
       150 to 200 kHz of random sign
     - as ``rx_onset_1m25`` on every channel
   * - ``rx_onset_5m_eq_s1000`` to ``_s1124``, eight runs
     - as ``rx_onset_5m_s*``, with an echo of 0.1 at a random delay of 2 to 4 symbols on
       every carrier and the equalizer on and adapting from the enable
     - as ``rx_onset_1m25`` on every channel, and every record with the equalizer on and
       adapting once locked
   * - ``rx_fade_in``
     - 2.5 MBd, +-200 kHz, both carriers present at the enable with their amplitude rising
       linearly from zero to 6 dB over 3,000 symbols
     - all three locks in the block and the model within four epochs of the end of the
       second trial period after the ramp's end, status ``111`` at the end, agreement with
       the model
   * - ``rx_large_acq_1m25``, ``rx_large_acq_2m5``, ``rx_large_acq_5m``
     - large build, eight channels over two inputs, 6 dB at 1.25, 2.5 and 5 MBd
     - as ``rx_acq_*`` on every channel
   * - ``rx_large_retune``, ``rx_large_retune_commit``
     - two large builds, 15 dB, channel 3 of the first retuned by an armed commit and then
       soft-reset, the route write before the tick or in its commit cycle
     - the other seven channels bit-identical to the second block, correct against the
       model and without counted events, channel 3 locked within four epochs of the
       retune and of the reset

Acquisition and retune cases
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The level cases scale the carriers and the noise together, so the Es/N0 stays at 6 dB while
the input level spans two octaves around the default noise RMS of 0.05 of full scale. The
sync cases keep the programmed gains and leave only ``CHAN_SYNC`` at reset. At 20 dB below
the default level the noise RMS is 0.005 of full scale (41 codes). In the ``_inv`` variants
every symbol of both carriers is inverted from onset. The polarity that the block reports
also depends on the carrier loop's lock point, so each run logs it per channel.

In ``rx_false_hit`` the target epoch is the third after the first epoch that starts after
onset. Every sync word of channel 0 before it is sent with every other symbol inverted, which leaves it no correlation. The channel
therefore still hunts when its loops have locked. In place of the 64 symbols that start 100
symbols before the target's sync word, the target's sync word is sent with symbols 5, 15,
25, 35, 45 and 55 inverted, which is 0.81 of a full match. This crosses the reset threshold
(near 0.62 of a full match at 12 dB), and the collection of its candidate covers the real
sync word. The case requires carrier and symbol lock without frame lock 120 symbols before
the target's sync word. The target epoch must then have a record with all three locks, a
valid CRC and the transmitted timecode, and neither the block nor the model may give a record
for the epoch before it.

The retune cases run two large builds on the same samples, with a ninth carrier in bin 9 of
input 0 that both receive. Only the first block is written after start-up. Shortly before
the first epoch tick (1 ms of local time, the reset ``NCO_EPOCH_PERIOD``) its event counters
are cleared, the route of channel 3 is changed from input 1, bin 7 to input 0, bin 9, and a
commit is armed. The model follows at the commit edge. Channel 3 is soft-reset 30 symbols
into the sync word of the fifth epoch of the new carrier after the retune. It must lock to
the new carrier within four epochs of the retune and again within four epochs of the reset,
with no record from the sync word it was reset in. Its records after the retune are checked
against the transmitted frames only, because the model's reset can fall a token away from
the block's. The other seven channels must pass the
``rx_frames`` checks, their records must equal those of the second block bit for bit from
onset on, and their counts of lock losses, frame lock losses, CRC errors, cycle slips and
sync misses must read zero at the end.

``rx_large_retune_commit`` arms the commit first and then places the route write so that
its setup edge is the commit edge of the first tick. Local time advances by exactly 3 ns
per cycle from the first PPS strobe, which gives the tick cycle. The 10 MHz strobe shares
every whole-millisecond edge with the epoch tick, and the case requires it to be high in the
write's setup cycle. The commit must then copy the previous route. The case checks that the
commit is no longer armed, that the active route (read with ``GLOBAL_CFG_VIEW.ACTIVE``) is
the old one while the shadow holds the new one, and that channel 3's next record carries the
old carrier's frame with the same ``gen``. It then arms a second commit, which retunes the
channel at the second tick, and continues as ``rx_large_retune``.

Frame lock and noise cases
^^^^^^^^^^^^^^^^^^^^^^^^^^

Frame lock follows a candidate's own passing CRC or the next sync word found in its window
one epoch later. The cases below separate the two. A CRC is spoiled by inverting its 16
symbols in the transmitted signal, so the frame still carries the transmitted timecode and
the inverted CRC.

``rx_crc_bad`` runs both carriers with every CRC inverted, at the nominal 2,500-symbol
epoch, so that the epoch number of every marker is known and two agreeing markers would ask
the loop to jam. The testbench enables the discipline loop and sets ``outlier_thresh`` to
100 ns as the system tests do. Each channel's CRC error counter is read just before every
sync word, when none of the channel's records is in flight, and must equal the channel's
failing records so far and step by one from one epoch to the next. At every read and at the
end the jam count must be 0, the time jam interrupt bit and ``GLOBAL_STATUS`` (TIME_VALID and
reference valid) clear, ``time_valid_o`` never high, and ``NCO_TIME_NS`` within 100 ns of 3 ns
per cycle counted from the first PPS strobe. ``rx_crc_bad_control`` is the same run with
the CRCs intact, and the jam must then come.

``rx_false_hit_crc`` places the false word of ``rx_false_hit`` 100 symbols ahead, so that
the target's sync word falls inside the false candidate's collection and replaces it, and
``rx_false_hit_crc_far`` 200 symbols ahead, so that the false candidate's frame completes
with a failing CRC and the target's stronger sync word replaces the waiting candidate. In
both the CRCs of the target and the next epoch are inverted. Only a confirming hit can then
lock the next epoch, whose record must carry all three locks with a failing CRC. The status
register must show frame lock clear ten symbols before the next sync word and set ten
symbols after it. ``rx_false_hit_crc_flip`` inverts the signal 50 symbols before that sync
word, so the confirming hit has the other polarity, which it must take without a slip.

``rx_noise_onset`` starts the carriers 21.5 to 23.5 epochs after the start of the run, with
the noise of the 6 dB cases, and checks that at least 20 epochs pass between the channels'
enable and the first onset (22.27 in ``make test-rx_noise_onset``). Until the first onset
the testbench reads the status register of each channel in turn, at most 4 cycles apart per
channel against a symbol of 133 cycles, so no lock decision of the block is missed. The
lock-loss and frame-lock-loss counters, every record before onset and the model's three
flags on every cycle must show no lock either.
``rx_noise_onset_m20db`` repeats the run with the whole input 20 dB lower.

Signal onset cases
^^^^^^^^^^^^^^^^^^

The onset cases (``dv/rx/rx_cases_onset.svh``) place each carrier's start against the
channels' enable rather than the start of the run. The carriers are planned silent, and once
the enable has been written the first symbol of each is set to the symbol whose centre lies
nearest the wanted number of symbols after it. The onset is therefore exact to half a
symbol, and the log prints it. These onsets fall in the first trial window after the
enable, or in the hold and the trial window that follow it, where the carrier loop has
walked on noise and the floor may or may not have learned the carrier. Each run prints the
model's loop frequency and presence flag at every onset, so that a run shows which of these
states the carrier met.

Lock is judged from the records as in the other acquisition cases. The block and the model
must both give a record with all three locks within four epochs of onset, and the block's
records are then checked against the transmitted frames and the model from the later of the
two first locked records. ``CHAN_STATUS`` must read ``111`` at the end of the run. In
``rx_onset_sweep_s*`` every channel's onset is drawn from the first 1,100 symbols after the
enable and its offset from 150 to 200 kHz of either sign, with the seed of the run, and
the log ends with the count of acquired onsets.

The 5 MBd onset runs (``rx_onset_5m_*``) take the conditions of a fault seen in the field:
250-symbol epochs, noise of 1,800 codes RMS (0.219727 of full scale), and on every channel
of the large build a carrier at 6 dB, 150 to 200 kHz from its bin's centre with either sign,
starting at a point drawn from 250 to 550 symbols after the enable (``+onset_min`` and
``+onset_max``). Without an echo the equalizer stays off. The ``_eq`` runs give every
carrier an echo of 0.1 at a delay drawn from 2 to 4 symbols (``+echo_low`` and
``+echo_high``) and commit each channel's equalizer on and adapting, with the recommended
pulse table, together with the other settings before the enable (``+equalizer``). Their
records must then show the equalizer on, and adapting wherever the carrier and symbol locks
are set. The echo delays are drawn after the onsets, so a seed places the same offsets and
onsets in both forms. With ``+lock_times`` the testbench reads every channel's status every
4 symbols and logs the first carrier and symbol lock after onset in the block and the model.
Both are read at the same moments, so the block's times also hold its pipeline latency,
which the model does not have.

At 250-symbol epochs the limit is the fourth epoch after the one under way at onset when the
onset falls at or after symbol 176 of its epoch, and the third when it falls earlier, since
the fourth epoch's record then completes after onset plus four periods. Each run logs the
onset's place in its epoch and the first locked epochs and the limit counted from that
epoch.

``make rx-onset-5m-sweep`` runs both forms with seeds 1000 to 1124, 1,000 onsets in each,
outside ``make test``, and ``dv/rx/onset_sweep.py`` reports every onset whose first locked
record comes after the limit in the block or the model, the spread of the carrier lock times
and every other failed check. The ``rx_onset_5m_*`` tests repeat the sweep's command for
chosen seeds. They are every seed whose block locked an onset in the fifth epoch after the
one under way at onset or later (seven without the echo and four with it), the seeds where
only the model did so and was latest against its limit (1064 without the echo, two epochs
late, and 1006 and 1109 with it, in the eighth and seventh epoch), and in each form the
first two seeds on which every onset was acquired in time, as controls. Seed 1090 with the
echo also locked in the fifth epoch in the block, but it fails the comparison with the model
on another channel as well (below), so it is not among the tests.

In ``rx_fade_in`` the carriers are present from before the enable with zero amplitude, and
the testbench raises the amplitude once a symbol along a straight line that reaches the 6 dB
amplitude 3,000 symbols after the enable. The floor learns on held strobes and follows so
slow a rise, so no step passes, and the presence rule acquires such a carrier at a trial. A
trial window that begins just before the ramp's end can fail and ends 1024 strobes later,
and the next trial follows 1024 held strobes after that drop. With one ready on-time
strobe per symbol, the deadline is the epoch whose record completes within four epochs of
the ramp's end plus 2,048 symbols. The log also states whether the lock came within four
epochs of the ramp's end, which the rule does not promise.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Result
   * - ``rx_crc_bad``
     - both channels locked at epoch 1 in the block and the model (limits 3 and 2), 8 and 9
       CRC errors counted, one per record, no jam, no reference and no TIME_VALID
   * - ``rx_crc_bad_control``
     - jam count 1, 8 and 9 markers on the two channels
   * - ``rx_false_hit_crc``, ``rx_false_hit_crc_far``, ``rx_false_hit_crc_flip``
     - frame lock at the confirming sync word of the epoch after the target, 2, 3 and 2 CRC
       errors counted (the target, the next epoch and, in the far case, the false word's
       frame), no sync miss, slip or frame lock loss, and in the flipped case polarity 1 at
       the candidate and 0 at the confirmation in the block and the model
   * - ``rx_noise_onset``, ``rx_noise_onset_m20db``
     - 185,579 status reads per channel on noise without a lock flag, no lock flag in the
       model, no lock loss counted, both channels locked at epoch 0 or 1 in the block and the
       model (limit 2)
   * - ``rx_onset_1m25``
     - the model's loop at +311 kHz at onset, still released by the trial after the enable,
       locked at epoch 3 in the block and the model (limit 4)
   * - ``rx_onset_2m5_p0`` to ``_p6``
     - the model's loop at +61 to +62 kHz at onset, locked at epoch 0 or 1 in the block
       and the model (limit 2)
   * - ``rx_onset_sweep_s40`` to ``_s47``
     - 64 of 64 onsets locked within four epochs, 62 of them in a released loop that had
       walked up to 717 kHz, the block one epoch ahead of its limit on 49 channels, two
       ahead on 14 and at the limit on one, the model at its limit on one other
   * - ``rx_onset_5m_s1000`` to ``_s1110``
     - 80 of 80 onsets locked within four epochs in the block and the model, carrier lock at
       most 391 symbols after onset in the block; before the quarter turn the eight seeds
       chosen for late onsets failed, with eleven late records by one or two epochs
   * - ``rx_onset_5m_eq_s1000`` to ``_s1122``, seven runs
     - 56 of 56 onsets locked within four epochs in the block and the model; before the
       quarter turn the five seeds chosen for late onsets failed, with eleven late records,
       the model's up to four epochs late
   * - ``rx_onset_5m_eq_s1124``
     - fails: channel 7's onset falls 104 symbols into its epoch, so the limit is the third
       epoch after it. The block sets carrier lock 416 and symbol lock 492 symbols after
       onset, loses symbol lock again, and gives its first record with all three locks in
       the fourth epoch, while the model locks in the second. The block's first four
       records from carrier lock on fail their CRC where the model's pass.
   * - ``rx_fade_in``
     - both channels locked at epoch 9 in the block and at 9 and 8 in the model, within
       four epochs of the ramp's end (epoch 13) and well before the limit of epoch 21

Onset sweep at 5 MBd
^^^^^^^^^^^^^^^^^^^^

``make rx-onset-5m-sweep`` gave the figures below, 125 runs of eight onsets in each form,
first with the carrier loop and 5 MBd loop words that preceded the quarter turn and then on
the present design. A late record is one after the limit above. The fifth epoch is counted
from the epoch under way at onset, as epoch 0.

.. list-table::
   :header-rows: 1

   * - Carrier loop
     - Form
     - Onsets
     - Late in the block
     - Late in the model
     - Block locked in the fifth epoch or later
     - Carrier lock in the block, median, 99th percentile and largest (symbols after onset)
     - Carrier lock in the model (symbols after onset)
     - CPU (s)
   * - before the quarter turn
     - no echo, equalizer off
     - 1,000
     - 25
     - 34
     - 7
     - 300, 841, 1,293
     - 296, 855, 1,034
     - 1,232
   * - before the quarter turn
     - echo 0.1 at 2 to 4 symbols, equalizer on
     - 1,000
     - 35
     - 35
     - 5
     - 317, 819, 1,020
     - 323, 973, 1,653
     - 2,056
   * - present
     - no echo, equalizer off
     - 1,000
     - 0
     - 0
     - 0
     - 270, 427, 495
     - 268, 404, 473
     - 1,273
   * - present
     - echo 0.1 at 2 to 4 symbols, equalizer on
     - 1,000
     - 2
     - 0
     - 0
     - 278, 418, 517
     - 273, 411, 517
     - 1,722

Before the quarter turn, 117 of the 129 late records came after a carrier lock more than 600
symbols after onset in the same path. Only 11 onsets were late in both the block and the
model, against 49 in the block alone and 58 in the model alone. The model's loop had walked
to between -1,831 and +1,630 kHz on the noise before onset, and the block's loop is not
read. Every onset locked by the eighth epoch counted from the one under way at onset.

With the quarter turn no carrier lock in either path came later than 517 symbols after
onset, and every first locked record came by the fourth epoch after the one under way at
onset. The two late records are those of the block on channel 6 of seed 1014 and channel 7
of seed 1124 with the echo. Their onsets fell 132 and 104 symbols into their epochs, so the
limit was the third epoch after the one under way, and the block's first locked record was
the fourth, after a carrier lock 243 and 416 symbols and a symbol lock 327 and 492 symbols
after onset. In both the block's record before it shows carrier and frame lock without
symbol lock, and the block counts two lock losses. The model locked both in the second.

Every run ended with status ``111`` on every channel. Some runs also failed the comparison
with the model, each on a channel that locked in time, in one of its first two locked
records:

.. list-table::
   :header-rows: 1

   * - Carrier loop
     - Seeds without the echo
     - Seeds with the echo
     - Differences
   * - before the quarter turn
     - 1039, 1042, 1058, 1060, 1061, 1104
     - 1061, 1084, 1090, 1106, 1112, 1115, 1123
     - in eleven runs the block's first locked record fails its CRC where the model decided
       the frame with margin and its CRC passes, and seed 1084 with the echo has the reverse
       on a second channel; seed 1042 without the echo differs in ``slip`` in the block's
       second locked record and seed 1061 in ``slip`` and ``toa_valid`` in its first
   * - present
     - 1033, 1042
     - 1012, 1017, 1079, 1116
     - in five runs a locked record of the block fails its CRC where the model decided the
       frame with margin and its CRC passes, and seed 1012 with the echo also has a frame with
       a different failing CRC on a second channel; seed 1017 differs in ``toa_valid``, and
       so does seed 1079 in its failing record

Cycle budget
^^^^^^^^^^^^

One 250-symbol epoch is 33,333 cycles at 2.5 MBd, 66,667 at 1.25 MBd and 16,667 at 5 MBd,
and a 2,500-symbol epoch at 2.5 MBd is 333,333 cycles. The cycles below are printed by each
run. The wall times are those of the receive tests run two at a time on a shared machine,
so they include contention. The model-only runs print no cycle count. Every run on the
receive benches has a cycle watchdog in ``dv/rx/tests.mk`` of about 1.6 to 2 times its
cycles, so that a run that stalls ends soon.

The ToA runs end at their last measured pair. At that end only ``rx_toa_10db_s1``, which
passes 479 checks, and the large build's 10 dB runs were measured, and their result files
are byte-identical to those of the longer runs. The other ToA runs' cycles and the wall
times of all ToA runs are not given.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time (s)
   * - ``rx_model``
     - not printed
     - 5
   * - ``rx_frames``
     - 377,178
     - 15
   * - ``rx_acq_1m25``
     - 665,559
     - 20
   * - ``rx_acq_2m5``
     - 325,818
     - 10
   * - ``rx_acq_5m``
     - 160,650
     - 10
   * - ``rx_toa_10db_s1``
     - 1,243,838
     - not measured
   * - ``rx_toa_*``, the other 15
     - not measured
     - not measured
   * - ``rx_toa_large_10db_s1`` to ``_s8``
     - 1,254,634 to 1,295,934
     - not measured
   * - ``rx_toa_large_20db_*``, each of 8
     - not measured
     - not measured
   * - ``rx_toa_model_bins``
     - not printed
     - 13
   * - ``rx_delay_bin3``, ``rx_delay_bin5``
     - not printed
     - below 1
   * - ``rx_toa_model_pulse``, ``rx_toa_model_rrc``
     - not printed
     - 10
   * - ``rx_slip``
     - 361,255
     - 15
   * - ``rx_wrap_5m``, ``rx_wrap_5m_mid``
     - 328,940
     - 11 to 14
   * - ``rx_chreset``
     - 452,059
     - 21
   * - ``rx_retune``
     - 478,488
     - 17
   * - ``rx_isolation`` (two blocks)
     - 435,877
     - 29
   * - ``rx_large``
     - 349,392
     - 34
   * - ``rx_early_access``
     - 222
     - 1
   * - ``rx_level_*``, each of 9
     - 321,341
     - 9 to 14
   * - ``rx_sync_*``, each of 4
     - 335,638
     - 9 to 13
   * - ``rx_false_hit``
     - 313,974
     - 11
   * - ``rx_false_hit_crc``, ``rx_false_hit_crc_far``, ``rx_false_hit_crc_flip``
     - 313,982
     - 8 to 11
   * - ``rx_large_acq_1m25``
     - 692,035
     - 46
   * - ``rx_large_acq_2m5``
     - 323,069
     - 21
   * - ``rx_large_acq_5m``
     - 164,826
     - 21
   * - ``rx_large_retune`` (two blocks)
     - 716,842
     - 64
   * - ``rx_large_retune_commit`` (two blocks)
     - 1,050,174
     - 75
   * - ``rx_crc_bad``
     - 3,454,691
     - 61
   * - ``rx_crc_bad_control``
     - 3,454,685
     - 47
   * - ``rx_noise_onset``, ``rx_noise_onset_m20db``
     - 1,025,606
     - 16 to 18
   * - ``rx_onset_1m25``
     - 815,826
     - not measured
   * - ``rx_onset_2m5_p0`` to ``_p6``
     - 337,231
     - not measured
   * - ``rx_onset_sweep_s40`` to ``_s47``
     - 404,028 to 455,926
     - not measured
   * - ``rx_fade_in``
     - 977,190
     - not measured
   * - ``rx_onset_5m_s*``, each of 10
     - 182,150 to 199,505
     - 5 to 6
   * - ``rx_onset_5m_eq_s*``, each of 8
     - 198,996 to 216,084
     - 7 to 9

The onset runs were run four at a time beside other work, so their wall times are not
given. Their CPU times were 28 s for ``rx_onset_1m25``, 15 to 18 s for each of
``rx_onset_2m5_p*``, 25 to 35 s for each of ``rx_onset_sweep_s*`` and 31 s for
``rx_fade_in``. The ``rx_onset_5m_*`` runs were run three at a time, with wall times as
given, and took 9.4 to 11.4 s of CPU each without the echo and 14.4 to 17.2 s with it,
231 s for the eighteen.

The total of the receive tests' cycles and wall times has not been measured since the ToA
runs were shortened.

Equalizer
^^^^^^^^^

The equalizer's receive targets are measured on ``tb_rx_large`` with the cases of
``dv/rx/rx_cases_eq.svh``, registered in ``dv/eq/rx_tests.mk`` and judged by
``dv/eq/eq_target.py``. Every channel of these runs has its pulse table written with the
recommended table of its rate and roll-off before the first commit, and the model loads the
same words. The words come from the model's table function, and every run also prints the
table with ``dv/eq/eq_taps.py`` and requires all 256 points to equal the model's. Every
equalized channel has ``CHAN_EQ_CTRL`` written as on and adapting at the reset steps before
the channels are enabled, so it starts from the clear of the reset. The carrier of channel c
has one echo of 0.1 whose carrier phase against the direct wave, -2 pi f tau, is (c mod 4) x
90 degrees, at the delay nearest the wanted one that gives this phase (at most half a carrier
period off). Frames, CRC results and lock flags are compared with the model as in the other
receive tests. ``EQ_SAT`` must stay clear on every channel, and ``EQ_LIMIT`` may be set only
where the echo lies within a quarter symbol of a range end or beyond it.

``CHAN_EQ_STATUS`` is read once per epoch. A channel is measured from the first epoch whose
sync word follows a read with settled set, and a read that finds it no longer settled fails
the run. The truth of every ToA is the direct wave's on-time point with the nominal group
delay, and no mean or calibration constant is taken out. Each ToA is written with the echo
state of its record. At the end of every run the estimate of every channel is read over the
bus and compared with the model's, and a channel whose echo lies in the delay range must be
tracking. A ToA run (``rx_eq_toa_*``) that measures from the settle ends once the 50
measured pairs of every channel are in, not three spare epochs later, and the end-of-run
checks follow. Its frames are compared with the model up to each channel's last measured
epoch, as are those of ``rx_eq_toa_outside_20db_s1``, which measures from epoch 32 and keeps
its end. The no-harm and two-echo runs still end after the spare epochs.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Requirement
   * - echo removal (``make test-rx_eq_echo``)
     - ``rx_eq_toa_near_*`` (1.5 symbols on channels 0 to 3, 2.5 on 4 to 7, seeds 1 and 2),
       ``rx_eq_toa_far_*`` (4 symbols on every channel, seed 1), both at 2.5 MBd, and
       ``rx_eq_toa_fast_*`` (1 us, that is 5 symbols, on every channel, 5 MBd, seed 1), at 10
       and 20 dB, noise RMS 0.0611, 50 settled epochs per channel, so 100 epochs for every
       delay, phase and Es/N0
     - a mean error within three standard errors or 50 ps, whichever is larger, and an RMS
       error at most 1.25 times the model's
   * - echo removal at roll-off 0.35 (``make test-rx_eq_echo_wide``)
     - ``rx_eq_toa_wide_*`` (1.5 symbols on channels 0 to 3 and 4 on 4 to 7, 2.5 MBd) and
       ``rx_eq_toa_fastwide_*`` (2.5 symbols on 0 to 3 and 5 on 4 to 7, 5 MBd), 10 and 20 dB,
       seed 1, 50 epochs for every case
     - as echo removal
   * - range ends (``make test-rx_eq_edge``)
     - ``rx_eq_toa_edge_20db_s1``: 1.0 symbol on channels 0 to 3 and 12.5 on 4 to 7, 2.5 MBd,
       20 dB, 50 epochs for every case
     - as echo removal
   * - outside the range (``make test-rx_eq_outside``)
     - ``rx_eq_toa_outside_20db_s1``: half a symbol on channels 0 to 3 and 14 symbols on 4 to
       7, 2.5 MBd, 20 dB, 50 epochs for every case from epoch 32 after onset, because such a
       channel can keep starting and losing tracks and never settle
     - a mean error within three standard errors or 50 ps of the bias of the uncancelled echo
       that Equalizer numerics, Echoes outside the model states (none is stated for 14
       symbols), or, where the channel tracked, no further from zero than that bias and the
       limit; RMS error at most 1.25 times the model's
   * - no harm (``make test-rx_eq_harm``)
     - ``rx_eq_harm_10db_s3``, ``rx_eq_harm_20db_s3``: four carriers without an echo, in bins
       3 and 7 of both inputs, each on one channel with the equalizer off (0 to 3) and on one
       adapting (4 to 7), 2.5 MBd, 40 settled epochs, so 40,000 adapted symbols per point
     - RMS error adapting at most 1.1 times the RMS error off, the mean moved by less than
       three standard errors, and no track started: the echo state of every status read and
       every record of the adapting channels is searching or no echo, and the model starts
       no track
   * - no harm at the other rates and roll-off 0.35 (``make test-rx_eq_harm_rates``)
     - ``rx_eq_harm_1m25_025``, ``_5m_025``, ``_1m25_035``, ``_2m5_035``, ``_5m_035``: the
       same pairs with 10 dB on carriers 0 and 1 and 20 dB on 2 and 3, 6 settled epochs, so
       3,000 adapted symbols per point
     - as no harm, on the shorter count
   * - convergence (``make test-rx_eq_converge``)
     - ``rx_eq_converge_{6,10,20}db_{0,m20}``: 1.5 symbols on channels 0 to 3 and 2.5 on 4 to
       7 at four phases, 2.5 MBd, noise RMS 0.05 (nominal level) and 0.005
     - at 5,000 adapted symbols from a clear, the echo state tracking, the echo's residual at
       least 20 dB below the echo, and the gain, relative to the echo, and the delay within
       the distances of the true echo that Equalizer numerics, Convergence states
   * - two echoes (``make test-rx_eq_two_echoes``)
     - ``tb_rx``, 5 MBd, 20 dB: echoes of 0.1 at 5 symbols and 0.05 at 8 on channel 0, of
       0.05 at 5 and 0.1 at 8 on channel 1
     - tracking, the delay within half a symbol of the stronger echo and nearer it than the
       weaker, the gain above 0.075 of the direct wave, no flag, the estimate with the model's
   * - an echo that appears (``make test-rx_eq_late_echo``)
     - ``tb_rx``, 5 MBd, 20 dB: channel 0's echo of 0.1 at 5 symbols appears once channel 0
       reads no echo
     - tracking within three search windows (3,072 symbols) of the echo's appearance and
       within 48 symbols of the model, the delay within half a symbol, channel 1 never
       tracking

The standard errors come from means of five consecutive epochs, taken within one run and
channel, because the loops correlate neighbouring epochs. For the no-harm target they are
taken from the paired differences of the two channels of one carrier.

In the convergence runs every channel is cleared with ``CHAN_EQ_CLEAR``, in the block and the
model, at its first status read with both locks, and ``CHAN_EQ_STATUS`` is read every 25
symbols from then on. The adapted count runs from the clear, and from the read that finds
the channel adapting again after a lock-loss clear. At 5,000 adapted symbols the estimate is
read once, starting 16 symbols before the count so that the words of every channel due at
one read are in by 5,000. Its gain
is taken relative to the direct wave as a / A. The residual is the echo
left on the equalized path by the taps that the estimate forms through the recommended table
by the specification's rule, against the true echo through the composite pulse of
``dv/eq/eq_taps.py``, summed over both phases and every lag and relative to the echo's power.
The true echo's gain is 0.1 at the phase of the channel. An estimate equal to the truth
leaves -35.7 dB at 2.5 symbols, the pulse beyond W past the delay and the table's
interpolation.

Every comparison of an estimate with the model's allows for the path from the pins to the
equalizer, by which the model runs ahead of the block. Each run measures it on one adapting
channel, as the median over six blocks of the cycles between the model's change of A and the
block's, with ``EST_AMP`` read back to back, and compares a read of the block with the
model's estimate in use that many cycles before the read ends. The model's events (commits,
clears and estimate writes) are given to the model that many cycles before the block, so
both take them at the same data. The block's estimate agrees when its echo state is the
model's, its gain lies within 2 % of the model's magnitude plus 2 LSB, its delay within 0.02
symbols while tracking, and A within 1 % plus 2 LSB.

The control tests run on ``tb_rx`` and its twin and large builds with the cases of
``dv/rx/rx_cases_eq_ctrl.svh``, registered in ``dv/eq/ctrl_tests.mk``, with the echo 0.1 at
1 us on every carrier unless named.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``eq_acq_1m25``, ``eq_acq_2m5``, ``eq_acq_5m``, ``eq_large_acq_1m25``,
       ``eq_large_acq_2m5``, ``eq_large_acq_5m``
     - At 6 dB with the seeds of ``rx_acq_*`` and ``rx_large_acq_*``, the equalizer on and
       adapting before the channels are enabled, every channel must have all three locks
       within four epochs of onset, and frames, CRC results and lock flags must agree with
       the transmitter and the model. Every record shows the equalizer on, every locked
       record shows it adapting, and none is settled before 5,000 symbols. The estimate
       agrees with the model's. After one commit that stops adaptation the estimate must not
       move over three blocks and must agree with the model's, and no estimate read may wait
       more than 33 cycles.
   * - ``eq_acq_step1``
     - Steps 1, 2 and 3 in the first block of ``tb_rx_twin`` and the model, steps 4 in the
       second, 5 MBd and 12 epochs so that tracks start: every record of both blocks and the
       estimates read in the same cycles must agree bit for bit.
   * - ``eq_isolation``, ``eq_large_isolation``
     - Two blocks on the same samples differ only in the other channels, which carry other
       carriers and echoes, adapt with other steps, and are cleared, reset, written and
       retuned in the second block, 16 epochs at 5 MBd. Channel 0's records must agree bit
       for bit in all three beats, and its estimate and equalizer status must agree when read
       in the same cycles.
   * - ``eq_reset_channel``, ``eq_reset_retune``, ``eq_reset_block`` and the same with
       ``_search``
     - Channel 0 is reset or retuned, or the block is reset, while it tracks or while it
       searches. An estimate read starts in the first cycle after the reset ends and must
       complete within 33 wait cycles, 41 after the block reset, and a commit follows it. The estimate must read
       cleared (zero gain, searching), the settle count must have restarted and channel 1
       must go on with the model's estimate. Channel 0 must lock again within four epochs,
       adapt, and follow the model's estimate. After the block reset every equalizer register
       and estimate word reads its reset value, the pulse table keeps its words, and every
       channel is compared with a model started at the new release.
   * - ``eq_reset_lockloss``, ``eq_reset_lockloss_search``
     - Channel 0's carrier is removed until its locks fall. The estimate must read cleared
       and the settle count must have restarted. The channel must lock within four epochs of
       the carrier's return, adapt, and follow the model.
   * - ``eq_race_reset``, ``eq_race_retune``, ``eq_race_lockloss``, ``eq_race_clear``,
       ``eq_race_write``
     - Every channel of the large build tracks its echo and then meets the event at c/8 of a
       block after the model's block boundary, while its update is pending in the engine. A
       reset, retune or clear must leave the estimate cleared a block and two blocks later,
       and in every case the estimate must follow the model's over the next three blocks.
       An estimate write (half the model's gain and its delay plus a quarter symbol, with
       adaptation off) must be followed by the model over three blocks, and again for three
       blocks with adaptation on. Frames and locks must agree with the model to the end.
   * - ``eq_commit``
     - Channels 0 to 6 of the large build are switched on by commits at symbols -3, 0, 2,
       31, 63, 64 and 120 of one epoch, across the sync word, the ToA window and the frame,
       and every channel is switched off later at one of symbols -3 to 200 of another.
       Channel 7 runs on from reset, so the block is timed against the model. Frames, locks
       and ToA validity must agree with the model, every ToA from the epoch before the first
       commit must lie within 10 ns of the model's and within 30 ns of the truth, and each
       channel must end on the equalized path with its estimate cleared. Block and model
       part by a few ns per epoch at 15 dB with the equalizer off, and a strobe placed a
       symbol off moves the 64-strobe fit by several ns, or far more near its ends.
   * - ``eq_false_start``
     - On a clean channel that reads no echo, adaptation is stopped, a track of gain 0.1 A
       at 6 symbols is written, and adaptation restarts. The track must end in no echo
       within 20 epochs and within two blocks of the model's, the estimate following the
       model's at every block, and the other channel must never track.
   * - ``eq_saturation``
     - With the equalizer on, a pulse table read and writes must end with PSLVERR. With
       ``ADAPT`` clear an estimate write must read back and restart the settle count, and
       while adapting a write must end with PSLVERR and change nothing. With the equalizer
       off the table must take a write and read back. A track written at channel 0's echo
       delay with a gain of -120,000 LSB, adapted at steps 4 from just after a record, must
       set ``EQ_SAT`` at its first updates, in the model too, and a track written at
       12.5 symbols on channel 1, whose echo lies at 13 symbols, must set ``EQ_LIMIT`` and
       the echo state at a limit with the delay held at 12.5. Each flag must raise the
       channel's error interrupt bit and ``irq_o`` where no CRC error came meanwhile, and
       ``EQ_SAT`` must stay set until it is written with 1.

Equalizer results
^^^^^^^^^^^^^^^^^

The figures below are from one run of the whole of ``make test``.

.. list-table:: Echo removal, mean ToA error against the truth, 100 epochs per case (``make test-rx_eq_echo``)
   :header-rows: 1

   * - Rate, delay
     - Es/N0
     - Cases passed
     - Largest mean, with its limit
     - Block RMS / model RMS
   * - 2.5 MBd, 1.5 symbols
     - 10 dB
     - 4 of 4
     - 0.708 ns (2.792 ns)
     - 0.999 to 1.000
   * - 2.5 MBd, 1.5 symbols
     - 20 dB
     - 4 of 4
     - 0.494 ns (1.174 ns)
     - 0.997 to 1.001
   * - 2.5 MBd, 2.5 symbols
     - 10 dB
     - 4 of 4
     - -0.867 ns (1.927 ns)
     - 0.998 to 1.003
   * - 2.5 MBd, 2.5 symbols
     - 20 dB
     - 4 of 4
     - 0.339 ns (0.685 ns)
     - 0.998 to 1.000
   * - 2.5 MBd, 4 symbols
     - 10 dB
     - 4 of 4
     - 1.473 ns (2.295 ns)
     - 0.995 to 1.000
   * - 2.5 MBd, 4 symbols
     - 20 dB
     - 4 of 4
     - 0.747 ns (0.768 ns)
     - 0.999 to 1.001
   * - 5 MBd, 1 us
     - 10 dB
     - 4 of 4
     - -0.464 ns (0.904 ns)
     - 0.993 to 1.028
   * - 5 MBd, 1 us
     - 20 dB
     - 4 of 4
     - 0.184 ns (0.392 ns)
     - 0.895 to 1.105

``make test-rx_eq_echo`` passes, every delay at every phase tracked in every measured epoch,
and the model's means follow the block's within 0.043 ns. At roll-off 0.35 ``make
test-rx_eq_echo_wide`` passes in all 32 cases, with every measured epoch tracked. ``make
test-rx_eq_edge`` passes at 1.0 and 12.5 symbols, with means of -0.515 to 1.261 ns against
limits of 0.709 to 2.451 ns.

``make test-rx_eq_outside`` fails. Half a symbol late the means are +13.051, +1.118,
-12.257 and +1.487 ns at 0, 90, 180 and 270 degrees against the stated +12.54, 0.00, -12.54
and 0.00 ns, so the case at 270 degrees misses its limit of 1.107 ns, in the model alike
(+1.488 ns). The channels tracked in 12 of 50 epochs at 0 degrees and in every epoch at the
other phases. At 14 symbols no bias is stated, so those four cases cannot be judged.

``make test-rx_eq_harm`` fails on the mean at both points, in the block and the model alike.
No track started in 264 status reads and every record of the adapting channels.

.. list-table:: No harm, 40,000 adapted symbols per point (``make test-rx_eq_harm``)
   :header-rows: 1

   * - Es/N0
     - RMS off / adapting
     - Ratio (model)
     - Mean moved
     - Three standard errors
   * - 10 dB
     - 5.845 / 5.747 ns
     - 0.983 (0.984)
     - +0.672 ns
     - 0.128 ns
   * - 20 dB
     - 2.026 / 1.965 ns
     - 0.970 (0.969)
     - +0.579 ns
     - 0.114 ns

``make test-rx_eq_harm_rates`` fails at 1.25 MBd and 20 dB on the mean, which moves by
-0.266 ns against 0.146 ns at roll-off 0.25 and by -0.158 against 0.019 ns at roll-off 0.35.
It passes at 10 dB and at 2.5 and 5 MBd. The RMS ratios lie between 0.824 and 1.044, and
no track starts at any rate or roll-off.

``make test-rx_eq_converge`` fails on 42 of its 48 channels, in the block and the model
alike: the block's residual lies within 0.8 dB of the model's except at 6 dB (2.7 dB at
most).

.. list-table:: Convergence at 5,000 adapted symbols from a clear, eight channels per run (``make test-rx_eq_converge``)
   :header-rows: 1

   * - Es/N0
     - Level
     - Passed
     - Residual
     - Largest gain distance
     - Largest delay distance
   * - 20 dB
     - nominal
     - 1 of 8
     - -30.7 to -18.7 dB
     - 0.114 of the echo
     - 0.039 symbol
   * - 20 dB
     - -20 dB
     - 3 of 8
     - -29.4 to -18.4 dB
     - 0.119 of the echo
     - 0.036 symbol
   * - 10 dB
     - nominal
     - 2 of 8
     - -22.6 to -14.1 dB
     - 0.179 of the echo
     - 0.089 symbol
   * - 10 dB
     - -20 dB
     - 0 of 8
     - -18.8 to -13.9 dB
     - 0.178 of the echo
     - 0.083 symbol
   * - 6 dB
     - nominal
     - 0 of 8
     - -16.3 to 0.0 dB
     - no echo found on one channel
     - no echo found on one channel
   * - 6 dB
     - -20 dB
     - 0 of 8
     - -16.5 to 0.0 dB
     - no echo found on one channel
     - no echo found on one channel

At 20 dB the echoes in quadrature at 1.5 symbols end with a gain of 0.089 to 0.090 of the
direct wave, 10 to 11 % below the truth, in the model alike.

Of the control tests ``eq_acq_1m25``, ``eq_acq_2m5``, ``eq_acq_5m``, ``eq_isolation``,
``eq_large_isolation``, ``eq_reset_block_search``, ``eq_commit``, ``eq_saturation`` and
``rx_eq_late_echo`` pass. The others fail for these causes:

* The block ends a channel's blocks up to about three symbols of data away from the model's
  on some channels (the block's estimate changes between 246 cycles before and 228 cycles
  after the model's, where the path alone gives 26 to 40 cycles at 5 MBd). On those
  channels A differs from the model's by 1 to 2 %, the delay by up to 0.13 symbol and a
  search window ends a block apart. This fails ``eq_large_acq_2m5``, ``eq_reset_channel``,
  ``eq_reset_retune``, ``eq_reset_block``, ``eq_reset_channel_search``,
  ``eq_reset_retune_search``, ``eq_reset_lockloss_search`` (channel 1's delay 5.022 against
  4.897 symbols), ``eq_false_start`` and part of ``eq_reset_lockloss``. In
  ``eq_race_clear`` A also differs by 1.2 to 1.9 % in the first blocks after the clear on
  channels aligned with the model.
* On a channel aligned with the model the delay still parts from the model's while the
  gain agrees within a LSB (5.0154 against 4.9579 symbols on channel 7 of the race runs),
  which fails every ``eq_race_*`` test before its event.
* The first estimate read after a block reset waits 39 cycles, within the 41 that the
  specification allows. ``eq_reset_block`` fails on the model comparison before its reset.
* ``eq_large_acq_1m25``: the block tracks channel 2's echo at 1.145 symbols while the
  model's search has not found it.
* ``eq_large_acq_5m``: channels 4 and 6 lock one epoch late (channel 4 in the model too,
  as without the equalizer). The estimates of channels 1, 3, 6 and 7 also differ from the
  model's, and on channels 6 and 7 only one of the two has found the echo.
* ``eq_acq_step1``: steps 1, 2 and 3 do not act exactly as 4, and one of the 15 records
  of each channel differs between the two blocks.
* ``eq_reset_lockloss``: after the relock the block reports no slip where the model does.
* ``rx_eq_two_echoes``: channel 0 reports no echo and settles before the search finds the
  stronger echo, nine windows after lock, and so leaves settled; both channels then follow
  the stronger echo (0.109 at 4.955 and 0.109 at 7.992 symbols).

Open results
^^^^^^^^^^^^

With the lock detectors that stay clear on noise alone, two acquisition runs first missed
the four-epoch limit on one channel, while the model locked those channels in time. The
lock times are those of ``make rx-acq-study``, in symbols after onset.

.. list-table::
   :header-rows: 1

   * - Test
     - Channel
     - Last epoch allowed
     - Block's first locked record
     - Model's first locked record
     - Block's carrier and symbol lock
     - Model's carrier and symbol lock
   * - ``rx_acq_1m25``
     - 0 (+200 kHz)
     - 2
     - 3
     - 1
     - 221, 932
     - 256, 437
   * - ``rx_large_acq_5m``
     - 4 (+200 kHz)
     - 2
     - 3
     - 2
     - 546, 704
     - 391, 468

At 1.25 MBd and 6 dB the locked symbol level lies only 0.50 to 0.58 against the 0.5
threshold, because the 33-tap matched filter leaves part of each neighbouring symbol in the
on-time point, and the block's timing stayed near the Gardner detector's unstable point for
about 450 symbols after a power-step clear two symbols earlier than the model's. The symbol
lock threshold is now lowered by a quarter while carrier lock is set, and the timing loop's
proportional gain is raised by three shifts instead of two while symbol lock is clear, in
the block and the model alike. Both runs then lock in time on every channel, the slowest
symbol lock over the 30 channels of the six acquisition runs coming 469 symbols after onset
(932 before). Channel 3 of ``rx_large_acq_5m`` locks at its last allowed epoch, so that run
has no margin. With these changes both ToA targets pass, with the figures given under ToA
results.

Under frame lock by confirmation the thirteen acquisition runs that were late when frame
lock waited for a frame with a passing CRC (``rx_level_m4`` to ``rx_level_p4``,
``rx_sync_0db_inv`` and ``rx_large_acq_1m25``, ``_2m5`` and ``_5m`` on channel 4) reach
all three locks in time. ``rx_false_hit`` still passes.

The sync cases detect both signs of the correlation: polarity 1 on channel 1 of
``rx_sync_0db``, ``rx_sync_0db_inv`` and ``rx_sync_m20db`` and on channel 0 of
``rx_sync_m20db_inv``, polarity 0 on the other channels of the four runs. In ``rx_false_hit_crc_far`` the false word's own frame completes with a failing
CRC and frame lock clear, in the block and the model, which shows that the false word
crosses the reset threshold. A probe run of ``rx_large_retune_commit`` with the route write one cycle earlier
found the 10 MHz strobe low in its setup cycle and the new route active after the first
tick, so the write is placed to the cycle and the rule is observed.

Readings of the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The epoch's master start time, seconds + n P, is taken as its on-time point, the centre of
its first sync symbol. The sample of frame 0 is taken as the one presented two cycles after
``rst_ni`` rises, which places the model's frame grid and its ToA conversion. Local time zero
is taken from the first PPS strobe, which falls six cycles after frame 0 (samples 21 and 27)
in every receive run of the release. The ToA target is read as the RMS error about one
constant per channel that serves both Es/N0 points, because a user writes one group delay
per channel. Acquisition within four epochs is read as a record with carrier, symbol and frame lock
whose frame completes before onset plus four epoch periods, whatever its CRC, because the
specification lets a confirming sync word set frame lock. For a master whose every CRC
fails, the rule that no epoch marker is issued without a valid CRC is read at the ports as
no record with ``crc_ok`` or ``toa_valid`` set, no jam and no reference taken.

Acquisition study
^^^^^^^^^^^^^^^^^

``make rx-acq-study`` runs the late acquisition runs (``rx_acq_1m25`` and
``rx_large_acq_5m``) again with the testbench built with ``ACQ_PROBE``, first with their own
commands and then with the frequency integrator ``F`` of the block and the model set to zero
at onset (``+onset_freq=zero``), and prints a summary of the logs. It is not part of ``make
test``. The probe reads the lock flags, the loop clears and ``F`` of both every cycle.
Symbol counts are taken from the onset at the cycle where a flag changes, so they include
the processing delay ahead of the loops. A lock is given from the start of the interval that
is held to the end of the run. The first sync word is that of epoch 0 as sent. A good frame
has a valid CRC and all three locks.

.. list-table::
   :header-rows: 1

   * - Test
     - Channel
     - Path
     - ``F`` at onset (kHz)
     - Carrier lock
     - Symbol lock
     - First sync word
     - First good frame
   * - ``rx_acq_1m25``
     - 0
     - block
     - -54.3
     - 221
     - 932
     - 148.5 to 212.5
     - 4
   * -
     -
     - model
     - 7.4
     - 256
     - 437
     - 148.5 to 212.5
     - 1
   * - ``rx_large_acq_5m``
     - 4
     - block
     - -840.2
     - 546
     - 704
     - 80.5 to 144.5
     - 3
   * -
     -
     - model
     - -843.5
     - 391
     - 468
     - 80.5 to 144.5
     - 3

``F`` walks on noise before onset, up to -953.8 kHz in ``rx_large_acq_5m`` with the aid at
twice its gain, and both the block and the model clear it once after onset at the power step
(at symbols 9 and 20 in the block). Among the frames of the two runs decoded with both loops
locked, 35.2% fail their CRC in the block (19 of 54) and 30.9% in the model (17 of 55). With
``F`` set to zero at onset both runs acquire in time, so the late lock depends on the loop's
state in the first symbols after onset, before the clear.
