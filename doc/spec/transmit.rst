Transmitter
~~~~~~~~~~~

The transmitter (``cbm_tx``) sends the block's own BPSK timecode carrier on ``dac_data_o``,
timed by local time, so that two blocks joined by a cable can exchange time stamps and
measure the cable. It uses the signal format unchanged. A framer (``cbm_tx_frame``) builds
each epoch's symbols one epoch ahead, a pulse shaper (``cbm_tx_shape``) forms one real
baseband sample per frame on the frame grid, a x16 polyphase interpolator (``cbm_tx_interp``)
raises it to one sample per cycle, and the output stage (``cbm_tx_mix``) mixes it onto the
carrier and drives the DAC bus. Every transmitted epoch gives one transmit record on the
record stream.

Unit ports
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``soft_rst_i``
     - in
     - 1
     - transmitter soft reset, one cycle
   * - ``cfg_i``
     - in
     - ``tx_cfg_t``
     - active configuration
   * - ``time_i``
     - in
     - ``local_time_t``
     - local time of the current cycle
   * - ``epoch_i``
     - in
     - ``epoch_tick_t``
     - epoch tick with the second, nanosecond and epoch number of the boundary it marks
   * - ``epoch_period_i``
     - in
     - ``PeriodW``
     - local epoch period P in nanoseconds
   * - ``stepped_i``
     - in
     - 1
     - local time is stepped in this cycle (a loop jam or a software load)
   * - ``jam_count_i``
     - in
     - ``JamCountW``
     - the time NCO's jam count
   * - ``frame_phase_i``
     - in
     - 4
     - cycle within the 16-cycle frame
   * - ``ram_req_i``, ``ram_rsp_o``
     - in, out
     - ``ram_req_t``, ``ram_rsp_t``
     - pulse table access from the register block
   * - ``dac_data_o``
     - out
     - 14
     - DAC sample, offset binary
   * - ``tx_on_o``
     - out
     - 1
     - a frame's samples are on the bus
   * - ``state_o``
     - out
     - 3
     - framing, ``tx_on_o`` and idle, as ``TX_STATE`` reads them
   * - ``saturation_o``
     - out
     - 1
     - one-cycle pulse for each saturated output sample
   * - ``record_valid_o``, ``record_o``
     - out
     - 1, ``tx_record_t``
     - transmit record, one-cycle valid

Configuration
^^^^^^^^^^^^^

The transmitter reads the fields of ``cfg_i``, the active copies of the transmitter
registers. Software writes them as shadow registers, and a commit at an epoch tick makes
them active in the cycle after the tick. The framer samples ``cfg_i`` in the cycle of an
epoch tick, so the tick at which a value is committed still uses the value before it, and
the next tick uses the new one.

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Meaning
   * - ``enable``
     - 1 bit
     - a frame is latched at each tick while set
   * - ``period``
     - unsigned Q10.32 ns
     - symbol period T in local-time nanoseconds, 200 to 800 ns for 5 to 1.25 MBd
   * - ``recip``
     - unsigned, 2^-39 symbols per ns
     - 1/T, which software sets to round(2^39 / T)
   * - ``offset``
     - signed, 2^-16 ns
     - on-time point of a frame relative to its epoch boundary
   * - ``epoch_len``
     - 14 bits
     - L, symbols per frame, 250 to 10,000
   * - ``tune``
     - unsigned, 2^-32 cycles per clock
     - carrier tuning word
   * - ``gain``
     - unsigned Q2.14
     - output gain, 0x4000 is 1.0
   * - ``ref_id``, ``leap``, ``status``
     - 16, 2 and 20 bits
     - timecode fields

The period, reciprocal and epoch length must satisfy L x T = P, the local epoch period, so
that an epoch is a whole number of symbols. Software computes ``recip`` with the same T.
Values of ``epoch_len`` below 250 act as 250 and values above 10,000 act as 10,000. An
``offset`` at or beyond half an epoch period is clamped to P/2 less one LSB (2^-16 ns),
and a negative one to -P/2 plus one LSB.

Frame schedule
^^^^^^^^^^^^^^

The framer runs one epoch ahead, because a pulse starts several symbols before its center.
Let tick e be the epoch tick at boundary (s, ns, n) of ``epoch_i``. Its successor, tick
e+1, is at ns + P with number n + 1, except that when ns + P reaches 10^9 the successor is
at second s + 1, nanosecond ns + P - 10^9, with number 0. If ``enable`` is set in the cycle
of tick e, the framer latches the frame named by tick e+1. The frame's on-time point is

    a = (seconds and nanoseconds of tick e+1) + ``offset``

