Equalizer numerics
==================

The equalizer's constants and word lengths are fixed by a double-precision study of the
canceller in a simplified receiver, by a closed-form model of its mean behaviour and by a
word-length sweep of its output and update arithmetic. The study is
``dv/eq/eq_study.py`` (run by ``make eq-study``), the sweep ``dv/eq/eq_sweep.py`` (run by
``make eq-sweep``), and ``dv/eq/eq_taps.py`` computes the minimum-error taps that the
top-level tests compare with the block's. Every figure below is from these two targets with
their default seeds. Their short forms (``--quick``) check the no-echo behaviour and the
chosen word lengths in under a minute.

The study shows that the canceller as first specified, with the error y_k - A s_k, is not
stable inside the timing loop, nor is the form whose on-time reference adds the
interference constants p_1 to p_3 and whose taps start at 1.5 symbols. The study fixes the
error's reference and adds a timing term so that it is stable. With those changes the
no-echo targets are met. The echo-removal and
convergence targets are missed in several cases, and the reasons are given in the last
section.

The block builds the cheaper of the two forms, the on-time reference with p_1 to p_3 and
taps from 1.5 symbols, without the timing term. The study's stable form needs 80 constants
per channel (reference and slope at both phases over 20 decisions) and three more real
products per output, against three constants and no new multiplier. Its figures below
therefore show where the block misses the no-harm target as well, and the known issues list
every miss. The block's word lengths (the number formats of the equalizer specification)
are at least those that the sweep chooses: its twelve lane multipliers take the whole
28-bit tap and the exact 19-bit mid regressor, where the sweep needs only an 18-bit tap
operand and a 12-bit regressor, so the block's products add no error of their own.

Simplified receiver
-------------------

The study runs at the bin rate (20.833 MS/s complex). A random symbol stream is shaped by
the untruncated root-raised-cosine pulse at a random fractional delay, one echo is added
with its amplitude, delay and carrier phase, and complex white noise sets Es/N0. The 33-tap
matched filter is the one of the recommended settings for the rate. The cubic Lagrange
interpolator, the Gardner detector at two samples per symbol and the proportional-integral
loop use the gain words of the recommended settings with their tracking gains. The
equalized path is L symbols late, so the loop sees that much more delay. The ToA of an
epoch is the model's least-squares line through the first 64 on-time strobes of a
250-symbol epoch, taken against the true position of the direct wave.

The simplified receiver leaves out the following, so its ToA RMS is slightly below the
model's (1.6 to 1.8 ns at 20 dB against 2.31 ns).

* The channelizer response, the mixer and the ADC. Noise is white at the bin rate.
* The carrier loop. The carrier phase is known and there is no frequency or symbol-rate
  offset.
* Acquisition. The loop starts at the true timing with its tracking gains, and the
  equalizer adapts from symbol 1,000, after A has settled.
* The loop's own two-token correction delay and the table-based power normalization. The
  detector output is divided by its 256-strobe power average exactly.
* Fixed-point arithmetic, except in the closed-loop check of the word-length sweep.

The closed-form model treats every interpolant, regressor and reference as a row of
coefficients over the decisions. Over independent equiprobable decisions the expected
products are inner products of rows, so the taps at which the update has zero mean, the
mean Gardner output and its null follow exactly, for the composite pulse of the matched
filter without the interpolator. The loop-through slope is the change of the Gardner null
per unit change of the timing at which the taps adapted. Above 1 the loop and the taps
drive each other away, so the null drifts.

Composite pulse and pulse constants
-----------------------------------

The 33-tap matched filter spans only 1.9 symbols at 2.5 MBd and 1.0 symbol at 1.25 MBd, so
the composite pulse is not a raised cosine and has intersymbol interference at whole
symbols.

