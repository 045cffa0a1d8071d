Loop word lengths
=================

The timing and carrier loops are sized against a double-precision model. The script
``dv/loops/sweep_loops.py`` (run by ``make loops-sweep``) models the interpolator bit for
bit, varies one width at a time around the chosen point and scores the result by its
maximum absolute and RMS error against the double-precision result. The stimulus is the
matched-filter output of noisy BPSK at 2.5 MBd, alpha 0.35 and an Es/N0 of 6 dB, scaled
to about 16,384 per unit symbol and quantized to 18 bits, with a random fraction for
every interpolant. The figures below are from ``make loops-sweep`` with its default seed,
and the chosen widths are in bold.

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
on-time strobe, once with the newest scale, whose average holds |y(k-1)|^2, and once with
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
correction, for the same reason. These accumulator widths were not swept.

Soft symbol scale
-----------------

The soft symbol scale takes four mantissa bits of the level, as the detector
normalization does. The mantissa step alone then leaves the scale within 1.6% of
16 * 28 / sqrt(level), and neighbouring entries differ by at most 3.1%. The 9-bit table
adds at most 0.2% by its rounding (half an LSB of the smallest entry, 226). The scaled
symbol keeps four fraction bits below the soft symbol in 16 bits, which is exactly the
12-bit soft symbol's range, so its saturation and the soft symbol's agree. The level
averages over 64 strobes where the detector normalization uses 16, so that the scale
moves by about 2.6% RMS at 6 dB instead of 5.4%. None of these widths was swept. The
loop testbench checks every soft symbol against the rule, and its RMS at four levels down
to 30 dB below the nominal one.

What was not swept
------------------

The sweep covers the interpolator, the reciprocal table and the detector normalization.
The effect of each width on the closed loops (timing and phase jitter, acquisition time)
was not swept, and the loops were only run at the chosen widths, in the loop testbench
described in the specification's section on timing and carrier recovery. That testbench
runs them at three signal levels, which exercises the normalization across mantissas.
