Equalizer
~~~~~~~~~

Coax reflections put a late copy of the carrier on the input. An echo of 0.1 that arrives
1 us after the direct wave biases timing recovery, and so the ToA, by several nanoseconds
with a sign set by the echo's carrier phase. Each channel has a decision-aided echo
canceller (``cbm_eq``) between the interpolator and the units that use the symbol timing.
A coax reflection is a scaled and delayed copy of the direct wave, so the canceller models
exactly one echo by its complex gain a and its delay tau. At every half-symbol point it
subtracts the echo rebuilt from tentative decisions and the channel's composite pulse, and
it adapts a and tau by block LMS after a search has found the echo. Echoes under one symbol
cannot be told from a timing offset at these bandwidths, and the channel's calibrated group
delay keeps covering them.

The equalizer is off at reset. A channel whose equalizer has never been switched on runs
exactly as a block without it.

Composite pulse
^^^^^^^^^^^^^^^

The composite pulse g of a channel is the transmit pulse of the signal format passed
through the channelizer's bin response and the channel's own matched filter, scaled to 1 at
its centre. It is real and even, and its argument is in symbols. Software computes it from
the matched-filter words and the symbol rate and writes it to the channel's pulse table
while the channel's equalizer is off. The table holds ``EqTablePoints`` = 256 points at a
spacing of 1/16 symbol, point i at t_i = i/16 symbols, each with the value g_i = g(t_i)
and the slope s_i = g'(t_i) in units per symbol.

The equalizer reads the table at an argument t in symbols as follows. With i = round(16
abs(t)), ties away from zero:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value for i <= 255
     - Value for i > 255
   * - g(t)
     - g_i + (abs(t) - t_i) s_i
     - 0
   * - g'(t)
     - s_i, negated when t < 0
     - 0

The recommended tables for both roll-offs at 1.25, 2.5 and 5 MBd, with the recommended
matched filters and the transmit root-raised cosine that they assume, are computed by
``dv/eq/eq_taps.py``, whose table the sizing document lists in part. The table has no
reset value. It must be written before the equalizer is switched on.

Structure
^^^^^^^^^

The equalizer takes the channel's interpolants x_k, on-time and mid, at two per symbol,
each with its position. Output k at half-symbol phase p (0 on time, 1 mid) of symbol n is
formed L symbols after x_k arrives (``EqLookahead`` = 3), so that the decisions up to
d_(n+L) are known. The mid point of symbol n lies between on-time points n and n+1.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - decision d_n
     - +1 when Re(x) of on-time interpolant n is zero or positive, else -1; a decision
       that is not known counts as zero
   * - lag j
     - -3 to 15 (``EqLagMin`` to ``EqLagMax``, 19 lags per phase), decision d_(n-j)
   * - echo tap h(p, j)
     - a g(j + p/2 - tau) where j + p/2 - tau <= W, else 0 (W = ``EqWindow`` = 3 symbols)
   * - reference row f(p, j)
     - A g(j + p/2), real
   * - output y_k
     - x_k - sum over j of h(p, j) d_(n-j)
   * - error e_k
     - y_k - sum over j of f(p, j) d_(n-j)
   * - accumulator G(p, j)
     - sum of e_k d_(n-j) over the block's outputs of phase p

The decisions are +1 or -1, so an output and its error are signed sums of taps and need no
product. The reference rows rebuild the direct wave over every lag that the accumulators
use, so the error holds only noise and the echo's residual. A is the channel's amplitude,
tracked from its own rows. No timing term is tracked beside it, because the double-precision
study found none of the targets' cases helped by one, and a term slow enough to be stable
slowed the amplitude's convergence after a clear. The taps run from the newest decision to
W symbols past tau, so the part of the echo ahead of tau, which falls next to the direct
pulse where the Gardner detector reads, is cancelled too.

A decision is taken from the interpolant as it arrives, after the carrier loop's correction,
and a decision that is not yet known after a reset or a move to the equalized path counts as
zero. An unknown decision adds nothing to y, e or G.

Adaptation
^^^^^^^^^^

