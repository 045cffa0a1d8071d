Transmitter word lengths
========================

The transmitter has five multiplications: the argument product of the shaper, the slope
product of each pulse term, the nine tap products of the interpolator, and the gain and
carrier products of the output stage. The cosine comes from the sine table design of the
fine mixer, which the front-end word lengths size. The script ``dv/tx/sweep_tx.py`` (run by
``make test-tx_sweep``) models every multiplication bit for bit, varies one width at a time
around the chosen point and scores the result against double precision by its maximum
absolute and RMS error. The stimulus is a continuous stream of random symbols at 1.25, 2.5
and 5 MBd on a random symbol phase, sampled on the 3 ns cycle grid. The figures below are
from the default seed 1.

Accuracy budget
---------------

The occupied band of a carrier at 1.25 MBd and roll-off 0.25 is 1.5625 MHz wide. The
quantization noise of a 14-bit DAC in that band is 7.8e-4 square codes, and the added error
may be 1/16 of it. At a gain of 1.0 the unit baseband is 1024 codes, so the signal power
is about 5e5 square codes and an error that scales with the signal (a gain or passband
error) must stay below about 1e-5 of it. Errors that are spread evenly over the 20.83 MHz
baseband are diluted by the share of the occupied band, which is why the baseband can
carry an RMS error near 3e-5 of a unit while the passband of the interpolator must be flat
to a few parts in 10^6. The level of 1024 codes puts the peaks of random data (about 1.5
units) near -15 dBFS and lets the gain rise to 4.0 before the DAC saturates.

Argument product
----------------

The distance from the newest symbol's center, in nanoseconds with a signed 13-bit
integer part, times the 32-bit reciprocal gives the argument in symbols. The error is the
argument less the exact (t - c) / T, in units of 2^-20 symbol (1 ps at 1.25 MBd), over all
three rates.

================= ================= ================= ===============
distance frac.    argument frac.    max error         RMS error
================= ================= ================= ===============
10                24                4.203             2.473
12                24                0.164             0.096
14                24                0.086             0.050
16                24                0.121             0.070
18                24                0.077             0.042
16                18                4.011             2.330
16                20                1.020             0.586
16                22                0.276             0.156
16                26                0.044             0.024
================= ================= ================= ===============

Local time of the bench advances in whole nanoseconds, so the distance's own truncation
only shows below 12 fraction bits, and the rows from 12 bits on differ by sampling noise.
The chosen point is 16 distance fraction bits (29-bit distance) and 24 argument fraction
bits, which keeps the error an order below the 20 fraction bits that the specification
asks for. The 29 x 33-bit product is pipelined over three stages and used once per
baseband sample.

Pulse table and slope products
------------------------------

The table holds the half pulse at 128 points per symbol with the second-difference
correction of the specification, which removes the mean error of linear interpolation
(about 4e-6 of a unit at this density, all of it in band). Each term multiplies the
13-bit slope by the interval fraction, and the product is kept whole. The error is the
baseband sample less the exact sum of pulses, in units of 2^-17, over both roll-offs and
all three rates.

======= ======= ============== ============= ============ ============
point   slope   interval frac. baseband frac. max error    RMS error
======= ======= ============== ============= ============ ============
17      18      6              17            33.93        16.58
17      18      8              17            11.59        4.36
17      18      10             17            7.41         1.86
17      18      12             17            8.60         1.57
17      18      14             17            8.34         1.51
15      16      12             17            10.90        2.49
16      17      12             17            9.13         1.83
18      19      12             17            8.42         1.48
17      18      12             13            14.89        4.86
17      18      12             15            9.57         1.91
17      18      12             19            8.21         1.48
======= ======= ============== ============= ============ ============

The floor of about 1.5 units RMS and 8 units maximum is the interpolation error of a linear
table at 128 points per symbol, which no word length removes. Twelve interval fraction
bits, a 19-bit point in 2^-17 and a 13-bit slope in 2^-18 sit on that floor. The point
needs two integer bits because the pulse peaks at 1.068 (roll-off 0.25) and 1.096
(0.35), and the largest slope, 3,398 at roll-off 0.35, fits 13 bits. The baseband keeps
17 fraction bits in a 20-bit word (``TxBaseW``).

Interpolator products
---------------------

The prototype is the least-squares design of ``rtl/tx/gen_tx_interp.py``, reweighted
towards equiripple, with its passband to 3.375 MHz and its stopbands on the eight image
bands. The error is the interpolated sample less the exact baseband at the cycle's own
time, so it contains the shaper, the passband ripple and the images as well as the
products, in units of 2^-17, at roll-off 0.35.

