Equalizer numerics
==================

The one-echo canceller's constants, steps, search rules and word lengths are set by a
double-precision study in a simplified receiver, by closed-form rest points of the timing
loop, and by a word-length sweep of the new products. The study is ``dv/eq/eq_study.py``
(``make eq-study``), the sweep ``dv/eq/eq_sweep.py`` (``make eq-sweep``), and
``dv/eq/eq_taps.py`` computes the composite pulse, the recommended pulse tables and the
rest points. Every figure below is from one of these targets with its default seeds, and
each section names its target. The short forms (``--quick``) run in ``make test`` as
``eq_study_quick`` and ``eq_sweep_quick`` in under two minutes each.

The study confirms the look-ahead, the window, the table, the block length, the search
window, the threshold and the two-window rule. It changes the step exponents, removes the
fast start and the timing term b, and adds two search rules and a longer settle count. The
chosen values are collected in the last table. Every target of the specification is met in
double precision except convergence at 6 and 10 dB, which is limited by the noise in the
symbols left after the search. Echoes at exactly one symbol, at the end of the delay range,
keep about 1 ns of bias. ``make eq-study`` meets 184 of its 200 checks and exits with an
error for the other 16, which are 12 convergence runs at 6 and 10 dB, the echo at one symbol
at two phases, and echoes half a symbol late at 0 and 90 degrees, whose bias the equalizer
makes worse by 0.44 and 1.16 ns.

Simplified receiver
-------------------

A random symbol stream is shaped by the root-raised-cosine pulse cut at 8 symbols, as the
testbench's transmitter does, and passed through the channelizer's bin response at a
random fractional delay. Echoes are added with their gain, delay and carrier phase, and
complex white noise sets Es/N0 at the bin rate (20.833 MS/s). The recommended 33-tap
matched filter, the cubic Lagrange interpolator, the Gardner detector with its power
normalization and the proportional-integral timing loop with the recommended tracking
gains follow. The interpolants are scaled to 16,384 per unit symbol at the nominal level.
The equalizer follows the specification's equations, with its look-ahead, decisions,
block schedule, one-block update delay, search and track rules. The equalized path feeds
the Gardner detector L symbols late. Adaptation starts 1,000 symbols after the loop starts,
when the locks would be held. The ToA of an epoch is the model's line fit through its first
64 strobe positions, against the true symbol times.

Carrier recovery, the carrier offset, the ADC and the matched filter's rounding are left
out, and the decisions use the true carrier phase. A block always holds 32 on-time
outputs, because 32 symbols last at least 133 tokens at every rate up to 5 MBd, so the
128-token rule never extends a block.

Composite pulse and pulse table
-------------------------------

The composite pulse is the transmit pulse (the root-raised cosine of unit energy, cut at 8
symbols without a taper) through the bin response of the stored prototype and the
recommended matched-filter words, scaled to 1 at its centre. The bin
response changes the table by at most 6.5e-4 (5 MBd, roll-off 0.25), about 170 value
LSBs, so it is kept. The table is printed by
``python3 dv/eq/eq_taps.py --table --rate 2500000 --roll-off 0.25``, and the same script
prints the matched-filter words with ``--mf``. The first points of the recommended tables
are listed below (value and slope, then the words 2i and 2i + 1 in hexadecimal).

.. list-table::
   :header-rows: 1

   * - Rate, roll-off
     - g_0, s_0
     - g_8, s_8 (0.5 symbol)
     - g_16, s_16 (1 symbol)
     - g_24, s_24 (1.5 symbols)
     - g_56, s_56 (3.5 symbols)
   * - 1.25 MBd, 0.25
     - 1, 0 (40000, 00000)
     - +0.676225, -1.126825 (2B474, 6DF88)
     - +0.118118, -0.876597 (078F4, 71F97)
     - -0.093103, -0.001618 (FA0AA, 7FF96)
     - -0.014845, +0.035864 (FF0CC, 0092E)
   * - 1.25 MBd, 0.35
     - 1, 0 (40000, 00000)
     - +0.658689, -1.172177 (2A27F, 6D3EC)
     - +0.098735, -0.830859 (0651B, 72B4D)
     - -0.083254, +0.037878 (FAABF, 009B2)
     - -0.001347, +0.018890 (FFE9F, 004D6)
   * - 2.5 MBd, 0.25
     - 1, 0 (40000, 00000)
     - +0.636592, -1.264576 (28BDF, 6BC45)
     - +0.013013, -0.966276 (00D53, 708A2)
     - -0.201151, +0.077858 (F3205, 013EF)
     - -0.021056, +0.016926 (FEA70, 00455)
   * - 2.5 MBd, 0.35
     - 1, 0 (40000, 00000)
     - +0.623466, -1.294615 (27E6E, 6B494)
     - +0.006007, -0.906254 (00627, 71800)
     - -0.173970, +0.121616 (F4DDB, 01F22)
     - -0.007243, +0.016100 (FF895, 0041F)
   * - 5 MBd, 0.25
     - 1, 0 (40000, 00000)
     - +0.627968, -1.290012 (2830A, 6B5C2)
     - +0.000552, -0.944928 (00091, 70E19)
     - -0.186485, +0.155381 (F410A, 027C7)
     - -0.044787, +0.026172 (FD223, 006B3)
   * - 5 MBd, 0.35
     - 1, 0 (40000, 00000)
     - +0.618907, -1.307881 (279C3, 6B12F)
     - +0.000129, -0.891577 (00022, 71BC2)
     - -0.162801, +0.168684 (F594B, 02B2F)
     - -0.013094, +0.035486 (FF298, 00916)

