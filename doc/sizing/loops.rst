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
which is the floor of every table. The interpolator has three multipliers per part in its
Horner chain (coefficient by fraction) and one constant multiplier by one sixth.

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
(36 and 37-bit products, no rounding), and their sums are normalized by the power of two
of the channel's average power into a signed 16-bit word. Only this normalization rounds.
The table gives its maximum and RMS error in units of the normalized value (1.0 is one
average symbol power) and, in parentheses, the RMS error relative to the detector's own
standard deviation at 6 dB.

.. list-table::
   :header-rows: 1

   * - Fraction bits
     - Gardner
     - Costas
     - Frequency
   * - 6
     - 1.56e-02 / 9.01e-03 (7.9e-03)
     - 1.56e-02 / 8.98e-03 (1.9e-02)
     - 1.56e-02 / 9.10e-03 (1.8e-02)
   * - 8
     - 3.91e-03 / 2.24e-03 (2.0e-03)
     - 3.91e-03 / 2.25e-03 (4.9e-03)
     - 3.91e-03 / 2.26e-03 (4.4e-03)
   * - 10
     - 9.77e-04 / 5.63e-04 (4.9e-04)
     - 9.77e-04 / 5.64e-04 (1.2e-03)
     - 9.77e-04 / 5.64e-04 (1.1e-03)
   * - **12**
     - **2.44e-04 / 1.40e-04 (1.2e-04)**
     - **2.44e-04 / 1.41e-04 (3.0e-04)**
     - **2.44e-04 / 1.41e-04 (2.7e-04)**
   * - 14
     - 3.38 / 2.21e-01 (1.9e-01)
     - 1.41 / 3.54e-02 (7.7e-02)
     - 8.90e-01 / 1.01e-02 (2.0e-02)

Twelve fraction bits put the rounding error four orders of magnitude below the detector
noise and leave three integer bits, so a detector output of up to eight times the average
power passes unsaturated. Fourteen bits leave only one integer bit, and the Gardner
detector's pattern noise then saturates, as the maximum errors show.

Loop arithmetic
---------------

The gain multipliers take the 16-bit normalized error and the 11-bit mantissa at full
width (28 bits), and the shift that follows is exact, so they add no error of their own
before the saturation of the register they feed. The timing correction keeps 2^-40
sample, 20 bits below the interval, so the smallest recommended integral step (a gain of
1571 x 2^3 on one error LSB) is still represented. The carrier frequency integrator keeps
16 bits below the mixer's 32-bit word and the phase accumulator 16 bits below the 24-bit
correction, for the same reason. These accumulator widths were not swept.

What was not swept
------------------

The sweep covers the interpolator and the detector normalization. The effect of each
width on the closed loops (timing and phase jitter, acquisition time) was not swept, and
the loops were only run at the chosen widths, in the loop testbench described in the
specification's section on timing and carrier recovery. The power-of-two normalization is
not a word length but an approximation. It changes the loop gains by up to a factor of
two with the signal level, and the recommended gains were tuned at the testbench's level
of about 16,384 per unit symbol.
