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
   * - ``rx_level_m4`` to ``rx_level_p4``, ``rx_sync_0db_inv``, ``rx_large_acq_1m25``,
       ``rx_large_acq_2m5``, ``rx_large_acq_5m``
     - At 6 dB Es/N0 one channel's first frame with a passing CRC comes one or two epochs
       after the four-epoch limit, in the block and, except in ``rx_sync_0db_inv``, in the
       reference model alike. Frame lock waits for a passing CRC. In every late channel the frames decoded with carrier and
       symbol lock before the limit fail their CRC with one to three bit errors, at the same
       bits in the block and the model. The nine level runs share one seed and reach their
       first good frame at epoch 3, one epoch late, with carrier lock between 284 and 343
       symbols after onset. They and ``rx_large_acq_1m25`` would miss even with lock at the
       first sync word. In ``rx_sync_0db_inv`` the block's
       carrier lock comes about 90 symbols after the first sync word and 24 symbols after
       the model's. The block's first frame passes its CRC without carrier lock and its next
       three fail theirs, so it locks at epoch 4, while the model locks at epoch 0. In
       ``rx_large_acq_2m5`` symbol lock is set on the noise before onset and regained about 500 symbols after it. In
       ``rx_large_acq_5m`` the frequency-locked aid has walked ``F`` to -400 kHz on the noise
       before onset, which is the one miss caused by the walk. ``make rx-acq-study`` gives
       these figures per channel.
   * - ``rx_toa_large_target``
     - The ToA ratio passes (1.000 at 10 dB and 1.002 at 20 dB, judged alone by
       ``rx_toa_large_ratio``), but from 10 to 20 dB the block's mean ToA error moves up to
       0.033 ns more than the model's, beyond three standard errors of the difference on
       channels 0, 4 and 6. About a third of it comes from the block rounding its
       normalized detector outputs down. With eight runs per point, a channel without a
       real difference also fails this check about 1% of the time.

Targets and checks not met
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Acquisition within four epochs at 6 dB
     - Met by ``rx_acq_1m25``, ``rx_acq_2m5`` and ``rx_acq_5m`` (one seed per rate) and by
       the loop testbench, and missed by the tests listed above. Frame lock waits for a
       passing CRC, and at 6 dB about 35% of the frames decoded with both loops locked fail
       theirs, in the block (34.7%, 236 frames) and the model (34.6%, 234 frames) alike,
       over nine distinct runs of ``make rx-acq-study``. Ideal BPSK would lose 23.5%, so
       the demodulator costs about 0.5 dB. Most of it is the matched filter that the
       requirements fix at 33 taps, which spans only about two symbols at 1.25 MBd (16.7
       samples per symbol). By calculation its truncation costs about 1.0 dB at 1.25 MBd,
       0.2 dB at 2.5 MBd and nothing at 5 MBd, and the loops add little. The stimulus's
       0.05 echo at 40 ns also moves each channel's signal energy by up to 0.4 dB either
       way with its carrier frequency, so some channels run below the stated 6 dB. Even a channel that locks
       within the first epoch then has about a 4% chance that none of the three frames
       left before the limit passes. Setting the frequency integrator to zero at onset in
       the testbench (``make rx-acq-study``) mended none of the listed runs, and a variant
       of the design that held it within 250 kHz while the aid runs mended none either.
   * - Timing with an ideal clock
     - ``make synth`` meets 3.0 ns by the synthesis step's layout estimate in both builds
       (small +0.3 ps, large +3.8 ps). Timed with an ideal clock, unbuffered wires and the
       60 ps sign-off uncertainty, 49 endpoints of the small build still fail, worst
       -247 ps, 33 of them in the shared pipelined multiplier (13 FFT twiddle products), and
       2 of the large build, in the
       discipline loop. The synthesis step does not retime the shared pipelined multiplier
       and adder, so their stages do not shorten the products, and it merges the duplicated
       twiddle registers. Two closure passes were made, and every unit meets timing after
       layout (``make pnr``).

Weaknesses
----------

- ``make pnr`` lays out each build unit by unit, because each is far past 40,000 cells,
  and the units are never assembled into one layout. The wires between them are timed only
  through the port budgets, and the reset synchronizer and the glue logic of ``cbm_top``
  are not laid out.
- After reset the synthesized netlist's record data holds unknown bits while
  ``rec_tvalid_o`` is low, because the record data registers have no reset
  (``make gate-reset``).
- Symbol lock can be set on noise before a signal starts. The timing loop then runs
  without its acquisition gain and can take about 500 symbols after onset to lock.
- The carrier loop restarts after 1,024 ready strobes without carrier lock, a fixed count
  with no register. A signal that returns just after the frequency integrator has walked
  out of the aid's pull-in range waits for the next restart.
- Symbol lock can toggle on noise alone during a signal gap, because the eye level then sits
  between the lock thresholds, and a strong return can set carrier lock for a few strobes
  before the power average settles.
- The frame sync's level average follows the signal with a time constant of 64 symbols, so
  a step in input level moves the effective sync threshold until it has settled.
- The discipline loop's ``third_enable`` is reserved and does nothing, and the timecode's
  leap field is passed to software but not acted on.
- The record stream carries bits 6:0 of the timecode's status field. Bits 19:7 are zero in
  the signal format and are not carried.
- The timing loop's integrator clamp limits the symbol-rate offset to about 29 ppm at an
  8.5-sample half-symbol interval.
- A coefficient RAM access waits for the unit's acknowledge without a time-out. Every unit
  acknowledges within a few cycles.
- The 60 ps clock uncertainty of the block constraints also applies to hold, so hold
  buffers roughly double the cell count of some units after layout.
- The inverted-polarity receive cases cannot force the detected polarity, because the
  carrier loop picks its lock point. Each run logs the polarity it saw.
- The false sync word of ``rx_false_hit`` is the sync word with six symbols inverted, not
  random noise, so it crosses the threshold every time.
- The new receive tests of the level sweep, the sync threshold, the false hit and the large
  build have not been run under Verilator.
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
