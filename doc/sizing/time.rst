Time-side word lengths
======================

The time side has three multiplications that round: the discipline loop's proportional and
integral terms and the edge generators' code product. The selector's index times period is
an exact integer product and the NCO accumulator has no multiplier. Each rounding
multiplication is swept against a double-precision model by ``make time-sweep``
(``dv/dpll/gain_sweep.py`` and ``dv/nco/code_sweep.py``), which model the specified
arithmetic bit for bit and vary one width at a time around the chosen point. The loop and
code benches check that the RTL matches that arithmetic exactly.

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
checks on every strobe. The product is 24 x 32 bits, split into two 24 x 16 products and
one add over two register stages.