in local time, with the clamped offset, and its timecode is:

.. list-table::
   :header-rows: 1

   * - Timecode field
     - Value
   * - seconds
     - seconds of tick e+1
   * - index
     - number of tick e+1, modulo 1024
   * - reference ID, leap
     - ``ref_id``, ``leap``
   * - status
     - bit 0 is 1 when the number of tick e+1 is 0, bits 19:1 are ``status`` bits 19:1

The frame also keeps T, ``recip`` and L as latched and the value of ``jam_count_i`` in the
tick cycle. It is therefore named by its tick whatever the sign of the offset.

A frame is exactly L symbols. Symbol k (0 to L-1) is the signal format's symbol k for this
timecode: the sync word, the timecode and its CRC-16, most significant bit first, and
then the PN fill, seeded at symbol 176. A bit of 0 is sent as +1 and a bit of 1 as -1. The
center of symbol k is c = a + k T in local time, computed exactly with T's 32 fraction
bits, so the symbols follow the discipline loop's steering. Frames are sent in the order of
their ticks. Up to two latched frames wait while an earlier frame is being sent. A frame
latched while two wait, which only registers that break the rules above can cause, is
dropped and gives no record.

When L x T = P, the last symbol of one frame and the first of the next are T apart, and the
symbol stream is continuous. When the rule is broken the frame is still L symbols, and the
next frame's symbol 0 is still centered at its own on-time point. The following section
says how the shaper treats the resulting gap or overlap.

Pulse shaper
^^^^^^^^^^^^

Baseband sample n is formed for the cycle in which ``frame_phase_i`` is 0. Its time t_n is
``time_i`` of that cycle. The shaper keeps a window of the 8 symbols that entered last
(``TxTerms``), the newest first. A symbol enters the window at the first baseband sample
with t_n >= c - 4 T (T of its frame), and at most one symbol enters per sample, so a
symbol whose time has already passed enters at the next sample. Entering pushes the oldest
symbol out. With c_0 the center of the newest symbol and T its frame's period, the sample
is

    x_n = sum over i = 0 to 7 of b_i p(u_n + i),   u_n = (t_n - c_0) / T,

where b_i is +1 or -1 for the i-th newest symbol and 0 for an empty place. Every symbol in
the window is thus shaped on the grid of the newest symbol. In a continuous stream that is
exact, because the window then holds exactly the symbols whose pulses cover t_n. After a
gap or overlap between frames the older symbols move to the new grid as the first symbol of
the next frame enters.

The pulse p is the root-raised-cosine of roll-off a (0.25 or 0.35), with u in symbols,

    r(u) = (sin(pi u (1 - a)) + 4 a u cos(pi u (1 + a))) / (pi u (1 - (4 a u)^2)),

with r(0) = 1 - a + 4 a / pi and r(+-1/(4a)) = a / sqrt(2) x ((1 + 2/pi) sin(pi/(4a)) +
(1 - 2/pi) cos(pi/(4a))), tapered by a Hann window over a span of 8 symbols:

    p(u) = r(u) x cos^2(pi u / 8)   for abs(u) < 4,   p(u) = 0 otherwise.

The untapered r has an energy of one symbol period. The taper keeps p and its slope
continuous at the ends of the span, so the waveform has no truncation steps, whose spectrum
would alias into the occupied band and spread into the neighbouring bins. It costs energy
(p has 0.9464 of a symbol period at a = 0.25 and 0.9569 at a = 0.35) and adds intersymbol
interference of -27 dB and -31 dB RMS after a matched root-raised-cosine filter. The pulse
is not renormalized.

The shaper forms u_n once per sample as (t_n - c_0) x ``recip`` x 2^-39, with at least 20
fraction bits of a symbol, and steps it by whole symbols for the other terms. Each term
reads the pulse table at abs(u_n + i), which is exact for an even pulse. A term whose
argument is 4 or more, or whose place is empty, adds zero. A baseband sample is active
when at least one term has a symbol and an argument below 4. The window is emptied at the
first sample with t_n >= c_0 + 4 T, when none of its symbols is in range any more, so a
later frame never shapes stale symbols. When a symbol enters at that same sample, which a
symbol whose time has passed can do after an overlap of frames, the window is emptied
first and the symbol enters it alone.