The matched filter is cut at 33 taps, so the composite pulse is not a Nyquist pulse, and
its tail stays large at 5 MBd (g(3.5) = -0.045 at roll-off 0.25). This is why the
reference rows cover every lag.

The read rule takes the nearest point and adds its slope times the distance, so its error
is about g'' / 2 times the square of half the spacing. The table below gives the largest
error against the pulse over the arguments that the taps use (-15.5 to 3 symbols), from
``make eq-study``.

.. list-table::
   :header-rows: 1

   * - Spacing
     - Largest read error (2.5 MBd, 0.25)
   * - 1/8 symbol
     - 6.3e-3
   * - 1/16 symbol (chosen)
     - 1.6e-3
   * - 1/32 symbol
     - 4.0e-4

Over every rate and roll-off the chosen table reads within 1.71e-3 of the pulse (RMS
2.0e-4), and the slope it returns is within 0.11 per symbol. An echo of 0.1 then has tap
errors under 1.7e-4 of the direct wave, whose effect is part of the window figures below.
The largest slope is 1.37 per symbol, so the 19-bit slope word with 16 fraction bits has
one spare integer bit. The span of 256 points (16 symbols) covers the largest argument
that a tap reads, 15.5 symbols at lag -3 and a delay of 12.5 symbols.

Look-ahead and window
---------------------

With the taps at the true echo, the timing loop's rest point gives the ToA bias that the
window and the look-ahead leave. ``make eq-study`` computes it for an echo of 0.1 at
delays of 1 to 12.5 symbols in quarter-symbol steps, eight phases, both roll-offs and the
three rates, with the taps read from the recommended table. The worst bias over the delays
and phases is given below, in picoseconds.

.. list-table::
   :header-rows: 1

   * - Rate, roll-off
     - Echo left in place
     - W = 3, L = 3
     - W = 2, L = 3
     - W = 4, L = 3
     - W = 3, L = 2
     - W = 3, L = 4
   * - 1.25 MBd, 0.25
     - 22,440
     - 21.9
     - 111.3
     - 9.7
     - 36.5
     - 19.2
   * - 1.25 MBd, 0.35
     - 20,097
     - 2.3
     - 22.4
     - 2.1
     - 9.7
     - 3.6
   * - 2.5 MBd, 0.25
     - 11,354
     - 13.1
     - 92.4
     - 6.3
     - 74.7
     - 9.6
   * - 2.5 MBd, 0.35
     - 10,399
     - 2.4
     - 10.2
     - 0.8
     - 9.9
     - 1.9
   * - 5 MBd, 0.25
     - 5,795
     - 29.8
     - 169.5
     - 6.6
     - 83.3
     - 23.9
   * - 5 MBd, 0.35
     - 5,374
     - 2.8
     - 21.0
     - 0.9
     - 6.7
     - 2.6

W = 3 and L = 3 leave at most 29.8 ps (5 MBd, roll-off 0.25, echo at 1.5 symbols), under
the 50 ps of the echo-removal target. W = 2 and L = 2 do not. W = 4 and L = 4 gain little,
and a larger look-ahead adds delay to the timing loop, so L = 3 and W = 3 are kept.

Loop gains and steps
--------------------

The update reaches the taps one block after the block whose sums it used, so every
parameter loop has the form x(m + 1) = x(m) - k x(m - 1), with k the loop's gain per block.
Such a loop is stable for k < 1 and rings for k above 0.25. ``make eq-study`` computes k
from the pulse sums over the lags that each gradient uses, with 2^E between abs(a)^2 / 2
and abs(a)^2, which spans a factor of two for the delay.

.. list-table::
   :header-rows: 1

   * - Loop
     - Specified steps
     - Chosen steps
   * - amplitude A
     - 0.46 to 0.49 (Sr = 7)
     - 0.46 to 0.49 (Sr = 7)
   * - timing term b
     - 1.05 to 1.39 (Sr = 7)
     - removed
   * - gain a
     - 0.029 to 0.031 (Sa = 11), 0.11 to 0.12 in the fast start
     - 0.014 to 0.015 (Sa = 12)
   * - delay tau
     - 0.26 to 0.70 (St = 9), 1.05 to 2.79 in the fast start
     - 0.016 to 0.044 (St = 13)

The timing term b at Sr = 7 and the delay in the fast start are unstable. In the receiver
b reached 3x10^4 times A before 5,000 symbols, and with the fast start the delay strayed up
to 0.21 symbol from the echo in the first 16 blocks at 10 dB, against 0.15 without it. The
search starts the track close enough that the
fast start gains nothing, so it is removed (``EqFastBlocks`` = 0).

The timing term is stable at Sr = 9 (k = 0.26 to 0.35), but A is then four times slower,
and A's settling after a clear is what the first search window suffers from (see Search).
With b at Sr = 9 the residual runs were mixed, 2 of 8 against 3 of 8 runs 20 dB down at
6 dB, the same 6 of 8 at 10 dB with a better worst case (-18.0 against -14.3 dB). The clean,
range-end, short-echo and two-echo runs did not need it, because once the echo is cancelled
only its residual moves the loop's null. The timing term is therefore removed, with its
slope row and gradient, and Sr = 7 is kept. Keeping it would need Sr = 9 and a longer
warm-up, which were not studied together.