.. list-table::
   :header-rows: 1

   * - Rate (MBd)
     - Roll-off
     - p(1)
     - p(2)
     - q at 0.5 (RC)
     - q at 1.5 (RC)
   * - 1.25
     - 0.25
     - +0.1181
     - -0.0041
     - 0.6762 (0.6274)
     - -0.0931 (-0.1856)
   * - 2.5
     - 0.25
     - +0.0130
     - -0.0477
     - 0.6366 (0.6274)
     - -0.2011 (-0.1856)
   * - 5
     - 0.25
     - +0.0006
     - -0.0004
     - 0.6280 (0.6274)
     - -0.1865 (-0.1856)
   * - 1.25
     - 0.35
     - +0.0987
     - -0.0002
     - 0.6587 (0.6186)
     - -0.0832 (-0.1624)
   * - 2.5
     - 0.35
     - +0.0060
     - -0.0290
     - 0.6235 (0.6186)
     - -0.1740 (-0.1624)
   * - 5
     - 0.35
     - +0.0001
     - +0.0004
     - 0.6189 (0.6186)
     - -0.1628 (-0.1624)

The six regressor constants ``q_-2`` to ``q_3`` keep the raised cosine as reset values.
They are signed 16-bit words with 14 fraction bits.

.. list-table::
   :header-rows: 1

   * - Roll-off
     - ``q_-2`` .. ``q_3``
     - Words
   * - 0.25
     - 0.08662, -0.18562, 0.62737, 0.62737, -0.18562, 0.08662
     - 0x058B 0xF41F 0x2827 0x2827 0xF41F 0x058B
   * - 0.35
     - 0.05703, -0.16243, 0.61858, 0.61858, -0.16243, 0.05703
     - 0x03A6 0xF59B 0x2797 0x2797 0xF59B 0x03A6

Reference of the error and timing term
--------------------------------------

Any part of the error that a tap's regressor can explain moves that tap, and through it
the Gardner null. Two such parts exist in the first form. The reference A s_k does not hold
the composite pulse's whole-symbol interference nor its tails past the six constants, so
the taps fit the direct wave's own tails. A timing offset leaves the residual tau times the
pulse's slope, whose past part the taps absorb, which moves the null further the same way.
The error is therefore formed as e_k = y_k - A r_k - b u_k. The reference r_k is the
composite pulse rebuilt from the decisions at both phases over m = -16 to 3 (20 constants
on time with p_0 = 1, and 20 at the mid points), and u_k is the slope of the same pulse
rebuilt from the same decisions (20 and 20 constants). The timing term b is real and
tracked as b += 2^-10 Re(e_k) u_k at every adapted output. It enters only the error and
never y. The regressors s_k are unchanged. The lookback of 16 covers every decision that
the regressors of taps 2 to 25 reach.

No echo, 2.5 MBd, roll-off 0.25, taps adapted at the true timing (closed form):

.. list-table::
   :header-rows: 1

   * - Reference
     - Timing term
     - Lookback
     - Gardner null (ns)
     - Loop-through slope
   * - A s_k, raised-cosine constants
     - no
     - 2
     - +3.525
     - 1.233
   * - A s_k, composite constants
     - no
     - 2
     - +5.731
     - 1.701
   * - A r_k with p_1 to p_3 on time, taps from i = 3
     - no
     - 2
     - -2.312
     - 1.313
   * - composite, both phases
     - no
     - 8
     - -0.348
     - 1.733
   * - composite, both phases
     - yes
     - 2
     - -10.988
     - -0.159
   * - composite, both phases
     - yes
     - 8
     - -1.076
     - -0.015
   * - composite, both phases
     - yes
     - 12
     - -0.329
     - -0.005
   * - **composite, both phases**
     - **yes**
     - **16**
     - **-0.000**
     - **-0.003**

With lookback 16 and the timing term the null is also exact (below 0.0001 ns, every tap
zero) at 1.25 and 5 MBd with either roll-off. The reference with the interference
constants p_1 to p_3 on time and the taps starting at 1.5 symbols, without the timing
term, still has a loop-through slope above 1, because the tap at 1.5 symbols and the
mid-point regressors take up the slope of the pulse as the tap at one symbol does. In the
time domain these forms move the ToA on a clean channel (ToA mean against the equalizer
off on the same samples, per 10,000 symbols over 42,000 symbols, S = 10, 2.5 MBd unless
named). The limit for the mean is three standard errors, about 0.35 ns at 20 dB and
1.1 ns at 10 dB:

