Time-side word lengths
======================

Every multiplication of the time units is listed below with the sweep that sized it. Each
sweep models the specified arithmetic bit for bit, varies one width at a time around the
chosen point and scores the result against a double-precision model by its maximum
absolute and RMS error. The discipline loop's terms and the edge generators' code product
round. The selector's index product and the ToA sliding sums are exact, and their sweep
narrows the result until an error appears. The loop, code and frame benches check that
the RTL matches the modeled arithmetic exactly.

.. list-table::
   :header-rows: 1

   * - Unit
     - Signal
     - Product
     - Chosen width
     - Sweep
   * - ``cbm_edge``
     - ``product4`` (``u_code_product``)
     - distance to the edge times ``code_scale``, registered twice
     - 24 x 32 bits (20 distance fraction bits, Q16.16 scale)
     - ``make time-sweep`` (``dv/nco/code_sweep.py``)
   * - ``cbm_dpll``
     - ``product_high_q``, ``product_low_q`` into ``prop_term_q`` and ``integ_term_q``
     - phase error times gain mantissa, one mantissa bit per cycle
     - 40 x 24 bits
     - ``make time-sweep`` (``dv/dpll/gain_sweep.py``, ``dv/dpll/product_sweep.py``)
   * - ``cbm_refsel``
     - ``base_q``
     - epoch index times ``epoch_period``, one index bit per cycle
     - 10 x 30 bits into 44
     - ``make test-dpll_product_sweep``
   * - ``cbm_toa``
     - ``sum1_next_q``
     - 63 times the new position in the sliding sum S1
     - 48-bit sums
     - ``make test-dpll_product_sweep``
   * - ``cbm_epoch_arith``
     - ``num_q``, ``part_q``, ``delta_full_q``
     - intercept constants 254 and 6, and 16 times the frame offset
     - 58 bits, 57 bits
     - ``make test-frame_sweep``
   * - ``cbm_epoch_arith``
     - ``mul_hi_q``, ``mul_b_q`` into ``offset_q``, ``m2_square_q`` and ``diff_q``
     - shift-add multiplier, one bit of b per cycle: offset D times the increment, m2
       squared, n times m4
     - 64 x 40 bits
     - ``make test-frame_sweep``

The figures of the epoch arithmetic's products are given in the epoch arithmetic word
lengths document, under Time of arrival and Es/N0. The NCO accumulator has no multiplier.

Discipline loop target
----------------------

The loop's testbench feeds synthetic ToA at 1 kHz epochs with 300 ps RMS white phase noise
and a 1e-9 frequency step from the first epoch. The error is quantized to 2^-16 ns like a
real ToA, and the loop is closed through a double-precision phase integrator. A
double-precision model of the same loop, with the gains decoded from the same words, sees
the same noise. The gains follow a second-order design with damping 0.707 for the stated
noise bandwidth. After a settling time of at least eight time constants of the step
response, the RMS time error of the loop and of the model are compared. The requirement is
a ratio within 5% of one.

The figures are from ``make dpll-report`` (seed 1).

========== ======== ======== ======== ========= =============== ================ ======
bandwidth  kp word  ki word  settle   measured  RMS error (ps)  model RMS (ps)   ratio
========== ======== ======== ======== ========= =============== ================ ======
10 Hz      03abcc77 099299ff 1,000    20,000    44.207          44.207           1.0000
1 Hz       0689705f 10bba665 8,000    50,000    12.358          12.358           1.0000
0.1 Hz     0adbe6ff 17f03126 100,000  100,000   4.512           4.512            1.0000
========== ======== ======== ======== ========= =============== ================ ======

Settling and measurement are counted in epochs. The ratios agree to four places because
the remaining differences (the 2^-16 ns error quantization, the floor of each term and the
2^-48 ns frequency step) are orders of magnitude below the noise. Note that the RMS values
themselves vary with the noise sequence, most at 0.1 Hz, where 100 s of measurement holds
only some twenty loop time constants. The comparison is paired, so the ratio does not
share that spread.

Loop gains and integrator
-------------------------

A gain word holds a mantissa and a shift. The sweep narrows the mantissa, widening the
fixed lift so that the range stays the same, and separately drops fraction bits of the
integrator below the frequency word. The model is the double-precision loop with the
exact design gains. The figures are from ``make time-sweep`` with 20,000 measured epochs
per point, on a noise sequence of its own.

========= ============= ================= =============== =============== ======
bandwidth mantissa bits integrator bits   RMS error (ps)  model RMS (ps)  ratio
========= ============= ================= =============== =============== ======
10 Hz     6             24                40.993          40.911          1.0020
10 Hz     24            24                40.911          40.911          1.0000
10 Hz     24            0                 40.911          40.911          1.0000
1 Hz      6             24                14.337          14.355          0.9987
1 Hz      24            24                14.355          14.355          1.0000
1 Hz      24            0                 14.335          14.355          0.9986
0.1 Hz    6             24                1.746           1.745           1.0005
0.1 Hz    12            24                1.744           1.745           0.9999
0.1 Hz    24            24                1.745           1.745           1.0000
0.1 Hz    24            0                 16.049          1.745           9.1986
0.1 Hz    24            4                 1.609           1.745           0.9223
0.1 Hz    24            8                 1.718           1.745           0.9848
0.1 Hz    24            12                1.743           1.745           0.9990
0.1 Hz    24            16                1.745           1.745           0.9999
========= ============= ================= =============== =============== ======

