Loop word lengths
=================

The timing and carrier loops are sized against a double-precision model. The script
``dv/loops/sweep_loops.py`` (run by ``make loops-sweep``) models each multiplier bit for
bit, varies one width at a time around the chosen point and scores the result by its
maximum absolute and RMS error against the double-precision result. For the interpolator
and the detector normalization the stimulus is the matched-filter output of noisy BPSK at
2.5 MBd, alpha 0.35 and an Es/N0 of 6 dB, scaled to about 16,384 per unit symbol and
quantized to 18 bits, with a random fraction for every interpolant. The Farrow
coefficients and the soft symbol are driven by the loop signals and a full-scale set,
which are described in their sections. The figures below are from ``make loops-sweep``
with its default seed, and the chosen widths are in bold.

Farrow interpolator
-------------------

Errors are in LSBs of the 18-bit interpolant against the exact cubic Lagrange value on
the same 18-bit inputs. Rounding the output alone gives 0.5 LSB maximum and 0.289 LSB RMS,
which is the floor of every table. The interpolator has three multipliers in its Horner
chain (coefficient by fraction) and one constant multiplier by one sixth, each shared by
the real and imaginary parts.

.. list-table::
   :header-rows: 1

   * - Guard bits
     - Fraction bits
     - One-sixth bits
     - Max error (LSB)
     - RMS error (LSB)
   * - 0
     - 16
     - 18
     - 0.961
     - 0.3400
   * - 2
     - 16
     - 18
     - 0.641
     - 0.2923
   * - 3
     - 16
     - 18
     - 0.600
     - 0.2900
   * - **4**
     - **16**
     - **18**
     - **0.597**
     - **0.2895**
   * - 6
     - 16
     - 18
     - 0.597
     - 0.2893
   * - 8
     - 16
     - 18
     - 0.597
     - 0.2893
   * - 4
     - 12
     - 18
     - 2.618
     - 0.4577
   * - 4
     - 14
     - 18
     - 1.020
     - 0.3005
   * - 4
     - 18
     - 18
     - 0.568
     - 0.2892
   * - 4
     - 20
     - 18
     - 0.568
     - 0.2893
   * - 4
     - 16
     - 14
     - 1.444
     - 0.3339
   * - 4
     - 16
     - 16
     - 0.716
     - 0.2909
   * - 4
     - 16
     - 20
     - 0.618
     - 0.2897

Four guard bits in the Horner sums bring the RMS error within 0.001 LSB of the floor.
The fraction enters the multipliers with its upper 16 bits. The full 20 bits lower the
maximum error by 0.03 LSB and leave the RMS error unchanged, so the shorter operand is
kept, which makes the products 28 x 17 bits instead of 28 x 21. The constant one sixth
needs 18 bits. With 16 bits the maximum error grows by a fifth. The position register
still keeps all 20 fraction bits, because the reported position and the interval
accumulation need them. ``make test-loops_farrow_exact`` checks that the RTL matches this
model at the chosen widths on every interpolant of a loop testbench run.

Farrow coefficients
-------------------

The interpolator forms its three coefficients, scaled by six, from the last four samples
with the constant multipliers 2, 3 and 6 (``s2_c1``, ``s2_c2`` and ``s2_c3``). The sums
wrap at the coefficient width, so a width that is too small gives a wrong coefficient
instead of a rounded one. The sweep varies the coefficient width alone and keeps the
Horner chain at its chosen width. Coefficient errors are in LSBs of the 18-bit sample.
Interpolant errors are in LSBs of the 18-bit interpolant against the exact cubic
Lagrange value on the same inputs, saturated to 18 bits.

The loop signals are matched-filter outputs at the loop testbench's symbol rates and
signal levels. They run at 1.25 MBd with alpha 0.25, 2.5 MBd with alpha 0.35 and 5 MBd
with alpha 0.25, each at 518, 13,000, 16,384 and 21,299 per unit symbol and at an Es/N0
of 6, 10, 20 and 40 dB, with the carrier locked and 20,000 samples per case (1,919,712
interpolants). The full-scale
set holds the 16 patterns of four samples at the two ends of the 18-bit range, each with
64 fractions including 0, one LSB, one half and the largest, 200,000 windows of samples
drawn uniformly over the full range, and a 5 MBd signal at four times full scale per unit
symbol, clipped to 18 bits (301,018 interpolants in all).