.. list-table::
   :header-rows: 1

   * - Structure
     - Es/N0 (dB)
     - First tap after 42,000 symbols
     - ToA mean moved (ns)
   * - A s_k, raised-cosine constants
     - 20
     - -0.076
     - -0.71, +2.27, +6.80, +13.10
   * - A s_k, raised-cosine constants
     - 10
     - -0.065
     - -0.23, +1.72, +4.92, +11.64
   * - A s_k, composite constants
     - 20
     - -0.014
     - -3.93, -3.26, -0.55, +4.28
   * - A s_k, composite constants
     - 10
     - +0.004
     - -3.38, -3.83, -2.84, +1.90
   * - p_1 to p_3 on time, taps from i = 3
     - 20
     - +0.009
     - -1.05, -0.89, -1.02, -1.40
   * - p_1 to p_3 on time, taps from i = 3
     - 10
     - +0.010
     - -1.10, -0.60, -1.19, -1.52
   * - p_1 to p_3 on time, taps from i = 3, 5 MBd
     - 20
     - +0.031
     - -1.58, -1.64, -1.66, -2.21
   * - p_1 to p_3 on time, taps from i = 3, 5 MBd
     - 10
     - +0.032
     - -1.78, -1.52, -1.28, -2.18
   * - p_1 to p_3 on time, taps from i = 3, 1.25 MBd
     - 20
     - +0.007
     - -2.34, -1.74, -1.80, -1.88
   * - p_1 to p_3 on time, taps from i = 3, 1.25 MBd
     - 10
     - +0.015
     - -2.69, -0.80, -2.49, -1.49

The reference and slope constants depend on the matched filter and the rate, so software
computes them with the recommended matched-filter words (``reference_constants`` in
``dv/eq/eq_taps.py``). They are signed 16-bit words with 14 fraction bits for r_k, and
signed 14-bit words with 10 fraction bits for u_k.

Look-ahead
----------

Echo of 0.1, taps fully converged (closed form), ToA bias (ns) and residual echo (dB):

.. list-table::
   :header-rows: 1

   * - Rate (MBd)
     - Delay (symbols)
     - Phase (deg)
     - Off
     - L = 2
     - L = 3
     - L = 4
   * - 2.5
     - 1.5
     - 0
     - -11.354
     - -2.454, -17.8
     - +0.464, -26.7
     - +0.549, -25.7
   * - 2.5
     - 2.5
     - 0
     - +9.234
     - +0.967, -25.7
     - -0.085, -35.3
     - -0.528, -37.6
   * - 2.5
     - 4.0
     - 0
     - -0.000
     - +0.166, -43.8
     - -0.352, -39.1
     - -0.460, -41.8
   * - 5
     - 5.0
     - 0
     - -0.000
     - -0.019, -50.8
     - +0.020, -50.9
     - +0.232, -32.7

Echoes in quadrature (90 and 270 degrees) leave below 0.013 ns at every look-ahead. L = 3
is chosen. L = 2 leaves 2.5 ns at 1.5 symbols, and L = 4 is no better than 3 while it adds
a symbol of loop delay. The six regressor constants span m = -2 to 3. An echo at a whole
number of symbols gives no mean bias to the Gardner detector of a symmetric pulse, which
is why 4 and 5 symbols read zero with the equalizer off.

Tap span and first tap
----------------------

Residual echo (dB) of fully converged taps against the delay of an echo of 0.1 at 2.5 MBd:

.. list-table::
   :header-rows: 1

   * - Delay (symbols)
     - 0.5
     - 0.75
     - 1.0
     - 1.25
     - 1.5
     - 3.3
     - 6.25
     - 9.7
     - 12.0
     - 12.5
     - 12.75
     - 13.0
   * - Residual (dB)
     - -6.3
     - -15.4
     - -22.7
     - -19.8
     - -26.7
     - -40.3
     - -47.0
     - -45.0
     - -17.8
     - -24.3
     - -6.4
     - +0.5

The first tap at i = 2 covers echoes from one symbol, and the 24 taps reach 12.5 symbols,
although the last taps cannot follow the pulse's tails past tap 25, so 12 symbols leaves
only 17.8 dB. Echoes under one symbol stay with the calibrated group delay.

Step, amplitude, update delay and normalization
-----------------------------------------------

