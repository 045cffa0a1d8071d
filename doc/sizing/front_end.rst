Front-end word lengths
======================

The fine mixer and the matched filter are sized against a double-precision model. The
script ``dv/front/sweep_front.py`` (run by ``make front-sweep``) models each
multiplication bit for bit, varies one operand width at a time around the chosen point
and scores the result by its maximum absolute and RMS error against the double-precision
result. Errors are given in LSBs of the 18-bit output (2^-17 of full scale). Rounding to
18 bits alone gives 0.5 LSB maximum and 0.289 LSB RMS, which is the floor of every table.
The figures below are from ``make front-sweep`` with its default seed.

Sine table
----------

The phase word is truncated to a quadrant, a table index and an interpolation fraction.
The stimulus is the slow phase ramp of the SFDR test (65,536 phases, all 32 bits
exercised), and the SFDR is measured on cos + j sin with the same seven-term
Blackman-Harris window as the test. The error is taken against the exact sine half an LSB
above the truncated phase, so it contains the table and interpolation error only.

========== ============= =========== =============== =============== ==========
index bits fraction bits output bits max error (LSB) RMS error (LSB) SFDR (dBc)
========== ============= =========== =============== =============== ==========
6          10            18          10.58           5.113           96.2
7          10            18          3.27            1.318           108.5
8          10            18          1.46            0.493           120.3
9          10            18          1.08            0.387           126.0
8          6             18          1.43            0.492           96.3
8          8             18          1.45            0.493           108.4
8          12            18          1.47            0.493           120.5
8          10            14          15.69           6.020           101.6
8          10            16          4.15            1.574           113.4
8          10            20          0.86            0.335           120.4
========== ============= =========== =============== =============== ==========

A quarter wave of 256 points keeps the interpolation error close to the rounding floor.
128 points would still meet the SFDR target of 90 dBc but more than double the RMS error.
The fraction width sets the SFDR and barely moves the error, and 10 bits leave 30 dB of
margin. The chosen table has 256 points, a 10-bit fraction and an 18-bit output. The
table test (``make test-front_sfdr``) measures 120.2 dBc on the cosine, 120.4 dBc on the
sine and 120.3 dBc on cos + j sin in the RTL, against the 90 dBc target.

Mixer multiplier
----------------

Each part of the 24-bit bin sample is multiplied by the interpolated cosine and sine and
the sum is rounded to 18 bits. The stimulus is 200,000 complex samples spread uniformly
over the full-scale disc, at uniformly random phases. Truncating the sample before the
multiplier is scored as well.

=========== ========= =============== ===============
sample bits sine bits max error (LSB) RMS error (LSB)
=========== ========= =============== ===============
24          14        33.70           9.145
24          16        8.68            2.545
24          17        4.81            1.374
24          18        2.86            0.821
24          20        1.57            0.469
18          18        3.82            1.001
20          18        2.98            0.833
22          18        2.87            0.822
=========== ========= =============== ===============

The error grows with the signal, because the sine's own error scales with the sample.
With an 18-bit sine the worst case at full scale is 2.9 LSB (0.82 LSB RMS). Narrower sines
raise it quickly, and 20 bits would cost a wider table and multiplier for a 0.35 LSB RMS
gain. The sample is kept at its full 24 bits, because 18 bits would add 0.2 LSB RMS and
the multiplier is not on a critical path. The chosen mixer multiplies 24 x 18 bits with a
42-bit product and one rounding at the output.

Matched-filter multipliers
--------------------------

The coefficients are root-raised-cosine filters with roll-off 0.25 and 0.35 at 4.17, 8.33
and 16.67 samples per symbol, scaled to a center tap of one. The data operand is the
pre-added pair of 18-bit samples (19 bits). The input is complex Gaussian noise at a level
that puts the output near -12 dBFS, 40,000 samples for each filter, and output samples
that would saturate are left out. Every coefficient keeps two integer bits.

================ ============= =============== ===============
coefficient bits fraction bits max error (LSB) RMS error (LSB)
================ ============= =============== ===============
12               10            101.66          14.621
14               12            21.91           3.470
16               14            7.73            1.079
18               16            1.87            0.382
20               18            0.81            0.295
================ ============= =============== ===============

With 18-bit coefficients (16 fraction bits) the RMS error is within 0.1 LSB of the
rounding floor. 16 bits would quadruple the worst case. The chosen multipliers are
19 x 18 bits with 37-bit products, summed without rounding into 42 bits and rounded once
at the output.

Chosen widths
-------------

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Result
   * - sine table
     - 20-bit phase (2 quadrant, 8 index, 10 fraction)
     - 18-bit sine and cosine, amplitude 131071
   * - table interpolation
     - 10-bit difference x 11-bit fraction (with its half LSB)
     - rounded to the table LSB
   * - mixer
     - 24-bit sample x 18-bit sine or cosine
     - 42-bit products, rounded and saturated to 18 bits
   * - matched filter
     - 19-bit pre-added pair x 18-bit coefficient
     - 37-bit products, 42-bit sum, rounded and saturated to 18 bits
