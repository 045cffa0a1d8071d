Epoch arithmetic word lengths
=============================

The epoch unit has three multiplications whose word lengths set its accuracy: the
intercept's constant multipliers, the time conversion (the offset D times the increment)
and the Es/N0 chain (the squared power in frame sync, then m2 squared, n times m4, a square
root and a division). Each was swept against a double-precision model and scored by the
maximum and RMS error of the result. The sweep is ``dv/frame/sweep_frame.py``, run by
``make test-frame_sweep`` with 400 ToA cases and 100 Es/N0 cases from seed 1. The test
fails if the chosen widths give a maximum error above one LSB of either result.

The model follows the formulas of the specification, with one difference: it rounds the
ToA offset alone, where the design rounds the sum of the offset and the stamp's local time.
Both are one rounding to 2^-16 ns, so the error statistics are the same.

Time of arrival
---------------

ToA cases draw 64 strobe positions at 4.17 to 16.67 bin samples per symbol with 0.001 to
0.2 samples of jitter, a stamp up to three frames after the newest strobe, an increment
within 100 ppm of 3 ns and a group delay anywhere in its 32-bit range. The reference is the
double-precision least-squares fit converted with the same stamp. Errors are in units of
2^-16 ns, the ToA's LSB.

.. list-table::
   :header-rows: 1

   * - Intercept fraction bits below the position LSB
     - Increment fraction bits
     - Maximum error
     - RMS error
   * - 0
     - 48
     - 1.916
     - 0.997
   * - 2
     - 48
     - 0.800
     - 0.355
   * - 4
     - 48
     - 0.578
     - 0.294
   * - 6
     - 48
     - 0.499
     - 0.288
   * - 4
     - 40
     - 0.569
     - 0.292
   * - 4
     - 32
     - 0.709
     - 0.309
   * - 4
     - 24
     - 63.019
     - 24.882

The design keeps four intercept fraction bits (2^-24 bin samples) and the stamp's full
48-bit increment fraction. Its RMS error of 0.294 LSB is the rounding to 2^-16 ns itself
(0.289 LSB for a uniform error), about 4.5 fs. The intercept's constants (254 and 6) and its divisor (260) are exact, so
only the rounding of the quotient enters. The conversion product is exact before 20 bits
are dropped, and 40 increment fraction bits would give the same accuracy.

Es/N0
-----

Es/N0 cases draw BPSK symbols with complex Gaussian noise at 0 to 30 dB, 250 to 10,000
symbols and a symbol amplitude of 200 to 1,400, so the power spans about 2^15 to 2^21.
The reference is S / (M2 - S) in double precision from the full 24-bit powers. The sweep
keeps only the top bits of each 24-bit power before the moments are formed, which is the
operand width of frame sync's squaring multiplier. Errors are in Q8.8 LSB (1/256).

.. list-table::
   :header-rows: 1

   * - Power bits kept
     - Maximum error
     - RMS error
   * - 24
     - 0.497
     - 0.269
   * - 20
     - 7.024
     - 1.141
   * - 16
     - 114.024
     - 18.980
   * - 12
     - 2418.000
     - 429.926
   * - 8
     - 65535.000
     - 11601.635

The design squares the full 24-bit power into a 48-bit product and accumulates it without
truncation in the 64-bit m4. The integer square root and division that follow are exact
to their floor, and the extra quotient bit makes the final rounding half up, so the error
at full width is the output rounding alone. The table does not cover the carrier loop's
choice of power scale.

Sync threshold
--------------

The sync compare C^2 x 2^26 >= T^2 x E is exact. C needs 18 bits, the level E 30 bits
(64 powers of 24 bits), and the products of 36 and 62 bits are kept whole, so the
threshold has no rounding to size. What remains is the choice of the reset value of T,
which sets the miss and false-hit rates.

``dv/frame/sync_rates.py`` computes both rates at 6 dB Es/N0 from the binomial
distribution of the data symbols under the correlator and Gaussian noise on each soft
symbol, taking the level as its mean. The same script runs the integer rule (rounded soft
symbols, the level E and the exact compare) on 200,000 random symbols at thresholds of
0.35, 0.40 and 0.45 of a full match, where false hits are frequent enough to count, and
fails if the counts differ from the computation by more than four standard deviations
plus 10 %. ``make test-frame_sync_rates`` runs it with seed 1, and all three counts
agreed (607 against 595.2, 118 against 132.7 and 24 against 24.3).