The default step exponent is S = 10 (the reset value of the step field), and the useful
range is 9 to 12. With an echo at 1.5 symbols, S = 8 leaves -0.97 ns but raises the ToA
RMS to 1.39 times that with the equalizer off (1.17 times at S = 10), and S = 12 converges
four times slower (-3.66 ns left against -2.26 ns at S = 10, same samples).

The amplitude is tracked as A += (Re(y_k) d_n - A) 2^-6 (64 symbols) at every on-time
output while the equalizer is on, so it has settled before adaptation starts, and the
study starts adaptation in the same way. The update delay is zero outputs, because the
schedule updates the taps in the token after the compute token, before the next output is
formed, and the study uses the same order.

The regressors are unit decisions, so the taps are in units of the signal and their
convergence in outputs does not depend on the input level: the residual figures below are
identical at the nominal level and 20 dB below it. A step normalized by the measured
signal power scales the relative step by the inverse of the power. At 20 dB it gave the
same figures at the nominal level, an instantaneous residual of only -6.9 dB (against
-16.6 dB) at 10.5 dB below it, and diverged at 20 dB below it, so the step is not
normalized.

No harm
-------

No echo, 2.5 MBd, roll-off 0.25, 200 epochs after the settle count on four seeds, with the
equalizer adapting (S = 10) and off on the same samples:

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - Seed
     - Off mean / RMS (ns)
     - On mean / RMS (ns)
     - RMS ratio
     - Mean moved (ns)
     - 3 SE (ns)
   * - 10
     - 1
     - -0.528 / 5.224
     - -0.683 / 5.158
     - 0.987
     - -0.156
     - 1.108
   * - 10
     - 2
     - +0.106 / 5.807
     - -0.103 / 5.835
     - 1.005
     - -0.209
     - 1.232
   * - 10
     - 3
     - -0.136 / 5.167
     - +0.129 / 5.301
     - 1.026
     - +0.264
     - 1.096
   * - 10
     - 4
     - -0.208 / 5.028
     - -0.404 / 5.040
     - 1.002
     - -0.195
     - 1.067
   * - 20
     - 1
     - -0.291 / 1.658
     - -0.554 / 1.580
     - 0.953
     - -0.264
     - 0.352
   * - 20
     - 2
     - -0.060 / 1.828
     - -0.147 / 1.801
     - 0.985
     - -0.087
     - 0.388
   * - 20
     - 3
     - -0.173 / 1.604
     - -0.233 / 1.660
     - 1.035
     - -0.061
     - 0.340
   * - 20
     - 4
     - -0.192 / 1.662
     - -0.227 / 1.695
     - 1.020
     - -0.034
     - 0.353

Every row meets the targets. The margin on the mean at 20 dB is small (0.26 ns moved
against 0.35 ns on seed 1).

Echo cases
----------

Echo of 0.1, 200 epochs after a settle count of 5,000 symbols (S = 10). The limit is three
standard errors of the mean with the equalizer on, or 50 ps. The 1 us echo at 2.5 MBd is
the 2.5-symbol row, and the 1 us echo at 5 MBd the 5-symbol row.