The gain and delay steps trade the noise of the estimate against its settling. The step
variants below run echoes of 0.1 at 1.5, 2.5 and 4 symbols (2.5 MBd) and 5 symbols (5 MBd)
with two seeds each from a clear, and give the residual at 5,000 adapted symbols (``make
eq-study``, section "step variants"). Sa = 12 and St = 13 had the most runs 20 dB down, and
St = 9 left delay errors up to 2.4 symbols at 6 dB and 0.41 at 10 dB. The convergence runs
below use other seeds and delays.

.. list-table::
   :header-rows: 1

   * - Variant
     - 6 dB, runs 20 dB down
     - 6 dB, median and worst (dB)
     - 10 dB, runs 20 dB down
     - 10 dB, median and worst (dB)
     - Largest delay error in the first 16 blocks, 10 dB (symbols)
   * - chosen (Sa 12, St 13, Sr 7)
     - 3 of 8
     - -17.3, -11.3
     - 6 of 8
     - -24.0, -14.3
     - 0.149
   * - Sa 11
     - 1 of 8
     - -17.6, -10.9
     - 6 of 8
     - -22.7, -14.2
     - 0.149
   * - Sa 13
     - 2 of 8
     - -18.6, -10.3
     - 6 of 8
     - -21.5, -14.2
     - 0.149
   * - St 9
     - 0 of 8
     - -5.4, 0.9
     - 2 of 8
     - -15.1, -3.6
     - 0.732
   * - St 11
     - 2 of 8
     - -16.7, -7.8
     - 6 of 8
     - -20.9, -10.7
     - 0.214
   * - St 12
     - 2 of 8
     - -16.2, -10.2
     - 5 of 8
     - -22.2, -13.3
     - 0.173
   * - St 14
     - 2 of 8
     - -18.5, -11.9
     - 5 of 8
     - -21.2, -14.3
     - 0.137
   * - Sr 8
     - 3 of 8
     - -18.7, -11.4
     - 6 of 8
     - -23.8, -14.3
     - 0.149
   * - timing term, Sr 7
     - 0 of 8
     - diverged (b/A reached 2.9e4)
     - 0 of 8
     - diverged (b/A reached 3.7e4)
     - diverged
   * - timing term, Sr 9
     - 2 of 8
     - -17.1, -12.0
     - 6 of 8
     - -23.1, -18.0
     - 0.151
   * - fast start 16, 2
     - 2 of 8
     - -17.4, -11.3
     - 5 of 8
     - -21.9, -15.3
     - 0.211
   * - B 16
     - 2 of 8
     - -17.3, -11.3
     - 6 of 8
     - -23.2, -14.4
     - 0.147
   * - B 64
     - 2 of 8
     - -17.4, -7.6
     - 5 of 8
     - -20.7, -13.3
     - 0.254

The block length is set by the shared engine. Eight requests of at most 240 cycles need
1,920 cycles, and 32 symbols at 5 MBd last 2,133 cycles, where 16 symbols would last 1,067.

Search
------

While a = 0 the output is the input, so the search statistics do not depend on the
equalizer. In noise alone, the search sums S(l) of adjacent lags are correlated through the
matched filter (coefficient 0.629 at 5 MBd, roll-off 0.25), and the threshold rule is a
ratio, so its false-alarm probability does not depend on Es/N0 or on the level. ``make
eq-study`` computes the detection probability of one window from 4 million draws of
correlated Gaussian sums with the rule's peak, neighbours and noise sum, and the
probability that two consecutive windows detect at lags within one of each other. It then
runs the vectorized search on a clean channel at 6 dB and 5 MBd for 2 million symbols
(1,930 windows after the first two of each stream) and counts detections and starts.

.. list-table::
   :header-rows: 1

   * - T
     - Window detection, computed
     - Start, computed
     - False starts per hour at 5 MBd
     - Simulated detections in 1,930 windows
     - Simulated starts
   * - 1024
     - 0.240
     - 7.0e-3
     - 123,000
     - 474 (463 computed)
     - 14
   * - 2048
     - 1.00e-2
     - 1.23e-5
     - 216
     - 18 (19 computed)
     - 0
   * - 3120 (chosen)
     - 6.66e-4
     - 5.52e-8
     - 0.97
     - 0 (1.3 computed)
     - 0
   * - 4096
     - 8.1e-5
     - 8.4e-10
     - 0.015
     - 0
     - 0

At 5 MBd the search completes 17.6 million windows an hour, so the two-window rule is what
keeps false starts rare. Without it the chosen threshold would start about 11,700 tracks an
hour. T = 3120 gives 0.97 false starts per hour at 6 dB and 5 MBd, and the rate falls in
proportion to the symbol rate below 5 MBd.

Two rules are added to the search.

- The first four blocks after a clear are not added to the search sums (warm-up). A starts
  from zero and takes a few blocks to settle, and until it does the direct wave's tail and
  its data noise fill the first window's sums. Without the warm-up the probability of a
  track by the second window was 0.52, 0.87 and 0.86 for echoes of 0.1 at 1.5 and 4 symbols
  (2.5 MBd) and 5 symbols (5 MBd) at 6 dB, against 0.89, 0.93 and 0.96 with it.