Adaptation works in blocks. A block ends at the first boundary at which ``EqBlockSymbols``
= 32 on-time outputs have been emitted since the block began and at least 128 of the
channel's tokens have passed. The token rule holds the block to at least 2,048 cycles
whatever the half-symbol interval, which the shared engine below needs. At the end of a
block the accumulators are handed to the engine and start again from zero, and the engine
forms the channel's next estimate and taps from the block's sums. The channel takes them at
the end of its next block, never when the engine finishes, so a channel's outputs do not
depend on what the other channels queued. The update delay is therefore exactly one block.

With the block's sums G and the estimate (a, tau, A) as it stood when the block ended,
the engine computes, over the lags of both phases:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - gain gradient
     - Ga = sum of g(j + p/2 - tau) G(p, j) over the lags where h(p, j) is used
   * - delay gradient
     - Gt = sum of g'(j + p/2 - tau) G(p, j) over the same lags
   * - amplitude gradient
     - GA = sum of g(j + p/2) Re(G(p, j)) over every lag
   * - gain
     - a + 2^-Sa Ga, each part held to its range
   * - delay
     - tau - 2^-St 2^-E Re(conj(a) Gt), held to 1.0 to 12.5 symbols, where 2^E is the
       largest power of two not above abs(a)^2 (in LSB^2, E >= 0)
   * - amplitude
     - A + 2^-Sr GA

Sa, St and Sr are the step exponents of ``CHAN_EQ_CTRL``. Every loop closes one block late,
so each is stable only for a loop gain per block below 1. The default steps keep every loop
gain well below that and were chosen by the estimates' noise at 6 dB. A track takes the same
steps from its
first block, because the search starts it within 1/8 symbol of the delay and a larger first
step would make the delay's loop unstable. The delay keeps its
value while abs(a)^2 2^F < A^2, with F the floor exponent of ``CHAN_EQ_SEARCH``, because
the delay's gradient means nothing while the gain is that small. The normalization by 2^E
needs no divider and keeps the delay's convergence in blocks independent of the echo's
level. Every product uses the estimate as it stood at the end of the block, and the new
taps and reference rows are formed from the new estimate by the table rule above.

Search
^^^^^^

After a clear the echo is unknown, and the delay's gradient points the right way only within
about half a symbol of the truth. The channel therefore searches first, with a = 0, so its
output equals its input exactly (y_k = x_k). The search lags l = 2 to 25 are half-symbol
lags l/2 = 1.0 to 12.5 symbols, lag l being (p, j) = (l mod 2, floor(l/2)). For
``EqSearchBlocks`` = 32 blocks the engine adds each block's G of the 24 search lags into the
search sums S(l). After a clear the first window begins only after ``EqWarmBlocks`` = 4
blocks, because A starts from zero and its transient would otherwise enter it. A adapts at
every block of the search as in tracking.

At the end of the window the engine computes Q(l) = abs(S(l))^2. The peak l* is the lag
of the largest Q, the smaller lag on a tie. The noise N is the sum of Q over the search
lags less Q(l*) and the Q of its neighbours l* - 1 and l* + 1 where they are search lags.
The window detects an echo when Q(l*) 2^12 >= T N, with T the threshold of
``CHAN_EQ_SEARCH``. Tracking starts when two consecutive windows detect at peaks that
differ by at most one lag. The track starts from tau = l*/2 + 1/8 symbol when Q(l* + 1) >
Q(l* - 1) and l*/2 - 1/8 otherwise (a missing neighbour counts as zero), held to 1.0 to
12.5, and a = 2^-10 S(l*). A window without a detection forgets the previous one. Every
window that does not start a track leaves the channel with no echo and a = 0, and the next
window begins at once.

A track ends when abs(a)^2 2^F < A^2 at the end of ``LOST`` consecutive blocks (the field of
``CHAN_EQ_SEARCH``). The gain then returns to zero, the channel reports no echo and the
search begins again, so a false start is undone.

.. list-table:: Echo state
   :header-rows: 1

   * - Value
     - State
     - Meaning
   * - 0
     - searching
     - the first window since the last clear is running, a = 0
   * - 1
     - no echo
     - a window ended without starting a track, or a track ended, a = 0, searching again
   * - 2
     - tracking
     - a and tau adapt from the block sums
   * - 3
     - at a limit
     - tracking with tau held at 1.0 or 12.5 symbols

Paths
^^^^^