Pulse table
^^^^^^^^^^^

The table holds 512 words (``TxTableDepth``) at 128 points per symbol,
covering abs(u) from 0 to 4. Word j is at table address j and holds a point P_j and a
slope S_j, both signed:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Unit
   * - 31:13
     - point P_j
     - 2^-17
   * - 12:0
     - slope S_j
     - 2^-18 per table interval

For an argument v = abs(u) below 4, with j = floor(128 v) and the fraction f = 128 v - j,
the pulse value is

    p_table(v) = P_j x 2^-17 + S_j x f x 2^-18.

The shaper truncates f to ``TxFracW`` (12) bits. The table for roll-off a is built from the points
p_j = p(j / 128) for j >= 0 (zero from j = 512 on) and p_-1 = p_1, with the
second-difference correction that removes the mean error of linear interpolation:

    q_j = p_j - (p_(j+1) - 2 p_j + p_(j-1)) / 12,

    P_j = floor(2^17 q_j + 1/2),   S_j = floor(2^18 q_(j+1) + 1/2) - 2 P_j.

Any even pulse of at most 8 symbols' span can be loaded in the same format. The table is
not initialized by reset.

The register block forwards an access to the pulse table window as a ``ram_req_t`` with the
word address in ``addr``. The transmitter answers it only while it is idle, that is while
``enable`` is clear, no frame is latched or being sent and ``tx_on_o`` is low. An idle read
returns the word, and an idle write of the whole word replaces it. An access while the
transmitter is not idle, or to an address of 512 or more, returns ``err`` with ``rdata``
zero and changes nothing. Every access is answered by one ``ack``, at most four cycles after
the request rises.

The pulse table has no reset value and keeps its contents through the block reset and the
transmitter's soft reset. A block reset that falls during a write leaves every other word as
it was and the word written with its old or its new value. Software must write all 512
words before it first enables the transmitter, because the shaper reads every word of the
pulse's span.

Interpolator and output stage
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The interpolator raises the baseband to one sample per cycle with a fixed 143-tap
linear-phase low-pass prototype of DC gain 16, split into 16 phases of 9 taps, with 18
fraction bits. Its coefficients are a generated constant table, and every phase sums to
exactly 1. The prototype is flat within 3e-6 up to 3.375 MHz and attenuates the images of
the baseband, which lie within 3.375 MHz of multiples of 20.83 MHz, by at least 100 dB.
Its group delay of 71 cycles is part of the pin delay below.

The output stage has a 32-bit phase accumulator. It is zero in the first cycle after reset
release and in the cycle after a cycle with ``soft_rst_i``, and otherwise equals the
previous cycle's value plus the previous cycle's ``tune``. The cosine of the
accumulator's upper 20 bits comes from the mixer's sine table design. The product of the
interpolated sample, the cosine and ``gain`` is rounded and saturated to a 14-bit two's
complement value v, and ``dac_data_o`` is v + 8192 (offset binary). A saturated sample
gives a one-cycle pulse on ``saturation_o``. While the transmitter is off the bus holds
mid-scale (0x2000), and it does so in reset.

The waveform
^^^^^^^^^^^^

The transmitter approximates the following ideal. Let s(t) be the sum of b p((t - c) / T)
over every symbol of every frame, with each symbol's own center and T as the frame
schedule gives them, the pulse of the previous sections and p_table replaced by p. The
ideal value of the DAC sample on the pins in cycle m is

    V_m = (``gain`` / 2^14) x 1024 x s(tau_m) x cos(2 pi theta_m / 2^32),

    tau_m = ``time_i`` of cycle m - ``TxPinDelay``,

    theta_m = accumulator of cycle m - ``TxCarrierDelay``,

where ``TxPinDelay`` and ``TxCarrierDelay`` are the fixed latencies in the table below.
The value 1024 is the DAC code of a unit baseband at a gain of 1.0. The scheduled on-time
point a therefore reaches the pins in the cycle whose ``time_i`` is a plus ``TxPinDelay``
cycles of the increment in force. The ideal is evaluated at every cycle, so the
interpolator's passband ripple and images are part of the error. The DAC code is
floor(V_m + 1/2) saturated to -8192 to 8191, plus 8192.

