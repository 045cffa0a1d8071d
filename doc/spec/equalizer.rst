Equalizer
~~~~~~~~~

Coax reflections put a late copy of the carrier on the input. An echo of 0.1 that arrives
1 us after the direct wave biases timing recovery, and so the ToA, by several nanoseconds
with a sign set by the echo's carrier phase. Each channel has a decision-aided canceller
(``cbm_eq``) between the interpolator and the units that use the symbol timing. It rebuilds
the direct signal at every half-symbol point from tentative decisions, estimates the
reflection path at half-symbol spacing with 24 complex taps, and subtracts the echo. Echoes
well under one symbol cannot be told from the direct wave at these bandwidths, and the
channel's calibrated group delay keeps covering them.

The equalizer is off at reset. A channel whose equalizer has never been switched on runs
exactly as a block without it.

Structure
^^^^^^^^^

The equalizer takes the channel's interpolants x_k, on-time and mid, at two per symbol,
each with its position. Index k counts interpolants, so i interpolants are i/2 symbols.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - decision d_n
     - +1 when Re(x) of on-time interpolant n is zero or positive, else -1
   * - regressor s_k, on-time point n
     - d_n
   * - regressor s_k, mid point between n and n+1
     - sum of q_m d_(n+m) over m = -(L-1) to L
   * - output y_k
     - x_k - sum of c_i s_(k-i) over i = 2 to 25
   * - amplitude A
     - A + (Re(y_k) d_n - A) 2^-6 at every on-time output while the equalizer is on
   * - error e_k
     - y_k - A s_k
   * - update
     - c_i + 2^-S e_k s_(k-i) for i = 2 to 25, at every output while adapting

L is the look-ahead, ``EqLookahead`` = 3 symbols, and the pulse constants q_m are the
channel's composite pulse (transmit pulse and matched filter) at the mid point's offsets,
(0.5 - m) symbols from decision n+m. The 2L = 6 constants are registers, so software can
load the pulse of any matched filter. Their reset values are the raised cosine of roll-off
0.25. Output y_k is formed once the decisions of the next L symbols are known, so every
decision that y_k and its update need is known when y_k is formed. The regressors and the
reference A s_k are built from decisions and carry no noise, so the error holds only noise
and the echo's residual, and the taps converge to the reflection path itself with no trade
against the timing or carrier loops.

The step is 2^-S with S from the channel's step register. The regressors are unit-scale
decisions, so the convergence time in outputs does not depend on the input level, and the
step needs no normalization by the signal power.

Each tap is a complex number in units of the interpolant's LSB with ``EqTapFracW``
fraction bits, held to ``EqTapW`` bits. A tap that the update takes past its range is
saturated, the channel's sticky saturation flag is set and its error interrupt bit is
raised.

Paths
^^^^^

The carrier loop, its power average, the carrier lock detector and the signal presence test
use the undelayed on-time interpolants in every mode, so their delay and gains never change.
The equalized path carries y_k with the position of its own interpolant x_k, L symbols
(``EqDelay`` = 2L interpolants) after x_k arrives. It feeds the Gardner detector, timing's
own power average and symbol lock, the soft symbols with their scale, the M2M4 moments,
frame sync and the ToA. Strobe positions, the ToA fit and the calibrated group delay keep
their meaning, because every output carries its own interpolant's position.

A channel is on the undelayed path after a reset or retune with the equalizer off, and in
that mode it runs exactly as a block without the equalizer. The channel moves to the
equalized path when the equalizer is switched on (at reset or retune with the equalizer on,
or when a commit turns it on). The first 2L interpolants after the move fill the delay and
give no output, so the equalized path neither repeats nor drops a symbol. When a commit turns
the equalizer off, the channel stays on the equalized path with its taps out of use (y_k =
x_k, L symbols late) until its next reset or retune, because returning to the undelayed
path would drop L symbols from frame sync.

On the equalized path the timing loop sees L symbols more delay and keeps its gain words.
The loops specification gives the loop's margin with this delay.

Schedule
^^^^^^^^

The equalizer works in the channel's own tokens. Every token of a channel is one of three
kinds.

.. list-table::
   :header-rows: 1

   * - Token
     - What happens
   * - compute
     - an interpolant x_j arrives and enters the delay, the decision d of x_j is taken when
       x_j is on-time, and output y_k for k = j - 2L is formed with the taps as they stand
   * - update
     - the token after a compute token: y_k leaves on the equalized path in this token's
       slot, A is updated when y_k is on-time, and the taps are updated with e_k while the
       channel adapts
   * - idle
     - nothing but the control changes below