.. list-table::
   :header-rows: 1

   * - Coefficient bits
     - Coefficients, loop signals, max / RMS (LSB)
     - Coefficients, full scale, max / RMS (LSB)
     - Interpolant, loop signals, max / RMS (LSB)
     - Interpolant, full scale, max / RMS (LSB)
   * - 16
     - 196608 / 10642.0
     - 1572864 / 428207.9
     - 23937.714 / 1771.3297
     - 262142.875 / 56234.2452
   * - 17
     - 131072 / 9656.6
     - 1572864 / 429300.5
     - 21844.900 / 1613.8396
     - 262142.875 / 56293.5699
   * - 18
     - 262144 / 913.9
     - 1572864 / 433320.1
     - 43115.882 / 152.7521
     - 262142.875 / 56704.2605
   * - 19
     - 0 / 0.0
     - 1572864 / 440703.5
     - 0.817 / 0.2864
     - 262142.875 / 56821.3966
   * - 20
     - 0 / 0.0
     - 1048576 / 493658.1
     - 0.817 / 0.2864
     - 262142.792 / 64083.6785
   * - 21
     - 0 / 0.0
     - 2097152 / 320943.2
     - 0.817 / 0.2864
     - 262142.875 / 36934.9204
   * - 22
     - 0 / 0.0
     - 0 / 0.0
     - 0.817 / 0.2864
     - 3.838 / 0.6537
   * - **23**
     - **0 / 0.0**
     - **0 / 0.0**
     - **0.817 / 0.2864**
     - **3.838 / 0.6537**
   * - 24
     - 0 / 0.0
     - 0 / 0.0
     - 0.817 / 0.2864
     - 3.838 / 0.6537

The largest magnitudes reached are given below. The Horner sums carry the four guard
bits.

.. list-table::
   :header-rows: 1

   * - Inputs
     - c1
     - c2
     - c3
     - h2
     - h1
   * - loop signals
     - 164,121
     - 50,391
     - 11,265
     - 790,122
     - 2,609,815
   * - full scale
     - 1,572,858
     - 1,572,858
     - 1,048,572
     - 25,165,728
     - 28,311,444

The coefficients of the loop signals fit 19 bits. At full scale c1 and c2 reach nearly
twelve times the sample's full scale and c3 nearly eight times, so 22 bits are the least
width that loses nothing, and the chosen 23 bits keep one bit in reserve. From 22 bits
on, the interpolant's error is that of the rest of the chain. For the loop signals it
exceeds the figures of the interpolator table because the steeper slopes at 5 MBd enlarge
the error of the 16-bit fraction. At full scale the errors of the fraction and of the
18-bit one sixth grow with the Horner sums, to 3.8 LSB at most. With all 20 fraction bits
and a 24-bit one sixth the full-scale maximum would be 0.544 LSB, so these are the
widths that set it, and the loop signals never reach it. The Horner registers hold 28
bits, and the largest sum needs 26.

Detector normalization
----------------------

The Gardner, Costas and frequency detectors multiply 18-bit interpolants at full width
(36 and 37-bit products, no rounding). Their sums are divided by the channel's average
power in two steps: a multiply by the reciprocal of the average's mantissa, taken from a
table indexed by the bits below its leading one, and a shift by its exponent into a
signed 16-bit word. The table sets how far the loop gains stray from their nominal value
as the signal level changes. Its error is scored over every mantissa from 1 to 2.

.. list-table::
   :header-rows: 1

   * - Index bits
     - Value bits
     - Max gain error (%)
     - RMS gain error (%)
   * - 2
     - 8
     - 11.33
     - 5.09
   * - 3
     - 8
     - 5.91
     - 2.55
   * - **4**
     - **8**
     - **3.12**
     - **1.29**
   * - 5
     - 8
     - 1.68
     - 0.66
   * - 6
     - 8
     - 0.90
     - 0.36
   * - 4
     - 6
     - 3.71
     - 1.53
   * - 4
     - 7
     - 3.12
     - 1.31
   * - 4
     - 9
     - 3.12
     - 1.28
   * - 4
     - 10
     - 3.03
     - 1.28

