Frame sync, time of arrival and epoch unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units follow carrier recovery. Frame sync (``cbm_framesync``) finds the sync word in
each channel's soft symbols, decodes the timecode and checks its CRC. The ToA estimator
(``cbm_toa``) keeps sliding sums over each channel's last 64 symbol positions and takes a
snapshot of them when the sync word is found. The epoch unit (``cbm_epoch``) queues one
request per channel when the frame is complete, turns the snapshot into a time of arrival
in local time and the moments into Es/N0, and issues the epoch record a fixed time later.

Frame sync and the ToA estimator read the same ``symbol_token_t`` stream. Each unit samples
a token in the cycle in which ``slot`` is 1 and ignores the second cycle of the slot. A
token with ``strobe`` = 1 carries one on-time symbol, and per channel a token arrives every
16 cycles. Tokens whose channel is not below ``NumChannels`` are ignored.

Configuration
^^^^^^^^^^^^^

The units read these fields of the channel's ``chan_cfg_t``. Frame sync reads them for
every token, and the epoch unit reads ``group_delay`` when the request enters its queue.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ``epoch_len``
     - 14
     - RW
     - register block
     - epoch length L in symbols, 250 to 10,000
   * - ``sync_thresh``
     - 16
     - RW
     - 0x999A
     - detection threshold T, the fraction of a full match (unsigned Q0.16)
   * - ``fly_window``
     - 8
     - RW
     - 4
     - flywheel half-window W in symbols
   * - ``miss_limit``
     - 4
     - RW
     - 3
     - consecutive flywheel misses that drop frame lock (0 acts as 1)
   * - ``group_delay``
     - 32
     - RW
     - 0
     - signed calibrated group delay G, 2^-16 ns

The threshold is relative to the channel's own signal level, so the reset value (about
0.6) serves at every input level. With ``sync_thresh`` at 0 every position passes.

Frame sync
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``sym_i``
     - in
     - ``symbol_token_t``
     - carrier recovery output
   * - ``cfg_i[NumChannels]``
     - in
     - ``chan_cfg_t``
     - channel configuration
   * - ``event_o``
     - out
     - ``frame_event_t``
     - ``detect`` or ``complete`` pulse with its frame fields
   * - ``chan_events_o[NumChannels]``
     - out
     - ``chan_events_t``
     - one-cycle event pulses for the counters
   * - ``frame_lock_o``
     - out
     - ``NumChannels`` bits
     - frame lock state per channel
   * - ``polarity_o``
     - out
     - ``NumChannels`` bits
     - polarity in force per channel

**Correlation.** Each channel keeps its last 64 soft symbols s_0 (newest) to s_63. On every
strobe the new symbol is shifted in and the correlation

   C = sum over i = 0 to 63 of s_i x (1 - 2 b_i)

is formed, where b_i is bit i of ``SyncWord`` (bit 63 is the first sync symbol, so s_63 is
compared with it and s_0 with bit 0). C is exact in soft-symbol LSBs and lies within
+-131,072.

**Signal level.** Each channel keeps a level E, which estimates 64 times the mean of
``power``. On every strobe, with f the number of strobes since the channel's last reset
including this one,

   E' = E + power                     for f <= 64,

   E' = E - floor(E / 64) + power     for f > 64.

A channel reset clears E before its own strobe is added. At the 64th strobe E is the exact
power sum of the correlator window, and after that a first-order average with a time
constant of 64 symbols. E stays below 2^30.

**Hit.** A strobe is a hit when the channel has received at least 64 strobes since its last
reset and

   C^2 x 2^26 >= T^2 x E,

with E after the strobe's own update and both sides exact. This is abs(C) >= (T / 2^16) x
64 x sqrt(E / 64), so T is a fraction of the correlation of a noise-free sync word whose
power is all in the in-phase soft symbol. At an Es/N0 of 6 dB the mean power is 1.25 times
the symbol energy, and the reset value then places the threshold at 0.67 of the mean full
match. The resulting miss and false-hit rates are listed in the Sync threshold section of
Word-length sizing. The polarity of a hit is 0 for C >= 0 and 1 for C < 0, so a sync word received inverted has
polarity 1. A sync word that straddles a channel reset is never a hit.

**States.** Each channel is in one of three states.

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Left
   * - hunt
     - block or channel reset, a dropped candidate, loss of frame lock
     - at a hit, which makes a candidate
   * - candidate
     - a hit in hunt, or a stronger hit that replaces the candidate
     - to lock at the candidate's passing CRC or at a confirming hit, to hunt when the
       candidate is dropped
   * - lock
     - a passing CRC or a confirming hit
     - to hunt when the consecutive flywheel misses reach ``miss_limit``