.. list-table:: Rates at the reset threshold 0x999A and 6 dB Es/N0
   :header-rows: 1

   * - Event
     - Probability
   * - sync word missed
     - 5.7e-14
   * - false hit at one position of random data, either polarity
     - 2.1e-7
   * - false hit in an epoch of 250 symbols
     - 5.2e-5
   * - false hit in an epoch of 2,500 symbols
     - 5.2e-4
   * - false hit in an epoch of 10,000 symbols
     - 2.1e-3
   * - false hit at the worst partial overlap with the sync word
     - 7.2e-7
   * - false hit at one position of noise alone
     - 1.1e-11

The sync word passes the threshold with a margin of 7.4 standard deviations, so the
threshold adds nothing measurable to the acquisition time. A false hit in hunt becomes a
candidate, but the next sync word either lies in its window and confirms it, which restarts
the flywheel from the sync word, or replaces it as the stronger hit, during its collection
or while it waits. Only a false hit at least as strong as the sync word keeps the channel
from it, which happens at one position of random data in 1.5e13 at 6 dB. At the longest
epochs about one epoch in 480 holds a false hit. The sidelobes of the sync word reach at
most 6 of 64, so positions that overlap it are not much worse than random data. The rates
are for the average level. The level E follows the signal with a time constant of 64
symbols, so a step in input level moves the effective threshold until E has settled.

Time to frame lock
------------------

A candidate sets frame lock at its own passing CRC or at the next sync word in its window,
one epoch after its detection. At 6 dB a hard decision is wrong with probability
Q(sqrt(2 Es/N0)) = 2.4e-3, so 23.5 % of frames fail their CRC (all 112 decoded bits must be
correct). ``dv/frame/sync_rates.py`` follows the channel from the first sync word after the
start of hunt through a chain of two states, hunt and a candidate that waits for its
confirmation. An epoch is lost when its sync word is missed or when a false hit at least as
strong as the sync word falls in it. A false hit then either replaces the waiting candidate
or keeps the sync word from replacing a false one, and both are counted as a whole lost
epoch. False hits inside the window, which can only confirm a candidate, are left out.

.. list-table:: Frame lock at 6 dB Es/N0, counted in epochs from the first sync word
   :header-rows: 1

   * - Event
     - L = 250
     - L = 2,500
     - L = 10,000
   * - epoch lost
     - 1.7e-11
     - 1.7e-10
     - 6.8e-10
   * - lock at the first frame's CRC
     - 0.765
     - 0.765
     - 0.765
   * - no lock after one epoch
     - 0.235
     - 0.235
     - 0.235
   * - no lock after two epochs
     - 8.0e-12
     - 8.0e-11
     - 3.2e-10
   * - no lock after three epochs
     - 9.4e-13
     - 9.4e-12
     - 3.8e-11

Frame lock therefore comes 112 symbols after the first detection in 76.5 % of acquisitions
and one epoch after it in the rest. What remains after two epochs is set by the loss of an
epoch, and the lost epoch is dominated by strong false hits, whose number grows with L.

The script checks the chain against the rules themselves. It builds 1,000 streams of
250-symbol epochs with frames whose CRC is correct as sent, starting at a random point in
the epoch, runs the integer rule at 3 dB and a threshold of 0xC000 (0.75), and applies the
hunt, candidate, confirmation and drop rules to the hits, with every candidate's CRC
computed on its decoded bits. Misses and failing frames are both frequent there. The test
fails if the number of trials that lock in epoch 1, 2 or 3, later or before the first sync
word differs from the chain by more than four standard deviations plus 10 %. The chain
takes the miss rate measured on the same streams (2.7 %), because the computed one (9.8 %)
takes the level at its mean and is too high at this point. The sync word's own noise lowers
E whenever it lowers C. The computed miss rate of 5.7e-14 at 6 dB is likely pessimistic for
the same reason. ``make test-frame_sync_rates`` runs the check with seed 1. The counts were
78, 865, 35 and 22 against 72.8, 877.2, 25.8 and 24.2, and no trial locked before the first
sync word.

A record carries a valid ToA only when its own CRC passes, so the first valid ToA still
waits for a passing frame. The script prints the chance that no frame passes in n
consecutive epochs.

.. list-table:: Frames without a passing CRC at 6 dB Es/N0
   :header-rows: 1

   * - Consecutive frames
     - Probability
   * - 1
     - 2.3e-1
   * - 2
     - 5.5e-2
   * - 3
     - 1.3e-2
   * - 4
     - 3.0e-3

If carrier and symbol lock take the first epoch, a record with a passing CRC within four
epochs of onset therefore fails in about 1.3 % of acquisitions at exactly 6 dB, which is a
limit of the frame error rate and not of the threshold or of frame lock. The receive tests
at 6 dB (``rx_acq_1m25``, ``rx_acq_2m5`` and ``rx_acq_5m``) each run one seed per rate, so
they cannot show a rate of this size.