Four index bits hold the loop gains within 3.2% of nominal, and eight value bits reach
the limit that the index sets. The product of the 39-bit detector sum and the 8-bit value
is kept whole, and the shift that follows is the only rounding. The next table gives the
error of the normalized detectors against the exact quotient by the average power, in
units of that quotient (1.0 is one average symbol power) and, in parentheses, the RMS
error relative to the detector's own standard deviation at 6 dB.

.. list-table::
   :header-rows: 1

   * - Fraction bits
     - Gardner
     - Costas
     - Frequency
   * - 6
     - 7.63e-02 / 1.60e-02 (1.6e-02)
     - 5.23e-02 / 1.51e-02 (3.8e-02)
     - 4.86e-02 / 1.11e-02 (2.5e-02)
   * - 8
     - 6.76e-02 / 1.45e-02 (1.5e-02)
     - 4.55e-02 / 9.38e-03 (2.4e-02)
     - 3.69e-02 / 6.86e-03 (1.6e-02)
   * - 10
     - 6.76e-02 / 1.46e-02 (1.5e-02)
     - 4.35e-02 / 8.23e-03 (2.1e-02)
     - 3.63e-02 / 6.50e-03 (1.5e-02)
   * - **12**
     - **6.78e-02 / 1.46e-02 (1.5e-02)**
     - **4.30e-02 / 7.97e-03 (2.0e-02)**
     - **3.63e-02 / 6.48e-03 (1.5e-02)**
   * - 14
     - 2.58 / 1.35e-01 (1.4e-01)
     - 9.04e-01 / 1.75e-02 (4.5e-02)
     - 4.59e-01 / 7.51e-03 (1.7e-02)

From eight fraction bits on, the error is the reciprocal table's and stays near 2% of the
detector noise. Twelve bits are kept to leave three integer bits, so a detector output
of up to eight times the average power passes unsaturated. Fourteen bits leave one
integer bit, and the Gardner detector's pattern noise then saturates, as the maximum
errors show.

Scale of the timing detector
----------------------------

Timing recovery normalizes its detectors by the power scale of the channel's previous
on-time strobe. The sweep measures the open-loop lock point of the Gardner detector
against the true symbol centre with the specification's power average run over every
on-time strobe, once with the newest scale, whose average holds ``|y(k-1)|^2``, and once with
the previous one. The lock point is the mean normalized output at the true timing divided
by the slope between offsets of -0.01 and +0.01 symbol. Each point uses 100,000 symbols at
2.5 MBd and alpha 0.25, which resolves the lock point to about 0.002 symbol.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - Lock point, newest scale (symbol)
     - Lock point, previous scale (symbol)
   * - 6
     - -0.0242
     - +0.0039
   * - 10
     - -0.0096
     - +0.0035
   * - 20
     - -0.0003
     - +0.0028
   * - 40
     - +0.0008
     - +0.0027

With the newest scale the lock point moves by 0.025 symbol between 40 and 6 dB, as the
closed loop did before the change (0.020 to 0.026 symbol early at 6 dB in ``make
test-loops_acq_0``). With the previous scale it stays within 0.0012 symbol over the same
range. The rule changes no word length.

Loop arithmetic
---------------

The gain multipliers take the 16-bit normalized error and the 11-bit mantissa at full
width (28 bits), and the shift that follows is exact, so they add no error of their own
before the saturation of the register they feed. The timing correction keeps 2^-40
sample, 20 bits below the interval, so the smallest recommended integral step (a gain of
1964 x 2^3 on one error LSB) is still represented. The carrier frequency integrator keeps
16 bits below the mixer's 32-bit word and the phase accumulator 16 bits below the 24-bit
correction, for the same reason. The power floor of the carrier's presence test keeps eight
fraction bits below the 37-bit on-time power, as its 256-strobe average needs, and its
comparison with the short average is exact. These accumulator widths were not swept.

Soft symbol scale
-----------------