``frame_lock_o`` is 1 in lock only. Every detection starts a count of strobes, starting at
1 with the symbol after the sync word's last symbol, and the collection of the 112 symbols
of its frame. The window of a detection is the count range from max(L - W, 0) to L + W
inclusive, with L and W read for the strobe at hand.

**Hunt.** A channel in hunt accepts a hit at any strobe. The hit becomes the candidate. It
sets the polarity, keeps abs(C) as the candidate's magnitude and emits ``detect`` with
``slip`` = 0 and ``frame_lock`` = 0. The correlator keeps running in the candidate state.

**Candidate during its collection.** While the candidate's frame is collected, a hit
whose abs(C) is greater than the candidate's magnitude replaces the candidate. It is
handled as a hit in hunt, restarts the collection and the count from its own strobe, and
takes precedence over the collection of that strobe. The replaced frame produces no
``complete`` event. A hit whose abs(C) is not greater is ignored, and the window is not
searched before the collection ends. A false hit up to 112 symbols before the sync word is
therefore replaced by the sync word itself and does not cost the epoch's frame.

At the candidate's last CRC symbol the frame's ``complete`` event is emitted. A passing CRC
sets frame lock, the event carries ``frame_lock`` = 1, and the flywheel continues with the
candidate's count. A failing CRC leaves the candidate waiting for confirmation, and the
event carries ``frame_lock`` = 0.

**Candidate waiting for confirmation.** Each later strobe, with n the candidate's count
after its increment, is taken by the first of these rules that applies.

1. A hit with n inside the candidate's window confirms it. Frame lock is set at this strobe
   and the hit is a detection in lock: it emits ``detect`` with ``frame_lock`` = 1 and
   ``slip`` = 0, its polarity is taken whether or not it equals the candidate's, and
   ``cycle_slip`` does not pulse. The flywheel count and the miss count restart from this
   detection, and its frame's ``complete`` event carries ``frame_lock`` = 1 whatever its CRC.
2. A hit outside the window whose abs(C) is greater than the candidate's magnitude replaces
   the candidate as in its collection.
3. With n at least L + W, the candidate is dropped and the channel hunts from its next
   strobe. No counter pulses.
4. Otherwise the strobe changes only the count.

The confirming sync word is thus the one whose 64th symbol lies within W symbols of one
epoch after the candidate's. A false hit in hunt holds the channel for at most L + W
strobes unless a stronger hit replaces it, and frame lock does not wait for a frame with a
passing CRC. No frame's CRC result is changed by its lock state, so the records of frames
with a failing CRC carry ``crc_ok`` = 0 and ``toa_valid`` = 0 in lock as well.

**Flywheel.** In lock a hit is accepted only while the count lies inside the window, and
not while a frame is collected. A hit whose polarity differs from the one in force is a
cycle slip: ``slip`` = 1, ``cycle_slip`` pulses and the polarity flips. If the count
reaches L + W without a hit, ``sync_miss`` pulses and the count is reduced by L, so the
next window is centred one epoch after the missed nominal position. When the consecutive
misses reach ``miss_limit``, frame lock is cleared, ``frame_lock_loss`` pulses and the
channel hunts from its next strobe. A detection clears the miss count. A failing CRC in
lock pulses ``crc_error`` and leaves frame lock set.

**Counters.** ``crc_error`` pulses at the ``complete`` event of every frame whose CRC
fails, in the candidate state and in lock. ``sync_miss`` and ``frame_lock_loss`` pulse only
in lock, as above, so neither the replacement nor the drop of a candidate is counted.
``cycle_slip`` pulses only for a detection in lock whose polarity differs from the one in
force, never for a confirming hit.

**Timecode and CRC.** The 112 strobes after a detection carry the timecode (96 bits, MSB
first) and the CRC (16 bits, MSB first). The hard decision of a symbol is its sign bit XOR the polarity, so a
soft value of 0 decodes as bit 0 at polarity 0. The CRC is computed over the 96 decoded timecode bits (generator
0x8005, initial value 0xFFFF, MSB first, no reflection, no final XOR) and ``crc_ok`` is 1
when it equals the 16 received bits. A mismatch pulses ``crc_error``.

**Moments.** On every strobe ``power``, ``power`` squared and 1 are added to the channel's
m2, m4 and count, unless count is already 16,383, in which case all three hold. The
``complete`` event carries the sums including its own strobe, and the sums restart at zero
with the next strobe. A channel reset restarts them with the reset token's own strobe. In
steady frame lock the window is therefore the L symbols (plus the flywheel offset) that end
at the last CRC symbol.

