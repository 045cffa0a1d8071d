Timing and carrier recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Timing recovery (``cbm_timing``) follows the matched filter. It interpolates the filter
output at two points per symbol with a cubic Farrow interpolator, schedules the points
with a per-channel position register, and steers that register with a Gardner detector
and a proportional-integral loop. Carrier recovery (``cbm_carrier``) takes the on-time
interpolants, runs a Costas loop with a frequency-locked aid and an optional third
integrator, and returns frequency and phase corrections to the channel's mixer. Its
detectors with their normalization and the output token (``cbm_carrier_detect``), the lock
detector with the signal presence test (``cbm_carrier_lock``) and the loop filter
(``cbm_carrier_loop``) are modules of their own under ``cbm_carrier``. Both
units keep their state in per-channel arrays, act only on the first cycle of a token
(``slot`` = 1), and never stall. The second cycle of a slot passes through with its
header and ``strobe`` = 0.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Direction
     - Type
     - Description
   * - both
     - ``clk_i``, ``rst_ni``
     - in
     - logic
     - block clock and synchronized reset
   * - both
     - ``cfg_i[NumChannels]``
     - in
     - ``chan_cfg_t``
     - per-channel settings
   * - ``cbm_timing``
     - ``mf_i``
     - in
     - ``mf_token_t``
     - matched-filter output
   * - ``cbm_timing``
     - ``car_lock_i``
     - in
     - logic [NumChannels-1:0]
     - carrier lock flags, from ``car_lock_o``
   * - ``cbm_timing``
     - ``interp_next_o``
     - out
     - ``interp_token_t``
     - the token of ``interp_o`` a cycle early, every field but ``sample.im`` and
       ``sym_lock`` straight from a register
   * - ``cbm_timing``
     - ``interp_o``
     - out
     - ``interp_token_t``
     - one token per input cycle
   * - ``cbm_timing``
     - ``eq_next_i``, ``eq_i``
     - in
     - ``interp_token_t``
     - equalized stream, in the slot timing of ``interp_next_o`` and ``interp_o``
   * - ``cbm_timing``
     - ``sym_lock_o``
     - out
     - logic [NumChannels-1:0]
     - symbol lock flag per channel
   * - ``cbm_carrier``
     - ``interp_i``
     - in
     - ``interp_token_t``
     - from ``cbm_timing``
   * - ``cbm_carrier``
     - ``eq_i``
     - in
     - ``interp_token_t``
     - equalized stream, in the slot timing of ``interp_i``
   * - ``cbm_carrier``
     - ``eq_state_i[NumChannels]``
     - in
     - ``eq_state_t``
     - equalizer state per channel, copied into the symbol token
   * - ``cbm_carrier``
     - ``symbol_o``
     - out
     - ``symbol_token_t``
     - one token per input cycle
   * - ``cbm_carrier``
     - ``corr_o[NumChannels]``
     - out
     - ``carrier_corr_t``
     - registered corrections, read by the mixer
   * - ``cbm_carrier``
     - ``lock_loss_o``
     - out
     - logic [NumChannels-1:0]
     - one-cycle lock-loss pulse per channel
   * - ``cbm_carrier``
     - ``car_lock_o``
     - out
     - logic [NumChannels-1:0]
     - carrier lock flag per channel

The ``chan_cfg_t`` fields used are ``enable`` and ``interval``, ``tr_kp``, ``tr_ki``,
``sym_lock_on`` and ``sym_lock_off`` by timing recovery, and ``cr_kp``, ``cr_ki``,
``cr_kf``, ``cr_k3``, ``fll_enable``, ``third_enable``, ``car_lock_on`` and
``car_lock_off`` by carrier recovery. A token whose channel number is not below
``NumChannels`` passes through with ``strobe`` = 0 and touches no state.

Gain words and thresholds
^^^^^^^^^^^^^^^^^^^^^^^^^

Every loop gain is a 16-bit word with a mantissa and a left shift, so that one format
covers all rates without a divider.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - shift s
     - 15:11
     - left shift, 0 to 31
   * - mantissa m
     - 10:0
     - unsigned, 0 to 2047

In the equations below, ``gain(x, g, b)`` is the signed product x * m shifted left by
s + b, limited to 0 to 31, and saturated to the width of the register it feeds, and
``gain(x, g)`` is the same with b = 0. The lock thresholds are unsigned Q4.12 numbers
(4096 is 1.0) compared with the lock levels defined below.

Normalization
^^^^^^^^^^^^^

Each unit keeps its own average of the on-time interpolant power p = I^2 + Q^2 per
channel and divides every detector output by it, so that the loop gains and lock levels
do not depend on the signal level. ``Pf`` holds the average with four fraction bits, and
``warm`` counts the channel's on-time strobes up to 16. The division is a power of two
and a reciprocal of the average's mantissa from a 16-entry table, taken together as the
scale S from ``Pf`` before the strobe's own update.

.. code-block:: text

   at an on-time strobe:
     S    = scale(Pf)
     Pf   = (warm == 0) ? 16 * p : Pf + p - floor(Pf / 16)
     warm = min(warm + 1, 16)
   scale(Pf):
     E = floor(log2(floor(Pf / 16))), or 0 when floor(Pf / 16) = 0
     i = floor(Pf / 2^E) mod 16            the four bits below the leading one
     R = round(256 / (1 + (i + 0.5) / 16))
   norm(v) = sat16(floor((v * R * 2^12 + 2^(E + 7)) / 2^(E + 8)))

The table R holds 248, 234, 221, 210, 200, 191, 182, 174, 167, 161, 155, 149, 144, 139,
134 and 130 for i = 0 to 15. The result of ``norm`` is signed Q3.12, rounded to the nearest
value with halves rounded up, and a detector output equal to the average power reads 4096
within 3.2%. Rounding down instead would bias every normalized output by half an LSB. The
timing loop settles where its mean error cancels such a bias, which offsets the lock
point by an amount that grows as noise lowers the detector's gain.

Carrier recovery normalizes with the S of the same strobe. Timing recovery keeps S per
channel and normalizes with the S of the channel's previous on-time strobe, which is
taken from an average that does not yet hold |y(k-1)|^2. The Gardner output of strobe k
contains y(k-1), and with that term in the average the two are correlated, so that the
mean normalized error is offset in proportion to the noise power. In ``make
test-loops_acq_0`` the timing loop then locked 0.020 to 0.026 symbol early on the 2.5 and
5 MBd channels, and its lock point moved with the signal-to-noise ratio. The carrier
detectors carry no such offset, and the frequency detector is steadier with the newer
scale. A channel reset clears S together with ``Pf`` and ``warm``.