.. list-table::
   :header-rows: 1

   * - Rate (MBd)
     - Delay (symbols)
     - Phase (deg)
     - Es/N0 (dB)
     - Off mean / RMS (ns)
     - On mean / RMS (ns)
     - Limit (ns)
     - RMS ratio
     - Mean
   * - 2.5
     - 1.5
     - 0
     - 10
     - -11.276 / 5.556
     - -2.489 / 5.654
     - 1.199
     - 1.018
     - missed
   * - 2.5
     - 1.5
     - 0
     - 20
     - -11.348 / 1.549
     - -2.992 / 1.593
     - 0.338
     - 1.028
     - missed
   * - 2.5
     - 1.5
     - 90
     - 10
     - -0.087 / 5.592
     - +0.184 / 5.619
     - 1.192
     - 1.005
     - met
   * - 2.5
     - 1.5
     - 90
     - 20
     - -0.099 / 1.543
     - +0.301 / 1.509
     - 0.320
     - 0.978
     - met
   * - 2.5
     - 1.5
     - 180
     - 10
     - +10.927 / 5.218
     - +2.632 / 5.059
     - 1.073
     - 0.970
     - missed
   * - 2.5
     - 1.5
     - 180
     - 20
     - +10.850 / 1.738
     - +1.934 / 1.868
     - 0.396
     - 1.075
     - missed
   * - 2.5
     - 1.5
     - 270
     - 10
     - -0.251 / 4.379
     - -0.268 / 4.473
     - 0.949
     - 1.021
     - met
   * - 2.5
     - 1.5
     - 270
     - 20
     - -0.098 / 1.753
     - +0.121 / 1.700
     - 0.361
     - 0.970
     - met
   * - 2.5
     - 2.5
     - 0
     - 10
     - +8.305 / 4.638
     - -0.570 / 4.751
     - 1.008
     - 1.024
     - met
   * - 2.5
     - 2.5
     - 0
     - 20
     - +8.766 / 2.223
     - +1.107 / 2.084
     - 0.442
     - 0.937
     - missed
   * - 2.5
     - 2.5
     - 90
     - 10
     - -0.327 / 4.707
     - -0.047 / 4.538
     - 0.963
     - 0.964
     - met
   * - 2.5
     - 2.5
     - 90
     - 20
     - -0.137 / 1.574
     - -0.443 / 1.592
     - 0.338
     - 1.011
     - missed
   * - 2.5
     - 2.5
     - 180
     - 10
     - -9.417 / 5.394
     - -1.254 / 5.673
     - 1.203
     - 1.052
     - missed
   * - 2.5
     - 2.5
     - 180
     - 20
     - -9.343 / 1.568
     - -1.301 / 1.635
     - 0.347
     - 1.042
     - missed
   * - 2.5
     - 2.5
     - 270
     - 10
     - -0.284 / 5.130
     - +0.524 / 4.921
     - 1.044
     - 0.959
     - met
   * - 2.5
     - 2.5
     - 270
     - 20
     - -0.547 / 1.764
     - -0.688 / 1.712
     - 0.363
     - 0.971
     - missed
   * - 2.5
     - 4
     - 0
     - 10
     - -0.876 / 5.128
     - +0.763 / 5.188
     - 1.101
     - 1.012
     - met
   * - 2.5
     - 4
     - 0
     - 20
     - -0.035 / 1.602
     - +0.050 / 1.653
     - 0.351
     - 1.032
     - met
   * - 2.5
     - 4
     - 90
     - 10
     - -0.386 / 5.451
     - -0.134 / 5.538
     - 1.175
     - 1.016
     - met
   * - 2.5
     - 4
     - 90
     - 20
     - -0.133 / 1.558
     - -0.388 / 1.649
     - 0.350
     - 1.058
     - missed
   * - 2.5
     - 4
     - 180
     - 10
     - -0.586 / 5.050
     - -0.786 / 5.100
     - 1.082
     - 1.010
     - met
   * - 2.5
     - 4
     - 180
     - 20
     - -0.448 / 1.550
     - -1.212 / 1.464
     - 0.311
     - 0.944
     - missed
   * - 2.5
     - 4
     - 270
     - 10
     - -0.744 / 4.488
     - -0.456 / 4.577
     - 0.971
     - 1.020
     - met
   * - 2.5
     - 4
     - 270
     - 20
     - -0.260 / 1.330
     - +0.232 / 1.362
     - 0.289
     - 1.024
     - met
   * - 5
     - 5
     - 0
     - 10
     - +0.340 / 2.497
     - -0.299 / 2.418
     - 0.513
     - 0.968
     - met
   * - 5
     - 5
     - 0
     - 20
     - -0.072 / 0.722
     - -0.339 / 0.814
     - 0.173
     - 1.127
     - missed
   * - 5
     - 5
     - 90
     - 10
     - +0.329 / 2.192
     - +0.174 / 2.135
     - 0.453
     - 0.974
     - met
   * - 5
     - 5
     - 90
     - 20
     - +0.108 / 0.731
     - -0.094 / 0.716
     - 0.152
     - 0.979
     - met
   * - 5
     - 5
     - 180
     - 10
     - -0.007 / 2.606
     - -0.085 / 2.584
     - 0.548
     - 0.992
     - met
   * - 5
     - 5
     - 180
     - 20
     - +0.074 / 0.724
     - +0.044 / 0.728
     - 0.155
     - 1.006
     - met
   * - 5
     - 5
     - 270
     - 10
     - +0.149 / 2.485
     - -0.014 / 2.476
     - 0.525
     - 0.996
     - met
   * - 5
     - 5
     - 270
     - 20
     - -0.075 / 0.814
     - -0.246 / 0.821
     - 0.174
     - 1.009
     - missed