The carrier loop, its power average, the carrier lock detector and the signal presence test
use the undelayed on-time interpolants in every mode, so their delay and gains never change.
The equalized path carries y_k with the position of its own interpolant x_k, L symbols
(``EqDelay`` = 2L interpolants) after x_k arrives. It feeds the Gardner detector, timing's
own power average and symbol lock, the soft symbols with their scale, the M2M4 moments,
frame sync and the ToA. Strobe positions, the ToA fit and the calibrated group delay keep
their meaning, because every output carries its own interpolant's position. While a = 0 the
equalized path equals the interpolants delayed by L symbols, bit for bit.

A channel is on the undelayed path after a reset or retune with the equalizer off, and in
that mode it runs exactly as a block without the equalizer. The channel moves to the
equalized path when the equalizer is switched on (at reset or retune with the equalizer on,
or when a commit turns it on). The first 2L interpolants after the move fill the delay and
give no output, so the equalized path neither repeats nor drops a symbol. When a commit turns
the equalizer off, the channel stays on the equalized path with a = 0 until its next reset
or retune, because returning to the undelayed path would drop L symbols from frame sync.

On the equalized path the timing loop sees L symbols more delay and keeps its gain words.
The loops specification gives the loop's margin with this delay.

Schedule and boundaries
^^^^^^^^^^^^^^^^^^^^^^^

The equalizer works in the channel's own tokens. Every token of a channel is one of three
kinds.

.. list-table::
   :header-rows: 1

   * - Token
     - What happens
   * - compute
     - an interpolant x_j arrives and enters the delay, the decision of x_j is taken when
       x_j is on-time, and output y_k for k = j - 2L and its error are formed with the taps
       as they stand
   * - update
     - the token after a compute token: y_k leaves on the equalized path in this token's
       slot and its error enters the accumulators while the channel adapts
   * - idle
     - nothing but the control changes below

Every compute token is followed by an update token, also while the delay fills and no
output leaves. An interpolant never arrives in an update token while the half-symbol
interval is within its specified range of 2.0 to 8.5 samples. If the loop correction takes
it below 2.0, an interpolant that arrives in an update token waits in a one-entry hold and
its compute token is the channel's next token. A second interpolant that arrives in an
update token while the hold is full is dropped, and an interpolant that arrives in the
compute token of the held one takes the hold.

On the equalized path, the tokens of the equalized stream have the same slot timing as the
interpolator's and carry the slot, channel, channel reset, generation and symbol lock of the
interpolator token in the same slot. A strobe on the equalized stream always falls in an
update token. A token without a strobe carries a zero sample. On the undelayed path no token
is an update token, and the equalized stream is the interpolator's stream.

A token boundary is the start of the channel's next token that is not an update token,
before that token's compute step. A block boundary is the token boundary at which a block
ends. An output is therefore always formed, emitted and accumulated with one set of taps
and one configuration.

.. list-table::
   :header-rows: 1

   * - Event
     - Takes effect at
   * - commit of ``ON``, the steps or ``CHAN_EQ_SEARCH``
     - the next token boundary
   * - commit of ``ADAPT`` from 1 to 0
     - the next block boundary, after that boundary takes the result then due, so no
       update of the channel is pending afterwards
   * - commit of ``ADAPT`` from 0 to 1
     - the next token boundary
   * - clear command, lock-loss clear
     - the next token boundary
   * - estimate write
     - the next token boundary; its taps are requested at the next block boundary and
       taken at the one after
   * - engine result
     - the block boundary that ends the block after the one whose sums it used

At a token boundary the equalizer takes, in this order, the configuration (with a
turned-off ``ADAPT`` still held), a lock-loss clear, the clear command, the result due at a
block boundary, the held ``ADAPT`` change, and an estimate access. A read in the same
boundary as a clear therefore returns the cleared estimate, and a read at a block boundary
returns the estimate just taken. A write there is judged by the ``ADAPT`` in force after the
take, changes the taken estimate, and its taps are requested at that same boundary. Last,
the accumulators are handed over and the next request is queued. The carrier and symbol
lock are sampled at the boundary, and the locks of the previous boundary are kept across a
channel reset.

A turned-off ``ADAPT`` is held only until the channel's next block boundary, and a reset or
retune of the channel applies it at once. A clear does not apply it. An estimate write leaves
the search sums and the search's memory as they are. The token at which a block begins
counts toward its 128 tokens.