The soft symbol multiplier (``c2_amp_product_q``) takes the 18-bit interpolant times the
9-bit scale A into 28 bits, shifts the product right by h and saturates it to the 16-bit
scaled symbol, which keeps four fraction bits below the soft symbol. The 16 bits are
exactly the 12-bit soft symbol's range, so the saturation of the scaled symbol and that of
the soft symbol agree. The sweep varies the width of the scale (the table's entries are
rounded to that width and the shift follows), the fraction bits kept below the soft
symbol with the width 12 bits more, and, for comparison, the index bits of the level's
mantissa. Errors are in soft symbol LSBs, and for the power in LSBs of the power output.
Two references are used. The same arithmetic in double precision multiplies by the exact
table value 448 / sqrt((1 + E mod 2) (1 + (i + 0.5) / 16)) / 2^h and isolates the widths.
The specification's soft symbol is the interpolant times 448 / sqrt(level), with the level
``Pl`` / 64 itself. Both are saturated to the range of the output they are compared with.

The loop signals are the on-time interpolants of the conditions of the Farrow coefficient
sweep, taken at the exact symbol centres and quantized to 18 bits, with ``Pl`` run by the
specification's rule. The first 64 strobes of every case are left out while the level
settles, which leaves 130,720 strobes with a soft symbol RMS of 27.5 LSB and a largest
soft symbol of 63. The full-scale set takes every level bin of the 36 exponents and 16
indices, at the start, the middle and the end of the bin, with 40 samples each, drawn
uniformly over the 18-bit range and including both ends of it in the real and imaginary
parts. At the chosen widths the script checks that its model gives the specification's
table and rule on both sets, and stops with an error otherwise.

.. list-table::
   :header-rows: 1

   * - Scale bits
     - Fraction bits
     - Index bits
     - Scaled symbol, same arithmetic, max / RMS
     - Soft symbol, 448 / sqrt(level), max / RMS
     - Power, same arithmetic, max / RMS
     - Full scale, scaled symbol, same arithmetic, max
   * - 6
     - 4
     - 4
     - 0.686 / 0.130
     - 1.359 / 0.391
     - 83.196 / 10.934
     - 24.00
   * - 7
     - 4
     - 4
     - 0.484 / 0.079
     - 1.314 / 0.360
     - 60.584 / 6.308
     - 16.01
   * - 8
     - 4
     - 4
     - 0.249 / 0.048
     - 1.295 / 0.344
     - 26.562 / 3.404
     - 7.55
   * - **9**
     - **4**
     - **4**
     - **0.135 / 0.039**
     - **1.256 / 0.345**
     - **14.164 / 2.371**
     - **3.93**
   * - 10
     - 4
     - 4
     - 0.101 / 0.037
     - 1.256 / 0.346
     - 10.797 / 2.190
     - 2.11
   * - 11
     - 4
     - 4
     - 0.085 / 0.036
     - 1.102 / 0.345
     - 9.020 / 2.087
     - 1.03
   * - 12
     - 4
     - 4
     - 0.071 / 0.036
     - 1.102 / 0.345
     - 7.998 / 2.051
     - 0.55
   * - 9
     - 0
     - 4
     - 1.058 / 0.581
     - 1.711 / 0.614
     - 141.998 / 32.393
     - 4.62
   * - 9
     - 1
     - 4
     - 0.558 / 0.288
     - 1.256 / 0.345
     - 66.998 / 16.187
     - 4.37
   * - 9
     - 2
     - 4
     - 0.311 / 0.145
     - 1.256 / 0.345
     - 31.762 / 8.160
     - 4.12
   * - 9
     - 3
     - 4
     - 0.194 / 0.073
     - 1.256 / 0.345
     - 19.815 / 4.221
     - 3.99
   * - 9
     - 5
     - 4
     - 0.125 / 0.023
     - 1.256 / 0.345
     - 14.164 / 1.611
     - 3.93
   * - 9
     - 6
     - 4
     - 0.109 / 0.017
     - 1.256 / 0.345
     - 12.164 / 1.356
     - 3.91
   * - 9
     - 8
     - 4
     - 0.105 / 0.014
     - 1.256 / 0.345
     - 11.804 / 1.261
     - 3.90
   * - 9
     - 4
     - 3
     - 0.148 / 0.041
     - 1.892 / 0.506
     - 18.635 / 2.688
     - 3.77
   * - 9
     - 4
     - 5
     - 0.144 / 0.041
     - 0.822 / 0.301
     - 16.936 / 2.626
     - 4.40
   * - 9
     - 4
     - 6
     - 0.158 / 0.041
     - 0.676 / 0.289
     - 17.045 / 2.584
     - 4.01