Every RMS ratio is within 1.25 (at most 1.127). The mean is missed in 13 of 32 cases. The
equalizer removes 74 to 93 % of the bias of the 1.5 and 2.5-symbol echoes in phase, and
the rest has not settled after 5,000 symbols. The other misses are at 20 dB, with means of
0.25 to 1.21 ns against limits of 0.31 to 0.36 ns (0.17 ns at 5 MBd). The simplified
receiver itself reads up to 0.55 ns off with the equalizer off in these cases.

Convergence and tap distance
----------------------------

From zero taps, echo of 0.1 at 2.5 symbols and phase 0, 2.5 MBd, S = 10. The residual is
the echo left on the equalized path by taps averaged over one epoch, against the echo. The
instantaneous column uses the taps at symbol 5,000 alone. The distances compare the
epoch-averaged taps with the minimum-error taps of ``dv/eq/eq_taps.py`` in units of the echo
amplitude, first as the plain norm and then weighted by the regressor correlation, which is
the echo left by the difference on the equalized path.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - Level
     - Residual at 1,000 / 2,000 / 3,000 / 5,000 symbols (dB)
     - Instantaneous at 5,000 (dB)
     - Distance, plain / weighted
   * - 20
     - nominal
     - -16.6 / -16.2 / -15.7 / -18.7
     - -16.6
     - 0.298 / 0.110
   * - 10
     - nominal
     - -10.1 / -8.8 / -7.4 / -10.2
     - -7.5
     - 0.383 / 0.302
   * - 6
     - nominal
     - -6.1 / -4.5 / -3.5 / -6.2
     - -3.5
     - 0.494 / 0.476
   * - 20
     - -20 dB
     - -16.6 / -16.2 / -15.7 / -18.7
     - -16.6
     - 0.298 / 0.110
   * - 10
     - -20 dB
     - -10.1 / -8.8 / -7.4 / -10.2
     - -7.5
     - 0.383 / 0.302
   * - 6
     - -20 dB
     - -6.1 / -4.5 / -3.5 / -6.2
     - -3.5
     - 0.494 / 0.476

The target of 20 dB within 5,000 symbols is missed at every point. At 6 and 10 dB it is
out of reach for any canceller with 24 free complex taps: an ideal batch estimate of 24
complex taps from 5,000 symbols (10,000 outputs of regressor power 0.95) leaves 24 sigma^2
/ (10,000 x 0.95 x 0.01) of the echo power, with sigma^2 = 1 / (Es/N0), -12.0 dB at 6 dB
and -16.0 dB at 10 dB (-26.0 dB at 20 dB).

Tests that compare the block's taps, averaged over an epoch, with the minimum-error taps
after 5,000 adapted symbols should use the weighted distance, because the plain norm is
dominated by tap modes that leave almost nothing on the path. They should allow a weighted
distance of 0.17 times the echo amplitude at 20 dB, 0.45 at 10 dB and 0.72 at 6 dB, which
is 1.5 times the figures above. Zero taps are at a weighted distance of about 1.0, so such
a test still fails an equalizer that does not adapt.

Settle count
------------

Gardner null (ns) computed from epoch-averaged taps against adapted symbols, echo of 0.1
at phase 0, 2.5 MBd, 20 dB, S = 10, loop held at the true timing. The last column is the
null of the fully converged taps.

.. list-table::
   :header-rows: 1

   * - Delay (symbols)
     - 1,000
     - 2,000
     - 5,000
     - 10,000
     - 20,000
     - 40,000
     - Converged
   * - 1.5
     - -5.268
     - -4.511
     - -4.146
     - -3.010
     - -2.640
     - -2.705
     - +0.474
   * - 2.5
     - +4.569
     - +3.180
     - +1.861
     - +1.849
     - +1.016
     - -0.075
     - -0.085
   * - 4.0
     - +1.936
     - +1.657
     - +0.983
     - +1.281
     - +0.659
     - -0.368
     - -0.336

