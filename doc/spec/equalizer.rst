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
   * - reference r_k, on-time point n
     - d_n + p_1 (d_(n-1) + d_(n+1)) + p_2 (d_(n-2) + d_(n+2)) + p_3 d_(n+3)
   * - reference r_k, mid point
     - s_k
   * - output y_k
     - x_k - sum of c_i s_(k-i) over i = 3 to 26
   * - amplitude A
     - A + (Re(y_k) d_n - A) 2^-6 at every on-time output while the equalizer is on
   * - error e_k
     - y_k - A r_k
   * - update
     - c_i + 2^-S e_k s_(k-i) for i = 3 to 26, at every output while adapting

L is the look-ahead, ``EqLookahead`` = 3 symbols. The pulse constants q_m are the channel's
composite pulse (transmit pulse and matched filter) at the mid point's offsets, (0.5 - m)
symbols from decision n+m, and p_1 to p_3 are the same pulse at whole symbols, where the
matched filter's finite length leaves intersymbol interference. The reference carries the
pulse at three symbols only ahead of the decision, and tap c_6 takes up the term three
symbols behind it (p_3, below 0.006 with the recommended filters). The nine constants are
registers, so software can load the pulse of any matched filter (the recommended settings
below give them). Their reset values are the raised cosine of roll-off 0.25, whose p are
zero. Output y_k is formed once the decisions of the next L symbols are known, so every
decision that y_k and its update need is known when y_k is formed. A decision that is not
yet known after a reset or a move to the equalized path counts as zero.

The on-time and mid regressors are kept in two histories, so s_(k-i) is the regressor of the
ceil(i/2)-th previous output of the kind that point k-i has in the regular alternation of
on-time and mid points. Decision n of an output is found from its own place among the
on-time points. The two readings differ only in the 13 symbols after a dropped interpolant
(below), and a decision of the window that is not known when the output is formed, as after
a dropped on-time interpolant, counts as zero.

The regressors and the reference are built from decisions and carry no noise, so the error
holds only noise, the echo's residual and what the constants leave of the direct wave. The
24 complex taps cover echo delays of 1.5 to 13 symbols. The first tap is at 1.5 symbols,
not one, because a tap at one symbol takes up part of any timing offset through the slope
of the direct pulse and walks the timing loop's null on a clean channel.

The step is 2^-S with S from the channel's step register. The regressors are unit-scale
decisions, so the convergence time in outputs does not depend on the input level, and the
step needs no normalization by the signal power. The error uses A as it stands before the
output's own update of A.

Each tap is a complex number in units of the interpolant's LSB with ``EqTapFracW``
fraction bits, held to ``EqTapW`` bits. A tap that the update takes past its range is
saturated, the channel's sticky saturation flag is set and its error interrupt bit is
raised.