Nine scale bits hold the scaled symbol within 4 LSB of the same arithmetic at full scale,
0.2% of its range, which is the rounding of the smallest entry (226). The mantissa step of
the four index bits leaves the scale within 1.6% of 448 / sqrt(level), and neighbouring
entries differ by at most 3.1%. This step, and not the scale width, sets the soft
symbol's error against the specification's value, which stays at 0.345 LSB RMS from
8 scale bits on, against 0.289 LSB for the rounding alone. The soft symbol is the same
for one fraction bit or more, because rounding the floor of a value with fraction bits
gives the value's own rounding. The fraction bits serve the power. With four of them its
RMS error is 2.4 LSB at a mean power of 785 (0.3%), within 1.1 LSB of its value with
eight, and well inside the 3.2% that the index step gives the power. No width of the
soft symbol scale loses accuracy that matters.

The level averages over 64 strobes where the detector normalization uses 16, so that the
scale moves by about 2.6% RMS at 6 dB instead of 5.4%. The averaging length was not
swept. The loop testbench checks every soft symbol against the rule, and its RMS at four
levels down to 30 dB below the nominal one.

Soft symbol power
-----------------

Each scaled symbol is squared at full width into 32 bits (``c4_scaled_square_q``), and
the two squares are added with 128 and shifted right by 8 into the 24-bit power. The
sweep drops low bits of each square before the sum and compares the power with
(Is^2 + Qs^2) / 256 in double precision on the same scaled symbols. The loop signals are
the scaled symbols of the soft symbol sweep at the chosen widths. The full-scale set adds
the scaled symbols of its full-scale set and the pairs at the two ends of the 16-bit
range. Errors are in LSBs of the power output.

.. list-table::
   :header-rows: 1

   * - Kept width
     - Low bits dropped
     - Loop signals, max / RMS
     - Full scale, max / RMS
   * - **32**
     - **0**
     - **0.500 / 0.290**
     - **0.500 / 0.206**
   * - 31
     - 1
     - 0.500 / 0.290
     - 0.500 / 0.206
   * - 30
     - 2
     - 0.500 / 0.290
     - 0.500 / 0.206
   * - 29
     - 3
     - 0.500 / 0.290
     - 0.500 / 0.206
   * - 28
     - 4
     - 0.508 / 0.290
     - 0.508 / 0.206
   * - 27
     - 5
     - 0.570 / 0.291
     - 0.570 / 0.207
   * - 26
     - 6
     - 0.695 / 0.298
     - 0.695 / 0.213
   * - 25
     - 7
     - 0.945 / 0.338
     - 0.945 / 0.243
   * - 24
     - 8
     - 1.945 / 0.841
     - 1.945 / 0.621
   * - 22
     - 10
     - 7.945 / 3.488
     - 7.883 / 2.696
   * - 20
     - 12
     - 31.770 / 13.410
     - 31.883 / 11.171

Kept whole, the square adds no error, and the power's error is that of its final
rounding. Three low bits could be dropped with no change in either figure, and from four
on the maximum error grows. The square of -32,768 is 2^30, so each square fits 31 bits.
The sum reaches 2^31 and needs the 32nd bit, and the power reaches 2^23, as specified.
With the loop signals the largest power is 3,923 and the mean 785.

What was not swept
------------------

The sweeps cover every multiplier of the two loops. The accumulator widths of the loop
arithmetic and the lengths and fraction bits of the power and level averages were chosen
without a sweep. The effect of each width on the closed loops (timing and phase jitter,
acquisition time) was not swept, and the loops were only run at the chosen widths, in the
loop testbench described in the specification's section on timing and carrier recovery.
That testbench runs them at four signal levels, 518, 13,000, 16,384 and 21,299 per unit
symbol, which exercises the normalization and the soft symbol scale across mantissas.