A settle count of 5,000 symbols is too short. The bias of echoes at 2.5 and 4 symbols is
within 0.04 ns of its converged value after 40,000 symbols, so the recommended default is
40,000 symbols (16 ms at 2.5 MBd). The 1.5-symbol echo has not settled by then.

Failing cases of earlier forms
------------------------------

The first draft, a linear canceller on the interpolants with the cursor fixed at one, only
older taps free and A tracking the output's own level, drifts on a clean channel at S =
10. After 42,000 symbols its first tap is -0.190 at 20 dB and -0.936 at 10 dB, and the ToA
mean has moved by -9.2, -14.1, -20.0 and -27.7 ns per 10,000 symbols at 20 dB and by -54,
-102, -132 and -151 ns at 10 dB, still drifting. A canceller on past decisions alone (one
tap set per phase on ``d_(n-1)`` to ``d_(n-24)``, with the reference and timing term
above) is stable but leaves the echo of the current and next symbols at the mid points.
For an echo of 0.1 three symbols late at 2.5 MBd it leaves +4.39 ns at phase 0 and -4.22
ns at 180 degrees, where the equalizer off leaves none, because an echo at a whole number
of symbols does not bias the detector.

Word lengths
------------

The sweep runs the equalizer in integer arithmetic and in double precision on the same
18-bit interpolants (16,384 per unit symbol at the nominal level) and the same decisions,
with the loop held at the true timing, and scores the fixed-point output y against the
double-precision one and the taps against the double-precision taps. Rounding y to the
18-bit interpolant gives 0.29 LSB RMS per part on its own. The stimuli are an echo of 0.1
at 2.5 symbols at the nominal level and 20 dB below it, and no echo, all at 20 dB and S =
10.

The output needs 24 real products (12 mid regressors times complex taps). The on-time
regressors are +-1 and need none. The update needs as many (error times mid regressor),
and the reference and timing term add three (A r_k, b u_k and Re(e_k) u_k).

Echo at the nominal level, one width varied around the chosen point (in bold):

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - y max (LSB)
     - y RMS (LSB)
     - Tap RMS (LSB)
   * - pulse fraction bits
     - 12
     - 16.204
     - 2.7366
     - 0.6463
   * - pulse fraction bits
     - **14**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - pulse fraction bits
     - 16
     - 2.362
     - 0.5503
     - 0.0382
   * - mid regressor fraction bits
     - 8
     - 3.024
     - 0.6799
     - 0.1361
   * - mid regressor fraction bits
     - **10**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - tap fraction bits
     - 8
     - 4.596
     - 1.1873
     - 0.2332
   * - tap fraction bits
     - 10
     - 2.979
     - 0.6779
     - 0.1364
   * - tap fraction bits
     - **12**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - tap operand fraction bits
     - 0
     - 6.827
     - 1.4989
     - 0.1397
   * - tap operand fraction bits
     - **2**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - accumulator fraction bits
     - 0
     - 8.794
     - 2.1068
     - 0.1468
   * - accumulator fraction bits
     - **2**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - error fraction bits
     - -2
     - 3.012
     - 0.6880
     - 0.1380
   * - error fraction bits
     - **0**
     - **3.103**
     - **0.6775**
     - **0.1354**
   * - error width
     - 12
     - 211.377
     - 28.4605
     - 4.5229
   * - error width
     - 14
     - 3.103
     - 0.6775
     - 0.1354
   * - update rounding
     - floor
     - 3.103
     - 0.6981
     - 0.1366
   * - update rounding
     - **nearest**
     - **3.103**
     - **0.6775**
     - **0.1354**