- A track starts only when its start gain clears the floor, abs(a)^2 2^F >= A^2. An echo
  14 symbols late shows its sidelobe at 12.5 symbols, and an in-phase echo half a symbol
  late shows as a small echo at 1.0 symbol once A and the timing loop have taken up the rest.
  Both detect at 20 dB with start gains of 0.014 to 0.037, around the floor. Without the rule
  they started and lost 17 and 8 tracks in 44,500 symbols, and every start restarts the
  settle count.

The probability of a track within 0.5 symbol of the echo by the end of the second window
was measured with an echo of 0.1 at 6 dB, 300 trials each, by ``make eq-study``.

.. list-table::
   :header-rows: 1

   * - Rate
     - Delay (symbols)
     - Phase (degrees)
     - Probability
   * - 2.5 MBd
     - 1.0
     - 0
     - 0.92
   * - 2.5 MBd
     - 1.5
     - 0
     - 0.89
   * - 2.5 MBd
     - 1.5
     - 180
     - 0.85
   * - 2.5 MBd
     - 2.5
     - 90
     - 0.99
   * - 2.5 MBd
     - 4.0
     - 0
     - 0.93
   * - 2.5 MBd
     - 6.3
     - 45
     - 0.89
   * - 2.5 MBd
     - 12.5
     - 0
     - 0.93
   * - 5 MBd
     - 5.0
     - 0
     - 0.96
   * - 5 MBd
     - 5.0
     - 180
     - 0.97
   * - 1.25 MBd
     - 1.25
     - 0
     - 0.78

The stated probability is therefore at least 0.75. A missed echo is found by the next
window pair, because every window's detection pairs with the one before it. Echoes between
lags and near the direct pulse's sidelobes (1.25 symbols at 1.25 MBd, 1.5 symbols) are
found least often, because A takes up part of them.

Floor and lost count
--------------------

With F = 10 the delay is frozen and the lost count runs while abs(a) is below 1/32 of A.
A false start forced by an estimate write (a = -0.022 at 3.4 symbols on a clean channel)
ended after 543 adapted symbols at both 6 and 20 dB (17 blocks), and no track started afterwards (``make eq-study``). An echo under the floor is
not tracked even when the search detects it.

Settle count
------------

The settle count must cover the start transient, because a track starts with up to 1/4
symbol between the search lag and the echo. ``make eq-study`` runs echoes of 0.1 at 1.75,
2.75 and 4.25 symbols at 2.5 MBd and 5.25 symbols at 5 MBd, phases 0 and 180, at 40 dB, and
computes the ToA bias that the estimate in use would give (the loop's rest point with those
taps) against the symbols since the track started. Each figure is the mean of three seeds,
because even at 40 dB the estimate moves by a few tens of picoseconds from block to block.

.. list-table::
   :header-rows: 1

   * - Echo
     - 1,000
     - 2,000
     - 3,000
     - 4,000
     - 5,000
     - 6,000
     - 8,000
     - 10,000
     - 12,000
     - 14,000
   * - 1.75 symbols, 0 deg, 2.5 MBd
     - -1.438
     - -0.797
     - -0.451
     - -0.261
     - -0.114
     - -0.094
     - -0.040
     - -0.027
     - +0.025
     - -0.011
   * - 1.75 symbols, 180 deg, 2.5 MBd
     - +0.147
     - +0.212
     - +0.135
     - +0.127
     - +0.090
     - +0.025
     - +0.010
     - -0.041
     - +0.001
     - -0.031
   * - 2.75 symbols, 0 deg, 2.5 MBd
     - -0.714
     - -0.228
     - -0.099
     - -0.020
     - +0.016
     - -0.003
     - +0.027
     - -0.015
     - -0.025
     - +0.026
   * - 2.75 symbols, 180 deg, 2.5 MBd
     - -0.756
     - -0.368
     - -0.208
     - -0.137
     - -0.100
     - -0.089
     - -0.053
     - -0.045
     - -0.013
     - -0.023
   * - 4.25 symbols, 0 deg, 2.5 MBd
     - +0.687
     - +0.304
     - +0.157
     - +0.082
     - +0.032
     - +0.024
     - +0.009
     - -0.012
     - -0.011
     - +0.001
   * - 4.25 symbols, 180 deg, 2.5 MBd
     - -0.123
     - -0.072
     - -0.051
     - -0.038
     - -0.045
     - -0.052
     - -0.028
     - -0.016
     - -0.030
     - -0.022
   * - 5.25 symbols, 0 deg, 5 MBd
     - -0.042
     - -0.031
     - -0.029
     - -0.015
     - -0.018
     - -0.014
     - -0.013
     - +0.003
     - -0.011
     - -0.004
   * - 5.25 symbols, 180 deg, 5 MBd
     - -0.080
     - -0.028
     - -0.003
     - +0.001
     - +0.007
     - -0.001
     - -0.003
     - -0.018
     - -0.001
     - -0.011
   * - largest magnitude
     - 1.438
     - 0.797
     - 0.451
     - 0.261
     - 0.114
     - 0.094
     - 0.053
     - 0.045
     - 0.030
     - 0.031

The header gives the symbols since the track started, and the figures are in ns. The
transient falls below 50 ps after about 10,000 symbols and stays within 31 ps from 12,000,
so the recommended settle threshold is 12,000 (0x2EE0). With the specified 5,000 a channel
could be taken as reference with up to 0.11 ns of bias left.