Timing recovery's average ``Pt`` has eight fraction bits instead of four. It follows 16
strobes until symbol lock and 256 strobes under symbol lock, with L the channel's
``sym_lock`` before the strobe:

.. code-block:: text

   at an on-time strobe of timing recovery:
     S    = scale(floor(Pt / 16))
     Pt   = (warm == 0) ? 256 * p
          : L ? Pt + p - floor(Pt / 256)
          : Pt + 16 * p - floor(Pt / 16)

Because the received pulses overlap, every recent on-time power depends on the same
neighbouring symbols as the Gardner output, and a 16-strobe average therefore correlates
with the error through the data and moves the lock point late. The 256-strobe average
weights each power 16 times less. The short average is kept until symbol lock so that the
loop gain follows the signal level while it acquires.

A strobe is *ready* when ``warm`` was 16 before it. Loops and lock detectors update only
on ready strobes, so they stay idle for the first 16 on-time strobes after a reset while
the matched filter fills and the average settles.

Timing recovery
^^^^^^^^^^^^^^^

``cbm_timing`` contains four modules, each in its own file, that pass a token's header
along the unit's single pipeline. The stages named sN in the RTL are valid N cycles after
``mf_i``.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Contents
   * - ``cbm_timing_interp``
     - 1 to 11
     - schedule, Farrow interpolator and output token
   * - ``cbm_timing_detector``
     - 10 to 17
     - Gardner detector, power average, eye metric and their normalization
   * - ``cbm_timing_lock``
     - 16 to 18
     - symbol lock average and flag
   * - ``cbm_timing_filter``
     - 15 to 23
     - gain products, integrator and correction

Schedule
""""""""

A token of a channel is a *data token* when ``data_valid`` and ``enable`` are both 1.
Each channel holds a count ``cnt``, a fraction ``mu`` (unsigned, 20 bits), the kind of
the next interpolant, and its last three samples. At every data token with sample x(n)
and frame f:

.. code-block:: text

   W = clamp(interval + floor(corr / 2^20), 2^20, 17 * 2^20)        Q5.20 samples
   if cnt == 0:
     strobe; the interpolant lies at frame f - 2 with fraction mu
     cnt = floor((mu + W) / 2^20) - 1
     mu  = (mu + W) mod 2^20
     the next interpolant is of the other kind
   else:
     cnt = cnt - 1

Because W is at least one sample, at most one interpolant falls in any token. When
``mu`` + W crosses a whole sample, the next strobe simply moves one token later, so a
strobe is never lost or doubled. A token that is not a data token leaves the schedule and
the sample history unchanged, and position labels assume that every token of a running
channel carries data.

Interpolator
""""""""""""

The interpolant at frame f - 2 + mu / 2^20 is the cubic Lagrange curve through
x(n-3), x(n-2), x(n-1) and x(n), written here with a = x(n-3), b = x(n-2), c = x(n-1),
d = x(n) and u = floor(mu / 16), the upper 16 bits of the fraction, for each part
separately:

.. code-block:: text

   c3 = -a + 3b - 3c + d
   c2 = 3a - 6b + 3c
   c1 = -2a - 3b + 6c - d
   h2 = 16 * c2 + floor(c3 * u / 2^12)
   h1 = 16 * c1 + floor(h2 * u / 2^16)
   k  = floor(h1 * u / 2^16) * 43691
   y  = sat18(b + floor((k + 2^21) / 2^22))

The coefficients are six times the Lagrange coefficients, and 43691 is 2^18 / 6 rounded.
The real part passes through the Horner steps in the first cycle of the slot and the
imaginary part in the second, so both parts share one multiplier per step.
The widths come from the word-length sweep in the loops' sizing section. The interpolant
matches the exact curve within two output LSBs, which the loop testbench checks on every
interpolant, and ``make test-loops_farrow_exact`` checks it bit for bit against the
sweep's model.

Output token
""""""""""""

``interp_o`` carries the header of the input token (``slot``, ``channel``,
``channel_reset``, ``gen``). On a strobe, ``strobe`` = 1, ``on_time`` gives the kind,
``position`` = {f - 2, mu} and ``sample`` = y. Otherwise ``strobe``, ``on_time``,
``position.frac`` and ``sample`` are 0 and ``position.frame`` is still f - 2.
``sym_lock`` is the channel's symbol lock flag, and 0 on the reset token.

Gardner detector and loop
"""""""""""""""""""""""""

The interpolants alternate on-time and mid, starting with on-time after a reset. At a
ready on-time strobe with interpolant y(k), previous on-time interpolant y(k-1) and the
mid interpolant between them y(m) (each zero when none has occurred since the reset):

.. code-block:: text

   g     = (I(k-1) - I(k)) * I(m) + (Q(k-1) - Q(k)) * Q(m)
   e     = norm(g)
   boost  = sym_lock ? 0 : 1
   settle = (sym_lock && count < 1024) ? 1 : 0
   integ  = clamp(integ + floor(gain(e, tr_ki, 5 * boost + settle) / 2), -2^28, 2^28)
   corr   = clamp(floor(gain(e, tr_kp, 4 * boost + settle) / 2) + integ, -2^40, 2^40 - 1)
   count  = sym_lock ? count + settle : 0

The real parts of the detector's products are formed a cycle ahead of the imaginary parts
on the same multipliers. The real part is read from ``eq_next_i``, and the channel's
last on-time and mid values for it are looked up by the interpolator's own slot header of
the same cycle, which ``eq_next_i`` repeats.
The error and the eye metric share one reciprocal multiplier,
and the proportional and integral gain products one gain multiplier, the error's a cycle
ahead. The gains saturate to 42 bits before the sums. ``corr`` and ``integ`` are in units
of 2^-40 sample, so in tracking a normalized error of 1.0 with mantissa m and shift s moves
the step by m * 2^(s-29) samples. The integrator carries only the symbol-rate offset, so it
is held to 2^-12 sample per step, about 29 ppm at the longest interval. While ``sym_lock``
is clear the proportional shift is raised by 4 and the integral shift by 5, so that the
loop acquires at 8 and 16 times the words' gains and leaves the Gardner detector's
unstable point quickly. A channel whose timing lies near that point at onset otherwise
stays there for hundreds of symbols at 6 dB. At half these acquisition gains, channel 0 of
``rx_acq_1m25`` stayed within 0.08 symbol of it from onset to symbol 450 and took symbol
lock at symbol 932.