Clearing
^^^^^^^^

The channel adapts while the equalizer is on, adapt is set and the channel holds both
carrier lock and symbol lock at the boundary. While it does not adapt its estimate and taps
stay as they are and its accumulators do not move.

A clear sets a, tau and A to zero, the taps and reference rows to zero, the
accumulators, the search sums and the search's memory to zero, and the echo state to
searching, and it starts a new block. It also advances the channel's clear generation. Every
request to the engine carries the generation of its channel, and a result whose generation
is no longer the channel's is dropped, so a late result never lands on a cleared, reset or
restored channel. A clear happens:

- when the equalizer is on and a lock that was held at the channel's previous boundary is
  not held at this one (a lock-loss clear),
- at the clear command,
- when a commit turns the equalizer off,
- at a reset or retune of the channel, in order with its data.

An estimate write advances the generation too. The gain saturates at its range and the
delay stops at its limits. Each sets its sticky per-channel flag, ``EQ_SAT`` or
``EQ_LIMIT`` of ``CHAN_FLAGS``, which raises the channel's error interrupt bit as the mixer
and matched-filter flags do.

Settle count and reference selection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each channel counts the on-time outputs of its equalized path since its last equalizer
change, saturating at 65,535. A change is any of: a commit that changes ``ON``, ``ADAPT``,
a step or ``CHAN_EQ_SEARCH``, the clear command, a table write, an estimate write, a
lock-loss clear, a reset or retune of the channel, and the start of a track after a search.
Each change restarts the count and is reported to the selector, also while the equalizer is
off. Several changes at one boundary restart the count once. The configuration presented
when the block reset ends is taken without a change. The selector acts only on changes of a
channel whose equalizer is on, or was on until the change, so an equalizer that stays off
never disturbs the reference. The channel is settled when its equalizer is on and the count
has reached the selector's settle threshold (``SEL_EQ_SETTLE``).

A channel whose equalizer is on is eligible as reference only while it is settled, and the
selector uses an epoch marker of such a channel only when its record says settled, so a
marker detected before the channel settled is never used after it is resumed. An equalizer
change on the current reference puts the discipline loop into holdover at once, as a lost
reference does. When that channel is settled again, and the selector has not taken another
channel by the usual rules meanwhile, the selector resumes it without phase build-out, so
the loop removes the change of bias at its own bandwidth.

The receive record carries the channel's equalizer state at the sync detection: on,
adapting, settled and the echo state (the stream section gives the bits).

Shared engine
^^^^^^^^^^^^^

One engine serves the block updates of every channel. Requests wait in a queue with one
entry per channel and are served in the order of their block boundaries, channels that end
a block in the same cycle in channel order. A channel has at most one request in the queue
or in service, because its blocks last at least 2,048 cycles. The engine serves a request in
at most 240 cycles, so eight requests finish within one block of the fastest channel and
every result is ready at the requesting channel's next block boundary whatever the other
channels carry. The longest service of the engine as built is 232 cycles, for an Update
request. The pulse table is read only by the engine and by APB.

Registers
^^^^^^^^^

The channel window holds the equalizer's control and status. The control registers are
shadow registers committed at the epoch tick with the rest of the channel configuration.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x60
     - ``CHAN_EQ_CTRL``
     - SH
     - 0x0007DC00
     - bit 0 ``ON``, bit 1 ``ADAPT``, bits 11:8 ``STEP_GAIN`` (Sa), bits 15:12
       ``STEP_DELAY`` (St), bits 19:16 ``STEP_REF`` (Sr); a step below 4 acts as 4
   * - 0x64
     - ``CHAN_EQ_SEARCH``
     - SH
     - 0x100A0C30
     - bits 15:0 ``THRESHOLD`` (T), bits 20:16 ``FLOOR`` (F, 0 to 31), bits 31:24
       ``LOST`` (blocks, 0 acts as 1)
   * - 0x70
     - ``CHAN_EQ_STATUS``
     - RO
     - 0x00000000
     - bit 0 on, bit 1 adapting, bit 2 settled, bit 3 equalized path, bits 5:4 echo
       state, bits 31:16 settle count
   * - 0x74
     - ``CHAN_EQ_CLEAR``
     - W1P
     - 0x00000000
     - bit 0 ``GO`` clears the channel's estimate at its next token boundary