Targets in double precision
---------------------------

The targets are measured in the simplified receiver as a user sees them, against the true
symbol times, with the equalizer on from the start and the ToA taken from 250-symbol epochs
(``make eq-study``).

No harm compares the equalizer adapting with the equalizer off on the same noise, over 160
epochs after 13,000 symbols, so every run has 52,300 adapted symbols from a clear. No
track started in any run, and none of the 400 search windows detected. On a clean channel
the reference rows rebuild the direct wave's tail at every lag, so the search sums see only
noise there, and no phantom echo is started at 3.5 symbols or anywhere else.

.. list-table::
   :header-rows: 1

   * - Rate, roll-off
     - Es/N0
     - ToA RMS, off and adapting (ns)
     - RMS ratio
     - Mean moved (ns)
     - Three standard errors (ns)
     - Tracks started
     - Windows detecting
   * - 2.5 MBd, 0.25
     - 10 dB
     - 4.531, 4.577
     - 1.010
     - +0.382
     - 1.075
     - 0
     - 0 of 50
   * - 2.5 MBd, 0.25
     - 20 dB
     - 1.643, 1.690
     - 1.029
     - +0.291
     - 0.390
     - 0
     - 0 of 50
   * - 2.5 MBd, 0.35
     - 10 dB
     - 4.146, 4.175
     - 1.007
     - +0.156
     - 0.983
     - 0
     - 0 of 50
   * - 2.5 MBd, 0.35
     - 20 dB
     - 1.529, 1.557
     - 1.019
     - +0.095
     - 0.363
     - 0
     - 0 of 50
   * - 1.25 MBd, 0.25
     - 10 dB
     - 13.775, 13.825
     - 1.004
     - +0.010
     - 3.267
     - 0
     - 0 of 50
   * - 1.25 MBd, 0.25
     - 20 dB
     - 2.933, 2.979
     - 1.016
     - -0.111
     - 0.696
     - 0
     - 0 of 50
   * - 5 MBd, 0.25
     - 10 dB
     - 2.362, 2.379
     - 1.007
     - -0.026
     - 0.560
     - 0
     - 0 of 50
   * - 5 MBd, 0.25
     - 20 dB
     - 0.687, 0.702
     - 1.022
     - -0.066
     - 0.163
     - 0
     - 0 of 50

Echo removal runs an echo of 0.1 at four phases, starts measuring 12,000 symbols after the
track starts, and takes 200 epochs. The limit is three standard errors of the equalized
ToA or 50 ps, whichever is larger, and the RMS is compared with the equalizer off on the
same noise without the echo. At 2.5 MBd an echo at 2.5 symbols is the 1 us echo, and at 5
MBd 1 us is 5 symbols. All 72 checks are met.

.. list-table::
   :header-rows: 1

   * - Rate, roll-off
     - Delay (symbols)
     - Es/N0
     - Echo left in place, mean (ns)
     - Equalized, mean at 0, 90, 180, 270 degrees (ns)
     - Limit (ns)
     - RMS against a clean channel
   * - 2.5 MBd, 0.25
     - 1.5
     - 10 dB
     - -11.04, -0.23, +10.77, -0.10
     - +0.334, -0.049, +0.129, +0.065
     - 1.021 to 1.157
     - 1.002 to 1.020
   * - 2.5 MBd, 0.25
     - 1.5
     - 20 dB
     - -11.39, -0.33, +10.88, -0.46
     - +0.019, -0.121, +0.117, -0.135
     - 0.336 to 0.380
     - 0.997 to 1.029
   * - 2.5 MBd, 0.25
     - 2.5
     - 10 dB
     - +8.26, -0.83, -9.80, -0.37
     - -0.276, -0.410, -0.443, -0.035
     - 0.917 to 1.089
     - 1.002 to 1.028
   * - 2.5 MBd, 0.25
     - 2.5
     - 20 dB
     - +8.73, -0.16, -9.27, -0.21
     - +0.086, +0.141, +0.188, +0.083
     - 0.288 to 0.367
     - 0.965 to 1.030
   * - 2.5 MBd, 0.25
     - 4
     - 10 dB
     - -0.05, +0.19, -0.69, +0.27
     - +0.326, +0.547, +0.026, +0.687
     - 1.019 to 1.269
     - 0.969 to 1.045
   * - 2.5 MBd, 0.25
     - 4
     - 20 dB
     - -0.11, -0.16, -0.38, -0.36
     - +0.065, +0.150, +0.053, -0.045
     - 0.305 to 0.395
     - 0.971 to 1.033
   * - 5 MBd, 0.25
     - 5
     - 10 dB
     - +0.51, +0.02, +0.22, -0.15
     - +0.477, -0.009, +0.196, -0.198
     - 0.464 to 0.523
     - 0.983 to 1.068
   * - 5 MBd, 0.25
     - 5
     - 20 dB
     - +0.03, +0.03, +0.13, +0.09
     - +0.013, -0.010, +0.008, +0.037
     - 0.144 to 0.184
     - 0.959 to 1.082
   * - 2.5 MBd, 0.35
     - 1.5
     - 20 dB
     - -10.41, +10.13
     - -0.026, +0.072 (phases 0, 180)
     - 0.303 to 0.320
     - 1.000 to 1.022
   * - 2.5 MBd, 0.35
     - 4
     - 20 dB
     - +0.03, -0.04
     - +0.121, +0.161 (phases 0, 180)
     - 0.278 to 0.302
     - 0.993 to 1.042