**Events.** ``event_o`` carries at most one event per cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - ``detect`` event
     - ``complete`` event
   * - trigger
     - the strobe of the 64th sync symbol
     - the strobe of the last CRC symbol
   * - ``channel``, ``gen``
     - from that token
     - from that token
   * - ``polarity``
     - of the hit
     - in force for the frame
   * - ``slip``
     - the hit was a cycle slip
     - as at the frame's detection
   * - ``car_lock``, ``sym_lock``
     - from that token
     - 1 if held on every strobe from the detection to the last CRC symbol
   * - ``frame_lock``
     - 1 in lock and for a confirming hit, 0 for a candidate
     - 1 in lock after the frame's CRC check, so 0 only for a candidate's failing frame
   * - ``timecode``, ``crc_rx``, ``crc_ok``
     - 0
     - decoded fields and check result
   * - ``moments``
     - 0
     - m2, m4 and count as above

``lock_loss`` pulses for a token of the channel in which ``car_lock`` or ``sym_lock`` is 0
while it was 1 in the channel's previous token. Frame sync leaves ``request_overrun``,
``index_mismatch`` and ``outlier`` at 0.

**Channel reset.** A token with ``channel_reset`` = 1 clears the channel's state (frame
lock, polarity, counts, the candidate and the frame being collected, the level, moments and
the previous lock flags)
before its own strobe, if any, is taken as the first symbol. A frame not complete at the
reset produces no ``complete`` event.

ToA estimator
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``sym_i``
     - in
     - ``symbol_token_t``
     - the stream frame sync reads
   * - ``event_i``
     - in
     - ``frame_event_t``
     - frame sync's ``event_o``
   * - ``stamp_i``
     - in
     - ``frame_stamp_t``
     - latest frame stamp of the time NCO
   * - ``request_o``
     - out
     - 1 bit
     - one-cycle request to the epoch unit
   * - ``request_event_o``
     - out
     - ``frame_event_t``
     - the ``complete`` event
   * - ``request_snapshot_o``
     - out
     - ``toa_snapshot_t``
     - the channel's snapshot
   * - ``request_jam_count_o``
     - out
     - 8 bits
     - ``stamp_i.jam_count`` at the ``complete`` event

**Positions.** A strobe position is the 52-bit integer P = frame x 2^20 + frac, in units of
2^-20 bin samples. One bin sample is 16 cycles, so one position unit is 2^-16 cycles.

**Sums.** For the last 64 strobes P_0 (oldest) to P_63 (newest) the unit keeps

   S0 = sum of P_k,   S1 = sum of k x P_k   (k = 0 to 63), both modulo 2^48.