The selector window holds the settle threshold.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x2C
     - ``SEL_EQ_SETTLE``
     - SH
     - 0x00001388
     - bits 15:0 settle threshold in symbols

Estimate window
^^^^^^^^^^^^^^^

The estimate of channel c is read and written through the window at 0x2800 + c x 0x100.
Values are in units of the interpolant's LSB.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Format
   * - 0
     - ``EST_GAIN_RE``
     - Re(a), signed 28 bits with 10 fraction bits, sign-extended
   * - 1
     - ``EST_GAIN_IM``
     - Im(a), as word 0
   * - 2
     - ``EST_DELAY``
     - tau in symbols, unsigned 20 bits with 16 fraction bits
   * - 3
     - ``EST_AMP``
     - A, signed 28 bits with 10 fraction bits, sign-extended
   * - 4
     - ``EST_STATE``
     - bits 1:0 echo state

Words 5 to 63 are unmapped. An access is forwarded to the equalizer as a ``ram_req_t``
(word address c x 64 + w) and completes at the channel's next token boundary, so it waits
at most two of the channel's tokens (32 cycles). After the block reset the first access
completes within 41 cycles of the synchronized release, because the channels' first tokens
reach the equalizer only after the front end's latency. A read is accepted at any time and
returns the estimate in use. A write is accepted only while the channel does not adapt by
its applied configuration (``ON`` and ``ADAPT`` not both set). Otherwise it ends with
PSLVERR and changes nothing. A turned-off ``ADAPT`` that is still held counts as set. A
disabled channel or a channel on a stopped channelizer reaches no block boundary, and there
a held ``ADAPT`` keeps writes refused while ``ON`` is set, until the channel is reset or
retuned or runs to a block boundary again. A written word replaces that part of the
estimate at the boundary. A gain or amplitude word is taken as a signed 32-bit value and
saturated to 28 bits, the delay takes bits 19:0 and the echo state bits 1:0. While the echo
state is searching or no echo the taps are zero whatever the gain holds. A gain word out of
its range or a delay outside 1.0 to 12.5 symbols is held to it when the taps are formed. A
write counts as an equalizer change.

Pulse table window
^^^^^^^^^^^^^^^^^^

The pulse table of channel c is read and written through the window at 0x8000 + c x 0x800.
Word 2i holds g_i (signed 20 bits with 18 fraction bits) and word 2i + 1 holds s_i (signed
19 bits with 16 fraction bits per symbol), sign-extended, for i = 0 to 255. The table is one
RAM for all channels behind the RAM wrapper, with one word of both fields per point and no
write mask. A write of word 2i is held in the equalizer's table staging register, and a write
of word 2i + 1 writes point i with the staged value and the written slope, so each point is
written as its even word followed by its odd word. An access is forwarded as a ``ram_req_t``
(word address c x 512 + w) and completes within 256 cycles. An access while channel c's
applied ``ON`` is set ends with PSLVERR and changes nothing. A write counts as an equalizer
change of channel c.

Equalizer unit
^^^^^^^^^^^^^^

The equalizer is one time-shared unit for all channels. Its state is held per channel in
flops and is indexed by the channel of the token, so a channel's token changes nothing of
another channel. Tokens of channels at or above the build's channel count pass unchanged.