The first canceller's failing cases are among these. The echo at 1.5 symbols at 0 and 180
degrees now leaves +0.019 and +0.117 ns at 20 dB against limits of 0.336 and 0.380 ns (the
first canceller left up to -2.99 ns), the echo at 2.5 symbols leaves +0.083 to +0.188 ns at
20 dB against limits of 0.288 to 0.367 ns, and no harm at 20 dB moves the mean by at most
0.291 ns against 0.390 ns, with RMS ratios of 1.016 to 1.029. The 200 epochs resolve about
0.1 ns at 20 dB, so a bias under 50 ps is shown by the rest points and the settle transient
rather than by these runs.

Convergence
-----------

``make eq-study`` starts from a clear with the chosen steps and runs echoes of 0.1 at 1.5
symbols (0 degrees), 2.5 (90), 4 (180) and 12 (45) at 2.5 MBd and 5 symbols (270) at 5 MBd,
at 6, 10 and 20 dB, at the nominal level and 20 dB below it, with two seeds each. The
residual is the power of the echo that the estimate in use leaves on the equalized path,
over the echo's own power, 5,000 adapted symbols after the clear. The search takes 2,208
symbols with its warm-up, so the track has about 2,800 symbols. Levels do not change the
figures, because the gradients and the delay's normalization scale with the level.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Runs 20 dB down
     - Median residual
     - Worst residual
     - Largest gain distance
     - Largest delay distance
     - Least-squares bound, mean and 95th percentile
   * - 20 dB
     - 20 of 20
     - -28.4 dB
     - -25.0 dB
     - 0.050 of the echo
     - 0.026 symbol
     - -35.5 and -31.3 dB
   * - 10 dB
     - 17 of 20
     - -23.3 dB
     - -19.5 dB
     - 0.100 of the echo
     - 0.058 symbol
     - -25.5 and -21.3 dB
   * - 6 dB
     - 11 of 20
     - -21.0 dB
     - -11.2 dB
     - 0.202 of the echo
     - 0.118 symbol
     - -21.5 and -17.3 dB

The bound is the residual of a least-squares estimate of a and tau from the 2,792 symbols
after the search, with the noise of the interpolants and the pulse sums of the table. Even
that estimate misses 20 dB in about a quarter of the runs at 6 dB, so the convergence target
is out of reach for this structure at 6 dB, and at 10 dB it is met in the median but not in
every run. The misses at 10 dB are at -19.5 and -19.7 dB. At 6 dB two runs at 5 MBd needed
four search windows, and all four runs with the echo at 12 symbols missed (-13.8 to -16.0
dB). The distances that the convergence test can hold the estimate to are those of the
table, 0.05 of the echo and 0.03 symbol at 20 dB, 0.10 and 0.06 at 10 dB, and 0.20 and 0.12
at 6 dB.

Echoes outside the model
------------------------

An echo under one symbol is not cancelled. The ToA bias it leaves is given below for an
echo of 0.1, from the timing loop's rest point without the equalizer (``make eq-study``,
ns, 2.5 MBd, roll-off 0.25). At roll-off 0.35 the figures are within 0.2 ns of these, at
5 MBd they are half and at 1.25 MBd twice as large.

.. list-table::
   :header-rows: 1

   * - Delay (symbols)
     - 0 deg
     - 45 deg
     - 90 deg
     - 135 deg
     - 180 deg
     - 225 deg
     - 270 deg
     - 315 deg
   * - 0.1
     - +3.59
     - +2.76
     - +0.37
     - -2.75
     - -4.34
     - -2.75
     - +0.37
     - +2.76
   * - 0.2
     - +6.91
     - +5.26
     - +0.60
     - -5.25
     - -8.11
     - -5.25
     - +0.60
     - +5.26
   * - 0.3
     - +9.67
     - +7.25
     - +0.61
     - -7.24
     - -10.86
     - -7.24
     - +0.61
     - +7.25
   * - 0.4
     - +11.63
     - +8.52
     - +0.38
     - -8.51
     - -12.35
     - -8.51
     - +0.38
     - +8.52
   * - 0.5
     - +12.54
     - +8.92
     - 0.00
     - -8.92
     - -12.54
     - -8.92
     - 0.00
     - +8.92
   * - 0.6
     - +12.22
     - +8.42
     - -0.38
     - -8.44
     - -11.53
     - -8.44
     - -0.38
     - +8.42
   * - 0.7
     - +10.61
     - +7.07
     - -0.61
     - -7.12
     - -9.51
     - -7.12
     - -0.61
     - +7.07
   * - 0.8
     - +7.81
     - +5.05
     - -0.60
     - -5.13
     - -6.75
     - -5.13
     - -0.60
     - +5.05
   * - 0.9
     - +4.12
     - +2.61
     - -0.37
     - -2.68
     - -3.48
     - -2.68
     - -0.37
     - +2.61
   * - 1.0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00

``make eq-study`` also runs echoes at the ends of the delay range, outside it and in pairs,
at 20 dB and 2.5 MBd. The ToA is averaged over 120 epochs from 15,200 symbols, so its
standard error is about 0.13 ns. The analytic column is the rest point without the
equalizer, or with only the stronger echo cancelled for the pairs.