Recommended constants
"""""""""""""""""""""

Software computes the constants by passing the transmit pulse (a root-raised cosine of the
roll-off) through the channel's own 33 matched-filter taps, scaling the result to 1 at its
centre and sampling it at m symbols (p_m) and at 0.5 - m symbols (q_m), rounded to 14
fraction bits. With the recommended matched filters of roll-off 0.25 they are:

.. list-table::
   :header-rows: 1

   * - Rate
     - p_1, p_2, p_3
     - q\_-2 to q_3
   * - 1.25 MBd
     - 0x078F, 0xFFBD, 0xFFA2
     - 0x028F, 0xFA0B, 0x2B47, 0x2B47, 0xFA0B, 0x028F
   * - 2.5 MBd
     - 0x00D5, 0xFCF3, 0x005A
     - 0x0341, 0xF320, 0x28BE, 0x28BE, 0xF320, 0x0341
   * - 5 MBd
     - 0x0009, 0xFFF9, 0x0004
     - 0x05A6, 0xF411, 0x2831, 0x2831, 0xF411, 0x05A6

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
outputs. Every compute token is followed by an update token, also while the delay fills and
no output leaves. An interpolant never arrives in an update token while the half-symbol
interval is within its specified range of 2.0 to 8.5 samples. If the loop correction takes
it below 2.0, an interpolant that arrives in an update token waits in a one-entry hold and
its compute token is the channel's next token. A second interpolant that arrives in an
update token while the hold is full is dropped, and an interpolant that arrives in the
compute token of the held one takes the hold. Drops need two half-symbol intervals in a row
below 2.0 samples. Every interpolant takes two tokens, so a half-symbol interval T below 2.0
held for long drops a fraction 1 - T/2 of the interpolants.

On the equalized path, the tokens of the equalized stream have the same slot timing as the
interpolator's and carry the slot, channel, channel reset, generation and symbol lock of the
interpolator token in the same slot. A strobe on the equalized stream always falls in an
update token, so it follows the compute token of its output by one token (16 cycles). A
token without a strobe carries a zero sample. On the undelayed path no token is an update
token, and the equalized stream is the interpolator's stream.

Control changes, clears and tap writes take effect at a boundary, the start of the
channel's next token that is not an update token, before that token's compute step. An
output is therefore always formed, emitted and updated with one set of taps and one
configuration. At a boundary the equalizer takes, in this order, the configuration, a
lock-loss clear, the clear command and a tap access, so a read in the same boundary as a
clear returns zero. The carrier and symbol lock are sampled at the boundary, and the locks
of the previous boundary are kept across a channel reset. A channel reset or retune token is
always a boundary and drops an update that was due.

Adaptation and clearing
^^^^^^^^^^^^^^^^^^^^^^^

The channel adapts while the equalizer is on, adapt is set and the channel holds both
carrier lock and symbol lock at the boundary. When the equalizer is on and a lock that was
held at the channel's previous boundary is not held at this one, the taps are cleared, so
re-acquisition starts from the identity as after a reset. The clear command does the same on
demand. A reset or retune of the channel clears the taps, A, the delay, the decisions and
the regressor history in order with the data. A clear leaves A as it stands.

Settle count and reference selection
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each channel counts the on-time outputs of its equalized path since its last equalizer
change, saturating at 65,535. A change is any of: a commit that changes on, adapt, the step
or one of the constants q_m and p_m, the clear command, a tap write, a lock-loss clear, and
a reset or retune of the channel. Each change restarts the count and is reported to the
selector, also while the equalizer is off. Several changes at one boundary restart the count
once. The configuration presented when the block reset ends is taken without a change. The
selector acts only on changes of a channel whose equalizer is on, or was on until the
change, so an equalizer that stays off never disturbs the reference. The channel is settled
when its equalizer is on and the count has reached the selector's settle threshold
(``SEL_EQ_SETTLE``, 5,000 symbols at reset).

A channel whose equalizer is on is eligible as reference only while it is settled, so local
time is never jammed to, or steered by, a ToA whose bias is still changing. An equalizer
change on the current reference puts the discipline loop into holdover at once, as a lost
reference does. When that channel is settled again, and the selector has not taken another
channel by the usual rules meanwhile, the selector resumes it without phase build-out, so
the loop removes the change of bias at its own bandwidth.

The receive record carries the channel's equalizer state at the sync detection: on,
adapting and settled (the stream section gives the bits).

Equalizer unit
^^^^^^^^^^^^^^

The equalizer is one time-shared unit for all channels. Its state is held per channel in
flops and is indexed by the channel of the token, so a channel's token changes nothing of
another channel. Tokens of channels at or above the build's channel count pass unchanged.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cbm_eq_control``
     - token kind, boundary, applied configuration, clears, path mode, settle count and the
       tap access port
   * - ``cbm_eq_history``
     - delay of 2L interpolants with their positions, the hold, decisions, on-time and mid
       regressor histories
   * - ``cbm_eq_filter``
     - the shared multipliers, the output sum, y_k, the reference A r_k, e_k and A
   * - ``cbm_eq_taps``
     - tap store, update terms, saturation and the tap window read

Cycle schedule
""""""""""""""

Cycle numbers count from the first cycle of a token on ``interp_next_i``. A channel's next
token starts 16 cycles later.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Compute token
     - Update token
   * - 0
     - boundary, interpolant into the delay, decision, x_k leaves the delay
     - y_k, its position and on-time flag leave on ``eq_next_o``, s_k enters its history
   * - 1 to 3
     - real parts of the taps, then imaginary parts, into the multipliers
     - real part of e_k, then imaginary part, into the multipliers
   * - 4 to 6
     - mid regressor s_k or on-time reference r_k formed (cycle 5)
     - A written (cycle 4), taps written (real part 5, imaginary part 6)
   * - 9 to 11
     - y_k stored (real part 9, imaginary part 10), e_k stored (10 and 11)
     -

``eq_o`` is ``eq_next_o`` registered once. 
Multipliers
"""""""""""

Twelve multipliers of 28 by 19 bits take the 12 mid regressors of the output, with a tap
part for a compute token and an error part for an update token, real parts in the second
cycle of the token and imaginary parts in the third. On-time regressors are +1 or -1 and
need only additions. A thirteenth multiplier of 24 by 19 bits forms A r_k at every output.
It is needed because the 48 multiplier cycles of a channel's compute and update tokens are
all taken by the 24 output products and the 24 update products when the half-symbol
interval is 2.0 samples.