A new strobe P_new updates them as S0' = S0 - P_0 + P_new and S1' = S1 - S0 + P_0 + 63
P_new. The oldest position is kept per channel and advanced by the spacing that was written
63 strobes earlier. The spacings (25 bits, with the frame stamp's jam count at that strobe)
sit in a one-port RAM of 64 entries per channel, read two cycles after the token and
written in the cycle after that. Because the modulus 2^48 divides 2^52, the sums stay
exact across a wrap of the frame counter.

**Restart.** The first strobe after a channel reset, and any strobe whose spacing from the
previous strobe is not in 0 to 32 bin samples, restarts the window as 64 copies of its own
position (S0 = 64 P, S1 = 2016 P). The copies leave one per strobe, so the sums are exact
64 strobes after a restart.

**Validity.** A run count is cleared by a restart (then set to 1 if the strobe has
``sym_lock``) and by any token of the channel with ``sym_lock`` = 0, and counts strobes up
to 64. ``window_valid`` is 1 when the run count is 64, that is, all 64 strobes in the
window arrived since the last reset and restart with symbol lock on every token between
them.

**Snapshot.** At a ``detect`` event the channel's snapshot is taken.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``sum0``
     - S0
   * - ``sum1``
     - S1 in bits 47:0, bits 63:48 zero
   * - ``newest``
     - P_63, the position of the 64th sync symbol
   * - ``stamp``
     - ``stamp_i`` in the cycle of the ``detect`` event
   * - ``first_jam_count``
     - jam count recorded with P_0
   * - ``window_valid``
     - as above

At a ``complete`` event the unit issues ``request_o`` in the next cycle, with the event,
the channel's snapshot and ``stamp_i.jam_count``. A channel reset leaves the snapshot
unused until the next ``detect``.

Epoch unit
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``request_i``, ``request_event_i``, ``request_snapshot_i``, ``request_jam_count_i``
     - in
     - as the ToA estimator's outputs
     - epoch request
   * - ``cfg_i[NumChannels]``
     - in
     - ``chan_cfg_t``
     - ``group_delay`` is read
   * - ``record_valid_o``
     - out
     - 1 bit
     - one-cycle record strobe
   * - ``record_o``
     - out
     - ``epoch_record_t``
     - epoch record
   * - ``request_overrun_o``
     - out
     - ``NumChannels`` bits
     - one-cycle pulse when a request is dropped

**Queue and timing.** The queue holds one entry per channel. A request enters the
channel's entry unless the entry is pending, in which case the newer request is dropped and
``request_overrun_o`` pulses for that channel one cycle later. A request in the cycle in
which the channel's record leaves is accepted. The record of a request leaves exactly
``EpochLatency`` cycles after ``request_i`` (4,096 in both builds), so records leave in the
order of their requests, and because frame sync emits one event per cycle no two records
leave in the same cycle. One shared sequential unit serves the pending entries, lowest
channel first, in at most 418 cycles each. Eight requests that arrive within 16 cycles are
all served 3,346 cycles after the first (``make test-frame_epoch_queue``), well inside
``EpochLatency``. A channel reset does not touch a pending entry, whose record carries the
old ``gen``. At legal epoch rates an entry is free long before the channel's next request,
because an epoch lasts at least 16,667 cycles.

**Intercept.** With P the snapshot's ``newest`` and F its stamp's frame,

   S0r = (S0 - 64 P) mod 2^48 and S1r = (S1 - 2016 P) mod 2^48, read as signed,

   N = 254 S0r - 6 S1r,

   a = sign(N) x floor((abs(N) + 130) / 260),

which is the least-squares intercept (254 S0 - 6 S1) / 4160 at the first sync symbol,
relative to P, in units of 2^-24 bin samples, rounded half away from zero.

**Conversion to local time.** The position is converted to local time from the snapshot
alone. A position p (in bin samples) maps to the local time at which the frame counter
stepped to frame F, plus (p - F) x 16 increments:

   D = ((P - F x 2^20) mod 2^52, read as signed) x 16 + a, in units of 2^-20 cycles,

   O = sign(D) x floor(abs(D) x I / 2^20) - G x 2^32, in units of 2^-48 ns,

   R = floor((ns x 2^48 + frac + O + 2^31) / 2^32), in units of 2^-16 ns,

where I is the stamp's increment (2^-48 ns per cycle), G the group delay and ns, frac the
stamp's local time. If R < 0, R is increased by 10^9 x 2^16 and the seconds are the
stamp's less one. If R >= 10^9 x 2^16, R is reduced by the same and the seconds are the
stamp's plus one. Otherwise they are the stamp's. The ToA has ns = floor(R / 2^16) and
frac = R mod 2^16. A fixed delay between the on-time instant at the ADC and the position
grid is part of the channel's group delay. The result is marked out of range if D lies
outside -2^39 to 2^39 - 1.

**ToA validity.** ``toa_valid`` is 1 when ``window_valid`` is 1, ``first_jam_count``
equals ``request_jam_count_i``, ``crc_ok`` is 1 and D is in range.

**Es/N0.** With m2, m4 and n from the event's moments,

   X = 2 m2^2 - n m4 (exact), R = floor(sqrt(X)), Dn = m2 - R.

``esn0`` is 0 if X <= 0 and 0xFFFF if Dn <= 0. Otherwise it is floor((floor(512 R / Dn) +
1) / 2), saturated at 0xFFFF. This is R / (m2 - R), which equals S / (M2 - S) for M2 =
m2 / n, M4 = m4 / n and S = sqrt(2 M2^2 - M4), as unsigned Q8.8 rounded half up.

**Record.** ``channel``, ``gen``, ``timecode``, ``crc_rx``, ``crc_ok``, ``polarity``,
``slip``, ``car_lock``, ``sym_lock`` and ``frame_lock`` come from the ``complete`` event,
``epoch_count`` from the snapshot's stamp, and ``esn0``, ``toa`` and ``toa_valid`` from
the arithmetic above.

Block reset
^^^^^^^^^^^

``rst_ni`` clears every channel's frame sync state, the ToA sums and snapshots, and the
epoch queue. Frames in collection and records still queued are discarded. After the
release each channel hunts again, so only sync words whose first symbol arrives after the
release can be detected. The units accept a token in the first cycle after the release.

Fixed latencies
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - token at ``sym_i`` with ``slot`` = 1
     - ``event_o`` and ``chan_events_o`` for its strobe
     - 7
   * - ``complete`` at ``event_i``
     - ``request_o``
     - 1
   * - ``request_i``
     - ``record_valid_o``
     - 4,096
   * - token of the last CRC symbol at ``sym_i``
     - ``record_valid_o``
     - 4,104

The ToA estimator's sums for a strobe are final four cycles after its token, before frame
sync's ``detect`` for the same strobe, and the channel's next token arrives 16 cycles
after the last.