.. list-table::
   :header-rows: 1

   * - Echoes (gain at delay in symbols, phase)
     - Without the equalizer, measured and analytic (ns)
     - Equalized (ns)
     - Starts and ends
     - Final state and estimate
   * - 0.1 at 1, 0 deg
     - -0.068, 0.000
     - +1.339
     - 1, 0
     - tracking, 0.095 at 1.049
   * - 0.1 at 1, 180 deg
     - -0.360, 0.000
     - -0.799
     - 1, 0
     - tracking, 0.097 at 1.026
   * - 0.1 at 12.5, 0 deg
     - -0.784, -0.006
     - -0.029
     - 1, 0
     - tracking, 0.101 at 12.497
   * - 0.1 at 12.5, 90 deg
     - -0.157, 0.000
     - +0.152
     - 1, 0
     - tracking, 0.098 at 12.491
   * - 0.1 at 0.5, 0 deg
     - +12.315, +12.536
     - +12.750
     - 2, 2
     - no echo
   * - 0.1 at 0.5, 90 deg
     - -0.253, 0.000
     - +0.903
     - 1, 0
     - at a limit, 0.069 at 1.000
   * - 0.1 at 0.5, 180 deg
     - -12.772, -12.536
     - -12.825
     - 1, 0
     - tracking, 0.034 at 1.015
   * - 0.1 at 14, 0 deg
     - -0.050, 0.000
     - +0.266
     - 0, 0
     - no echo
   * - 0.1 at 14, 180 deg
     - -0.564, 0.000
     - -0.233
     - 0, 0
     - no echo
   * - 0.1 at 2.5, 0 deg and 0.05 at 6, 90 deg
     - +8.822, +0.010
     - +0.050
     - 1, 0
     - tracking, 0.101 at 2.508
   * - 0.1 at 4, 180 deg and 0.05 at 1.5, 0 deg
     - -5.927, -5.923
     - -6.143
     - 1, 0
     - tracking, 0.097 at 3.987
   * - 0.05 at 3, 0 deg and 0.1 at 9, 270 deg
     - -0.400, 0.000
     - +0.020
     - 1, 0
     - tracking, 0.101 at 8.994

The echo at 12.5 symbols is cancelled within the limit. The echo at exactly one symbol is
tracked, but it leaves +1.34 and -0.80 ns, far outside 50 ps. At one symbol the echo's
main lobe falls on the neighbouring symbols that the Gardner detector reads, so the ToA is
most sensitive to the delay's error there, and the estimate sits next to its lower limit
(1.049 and 1.026 symbols). The
echo-removal target is therefore met from 1.5 symbols, the shortest delay of its cases, and
not at one symbol.

Outside the range the equalizer stays stable and reports its state. An echo 14 symbols late
is not tracked and its sidelobe at 12.5 symbols costs nothing. An echo half a symbol late
shows as a small echo at 1.0 symbol, which is tracked at the delay limit with a gain near
the floor. The ToA moves by -0.05 to +1.16 ns from the uncancelled bias, which is itself
up to 12.5 ns, and in phase the track started and ended twice in 44,500 symbols because its
gain sits on the floor. Without the start rule the same channels started and lost 17 tracks
(0.5 symbol) and 8 tracks (14 symbols) with start gains of 0.014 to 0.037. Every start
restarts the settle count, so such a channel settles late, and cables whose double
reflection is under one symbol at the rate in use are outside the equalizer's range.

With two echoes the stronger is tracked from one start, and the weaker stays on the path
with its own bias. When the weaker echo is 1.5 symbols late and in phase, it leaves about
-6 ns, as the rest point predicts.

Word lengths
------------

``make eq-sweep`` records the engine's requests (the estimate and the block sums) from six
double-precision runs at 2.5 MBd: an echo of 0.1 at 2.5 symbols at the nominal level and 20
dB below it, an echo at 12 symbols at 5 MBd, an echo at 1.5 symbols at 6 dB, an echo of 0.3
at 4 symbols near full scale, and a clean channel. Each product is then formed at each
width with every other quantity in double precision, and scored by its maximum absolute and
RMS error against double precision. Products not listed are exact, namely T N (16 bits by
the noise sum) and Q = abs(S)^2 of the exact search sums.