At 20 dB below the nominal level the chosen point gives 0.517 LSB RMS on y and 0.018 LSB
RMS on the taps. Rounding the update down instead of to the nearest value leaves 0.039 LSB
RMS on the taps there (against 0.018), a bias that grows as the taps shrink with the
level. The pulse constants are the most sensitive field, because a reference that misses
the direct wave by a pulse LSB moves the taps. Sixteen fraction bits would reduce the tap
error to 0.04 LSB, which the targets do not need. An error width of 14 bits suffices at
the nominal level, and 18 bits keep the full interpolant range for an amplitude that is
still settling.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Chosen width
   * - stored tap (``EqTapW``, ``EqTapFracW``)
     - 28 bits, 12 fraction bits, in interpolant LSBs (16 integer bits with the sign)
   * - tap operand of the output products
     - 18 bits, the stored tap rounded to nearest at 2 fraction bits
   * - pulse constants q_m and reference constants (``EqPulseW``, ``EqPulseFracW``)
     - 16 bits, 14 fraction bits
   * - slope constants
     - 14 bits, 10 fraction bits (not swept)
   * - mid regressor
     - 12 bits, 10 fraction bits, the sum of constants rounded to nearest
   * - output accumulator
     - 2 fraction bits, y rounded to nearest and saturated to 18 bits
   * - error
     - 18 bits, integer LSB
   * - update
     - error x mid regressor (18 x 12 bits), shifted by S and rounded to nearest into the
       12 tap fraction bits
   * - A and b
     - 8 and 16 fraction bits (not swept)

In the timing loop the chosen widths track the double-precision equalizer within 0.03 % of
the ToA RMS (ratio 0.9999 to 1.0002) and 0.007 ns of the mean, without echo and with an
echo of 0.1 at 2.5 symbols, at 10 and 20 dB, on 120 epochs after the settle count.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Status
   * - No harm (reference over m = -16 to 3 with the timing term): ToA RMS with the
       equalizer adapting at most 1.1 times off, 10 and 20 dB
     - 0.953 to 1.035 on four seeds
     - met
   * - No harm: mean moved less than three standard errors
     - at most 0.26 ns against 0.34 to 1.23 ns
     - met
   * - No harm with p_1 to p_3 on time and taps from i = 3, no timing term
     - ToA moved -0.60 to -2.69 ns per 10,000 symbols at 1.25, 2.5 and 5 MBd
     - missed
   * - Echo removal: mean within three standard errors or 50 ps
     - missed in 13 of 32 cases, up to -2.99 ns (1.5 symbols, 20 dB)
     - missed
   * - Echo removal: ToA RMS within 1.25 times
     - at most 1.127 against the equalizer off
     - met
   * - Convergence: residual 20 dB below the echo within 5,000 symbols
     - -18.7, -10.2 and -6.2 dB at 20, 10 and 6 dB, the same 20 dB below the nominal level
     - missed
   * - Word lengths: ToA of the fixed-point equalizer against double precision
     - RMS ratio 0.9999 to 1.0002, mean within 0.007 ns
     - met

Limits of the structure
-----------------------

The misses come from the half-symbol regressors themselves. The regressor sequence carries
the band-limited composite pulse, so its correlation matrix has eigenvalues from 4.8e-4 to
2.1, and eight of them lie below 0.005. The update converges each mode at a rate
proportional to its eigenvalue, so at S = 10 the smallest modes have time constants of
2x10^5 to 2x10^6 outputs. The bias converges far more slowly than the mean-square residual
(the null of the 2.5-symbol echo moves from +1.86 ns at 5,000 symbols to -0.08 ns at
40,000, while its residual already reads -18.7 dB at 5,000), which points to these modes:
they carry little power, but the Gardner detector draws its timing from the roll-off band
where they lie. A larger step reaches the bias sooner but raises the ToA RMS (S = 8 gave
-0.97 ns at 1.39 times the RMS of the equalizer off), and an update whitened by the
inverse of the known correlation (modes below 0.1 raised to 0.1) gave -0.15 ns at 1.51
times the RMS. The convergence target is out of reach at 6 and 10 dB for any canceller
with 24 free complex taps, as shown above.

The closest structure that the study points to has few free parameters for the
reflection: a parametric canceller that estimates one echo's complex gain and delay and
rebuilds it from the decisions with the composite pulse and its slope at that delay, so
that its estimate has three real parameters instead of 48 and its regressors are
well conditioned in the roll-off band. It keeps the decision reconstruction, the look-ahead,
the reference and timing term of this study. It was not built or simulated here.