For a continuous stream the ideal equals the shaper's window sum with the exact pulse. In
the transitions that the frame schedule calls broken, where the window moves older symbols
to the newest symbol's grid, the targets below do not apply.

``tx_on_o`` is high in the cycles whose DAC sample is formed from at least one active
baseband sample, that is in which any of the 9 baseband samples in the interpolator's taps
was active.

Control
^^^^^^^

An enable committed at a tick starts the first frame at the next tick, where the framer
finds ``enable`` set. A disable committed at a tick stops new frames from the next tick.
Frames already latched are sent whole, their pulse tails leave the interpolator, and then
``tx_on_o`` falls and the transmitter becomes idle.

A soft reset clears the framer's latched frames, the shaper's window, the interpolator's
taps, the output stage and the phase accumulator at once. A soft reset in the cycle of an
epoch tick also drops the frame that the tick would latch. From the next cycle
``dac_data_o`` is mid-scale and ``tx_on_o`` is low. The configuration and the pulse table
are kept.

A time step (``stepped_i``) while transmitting drops every latched frame and clears the
shaper's window and the interpolator's taps in the step cycle, so from the next cycle
``dac_data_o`` is mid-scale, ``tx_on_o`` is low and no burst of stale symbols follows. The
phase accumulator keeps running. The first frame after the step is the one latched at the
first epoch tick after it, which is sent on the new time.

Transmit records
^^^^^^^^^^^^^^^^

Every frame that is sent gives one transmit record (``tx_record_t``) when its symbol 0
enters the shaper's window, that is when its sync word starts. The record carries the
frame's timecode, its on-time point a as ``toa_time_t`` (the offset's 16 fraction bits
are exact) and ``jam_count_i`` of its tick. ``record_valid_o`` is high for one cycle. A
frame dropped by a time step or a soft reset before its symbol 0 entered gives no record.

State
^^^^^

.. list-table::
   :header-rows: 1

   * - ``state_o`` bit
     - Meaning
   * - 0
     - framing: a frame is latched or its symbols are in the shaper's window
   * - 1
     - ``tx_on_o``
   * - 2
     - idle: ``enable`` clear, bits 0 and 1 clear, and the pulse table open to APB

Latencies
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``time_i`` of cycle m
     - DAC sample on the pins formed at that local time (``TxPinDelay``)
     - 108
   * - accumulator of cycle m
     - DAC sample on the pins formed with its cosine (``TxCarrierDelay``)
     - 8
   * - ``gain`` changes on ``cfg_i``
     - first DAC sample formed with the new gain
     - 8
   * - ``tune`` changes on ``cfg_i``
     - the accumulator adds the new word
     - 0
   * - ``soft_rst_i`` or ``stepped_i``
     - mid-scale on ``dac_data_o``, ``tx_on_o`` low
     - 1
   * - epoch tick with ``enable`` set
     - frame latched and counted in ``state_o`` bit 0
     - 1
   * - cycle with ``frame_phase_i`` = 0 at which symbol 0 enters
     - ``record_valid_o``
     - 2

The pin delay is made of the shaper (23 cycles from the sample's cycle to its output), the
interpolator (7 cycles of pipeline and 71 of group delay) and the output stage (7 cycles).

Targets
^^^^^^^

The targets hold at a gain of at most 1.0, for both roll-offs and at 1.25, 2.5 and 5 MBd
(T of 800, 400 and 200 ns with L x T = P), with any carrier bin and the pulse table built
as above. They are measured against the ideal V_m computed in double precision from the
same configuration and the same ``time_i``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Target
   * - added error in the occupied band: the power of the unrounded output value less
       V_m, within (1 + a) / (2 T) of the carrier
     - at least 12 dB below the quantization noise of a 14-bit DAC in the same band,
       (1/12) x (1 + a) / T / (fs / 2) square codes, with fs = 333.33 MHz
   * - images and spurs: the power of the DAC codes less V_m in each channelizer bin (32
       bins of fs / 32 centered on multiples of fs / 32) other than the carrier's bin and
       its mirror
     - at least 60 dB below the power of V_m in the carrier's bin

The unrounded output value is the output stage's value before its final rounding, held in
``cbm_tx_mix`` (``level_q``) as a signed number with ``TxLevelFracW`` (8) fraction bits of a
DAC code, one cycle before its DAC sample reaches the pins.