``count`` is kept per channel and cleared by a channel reset. The first 1,024 ready
on-time strobes under symbol lock run at the words' gains, so that the loop settles from
its lock point at the wider bandwidth. At half the gains from symbol lock on, channel 1 of
``loops_acq_level_m30`` (1.25 MBd) still lay 0.056 symbol early from symbol 700 on, with
an RMS timing error of 0.058 symbol against the test's 0.05, and 0.035 symbol with the
settling strobes.

After them tracking runs at half the words' gains. Each correction moves the next on-time
point before it is sampled, and through the pulses' overlap that move correlates with the
next Gardner output, which settles the loop early by an amount proportional to the
proportional gain. ``make test-rx_toa_model_pulse`` (the receive model with the
transmitter's tapered pulse at 2.5 MBd and 40 dB) finds the mean ToA 0.30 ns early. The
same run found it 0.80 ns late with the 16-strobe average and the words' full gains in
tracking, 0.61 ns early with the 256-strobe average at full gains, and 0.13 ns early at a
quarter of them, where the loop then took about 30 epochs to settle after symbol lock.

A ``corr`` computed at the on-time strobe of data token n is used for the first time by
the schedule at token n + 2 of that channel. A channel reset clears ``corr`` and
``integ``, and a correction still in flight from before the reset is dropped (its
``gen`` no longer matches).

Symbol lock
"""""""""""

The detector measures the eye opening on symbol transitions in the real part, where the
carrier loop places the symbols, and uses the imaginary part as its noise reference. At a
ready on-time strobe with Re(y(k-1) conj(y(k))) < 0 (a transition), with Re(y^2) = I^2 - Q^2:

.. code-block:: text

   v  = floor((Re(y(k-1)^2) + Re(y(k)^2)) / 2) - Re(y(m)^2)
   Lf = Lf + norm(v) - floor(Lf / 64)
   level = floor(Lf / 64)
   on    = car_lock ? sym_lock_on - floor(sym_lock_on / 4) : sym_lock_on
   lock on when level > on, lock off when level < sym_lock_off

``car_lock`` is the channel's carrier lock flag at the strobe (``car_lock_i``), which
holds the carrier updates of the earlier on-time strobes. The lock flag changes only at
such a strobe. With correct timing and carrier phase the mid
point of a transition is near zero and the level approaches the normalized symbol power
times cos(2 phi), with phi the residual carrier phase. A half-symbol error makes it
negative, and a carrier that is not yet locked averages it towards zero, so symbol lock
follows carrier lock. The difference of the squared real and imaginary parts removes the
noise's own contribution. On noise alone every term is as likely rotated by a quarter
cycle, which negates it, so the level has zero mean whatever the matched filter does to the
noise spectrum. The magnitudes |y|^2 have no such symmetry, because after the matched
filter the mid point is correlated with its neighbours, and on a transition of the noise
it is small. Their level averaged +0.40 on noise alone, so a threshold of 0.5 was crossed
on noise within a few epochs.

The threshold is lowered by a quarter once carrier lock is set. At 1.25 MBd and 6 dB the
locked level is only 0.50 to 0.58, because the 33-tap filter leaves 0.10 to 0.12 of each
neighbouring symbol in the on-time point, which a transition subtracts. A threshold of 0.5
was then crossed as the noise allowed, up to 330 symbols after the timing had settled.

Carrier recovery
^^^^^^^^^^^^^^^^

Detectors
"""""""""

At an on-time strobe with interpolant y = I + jQ and the previous on-time interpolant
yp (zero after a reset):

.. code-block:: text

   ep    = norm(I * Q)                                  Costas phase error
   cross = Ip * Q - Qp * I
   dot   = Ip * I + Qp * Q
   ef    = norm(dot < 0 ? -cross : cross)               frequency error
   eb    = norm(I^2 - Q^2)                              lock metric

The unit forms I^2, Q^2 and I * Q in the first cycle of the slot and the four products
with yp in the second, on the same multipliers. The frequency error then trails the
phase error by one cycle and shares its reciprocal multiplier, and its gain product
shares the multiplier of ``cr_k3``. The ``cr_ki`` product likewise follows the ``cr_kp``
product on one multiplier. None of this changes a result or a latency.

Loop
""""

At a ready on-time strobe, in this order, with ``car_lock`` the flag before the strobe's
own lock update and ``level`` the carrier lock level after it:

.. code-block:: text

   near    = level > floor(car_lock_off / 2)
   quarter = level < -floor(car_lock_off / 2)
   D       = third_enable ? sat48(D + gain(ep, cr_k3)) : 0
   fll     = (fll_enable && !car_lock) ? gain(ef, cr_kf, near ? -1 : 1) : 0
   F       = sat48(F + gain(ep, cr_ki) + fll + D)
   Ph      = (Ph + gain(ep, cr_kp) + (quarter ? 2^38 : 0)) mod 2^40

``F`` and ``D`` are signed, in units of 2^-48 cycle per token, and the gains saturate to
48 bits. ``Ph`` wraps and is in units of 2^-40 cycle. While ``third_enable`` is 0, ``D``
is held at zero. The frequency-locked aid runs only until carrier lock, so that its noise
does not reach the tracking loop.

The aid runs at twice the ``cr_kf`` gain far from lock and at half of it once the lock
level has passed half of ``car_lock_off``. At 6 dB the normalized frequency error often
reaches several units on a single symbol. At the full gain near lock such a symbol moved
``F`` by tens of kHz within a few symbols, while the proportional path kept the phase error
small. Carrier lock could then be declared with ``F`` far from the carrier, and lost again
once the aid stopped. The lower gain near lock lets the integral path bring ``F`` to the
carrier before lock is declared. The higher gain far from lock shortens the pull-in, which
the longer lock averages need. On noise alone it would also walk ``F`` further, which the
hold (below) keeps out of the loop until a carrier is present.

The frequency detector does not depend on the carrier phase and takes the proportional
path's phase steps for frequency, so the aid opposes every phase motion of the Costas loop.
With the aid running, the loop leaves the quadrature axis, its unstable point, only slowly,
and noise can hold it there for hundreds of symbols with a negative lock level. A level
below minus half of ``car_lock_off`` therefore turns ``Ph`` by a quarter cycle and clears
the lock average (below). A negative level means that the phase lies on average more than
45 degrees from the axis, and the turn brings any such phase within 45 degrees of it. The
average is cleared rather than negated so that noise alone gains no head start towards
``car_lock_on``. A turn leaves the level at zero, so the next turn needs a further fall of
the level. A held strobe turns nothing, because its results are replaced by zero.

.. code-block:: text

   corr_o[c].freq  = floor(F / 2^16)          mixer units, 2^-32 cycle per token
   corr_o[c].phase = floor(Ph / 2^16)         2^-24 cycle, added above the mixer phase

The mixer rotates by exp(-j * phase), so positive errors raise both corrections. A
positive residual frequency gives a positive ``ef`` and a positive residual phase a
positive ``ep``. A channel reset clears ``F``, ``Ph``, ``D``, ``present``, ``trial``,
``miss`` and ``Fl`` (below).

Carrier lock
""""""""""""

At every ready on-time strobe:

.. code-block:: text

   Lf = Lf + eb - floor(Lf / 128)
   level = floor(Lf / 128)
   lock on when level > car_lock_on, lock off when level < car_lock_off
   if level < -floor(car_lock_off / 2): Lf = 0

The clear follows the strobe's lock decision and its loop update, which use ``level``
before it. ``car_lock`` is always clear at such a strobe, because the level has passed
``car_lock_off`` on its way down.

Lock detectors on noise alone
"""""""""""""""""""""""""""""

Neither lock flag may be set by noise alone. Each decision (a ready on-time strobe for
carrier lock, a transition for symbol lock) sets its flag on noise alone with a
probability of at most 1e-9 at the recommended ``car_lock_on`` and ``sym_lock_on`` of
0x0800 (0.5).

On circular Gaussian noise of power N the carrier metric Re(y^2) / N is the difference of
two independent exponential variables of mean 1/2, with zero mean, unit variance and the
cumulant function K(t) = -log(1 - t^2) / 2. The average weights the metric of the strobe
n back by 2^-7 (1 - 2^-7)^n, so its variance is 1 / 255 and its standard deviation 0.0626.
The normalization by ``Pf`` adds 5% to the spread (0.0657 measured). The threshold is then
7.6 standard deviations above the mean. A Gaussian approximation gives 1.3e-14 per
decision, and the saddlepoint approximation of the exact weighted sum, with the weights
raised by the measured spread, gives 1.1e-12. A 64-strobe average would need a threshold of 0.69 for
4e-11 and reaches it late at 6 dB, where the locked level is about 0.77.

The clear at a level below -0.125 lifts the average on noise alone to a mean of +0.012,
with a standard deviation of 0.058. The measured exceedances up to 0.3 are at most 2.1
times those of the average without the clear. After a clear the level is the weighted sum of
the strobes since then. The older strobes add a symmetric term that does not depend on it,
so such a partial sum exceeds the threshold at most twice as often as the whole sum. A clear
more than 7,680 strobes back leaves less than 2^-80 of the level. Summing over the strobe of
the last clear, with the measured clear rate of 7.4e-4 per strobe, bounds the probability by
2 * (1 + 7680 * 7.4e-4) times the saddlepoint figure, 1.4e-11 per decision.

The symbol metric is a quadratic form of correlated samples, and its spread is measured. On
matched-filter noise at roll-offs of 0.25 and 0.35 the 64-transition average has a
standard deviation of 0.075 and 0.079, so 0.5 lies 6.7 and 6.3 standard deviations above
the mean, and a Gaussian approximation gives 1.2e-11 and 1.4e-10 per decision. The
exceedances that the run can count, up to 5.4 standard deviations, are at most 3.8 times
the Gaussian figure, which leaves a margin of seven at the threshold. The lower threshold
of 0.375 applies only while carrier lock is set, which noise alone sets with a probability
of 1.1e-12 per strobe and clears again once the carrier level falls below 0.25, so it adds
far less than 1e-9 per decision.

``make loops-lock-noise`` runs both averages on noise alone with the specification's
normalization (2,000 channels of 20,000 symbols at each roll-off). It runs the carrier
average with and without the clear, prints the measured exceedances, both approximations,
the clear rate and the bound, and fails when any of them exceeds 1e-9.

Signal presence and hold
""""""""""""""""""""""""

While carrier lock is clear and no signal is present, ``F``, ``D`` and ``Ph`` are held at
zero, so that every carrier that appears is acquired from the same state whatever the
channel received before it. Presence is a step of the channel's power. Each channel keeps
a floor ``Fl``, a 256-strobe average of the on-time power p with eight fraction bits, and
the test passes when the mean of ``Pf`` exceeds 2.5 times the floor. The floor learns only
while the channel is held, when the loop is at zero and the power is measured at the bin's
nominal frequency. It stands still while the loop is released or locked.

The loop is released at the strobe that passes. That strobe's update starts from ``F`` =
``D`` = ``Ph`` = 0 and is the first to move them. Presence lasts while carrier lock is
set. It is dropped when carrier lock has been absent for 1024 ready on-time strobes,
counted in ``miss`` from the release or from the loss of lock, and the drop returns the
loop to zero and holds it there again. ``F`` has no limit below its saturation, and on
noise alone the frequency-locked aid moves it in a random walk that leaves the aid's
pull-in range of a quarter of the symbol rate within a few thousand symbols, which the
drop prevents.

``miss`` also counts the strobes of a held channel. Once the loop has been held for 1024
strobes, the drop's own included, it is released for a *trial* from zero even though the
test has not passed. A trial window ends like the window of a step, with a drop after
1024 strobes without carrier lock. A step during a trial window passes and restarts the
loop from zero. This happens once, because the window then counts as the window of a
step. Trials reach the carriers that the power test cannot see, such as a carrier that is
already in the floor.

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - presence test
     - mean of ``Pf`` above 2.5 times the floor, while unlocked and held or in a trial
       window
   * - false pass on noise alone
     - 1.5e-8 per ready on-time strobe
   * - floor
     - seeded with the mean of ``Pf`` at the 32nd unlocked strobe of the reset's trial, then
       learns on held strobes that do not release
   * - release
     - the ready on-time strobe that passes, or a trial after 1024 held strobes
   * - first trial
     - the first ready on-time strobe after a reset
   * - drop
     - 1024 ready on-time strobes without carrier lock

At every ready on-time strobe, with ``car_lock`` the flag before the strobe's own lock
update, ``Pf`` before the strobe's own update, and ``present``, ``trial``, ``miss`` and
``Fl`` as the channel's previous strobe left them:

.. code-block:: text

   mean    = floor(Pf / 16)
   unknown = Fl == 0
   step    = !unknown && 2 * mean > 5 * floor(Fl / 256)
   held    = !car_lock && !present
   pass    = !car_lock && (!present || trial) && step
   retry   = held && !pass && (unknown || miss == 1023)
   release = pass || retry
   drop    = !car_lock && present && !pass && miss == 1023
   hold    = !car_lock && !release && (!present || drop)
   Fl      = (unknown && miss == 31) ? 256 * mean
           : (held && !release) ? Fl + p - floor(Fl / 256)
           : Fl
   miss    = (car_lock || release || drop) ? 0 : miss + 1
   trial   = release ? retry : trial
   present = car_lock || release || (present && !drop)
   if release: F = 0, D = 0, Ph = 0

The loop update of the strobe follows, and when ``hold`` is set its results are replaced
by ``F`` = 0, ``D`` = 0 and ``Ph`` = 0.

A carrier that starts while the channel is held steps against a floor learned on noise
alone. At an Es/N0 of 6 dB the power rises 4.98 times, and the mean of ``Pf`` passes 2.5
times a settled floor about eight strobes after the onset. A carrier that starts during a
trial window steps against the floor learned before the window and passes in the same
way. If the loop has walked so far that the carrier's power stays below the test, the
carrier passes at the held strobe after the drop, because the floor did not learn it.

After a reset the floor is zero and unknown, so the first ready strobe releases the loop
for a trial, which lets a carrier that is already present be acquired as soon as the
averages are ready. The floor is seeded with the mean of ``Pf`` at the 32nd strobe of that
trial, once the 16-strobe average has settled, and then stands still like the floor of any
released channel. If the carrier locks within those 32 strobes, the seed waits for the 32nd
strobe after lock is lost. A channel whose power mean is zero at the seed keeps an unknown
floor and is released again at the strobe after each drop. A carrier that starts after the seed passes its step as in any trial
window. One that starts before it finds the loop released while ``F`` is still near zero. A
carrier that the floor holds because it was there at the seed and did not lock in the
trial, or because it faded in more slowly than the floor follows, is released by the next
trial, at most 1024 held strobes after the drop. No carrier that the loop can acquire stays
held for good. A seed below the mean of the noise makes false passes more likely until the
floor has learned while held, and such a pass only opens a window from zero, like a trial.

On noise alone the channel alternates 1024 held strobes and 1024-strobe trial windows.
Each window starts from zero and ends at its drop, so ``corr_o`` reads zero for 1024
strobes and then moves for 1024 strobes, and ``F`` never walks for more than 1024 strobes.
The test passes falsely with a probability of 1.5e-8 per decision, the saddlepoint
approximation of the 16-strobe average against the exact power, which ``make
loops-lock-noise`` prints together with the rate measured against the floor. At 5 MBd
that is one false pass in about 13 seconds per channel. A false pass opens a window of
1024 strobes from zero, like a trial, and the floor, which stood still, makes a further
pass no more likely than the first.

The test sees power only, so some signals are not told from noise. A noise level that
rises 2.5 times while a signal is present passes the test again after every drop. A carrier
that returns within 1024 strobes of losing lock finds the loop still released and is
acquired from the state the loop reached on the noise.

The lock flags, the lock and power averages and the timing loop are not touched by the
hold. The timing loop is not held: its integrator is limited to 2^-12 sample per step,
which its proportional path overcomes, and its acquisition does not depend on the carrier.

Output token and lock loss
""""""""""""""""""""""""""

``symbol_o`` carries the header, ``position`` and ``sym_lock`` of the equalized token
(``eq_i``) and the channel's equalizer state in ``eq``. ``strobe`` is 1 only for on-time
interpolants. The block has no gain control ahead of the loops, so the
soft symbols are scaled by the reciprocal square root of the channel's own signal level.
At an Es/N0 of 6 dB their RMS then stays near 27 LSB from the default input level down to
at least 30 dB below it. The level ``Pl`` is a slower average of the same power p as
``Pf``, with six fraction bits, so that the scale moves little from symbol to symbol. At
an on-time strobe, with ``warm`` the count before the strobe and ``Pl`` before the
strobe's own update:

.. code-block:: text

   if warm == 0:
     A = 0, h = 0
   else:
     E = floor(log2(floor(Pl / 64))), or 0 when floor(Pl / 64) = 0
     i = floor(Pl / 2^(E + 2)) mod 16      the four bits below the leading one
     A = round(448 / sqrt((1 + E mod 2) * (1 + (i + 0.5) / 16)))
     h = floor(E / 2)
   Pl = (warm == 0) ? 64 * p : Pl + p - floor(Pl / 64)
   Is = sat16(floor(I * A / 2^h))
   Qs = sat16(floor(Q * A / 2^h))
   soft_symbol = sat12(floor((Is + 8) / 16))
   power       = floor((Is^2 + Qs^2 + 128) / 256)

The table A holds 441, 428, 417, 406, 396, 386, 378, 370, 362, 355, 348, 342, 336, 330,
324 and 319 for even E and 312, 303, 295, 287, 280, 273, 267, 261, 256, 251, 246, 242,
237, 233, 229 and 226 for odd E, for i = 0 to 15. ``Is`` is 16 * 28 * I / sqrt(Pl / 64)
within 1.6%, and the scale changes by at most 3.1% between neighbouring entries, including
those on either side of an octave boundary. ``power`` has the scale of ``soft_symbol``
squared and is at most 2^23. The first on-time strobe after a reset gives zero for both,
and without a strobe both are 0. ``car_lock`` is the channel's flag (0 on the reset token)
and ``sym_lock`` is passed through. A channel reset clears ``Pl`` together with ``Pf``.

``lock_loss_o[c]`` pulses in the cycle in which ``symbol_o`` carries a token of channel
c whose ``car_lock`` or ``sym_lock`` is 0 while the channel's previous token had it at 1.
The reset token and the tokens after it compare against cleared flags, so a reset never
reports a lock loss. Both flags falling on one token give one pulse.

Latencies and loop delay
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``mf_i`` to ``interp_o``
     - 11
   * - ``eq_i`` to ``symbol_o`` and ``lock_loss_o``
     - 5
   * - on-time token at ``interp_i`` to the new ``corr_o``
     - 14
   * - on-time token at ``mf_i`` to the new ``corr_o``
     - 25
   * - reset token at ``interp_i`` to ``corr_o`` cleared
     - 14

With the front end's 14 cycles from the mixer's ``token_i`` to the filter output, the
correction made at the on-time strobe of matched-filter token n is first read by the
mixer with token n + 3 of the channel. The phase correction then applies to that token's
sample and the frequency correction from token n + 4. The interpolant itself lies between
samples n - 2 and n - 1, and the matched filter adds its group delay of 16 samples. A
reset token clears the corrections 39 cycles after it entered the mixer, which the mixer's
hold of three tokens covers.

Each per-channel state is read one to three cycles before it is written back and is
complete long before the channel's next token 16 cycles later, so no stage adds a sample
of delay. The wide integrator sums are registered before their saturation, and the timing
integrator and the carrier drift integrator take two cycles for their sums. Reading early
is safe because a channel's tokens are 16 cycles apart and tokens with ``slot`` = 1 never
arrive on consecutive cycles, which both units assert. Only the timing correction crosses
stages, and it is defined to apply from token n + 2. ``sym_lock`` and ``car_lock`` on a
token reflect the strobes of the channel's earlier tokens, never its own.

Equalized path
^^^^^^^^^^^^^^

The equalizer (``cbm_eq``) sits between the two units. It takes ``interp_next_o`` and
``interp_o`` and returns the equalized stream on ``eq_next_i`` and ``eq_i`` with the same
slot timing, and each of its outputs carries the position of its own interpolant. A
channel on the undelayed path gets its interpolants back unchanged in the same cycles, so
both units then behave exactly as described in the sections above. The equalizer
specification gives the path modes and the equalizer's own schedule.

.. list-table::
   :header-rows: 1

   * - Unit
     - Undelayed stream (``interp_o``, ``interp_i``)
     - Equalized stream (``eq_next_i``, ``eq_i``)
   * - ``cbm_timing``
     - interpolator, schedule and ``interp_o``
     - Gardner detector, ``Pt`` and its scale, eye metric, symbol lock, loop filter error
   * - ``cbm_carrier``
     - Costas and frequency detectors, ``Pf`` and its scale, ``warm``, carrier lock,
       signal presence, loop filter and corrections
     - ``Pl`` with its first-strobe rule and the soft-symbol scale, ``soft_symbol``,
       ``power``, the token's header, ``strobe``, ``position`` and ``sym_lock``, lock
       loss

On the equalized path ``Pl`` starts from its own first on-time strobe, which follows that
of ``Pf`` by L symbols. The carrier loop, its lock and the signal presence test keep the
delay and gains of the undelayed path in every mode. The token's ``car_lock`` is the
channel's flag in the slot of the equalized token.

Timing loop delay
"""""""""""""""""

On the equalized path the Gardner error of on-time output k is formed when y(k) leaves
the equalizer. That happens L symbols after x(k) arrived (``EqLookahead`` = 3, so
``EqDelay`` = 6 interpolants), plus the one token (16 cycles) between the compute token
of x(k + 2L) and the update token in which y(k) leaves. The detector, lock and filter
pipeline is unchanged, so the correction is first read by the schedule at token n + 3 of
the channel, counted from the compute token n of x(k + 2L).

At 1.25 and 2.5 MBd the mid strobe after x(k + 2L) comes at least four tokens later and
takes the new correction, so the loop delay grows by exactly L symbols. At 5 MBd the mid
strobe follows the on-time strobe by 2.08 samples and usually misses the correction,
which then applies from the step after the next on-time strobe. The delay there grows by
about L + 0.5 symbols.

The loop keeps its gain words on the equalized path. The margins below were computed from
the loop equations above, linearized per symbol, with the detector gain taken from the
composite pulse of the loop testbench (root-raised-cosine transmit pulse and 33-tap
matched filter, roll-off 0.25) and no noise. That gain is 0.56, 0.66 and 0.76 normalized
units per symbol of timing error at 1.25, 2.5 and 5 MBd. The model's noise bandwidth in
tracking is 0.0014 to 0.0016 of the symbol rate, in line with the recommended settings.
Noise lowers the normalized detector gain (to about 0.8 times at 6 dB), which lowers the
crossover and raises every margin.

.. list-table::
   :header-rows: 1

   * - Rate
     - Gains
     - Crossover (rad per symbol)
     - Phase margin, undelayed (degrees)
     - Phase margin, equalized (degrees)
     - Gain margin, undelayed (dB)
     - Gain margin, equalized (dB)
   * - 1.25 MBd
     - tracking
     - 0.0033
     - 44.3
     - 43.7
     - 52.7
     - 43.4
   * - 1.25 MBd
     - settling
     - 0.0055
     - 57.9
     - 56.9
     - 46.6
     - 37.4
   * - 1.25 MBd
     - acquisition
     - 0.038
     - 76.7
     - 70.2
     - 28.5
     - 19.3
   * - 2.5 MBd
     - tracking
     - 0.0037
     - 47.6
     - 46.9
     - 51.2
     - 41.9
   * - 2.5 MBd
     - settling
     - 0.0063
     - 61.2
     - 60.2
     - 45.1
     - 35.9
   * - 2.5 MBd
     - acquisition
     - 0.045
     - 77.6
     - 69.9
     - 27.0
     - 17.8
   * - 5 MBd
     - tracking
     - 0.0041
     - 50.2
     - 49.4
     - 50.0
     - 40.0
   * - 5 MBd
     - settling
     - 0.0070
     - 63.7
     - 62.3
     - 44.0
     - 34.0
   * - 5 MBd
     - acquisition
     - 0.051
     - 78.1
     - 67.9
     - 25.9
     - 15.8

Tracking is half the words' gains, settling the words' gains for the first 1,024 strobes
under symbol lock, and acquisition 8 and 16 times the words' gains before symbol lock. At
roll-off 0.35 the detector gain is about 1.45 times higher, and the equalized phase
margin is 51.0 to 56.1 degrees in tracking and 64.0 to 68.8 degrees in acquisition. The
delay costs under a degree in tracking, where the crossover is far below 1 / L, and 6.5 to
14.5 degrees and 9 to 10 dB of gain margin in acquisition, so the gain words need no
change on the equalized path.

Recommended settings
^^^^^^^^^^^^^^^^^^^^

The interval is the half-symbol period in bin samples, (20.8333 MHz / symbol rate) / 2,
as unsigned Q4.20. The gains were tuned with the loop testbench at an Es/N0 of 6 dB.
They set a carrier loop noise bandwidth near 0.04 of the symbol rate and a timing loop
near 0.0015 in tracking and about sixteen times that while acquiring.

At 5 MBd the carrier words are those of 2.5 MBd, so the aid's gain per symbol there is half
that of the other rates. The aid's gain must stay well below that of the proportional path.
Otherwise each of its noise steps holds the loop off the BPSK axis until the integral path
brings it back, which at 5 MBd takes about 65 strobes with a Costas bandwidth of 0.02 of
the symbol rate and 16 strobes with the bandwidth of 0.04 used here. The wider bandwidth
costs tracking phase noise: in ``make loops-acq-seeds`` the 5 MBd phase RMS is 6.7 degrees
and the decision error rate after symbol 700 is 0.262%.

.. list-table::
   :header-rows: 1

   * - Setting
     - 1.25 MBd
     - 2.5 MBd
     - 5 MBd
   * - ``interval``
     - 0x855555
     - 0x42AAAB
     - 0x215555
   * - ``tr_kp``
     - 0x7471
     - 0x6C71
     - 0x6471
   * - ``tr_ki``
     - 0x2FAC
     - 0x27AC
     - 0x1FAC
   * - ``cr_kp``
     - 0x6486
     - 0x6486
     - 0x6486
   * - ``cr_ki``
     - 0x5F68
     - 0x6768
     - 0x6768
   * - ``cr_kf``
     - 0x6E85
     - 0x7685
     - 0x7685
   * - ``cr_k3``, ``third_enable``
     - 0, 0
     - 0, 0 (0x25ED, 1 under drift)
     - 0, 0
   * - ``fll_enable``
     - 1
     - 1
     - 1
   * - ``sym_lock_on``, ``sym_lock_off``
     - 0x0800, 0x0400
     - 0x0800, 0x0400
     - 0x0800, 0x0400
   * - ``car_lock_on``, ``car_lock_off``
     - 0x0800, 0x0400
     - 0x0800, 0x0400
     - 0x0800, 0x0400

Only these three rates were tuned. The third integrator is for carrier drift and is not
needed for a static offset. Its gain was tuned at 2.5 MBd only.

Measured acquisition
^^^^^^^^^^^^^^^^^^^^

``make test-loops_acq_N`` runs the loop testbench with model seed N (N = 0 to 7). It
feeds both units with matched-filter samples of eight channels: BPSK with
root-raised-cosine shaping (alpha 0.25 and 0.35), ±200 kHz carrier offset, ±5 ppm
symbol-rate offset, Es/N0 of 6 dB, a random timing and carrier phase at signal onset, and
a mixer model that applies ``corr_o`` with the front end's timing and reset hold. Two
channels run at each of 1.25, 2.5 and 5 MBd, one channel at 2.5 MBd is reset and retuned
to -180 kHz a third of the way through, and one channel carries no data. The +200 kHz
channel at 2.5 MBd also drifts by 200 kHz per millisecond and runs with the third
integrator. Each run checks, per channel:

* carrier and symbol lock within 600 symbols of onset, and no loss afterwards,
* RMS carrier phase error below 10 degrees and RMS timing error below 0.05 symbol from
  symbol 700 on,
* the mean frequency correction within 3 kHz of the carrier frequency,
* on the drifting channel, the mean phase error within 1 degree (the testbench's
  ``+no_third`` option turns the integrator off and then measures 2.48 degrees with
  seed 0),
* on-time strobes one symbol apart, every interpolant against the Lagrange curve, the
  latencies above, no strobe on the idle channel and no lock loss at the reset,
* every ``soft_symbol`` and ``power`` against the rule above, and a soft symbol RMS
  between 22 and 32 LSB after lock,
* that channel 0's outputs and corrections are bit-identical to those of a second pair of
  units whose other channels carry different samples and extra resets.

.. list-table::
   :header-rows: 1

   * - Test
     - Latest lock (symbols)
     - Worst phase RMS (degrees)
     - Worst timing RMS (symbol)
     - Worst mean frequency error (Hz)
     - Mean phase error under drift (degrees)
     - Decision errors in the first 250 symbols after lock (of 1750)
     - Result
   * - ``loops_acq_0``
     - 411
     - 7.72
     - 0.0339
     - 66
     - 0.01
     - 7
     - pass
   * - ``loops_acq_1``
     - 308
     - 7.94
     - 0.0249
     - 34
     - -0.06
     - 4
     - pass
   * - ``loops_acq_2``
     - 305
     - 8.24
     - 0.0251
     - 84
     - 0.49
     - 5
     - pass
   * - ``loops_acq_3``
     - 345
     - 6.93
     - 0.0209
     - 63
     - 0.02
     - 5
     - pass
   * - ``loops_acq_4``
     - 316
     - 7.17
     - 0.0302
     - 40
     - -0.46
     - 9
     - pass
   * - ``loops_acq_5``
     - 343
     - 6.93
     - 0.0257
     - 88
     - 0.39
     - 5
     - pass
   * - ``loops_acq_6``
     - 344
     - 8.06
     - 0.0212
     - 42
     - 0.36
     - 10
     - pass
   * - ``loops_acq_7``
     - 329
     - 7.73
     - 0.0337
     - 28
     - -0.28
     - 9
     - pass
   * - ``loops_acq_level_low``
     - 291
     - 7.84
     - 0.0234
     - 46
     - 0.60
     - 8
     - pass
   * - ``loops_acq_level_high``
     - 336
     - 7.43
     - 0.0372
     - 37
     - 0.28
     - 13
     - pass
   * - ``loops_acq_level_m30``
     - 433
     - 7.17
     - 0.0325
     - 71
     - -0.12
     - 9
     - pass
   * - ``loops_acq_random_timing``
     - 309
     - 7.68
     - 0.0215
     - 74
     - 0.17
     - 4
     - pass
   * - ``loops_acq_random_carrier``
     - 378
     - 7.78
     - 0.0185
     - 33
     - 0.25
     - 8
     - pass

The testbench also counts decision errors on the interpolant's real part against the sent
symbols, taking the smaller of the two counts because the carrier phase is ambiguous by
half a cycle. Over the seven channels of each run these were 0.26% to 0.44% from symbol
700 on, against 0.23% for ideal BPSK at 6 dB. In the first 250 symbols after lock they
were 0.23% to 0.74%.

``make loops-acq-seeds`` runs the testbench with model seeds 0 to 7 and 20 to 39 and the
three level runs, and gives the mean and latest lock per rate over 62 channels at 1.25
MBd, 93 at 2.5 MBd and 62 at 5 MBd. The last row below is the present design, and the
row above it the same design without the quarter-cycle turn and with the earlier 5 MBd
words (0x5C86, 0x5F68 and 0x7E85). The first four rows were run on the same seeds with the
earlier lock detectors, a 64-strobe carrier average and an eye of the magnitudes over 32
transitions, which set symbol lock on noise.

.. list-table::
   :header-rows: 1

   * - Frequency-locked aid
     - 1.25 MBd (symbols)
     - 2.5 MBd (symbols)
     - 5 MBd (symbols)
     - Failed runs
   * - ``cr_kf`` until lock, earlier detectors
     - 342, 602
     - 244, 416
     - 278, 566
     - 4
   * - half ``cr_kf`` near lock, earlier detectors
     - 339, 545
     - 242, 408
     - 266, 538
     - 2
   * - twice ``cr_kf`` far from lock, half near it, earlier detectors
     - 242, 373
     - 182, 354
     - 213, 422
     - 1
   * - twice ``cr_kf`` far from lock, half near it, symbol threshold 0.5 and timing raise 2
     - 420, 598
     - 293, 412
     - 356, 908
     - 4
   * - twice ``cr_kf`` far from lock, half near it
     - 316, 424
     - 246, 396
     - 308, 601
     - 2
   * - twice ``cr_kf`` far from lock, half near it, quarter-cycle turn, 5 MBd words of
       2.5 MBd
     - 317, 433
     - 242, 336
     - 288, 453
     - 1

With ``cr_kf`` until lock, seeds 4 and 32 lost carrier lock on a 5 MBd channel after it
was declared within a swing of the aid, and seed 11 locked a 1.25 MBd channel at symbol
602. Seed 25 fails under all four, with a mean phase error of 1.25 to 1.28 degrees on the
drifting channel.

The lock detectors that stay clear on noise take 70 to 130 transitions and about 130
strobes to pass their thresholds at 6 dB, and symbol lock follows carrier lock, so the
mean lock is 60 to 100 symbols later than with the earlier detectors. With a symbol
threshold of 0.5 in every state and a timing raise of 2, seeds 27, 35 and 38, and seed 25
besides its phase error, locked a 5 MBd channel at 908, 655, 698, 653 and 662 symbols. The
lower threshold under carrier lock and the timing raise of 3 bring the mean lock 50 to 100
symbols earlier, and seed 35 locked a 5 MBd channel at 601 symbols. In these runs the
carrier lock level stayed near -0.4 for several hundred symbols while the
frequency was within 20 kHz, because the Costas loop held the signal off the real axis
against the doubled aid. The 5 MBd words and the quarter-cycle turn (see the onset study
below) remove this, and the present design fails only seed 25. Halving the aid at a level
below minus half of ``car_lock_off`` as well brought the latest 5 MBd lock to 717 symbols but moved two 1.25
MBd channels past 600 (seeds 12 and 27), and the aid at its own gain far from lock failed
10 runs, mostly at 1.25 MBd, so neither was adopted.

The doubled aid walks ``F`` further on noise alone. The receive testbench resets each
channel 114 to 379 symbols ahead of its onset, so the reset's trial releases the loop on
noise. In ``rx_large_acq_5m`` the channels then reach -443 to +493 kHz at onset, and their
steps pass 12 to 20 strobes after it and restart the loop from zero (``make
rx-acq-study``). Without a presence test, the doubled aid was not adopted because one
channel of that test walked past 2 MHz and never locked. A step test against 1.5 times the
64-strobe power average lengthened acquisition in both testbenches, because it passed on
noise and during acquisition, and the floor of the present test was chosen against it. Holding ``F``
within 250 kHz while the aid runs changed only the 5 MBd receive runs and was not adopted.
The acquisition runs of the loop testbench start their signals at the first sample and do
not show the walk. Its onset runs do.

The onset runs (``+onsets=N``) reset each channel, feed it noise alone for 250 to 550
symbols and then a carrier 150 to 200 kHz from the bin centre (either sign) at 6 dB, with
±5 ppm and a random timing and phase. Each channel is reset again 32 symbols after it
locks, or 2,500 symbols after the onset. Every onset is recorded with the strobes from the
onset to the pass, from the pass (or from the onset, when noise passed before it) to carrier
lock, and from the onset to carrier and symbol lock. ``make test-loops_onset_5m`` runs 640
onsets at 5 MBd and requires every lock within 600 symbols of the onset. ``make
loops-onset-study`` runs 2,560 onsets at each rate (model seeds 200 to 215). The rows of
the earlier design come from the same runs on the RTL without the quarter-cycle turn and with
the earlier 5 MBd words.

.. list-table::
   :header-rows: 1

   * - Design
     - Rate (MBd)
     - Carrier lock after the pass: mean, sd, latest (strobes)
     - Lock after the onset: mean, sd, 99th percentile, latest (symbols)
     - Onsets locked later than 600 symbols
   * - earlier
     - 5
     - 312, 136, 1408
     - 327, 138, 796, 1417
     - 117
   * - earlier
     - 2.5
     - 228, 43, 855
     - 239, 44, 366, 855
     - 1
   * - earlier
     - 1.25
     - 271, 67, 1453
     - 292, 69, 443, 1485
     - 7
   * - present
     - 5
     - 256, 47, 506
     - 273, 53, 428, 549
     - 0
   * - present
     - 2.5
     - 222, 42, 1020
     - 235, 44, 363, 1020
     - 1
   * - present
     - 1.25
     - 267, 63, 1426
     - 291, 65, 437, 1447
     - 5

In the earlier design, 74% of the late 5 MBd onsets spent more than 50 strobes between the
pass and carrier lock with the level below -0.125, against 18% of the others. Each late
onset of the present design, all at 1.25 and 2.5 MBd, locked only after a drop. In three of
the six, noise had passed the step test in the reset's trial window before the carrier
started, and the loop had walked from that pass. The other three, all at 1.25 MBd, did not
lock within 1024 strobes of their own pass. Noise passes ahead of the onset in 1.9% to 3.1%
of the onsets, because the floor is seeded from a single 16-strobe mean and stands still
while the loop is released.

``loops_acq_level_low``, ``loops_acq_level_high`` and ``loops_acq_level_m30`` repeat the
run at matched-filter levels of 13,000, 21,299 and 518 per unit symbol instead of 16,384
(seeds 10, 11 and 12), and
``loops_acq_random_timing`` and ``loops_acq_random_carrier`` from a random initial state
of one unit (seeds 8 and 9). The requirement's acquisition target
includes frame lock and is measured at the top level. A lock within 600 symbols leaves
room for the next sync word within four 250-symbol epochs.

A signal that returns after a gap is an onset. ``make test-sys_gap_reacquire`` stops
both carriers of a 5 MBd run with 250-symbol epochs for 160 epochs at an Es/N0 of 20 dB
and requires carrier, symbol and frame lock and a record from each channel within five
epochs of their return. Channel 0 locks and gives a record in the first epoch after the
return and channel 1 in the second.