Cycle schedule and number formats
"""""""""""""""""""""""""""""""""

A channel's token is decoded in the first cycle of its slot (cycle 0 below). The token's
kind, its boundaries, a clear and a take are decided in that cycle, and the estimate, the
generation, the tap bank and the control state change at its end, so the compute step of
the same token already uses the taps just taken. Every later step is a pipeline stage that
is shared by all channels and holds one token for the two cycles of a slot, the real part in
the first and the imaginary part in the second.

.. list-table:: Compute token
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - the delay and the hold move, and x_k is registered with the channel's decisions
   * - 1, 2
     - the 19 decisions of the output are selected (the channel's decisions move in cycle
       1), and the taps h and rows f of the output's phase are read from the active bank
   * - 2, 3
     - the signed terms, +h or -h and +f or -f by the decision, 0 for an unknown one
   * - 3, 4
     - two levels of the adder trees (20 terms for y, 19 for the reference)
   * - 4, 5
     - two more levels
   * - 5, 6
     - the last level, giving the exact sums
   * - 6, 7
     - y_k rounded into the channel's output register, and the exact error
   * - 7, 8
     - e_k rounded into the channel's error register

.. list-table:: Update token
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - y_k leaves on the equalized stream
   * - 1, 2
     - the terms +e_k or -e_k for the 19 lags of the output's phase
   * - 2, 3
     - the accumulators of the active bank are read, added to and written back

.. list-table:: Block boundary or clear
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - the clear, the take of the result due (estimate, counters and tap bank), the estimate
       access, and the request formed
   * - 1, 2
     - the search sums by the taken result's action, added to from the bank that its
       request used or set to zero
   * - 2
     - the accumulator banks change over and the new active bank is set to zero (after a
       clear the active bank is), and the request is presented to the engine

Within cycle 0 of a block boundary the configuration and the clears come first, then the
take and a held ``ADAPT`` change, then the estimate access and then the request. A read at
a block boundary therefore returns the taken estimate, a write there is refused by the
``ADAPT`` in force after the take, and a word written there goes into the Form request
queued at the same boundary. The request waits until cycle 2 so that the engine never
reads search sums that lack the take's addition. Every step of a channel ends by cycle 8,
within its token period of 16 cycles, so no read-modify-write of a channel overlaps its
next token. The engine reads an accumulator or a search sum through a registered port,
giving the address in one cycle and receiving the value in the next.

.. list-table:: Number formats
   :header-rows: 1

   * - Quantity
     - Format
     - Rule
   * - x_k
     - signed 18 bits, in interpolant LSBs
     - as received
   * - h, f
     - signed 24 bits with 6 fraction bits
     - as the engine writes them
   * - sums for y and e
     - signed 30 bits with 6 fraction bits
     - exact
   * - y_k
     - signed 18 bits
     - the exact x_k minus the tap sum, rounded to the nearest LSB with ties upwards and
       saturated to the 18-bit range
   * - e_k
     - signed 22 bits with 2 fraction bits
     - the exact x_k minus both sums, not the rounded y_k, rounded to the nearest quarter
       LSB with ties upwards and saturated (the imaginary part has no reference)
   * - G
     - signed 29 bits with 2 fraction bits
     - sum of +e_k or -e_k, saturated at its range
   * - S
     - signed 35 bits with 2 fraction bits
     - sum of the G taken, saturated at its range

The widths are the package's ``EqTapW``, ``EqTapFracW``, ``EqRefW``, ``EqRefFracW``,
``EqErrW``, ``EqErrFracW``, ``EqAccW`` and ``EqSearchW``. While every tap is zero, y_k
equals x_k bit for bit.

Engine schedule and number formats
""""""""""""""""""""""""""""""""""

The engine serves one request at a time on two signed multipliers of 28 by 36 bits. Each
multiplier takes its operands from a register and gives the product three stages later, so a
product issued in cycle n is added to its sum in cycle n + 4. The 28-bit operand is the
coefficient of a product (a, A, d+ or d-, T, a table word or a scaled search sum), the
36-bit operand its data (G, a sum, g(t), N, or a and A again in the powers), so every product
of the table below is exact. Every request runs a fixed
sequence of steps for its kind, so its service time does not depend on the data or on the
other channels. The service starts in the cycle in which the request leaves the queue (cycle 0)
and ends in the cycle in which its result is valid. The longest service is 232 cycles, for an
Update request. An assertion checks every service against that count, and elaboration fails if
the count passes ``EqEngineCycles``.