Lane t of the twelve pairs taps c_(3+2t) and c_(4+2t) with the on-time and mid regressors
of the same history depth. At an on-time output the mid regressor goes with c_(3+2t) and
the on-time regressor with c_(4+2t), and at a mid output the pairing is reversed. The
histories hold 13 regressors of each kind, which reach s_(k-26).

The mid regressor and the on-time reference come from one adder tree of six leaves. Leaf p
holds the constant of decision d_(n+3-p) with that decision's sign, or zero while the
decision is not known. At a mid output the constants are q_3 to q\_-2, and at an on-time
output they are p_3, p_2, p_1, 1.0, p_1 and p_2.

Number formats
""""""""""""""

Values are in units of the interpolant's LSB.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Fraction bits
     - Rule
   * - mid regressor s_k, on-time reference r_k
     - 19
     - 14
     - exact sum of the constants, a decision not yet known counts as zero
   * - output term c_i s
     - 37
     - 12
     - product truncated toward minus infinity
   * - y_k
     - 18
     - 0
     - rounded to nearest, ties up, and saturated
   * - A
     - 30
     - 12
     - A + (Re(y_k) d_n - A) 2^-6, rounded to nearest, ties up
   * - A r_k
     - 27
     - 4
     - A rounded to 4 fraction bits, the product rounded to nearest, ties up
   * - e_k
     - 27
     - 4
     - exact
   * - tap update
     - 28
     - 12
     - 2^-S e_k s rounded to nearest, ties up, the new tap saturated at its range

A tap that saturates in an update raises one ``saturation_o`` pulse for the update, whichever
part or tap saturated.

Targets
^^^^^^^

The equalizer's targets are measured at the top as a user would see them, against the
truth and against the reference model, whose double-precision equalizer follows the same
equations, gating, look-ahead and update delay. Frames, CRC results and lock events match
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
       off, mean moved by less than three standard errors
     - no echo, 10 and 20 dB, at least 40,000 adapted symbols from zero taps
     - ``make test-rx_eq_harm``
   * - convergence: the echo's residual on the equalized path at least 20 dB below the
       echo within 5,000 adapted symbols, and the taps averaged over an epoch within the
       sizing document's distance of the minimum-error taps
     - default step, zero taps at the start, 6, 10 and 20 dB, nominal input level and 20 dB
       below it
     - ``make test-rx_eq_converge``
   * - acquisition within four epochs
     - 6 dB, the echo present and the equalizer on, every channel of both builds at 1.25,
       2.5 and 5 MBd
     - ``make test-eq_acq_1m25`` and the five other ``eq_acq_*`` and ``eq_large_acq_*``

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
     - 0x00000A00
     - bit 0 ``ON``, bit 1 ``ADAPT``, bits 11:8 ``STEP`` (S, 4 to 15, a smaller value acts
       as 4)
   * - 0x64
     - ``CHAN_EQ_PULSE0``
     - SH
     - 0xF41F058B
     - bits 15:0 q\_-2, bits 31:16 q\_-1, signed with 14 fraction bits
   * - 0x68
     - ``CHAN_EQ_PULSE1``
     - SH
     - 0x28272827
     - bits 15:0 q_0, bits 31:16 q_1
   * - 0x6C
     - ``CHAN_EQ_PULSE2``
     - SH
     - 0x058BF41F
     - bits 15:0 q_2, bits 31:16 q_3
   * - 0x70
     - ``CHAN_EQ_STATUS``
     - RO
     - 0x00000000
     - bit 0 on, bit 1 adapting, bit 2 settled, bit 3 equalized path, bits 31:16 settle
       count
   * - 0x74
     - ``CHAN_EQ_CLEAR``
     - W1P
     - 0x00000000
     - bit 0 ``GO`` clears the taps at the channel's next boundary
   * - 0x78
     - ``CHAN_EQ_ISI0``
     - SH
     - 0x00000000
     - bits 15:0 p_1, bits 31:16 p_2, signed with 14 fraction bits
   * - 0x7C
     - ``CHAN_EQ_ISI1``
     - SH
     - 0x00000000
     - bits 15:0 p_3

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

The sticky saturation flag is bit 2 (``EQ_SAT``) of the channel's flags register
(``CHAN_FLAGS``), and it raises
the channel's error interrupt bit as the mixer and matched-filter flags do.

Tap window
^^^^^^^^^^

The taps of channel c are read and written through the window at 0x2800 + c x 0x100. Word
w = 2 (i - 3) holds the real part of tap c_i and word w + 1 its imaginary part, for i = 3
to 26. A word holds the tap sign-extended to 32 bits. Words 48 to 63 are unmapped.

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