The mantissa width barely matters, because a relative gain error of 2^-6 moves the noise
bandwidth by about 1%. The 24-bit mantissa is kept so that one word format covers every
bandwidth from 0.01 Hz at 20 kHz epochs to 10 Hz at 125 Hz epochs with full precision.
The integrator fraction matters at narrow bandwidths, where each update moves the
frequency by much less than one LSB of the word. At 0.1 Hz and 1 kHz eight fraction bits
already cost 1.5%, and 0.01 Hz at 20 kHz needs about eleven more bits for the same error,
so the 24 bits that the 64-bit integrator leaves below the 40-bit word are used in full.

Edge code
---------

The distance from the cycle time to the edge (below 16 ns) is truncated before it is
multiplied by the code scale. The sweep takes 20,000 random distances in one nominal
3.0 ns interval and compares the rounded code with (E - t) x 65,536 / 3 in double
precision. Rounding to a whole code alone gives 0.5 code maximum and 0.289 code RMS.

=================== ================ ================== ==================
distance frac. bits scale frac. bits max error (codes)  RMS error (codes)
=================== ================ ================== ==================
12                  16               5.666              3.084
14                  16               1.666              0.810
16                  16               0.667              0.334
18                  16               0.583              0.302
20                  16               0.521              0.291
22                  16               0.505              0.290
24                  16               0.501              0.290
20                  0                1.495              0.653
20                  2                0.750              0.328
20                  4                0.562              0.293
20                  8                0.521              0.291
20                  12               0.521              0.291
=================== ================ ================== ==================

Twenty distance bits and a Q16.16 scale keep every code within 0.53 of a step, so a
converter rebuilds each edge within one code step (45.8 fs at 3.0 ns), which the NCO bench
checks on every strobe. The 24 x 32-bit product is registered twice and rounded in the
stage after it.

Gain terms
----------

The loop sweep above scores whole-loop time error. ``dv/dpll/product_sweep.py`` scores the
term T itself against e x G in double precision, where G is the design gain of the same
table in frequency-word LSBs per nanosecond. It draws 20,000 phase errors within 1 ns and
narrows the mantissa with the lift widened as above. Errors are in frequency-word LSBs,
and the relative error is the maximum error over the largest exact term.

========= ====== ============= ================ ================ ==============
bandwidth term   mantissa bits max error (LSB)  RMS error (LSB)  relative error
========= ====== ============= ================ ================ ==============
10 Hz     kp     12            1.810e+03        1.050e+03        8.04e-05
10 Hz     kp     24            1.369e-01        7.940e-02        6.08e-09
10 Hz     ki     12            4.802e+01        2.786e+01        1.60e-04
10 Hz     ki     24            6.408e-03        3.718e-03        2.13e-08
1 Hz      kp     12            2.381e+01        1.382e+01        1.06e-05
1 Hz      kp     24            6.369e-02        3.695e-02        2.83e-08
1 Hz      ki     12            3.998e-01        2.319e-01        1.33e-04
1 Hz      ki     24            9.342e-05        5.417e-05        3.11e-08
0.1 Hz    kp     12            2.798e+01        1.623e+01        1.24e-04
0.1 Hz    kp     24            3.006e-03        1.744e-03        1.34e-08
0.1 Hz    ki     12            5.600e-04        3.249e-04        1.87e-05
0.1 Hz    ki     24            8.013e-07        4.335e-07        2.67e-08
========= ====== ============= ================ ================ ==============

With 24 mantissa bits every term is within 2^-23 of full scale, which
``make test-dpll_product_sweep`` requires. The terms at 12 bits are already far below the
loop noise, as the loop sweep shows, so the mantissa width is set by the range of
bandwidths that one word format must cover and not by accuracy.

Exact products
--------------

The selector's index times period and the ToA estimator's sliding sums carry no rounding,
so their sweep narrows the result until an error appears. Index cases draw 20,000 epoch
indexes below 1024 and periods among the legal divisors of 10^9. Sum cases run 200 windows
of 192 strobes with spacings of 4.17 to 32 bin samples from random frame positions, so the
52-bit position wraps, and compare S0 - 64 P and S1 - 2016 P, read as signed, with the
exact sums. Both figures are from ``make time-sweep``, and ``make test-dpll_product_sweep``
fails unless both are exact at the chosen width.

============================ ============ =================== ===================
product                      result bits  max error           RMS error
============================ ============ =================== ===================
index times period           39           5.50e+11 ns         4.96e+10 ns
index times period           40           0                   0
index times period           44 (chosen)  0                   0
sliding sums (2^-20 samples) 40           1.10e+12            6.50e+11
sliding sums (2^-20 samples) 42           0                   0
sliding sums (2^-20 samples) 48 (chosen)  0                   0
============================ ============ =================== ===================

The product needs 40 bits. The selector's words are 44 bits wide because they also hold
the span of 1024 periods (up to 2^40 ns) and signed differences from it. The sums keep 48
bits, six more than the largest spacing before a restart needs.