.. list-table:: Engine steps in cycles
   :header-rows: 1

   * - Step
     - Update
     - Search
     - Search, window end
     - Form
     - Work
   * - start
     - 1
     - 1
     - 1
     - 1
     - the request leaves the queue, and tau is held to 1.0 to 12.5 symbols for every
       table read and product of the request
   * - gradient
     - 115
     - 39
     - 39
     - 0
     - the table and G(p, j) of the frozen bank, row by row, three cycles a row for an
       Update and one for a Search, and abs(a)^2 of an Update in the first cycle
   * - drain
     - 4
     - 4
     - 4
     - 0
     - the last products reach their sums, and A^2 of an Update in the first cycle
   * - update
     - 3
     - 2
     - 2
     - 0
     - the sums rounded into operands, the step of A, and the delay and gain products
       issued
   * - scan
     - 0
     - 0
     - 27
     - 0
     - S(l) and G of the 24 search lags read again, scaled and squared
   * - evaluation
     - 0
     - 0
     - 14
     - 0
     - the noise, S(l*) read again for the start gain, the threshold product and the
       two-window rule
   * - reference rows
     - 39
     - 39
     - 39
     - 39
     - the grid point of every row, f(p, j) into a row buffer
   * - taps
     - 65
     - 65
     - 65
     - 65
     - the point at every tap's argument, its interpolation and h(p, j), two rows every
       three cycles after a lead of two reads
   * - finish
     - 5
     - 5
     - 5
     - 5
     - the last products, and the last row written with h and f
   * - total
     - 232
     - 155
     - 196
     - 110
     - from cycle 0 to the cycle in which the result is valid

The rows are served in row order r = p*19 + (j+3). In the gradient step of an Update the
first cycle of a row reads the point i of the argument j + p/2 - tau together with G(p, j),
the second reads the row's grid point at j + p/2, and the grid products of a row are issued
in the first cycle of the next row. The delay steps in 2^-16 symbol and every argument
j + p/2 lies on the half-symbol grid, so abs(t) - t_i takes one value d+ for every row with
t >= 0 and one value d- for every row with t < 0. The engine therefore sums without
interpolating and adds the interpolation once:

- Ga = sum of g_i G(p, j) + d+ P + d- M and Gt = P - M,
- P and M are the sums of s_i G(p, j) over the used rows with t >= 0 and with t < 0,

which equals the sums of the Adaptation section. The rows that are not used enter
neither sum. In the taps step the point of a row at the new delay is read, its g(t) is formed
exactly and h = a g(t) is rounded once. The engine gives the table port to APB in every
cycle in which it does not read, and it never reads on more than 38 cycles in a row.

The window count of a Search request includes the warm-up blocks. While the echo state is
searching, the first ``EqWarmBlocks`` blocks leave the search sums as they are and the window
ends with the block that finds the count at ``EqWarmBlocks`` + 31. In the no-echo state every
window ends with the block that finds the count at 31. A window's end sets the count to zero.

.. list-table:: Products
   :header-rows: 1

   * - Step
     - Multiplier 0
     - Multiplier 1
   * - gradient, point
     - g_i Re(G), then g_i Im(G)
     - s_i Re(G), then s_i Im(G)
   * - gradient, grid
     - g(j + p/2) Re(G)
     - none
   * - powers
     - Re(a)^2, then A^2
     - Im(a)^2
   * - update
     - Re(a) Re(Gt), d+ Re(P), d- Re(M)
     - Im(a) Im(Gt), d+ Im(P), d- Im(M)
   * - scan
     - Re(V 2^-k)^2
     - Im(V 2^-k)^2
   * - evaluation
     - T N
     - none
   * - reference rows
     - A g(j + p/2)
     - none
   * - taps, interpolation
     - (abs(t) - t_i) s_i of the pair's first row
     - (abs(t) - t_i) s_i of the pair's second row
   * - taps
     - Re(a) g(t)
     - Im(a) g(t)

Every sum of products is exact in the width given below.
Rounding is to the nearest value, with ties upwards, and happens only where the table says.
Sa, St and Sr below are the steps as they act, after the floor of 4.