The update of output k lands before output k+1 is formed, so the update delay is zero
outputs. An interpolant never arrives in an update token while the half-symbol interval is
within its specified range of 2.0 to 8.5 samples. If the loop correction takes it below
2.0, an interpolant that arrives in an update token is held and its compute token is the
channel's next token.

On the equalized path, the tokens of the equalized stream have the same slot timing as the
interpolator's. A strobe on the equalized stream always falls in an update token, so it
follows the compute token of its output by one token (16 cycles).

Control changes, clears and tap writes take effect at the start of the channel's next token
that is not an update token, before that token's compute step. An output is therefore
always formed, emitted and updated with one set of taps and one configuration.

Adaptation and clearing
^^^^^^^^^^^^^^^^^^^^^^^

The channel adapts while the equalizer is on, adapt is set and the channel holds both carrier
lock and symbol lock. When the equalizer is on and either lock falls, the taps are cleared at
the next boundary, so re-acquisition starts from the identity as after a reset. The clear
command does the same on demand. A reset or retune of the channel clears the taps, A, the
delay, the decisions and the regressor history in order with the data. A clear leaves A
as it stands.

Settle count and reference selection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each channel counts the on-time outputs of its equalized path since its last equalizer
change, saturating at 65,535. A change is any of: a commit that changes on, adapt, the step
or a pulse constant, the clear command, a tap write, a lock-loss clear, and a reset or
retune of the channel. The channel is settled when its equalizer is on and the count has
reached the selector's settle threshold (``SEL_EQ_SETTLE``, 5,000 symbols at reset).

A channel whose equalizer is on is eligible as reference only while it is settled, so local
time is never jammed to, or steered by, a ToA whose bias is still changing. An equalizer
change on the current reference puts the discipline loop into holdover at once, as a lost
reference does. When that channel is settled again, and the selector has not taken another
channel by the usual rules meanwhile, the selector resumes it without phase build-out, so
the loop removes the change of bias at its own bandwidth.

The receive record carries the channel's equalizer state at the sync detection: on,
adapting and settled (the stream section gives the bits).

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
     - ``EQ_CTRL``
     - SH
     - 0x00000A00
     - bit 0 ``ON``, bit 1 ``ADAPT``, bits 11:8 ``STEP`` (S, 4 to 15, a smaller value acts
       as 4)
   * - 0x64
     - ``EQ_PULSE0``
     - SH
     - 0xF41F058B
     - bits 15:0 q_-2, bits 31:16 q_-1, signed with 14 fraction bits
   * - 0x68
     - ``EQ_PULSE1``
     - SH
     - 0x28272827
     - bits 15:0 q_0, bits 31:16 q_1
   * - 0x6C
     - ``EQ_PULSE2``
     - SH
     - 0x058BF41F
     - bits 15:0 q_2, bits 31:16 q_3
   * - 0x70
     - ``EQ_STATUS``
     - RO
     - 0x00000000
     - bit 0 on, bit 1 adapting, bit 2 settled, bit 3 equalized path, bits 31:16 settle
       count
   * - 0x74
     - ``EQ_CLEAR``
     - W1P
     - 0x00000000
     - bit 0 clears the taps at the channel's next boundary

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

The sticky saturation flag is bit ``EQ_SAT`` of the channel's flags register, and it raises
the channel's error interrupt bit as the mixer and matched-filter flags do.

Tap window
^^^^^^^^^^

The taps of channel c are read and written through the window at 0x2800 + c x 0x100. Word
w = 2 (i - 2) holds the real part of tap c_i and word w + 1 its imaginary part, for i = 2
to 25. A word holds the tap sign-extended to 32 bits. Words 48 to 63 are unmapped.

A tap access is forwarded to the equalizer as a ``ram_req_t`` (word address c x 64 + w)
and completes at the channel's next boundary, so it waits at most two of the channel's
tokens (32 cycles). A read is accepted at any time. A read while the channel adapts may
return taps of consecutive updates mixed. A write is accepted only while the channel does
not have both on and adapt set in its applied configuration. Otherwise it ends with PSLVERR
and changes nothing. A write counts as an equalizer change.

Reset
^^^^^

The block reset clears every channel's taps, histories, A, settle count, path mode and
flags. A channel reset or retune clears that channel's taps, histories, A and settle count,
and sets its path mode from its equalizer's on bit, in order with its data and without
touching another channel. A tap access never waits on a channel in reset, because every slot
issues a token.