.. list-table::
   :header-rows: 1

   * - Product or word
     - Error measured
     - Fraction bits swept
     - Max error
     - RMS error
   * - table value word g_i
     - g(t), value LSB (2^-18)
     - 14, 16, **18**, 20
     - 7.89, 1.99, **0.50**, 0.12
     - 3.90, 0.98, **0.24**, 0.06
   * - table slope word s_i
     - g(t), value LSB
     - 12, 14, **16**, 18
     - 0.97, 0.23, **0.06**, 0.015
     - 0.27, 0.072, **0.018**, 0.004
   * - interpolation product (abs(t) - t_i) s_i
     - g(t), value LSB
     - 14, 16, **18**, 20
     - 8.00, 2.00, **0.50**, 0.125
     - 3.76, 0.94, **0.24**, 0.060
   * - tap a g
     - tap, interpolant LSB
     - 2, 4, **6**, 8
     - 0.174, 0.044, **0.011**, 0.003
     - 0.071, 0.018, **0.0045**, 0.0011
   * - reference A g
     - reference, interpolant LSB
     - 2, 4, **6**, 8
     - 0.125, 0.031, **0.0078**, 0.002
     - 0.060, 0.015, **0.0039**, 0.0009
   * - error e and block sums G
     - G, interpolant LSB
     - 0, 1, **2**, 4
     - 0.70, 0.35, **0.18**, 0.044
     - 0.41, 0.20, **0.10**, 0.026
   * - gradient products g G and g' G
     - gain step, gain LSB (2^-10)
     - 4, 6, **8**, 12
     - 0.076, 0.022, **0.0049**, 0.0003
     - 0.028, 0.007, **0.0018**, 0.0001
   * - Re(conj(a) Gt)
     - delay step, delay LSB (2^-16)
     - -8, -4, **0**, 4
     - 0.062, 0.0039, **0.0002**, 0.0000
     - 0.015, 0.0011, **0.0001**, 0.0000
   * - abs(a)^2
     - LSB^2, and exponent or floor decisions changed
     - -16, -8, **0**, 4
     - 32,726 (181 changed), 128 (none), **0.5 (none)**, 0.03 (none)
     - 20,955, 76, **0.29**, 0.018
   * - gain a after an update
     - gain, 2^-10 LSB
     - 8, **10**, 12
     - 2.77, **0.71**, 0.17
     - 1.64, **0.41**, 0.10
   * - delay tau after an update
     - delay, 2^-16 symbol
     - 12, 14, **16**, 18
     - 8.00, 2.00, **0.50**, 0.125
     - 4.53, 1.18, **0.29**, 0.073

The chosen widths are in bold. The tap and reference words move an output or an error by
at most 0.175 and 0.146 LSB summed over all 38 lags. Q truncated to 8 bits above the LSB^2
changed no detection in 20,000 draws near the threshold, so Q and T N are kept whole.

The stored widths hold the largest values. The bound for the error is the full-scale input
plus a reference row 1.25 times the largest amplitude whose pulse sum (1.81) fits full
scale, since A overshoots by about 21 percent after a clear. It needs 22 bits with 2
fraction bits, and one block of 33 outputs per phase and 32 blocks of search add 6 and 5
bits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width (fraction bits)
     - Needed by the stimuli
     - Needed by the full-scale bound
   * - error e
     - 22 (2)
     - not recorded
     - 22
   * - block sums G
     - 29 (2)
     - 24
     - 27
   * - search sums S
     - 35 (2)
     - 27
     - 32
   * - taps h
     - 24 (6)
     - not recorded
     - 24
   * - reference rows f
     - 24 (6)
     - not recorded
     - 24
   * - gain a
     - 28 (10)
     - 26
     - not bounded
   * - amplitude A
     - 28 (10)
     - 28
     - not bounded

The amplitude word has no spare bit near full scale, because A overshoots after a clear.
The package widths are kept.

With every chosen width at once, the fixed-point equalizer in the receiver starts its
track in the same block as double precision, and over 40 epochs after the settle count it
moves the mean ToA by -0.0000 ns at the nominal level and -0.0033 ns 20 dB below it, with
RMS ratios of 0.9998 and 1.0016 (``make eq-sweep``).

Chosen values
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Specified
     - Chosen
     - Deciding figure
   * - look-ahead L, window W
     - 3, 3
     - 3, 3
     - 29.8 ps worst bias with converged taps
   * - table
     - 256 points at 1/16 symbol
     - unchanged
     - read error 1.71e-3 at most
   * - block B
     - 32 symbols
     - 32 symbols
     - engine time 1,920 of 2,133 cycles at 5 MBd
   * - gain step Sa
     - 11
     - 12
     - gain noise at 6 dB
   * - delay step St
     - 9
     - 13
     - delay noise at 6 and 10 dB
   * - reference step Sr
     - 7
     - 7
     - loop gain 0.47
   * - timing term b
     - tracked
     - removed
     - unstable at Sr = 7, no gain in any case
   * - fast start
     - 16 blocks, shift 2
     - none
     - delay loop gain above 1
   * - search window
     - 32 blocks
     - 32 blocks
     - detection at 6 dB
   * - threshold T
     - 3120
     - 3120
     - 0.97 false starts per hour at 6 dB, 5 MBd
   * - two-window rule
     - yes
     - yes
     - about 11,700 false starts per hour without it
   * - warm-up after a clear
     - none
     - 4 blocks
     - first-window misses
   * - start gain above the floor
     - not required
     - required
     - start and loss cycles outside the range
   * - floor F, LOST
     - 10, 16
     - 10, 16
     - false start undone in 543 symbols
   * - settle threshold
     - 5,000
     - 12,000
     - start transient within 50 ps

Earlier free-tap canceller
--------------------------

The first canceller had 24 free complex taps at half-symbol lags. Its regressors carry the
band-limited pulse, so their correlation had eigenvalues from 4.8e-4 to 2.1, and the modes
in the roll-off band, where the Gardner detector takes its timing, needed 2x10^5 to 2x10^6
outputs to converge. It missed the echo-removal mean in 13 of 32 cases (up to -2.99 ns at
1.5 symbols and 20 dB), and its residual after 5,000 symbols was -18.7, -10.2 and -6.2 dB
at 20, 10 and 6 dB. The one-echo structure has three real parameters with well-conditioned
gradients, and it reaches the main lobe of an echo that free taps could not.