.. list-table:: Engine number formats
   :header-rows: 1

   * - Quantity
     - Format
     - Rule
   * - d+, d-
     - signed 12 bits with 16 fraction bits of a symbol
     - exact
   * - sum of g_i G, GA
     - signed 55 bits with 20 fraction bits
     - exact
   * - P, M
     - signed 55 bits with 18 fraction bits
     - exact
   * - P, M and Gt as operands
     - signed 36 bits with 10 fraction bits
     - rounded, saturated
   * - Ga
     - signed 62 bits with 26 fraction bits
     - exact, from the rounded P and M
   * - a after the update
     - the estimate's format
     - a + 2^-Sa Ga rounded to 10 fraction bits, each part saturated with ``EQ_SAT``
   * - abs(a)^2, A^2
     - unsigned 56 bits with 20 fraction bits
     - exact, E = max(0, position of the highest set bit - 20)
   * - Re(conj(a) Gt)
     - signed 65 bits with 20 fraction bits
     - exact, from the rounded Gt
   * - delay step
     - signed 22 bits with 16 fraction bits
     - Re(conj(a) Gt) 2^-St 2^-E rounded to 16 fraction bits, saturated
   * - tau after the update
     - the estimate's format
     - tau minus the delay step, held to 1.0 to 12.5 with ``EQ_LIMIT``
   * - A after the update
     - the estimate's format
     - A + 2^-Sr GA rounded to 10 fraction bits, saturated without a flag
   * - f
     - the package's ``eq_ref_t``
     - A g exact with 28 fraction bits, rounded to 6 fraction bits, saturated
   * - g(t) at a tap's argument
     - signed 35 bits with 32 fraction bits
     - exact
   * - h
     - the package's ``eq_coef_t``
     - a g(t) exact with 42 fraction bits, rounded to 6 fraction bits, each part saturated
   * - V = S + G of a search lag
     - signed 36 bits with 2 fraction bits
     - exact
   * - scaled V
     - signed 16 bits
     - V 2^-k rounded, for the squares only
   * - Q, N
     - unsigned 30 and 35 bits
     - exact, from the scaled V
   * - start gain
     - the estimate's format
     - V(l*) 2^-10 rounded to 10 fraction bits, saturated without a flag

The scale k of a window is found in the gradient step from the highest set bit m of the OR
of x over the non-negative parts of the 24 sums V and of -x - 1 over the negative ones, as
k = max(0, m - 13), which brings every scaled part to at most 2^14 in magnitude. The peak,
its neighbours, the noise and the detection use Q of the scaled sums, so a tie between two
lags or a detection close to the threshold can fall otherwise than with the exact sums. The
start delay and the start gain use the exact sums. The engine's widths follow from the
package's by these rules.

Reset
^^^^^

The block reset clears every channel's estimate, taps, reference rows, accumulators,
histories, search state, settle count, path mode and flags, and empties the engine and its
queue. The pulse table keeps its contents, and a reset that falls during a write leaves every
point but the one written as it was and that one with its old or its new value. A channel
reset or retune clears that channel's state in the same way and sets its path mode from its
equalizer's ``ON`` bit, in order with its data and without touching another channel. An
estimate access never waits on a channel in reset, because every slot issues a token.

Targets
^^^^^^^

The equalizer's targets are measured at the top as a user would see them, against the
truth and against the reference model, whose double-precision equalizer follows the same
equations, gating, look-ahead, block and search. Frames, CRC results and lock events match
the model exactly, as elsewhere. The known issues give the state of each.

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
     - Measured by
   * - echo removal: mean ToA error against the truth within three standard errors or
       50 ps, whichever is larger, and ToA RMS error within 1.25 times the model's
     - one echo of 0.1 at four phases and delays of 1.5, 2.5 and 4 symbols at 2.5 MBd, and
       1 us at 2.5 and 5 MBd, 10 and 20 dB Es/N0, 250-symbol epochs, after the settle count
     - ``make test-rx_eq_echo``
   * - two-way exchange on the 500 ns cable: means within three standard errors of the
       truth
     - the equalizer on in both blocks, 10 and 20 dB
     - ``make test-twoway_500ns_eq_10db``, ``make test-twoway_500ns_eq_20db``
   * - no harm: ToA RMS error with the equalizer adapting at most 1.1 times that with it
       off, mean moved by less than three standard errors, no track started
     - no echo, 10 and 20 dB, at least 40,000 adapted symbols from a clear
     - ``make test-rx_eq_harm``
   * - convergence: the search finds the echo and its residual on the equalized path is at
       least 20 dB below the echo within 5,000 adapted symbols, with the estimated gain and
       delay within the sizing document's distances of the true echo
     - default steps, from a clear, 6, 10 and 20 dB, nominal input level and 20 dB below it
     - ``make test-rx_eq_converge``
   * - acquisition within four epochs
     - 6 dB, the echo present and the equalizer on, every channel of both builds at 1.25,
       2.5 and 5 MBd
     - ``make test-eq_acq_1m25`` and the five other ``eq_acq_*`` and ``eq_large_acq_*``