================= ================= ============ ============
coefficient frac. output frac.      max error    RMS error
================= ================= ============ ============
14                17                25.39        3.38
16                17                10.80        1.93
18                17                8.42         1.71
20                17                8.38         1.62
18                13                14.96        4.91
18                15                9.20         1.97
18                19                8.41         1.63
================= ================= ============ ============

With 18 coefficient fraction bits (20-bit coefficients, each phase summing to exactly 2^18)
the prototype is flat within 1.9e-6 up to 3.375 MHz and attenuates every image band by
106.7 dB. Nine taps per phase are needed for that flatness; eight taps leave a ripple of
about 7e-6, which at 1.25 MBd alone would take most of the in-band budget. The 20 x 20-bit
products are summed whole and the sum is rounded to 17 fraction bits (``TxInterpW`` of
20 bits).

Output products
---------------

The interpolated sample times the 16-bit gain is rounded to a 24-bit scaled sample, raised
by 2^-17 of itself because the shared cosine peaks at 2^17 - 1, and multiplied by the
18-bit cosine. The error is the level in DAC codes less the interpolated sample times the
exact cosine of the truncated phase, at a gain of 1.0.

======================= ================== ==================
scaled sample frac.     max error (codes)  RMS error (codes)
======================= ================== ==================
15                      0.0404             0.0119
17                      0.0198             0.0051
19                      0.0181             0.0041
21                      0.0174             0.0041
======================= ================== ==================

Nineteen fraction bits reach the floor of the cosine table. The level keeps 8 fraction
bits of a code, whose rounding adds 0.0011 codes RMS spread over the whole band.

Targets
-------

At the chosen widths the model meets both targets of the specification with margin. The
added error is the in-band power of the unrounded level less the ideal, against the
quantization noise of a 14-bit DAC in the same band. The worst other bin is the power of
the DAC codes less the ideal in the worst channelizer bin other than the carrier's,
against the ideal's power in the carrier's bin. That figure is set by the DAC's own
rounding, which puts 1/12 square codes into every bin in proportion to its width.

======== ============= ============== ===================== =================
roll-off rate (MBd)    carrier (MHz)  added error (dB)      other bin (dBc)
======== ============= ============== ===================== =================
0.25     1.25          31.250         -19.8                 -80.0
0.25     1.25          116.683        -23.6                 -79.6
0.25     2.50          31.250         -21.2                 -79.8
0.25     2.50          116.683        -24.6                 -79.5
0.25     5.00          31.250         -21.1                 -79.9
0.25     5.00          116.683        -24.5                 -79.7
0.35     1.25          31.250         -20.7                 -80.0
0.35     1.25          116.683        -23.6                 -79.7
0.35     2.50          31.250         -21.6                 -79.8
0.35     2.50          116.683        -26.7                 -79.7
0.35     5.00          31.250         -20.5                 -79.9
0.35     5.00          116.683        -21.8                 -79.7
======== ============= ============== ===================== =================

The same measurement on the RTL, over three epochs of continuous frames of the
transmitter testbench with the measurement in ``dv/tx/check_targets.py``, gives the
figures below. Each row is its own make target.

========================== ======== ========== ======= ================ ===============
make target                roll-off rate (MBd) bin     added error (dB) other bin (dBc)
========================== ======== ========== ======= ================ ===============
``test-tx_wave_1m25_a25``  0.25     1.25       3       -20.5            -78.3
``test-tx_wave_1m25_a35``  0.35     1.25       13      -20.2            -79.0
``test-tx_wave_2m5_a25``   0.25     2.50       7       -21.7            -78.9
``test-tx_wave_2m5_a35``   0.35     2.50       2       -24.9            -78.9
``test-tx_wave_5m_a25``    0.25     5.00       11      -22.7            -79.3
``test-tx_wave_5m_a35``    0.35     5.00       5       -21.5            -79.1
========================== ======== ========== ======= ================ ===============

The pulse table dominates the added error. Its interpolation error falls with the square
of the point spacing, so 256 points per symbol would lower it by up to 12 dB, but the
table would need twice the 512-word window.

Pulse taper
-----------

A root-raised-cosine cut off at four symbols steps by 2% of its peak at each end of the
span. The steps give the pulse a spectrum that falls only as 1/f, and the frame grid folds
what lies above 3.5 symbol rates into the occupied band at 5 MBd. The Hann taper of the
specification removes the steps. The sweep computes the share of the pulse energy above
3.5 symbol rates:

======== ======== =================================
roll-off taper    energy above 3.5 symbol rates (dB)
======== ======== =================================
0.25     none     -48.8
0.25     Hann     -118.3
0.35     none     -67.5
0.35     Hann     -128.4
======== ======== =================================

The folded energy lands in the occupied band in proportion to the band's share of the
20.83 MHz frame rate, 30% at 5 MBd. Untapered, that is tens of dB above the in-band budget
of about -94 dB of the signal power at 5 MBd. Tapered, it is far below.
