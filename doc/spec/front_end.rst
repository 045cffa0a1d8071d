Front end
~~~~~~~~~

The front end turns the channelizers' bins into one filtered complex sample per channel
and frame. The channel sequencer (``cbm_seq``) picks each channel's bin and issues it as a
token in the channel's slot. The fine mixer (``cbm_mixer``) removes the residual carrier
with a per-channel phase accumulator, and the matched filter (``cbm_mf``) applies the
channel's 33-tap root-raised-cosine filter. All three units run one token every two cycles
and keep per-channel state in arrays indexed by the token's channel number.

Token stream
^^^^^^^^^^^^

A token occupies two cycles. ``slot`` is 1 in the first cycle and 0 in the second, and a
unit acts on the first cycle only. The second cycle repeats ``channel``, ``frame``,
``gen`` and the sample with ``data_valid`` and ``channel_reset`` at 0. Channel c owns
slot c, which is cycles 2c and 2c+1 of the 16-cycle output frame. Slots 2 to 7 of the
small build carry ``data_valid`` = 0, ``channel_reset`` = 0, ``gen`` = 0 and a zero
sample.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``slot``
     - first cycle of the slot
   * - ``channel``
     - slot number, 0 to 7
   * - ``frame``
     - frame m whose bins the token carries
   * - ``data_valid``
     - the sample is channel data, and it is zero when this is 0
   * - ``channel_reset``
     - first token of the channel after a reset or retune
   * - ``gen``
     - the channel's generation count, incremented at every reset or retune
   * - ``sample``
     - complex sample, 24 bits per part from the sequencer and 18 bits after the mixer

Channel sequencer
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``bins_i[NumInputs]``
     - in
     - ``bin_pair_t``
     - channelizer outputs, in lockstep
   * - ``cfg_i[NumChannels]``
     - in
     - ``seq_cfg_t``
     - each channel's ``enable``, ``input_sel`` and ``bin``
   * - ``chan_reset_i``
     - in
     - ``NumChannels`` bits
     - one-cycle reset or retune pulse per channel
   * - ``token_o``
     - out
     - ``token_t``
     - token stream
   * - ``gen_o[NumChannels]``
     - out
     - ``gen_t``
     - each channel's generation count, one cycle ahead of the tokens

A pair carries bin ``bin_even`` in ``sample_even`` and bin ``bin_even`` + 1 in
``sample_odd``. The order of the pairs within a frame is free. A disabled channelizer holds
``valid`` low, and inputs that are both valid must present the same ``frame`` and
``bin_even``, which an assertion checks.

The output frame follows the shared frame counter alone. The sequencer keeps a copy of the
counter, delayed by ``BinsDelay`` cycles, that starts with the counter at ``rst_ni``.
``BinsDelay`` is the channelizer's delay from a step of the counter to the pair that it
names at ``bins_i``. It has no default, and every instance sets it to ``ChzOffsetCycles``
of the channelizer's package, so it follows the channelizer's pipeline. A pair belongs to
frame m when it is presented in the 16 cycles that the delayed counter gives to frame m and
carries frame number m. An input completes frame m when it presents all 16 pairs of the
frame. No input can move the output frame, so a channel's slots and frame numbers never
depend on the traffic of another input.

A pair presented in cycle t is routed by the ``enable``, ``input_sel`` and ``bin``
presented in the same cycle. Channel c takes its bin if it is enabled, ``input_sel`` names
an existing input and ``bin`` lies in the pair. When a bin is taken twice in one frame
(after a retune), the later one is kept. At the end of frame m every channel's sample
moves to the issue buffer, and the token of channel c for frame m leaves ``token_o``
18 + 2c cycles after the first pair of frame m was presented. This latency is the same for
every bin and input. The token carries ``data_valid`` = 1 only if the input that the
sample was taken from completed frame m. A sample from a frame that its input cut short is
dropped, whatever the other inputs delivered.

Tokens of the output frame that follows frame m carry frame number m, whether or not any
input delivered frame m. Before the first completed frame every token carries
``data_valid`` = 0. A channel routed to a disabled channelizer receives tokens with
``data_valid`` = 0.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``NumInputs``
     - 2
     - channelizer inputs
   * - ``NumChannels``
     - 8
     - channels with a slot of their own
   * - ``BinsDelay``
     - none
     - cycles from a step of the shared frame counter to its pair at ``bins_i``, set to
       ``cbm_chz_pkg::ChzOffsetCycles``

Reset and retune
""""""""""""""""

A pulse on ``chan_reset_i[c]`` in cycle r acts on channel c alone, in three ways:

* Every sample of channel c taken from a pair presented in cycle r or earlier that has not
  yet left is dropped. Tokens carry ``data_valid`` = 0 until a sample taken after the
  pulse is issued.
* ``gen`` of channel c increments. ``gen_o[c]`` shows the new value from cycle r + 2, and
  tokens leaving from cycle r + 3 carry it.
* The first token of channel c leaving in cycle r + 3 or later carries
  ``channel_reset`` = 1. Further pulses before that token leaves share it.

A new ``enable`` or ``bin`` must be presented no later than the pulse. A pair taken under
the old routing after the pulse would otherwise be issued as data of the retuned channel. A
new ``input_sel`` must be presented in the same cycle as the pulse, as a commit of the
channel registers does. The sequencer then checks a held sample against the input selected
at the end of the frame, which is the input it was taken from, and an assertion checks the
rule. ``enable`` = 0 stops new captures, and a sample already taken still leaves with
``data_valid`` = 1. The testbench ``front_seq`` checks these rules for every bin of both
inputs, checks that samples from frames that one input cuts after seven pairs leave with
``data_valid`` = 0, and checks that the other channels' tokens are bit-identical to those
of a sequencer that received no reset.
``make front-formal`` proves the same isolation without a depth bound for two channels on
one input and on two inputs.

Fine mixer
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``token_i``
     - in
     - ``token_t``
     - from the sequencer
   * - ``tune_i[NumChannels]``
     - in
     - ``PhaseW`` bits
     - each channel's ``tune``
   * - ``corr_i[NumChannels]``
     - in
     - ``carrier_corr_t``
     - carrier loop corrections
   * - ``token_o``
     - out
     - ``mf_token_t``
     - mixed samples, DemodW = 18 bits per part
   * - ``saturation_o``
     - out
     - ``NumChannels`` bits
     - product saturation of the token at ``token_o``

For the n-th token of channel c since its reset token, with T the tuning word and F(n)
and P(n) the frequency and phase corrections read with that token, every sum is taken
modulo 2^32 (F is signed, T and P are unsigned):

.. code-block:: text

   A(0)   = 0
   A(n+1) = A(n) + T + F(n)
   phi(n) = A(n) + P(n) * 2^8
   y(n)   = x(n) * exp(-j * 2 * pi * phi(n) / 2^32)

The accumulator advances on every token of the channel, whether ``data_valid`` is set or
not. Tokens before the channel's first reset token start from A = 0 after ``rst_ni``.
A positive tuning word therefore removes a positive frequency offset of
T / 2^32 * 20.833 MHz.

The phase is truncated to its upper 20 bits (2 quadrant bits, 8 table bits, 10
interpolation bits) and evaluated half an LSB above the truncated word. The table holds
256 points of a quarter sine wave with amplitude 131071 and their differences, generated
by ``rtl/demod/gen_sincos.py``. Sine and cosine are interpolated linearly and stay within
1.5 LSB of 131071 sin and cos of that phase. The spurious-free dynamic range must be
90 dBc or better.

The complex product keeps its full 42-bit width, and each part is then rounded half up and
saturated:

.. code-block:: text

   y_re = sat18((x_re * cos + x_im * sin + 2^22) >> 23)
   y_im = sat18((x_im * cos - x_re * sin + 2^22) >> 23)

Here >> is an arithmetic shift and sat18 limits the result to -131072 to 131071. The
output LSB is 2^6 LSBs of the bin sample. A token with ``data_valid`` = 0 leaves
with a zero sample.

Carrier corrections
"""""""""""""""""""

``corr_i[c]`` is read in the cycle in which channel c's token is at ``token_i`` with
``slot`` = 1, and at no other time. The phase correction applies to that token's sample.
The frequency correction enters the accumulator after it, so it first moves the phase of
the channel's next token. The phase correction reaches the matched filter's output 15
cycles after it was read.

The carrier loop clears its own corrections only when the reset token reaches it, after
the channel's next two tokens have entered the mixer. The mixer therefore reads both
corrections as zero for the reset token and the next two tokens of the channel
(``CorrHoldTokens`` = 3), so that no correction of the old lock reaches the new channel.
This value must not be smaller than the carrier loop's delay in tokens.

Matched filter
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``token_i``
     - in
     - ``mf_token_t``
     - from the mixer
   * - ``chan_cfg_i[NumChannels]``
     - in
     - ``chan_cfg_t``
     - ``enable`` is used
   * - ``ram_req_i``, ``ram_rsp_o``
     - in, out
     - ``ram_req_t``, ``ram_rsp_t``
     - coefficient access from the register block
   * - ``token_o``
     - out
     - ``mf_token_t``
     - filtered samples
   * - ``saturation_o``
     - out
     - ``NumChannels`` bits
     - output saturation of the token at ``token_o``

With x(n) the token's sample (zero when ``data_valid`` = 0) and w(0) to w(16) the
channel's coefficient words:

.. code-block:: text

   y(n) = sat18((sum over k = 0..32 of h(k) * x(n-k) + 2^15) >> 16)
   h(k) = w(k) for k <= 16, w(32-k) for k > 16

Each part is filtered with the same coefficients. The delay line holds the channel's last
32 samples and is zero after the reset token, so the reset token's own sample is the
first one in it. The filter shifts on every token of the channel. Symmetric pairs are
added first (19 bits), and the 17 products (37 bits) and their sum are kept whole, so the
only rounding is at the output.

Coefficients are signed 18-bit words with 16 fraction bits, so 65536 is a gain of one and
the range is -2 to 2 - 2^-16. They reset to zero. A token uses the coefficient values
held in the cycle it enters the filter.

Coefficient access
""""""""""""""""""

The register block forwards an access to the window at 0x2000 + c * 0x80 as word address
c * 32 + k, where k is the tap. Word 16 is the center tap.

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - k <= 16, channel exists and ``enable`` = 0, write
     - ``wdata[17:0]`` stored, upper bits ignored, ``err`` = 0
   * - k <= 16, channel exists and ``enable`` = 0, read
     - ``rdata`` is the word sign-extended to 32 bits, ``err`` = 0
   * - channel enabled
     - ``err`` = 1, nothing changes, ``rdata`` = 0
   * - k >= 17, or address bits 11:8 not zero
     - ``err`` = 1, nothing changes, ``rdata`` = 0
   * - channel absent in the build
     - ``err`` = 0, nothing changes, ``rdata`` = 0

``ack`` is asserted for one cycle, in the cycle after ``req`` is first seen, together
with ``err`` and ``rdata``. A request still held in the ``ack`` cycle is not taken again.
Coefficient reads and writes never wait for the token stream.

Saturation flags
^^^^^^^^^^^^^^^^

Each unit reports a token whose output was limited. The mixer sets ``saturation_o[c]``
when sat18 changes either part of a token of channel c with ``data_valid`` = 1, and the
matched filter does the same for its own sat18. The bit is asserted in the cycle in which
the token leaves ``token_o`` with ``slot`` = 1 and is 0 in every other cycle. A token
with ``data_valid`` = 0 never sets it.

The register block keeps the pulses as the sticky bits of the channel's ``CHAN_FLAGS``
register (bit 0 mixer, bit 1 matched filter), which are cleared by writing 1. The pulse
also sets interrupt status bit 24 + c.

The testbench ``front_demod`` checks both units against a model of the arithmetic above,
with the sine and cosine taken exactly. A mixer output must lie within
ceil(1.5 (abs(x_re) + abs(x_im)) / 2^23) + 1 LSB of the model, which covers the table
error and the rounding, and its flag must be set wherever the model's unlimited value is
beyond the rails by more than that bound. The matched filter is modelled on the mixer's
actual output, and its samples and flags must match exactly. The inputs overdrive the
mixer on one channel and the filter on another.

Reset
^^^^^

``rst_ni`` clears every channel's context, phase accumulator, delay line and
coefficients, and the generation counts restart at zero. Tokens then carry
``data_valid`` = 0 until the first input frame completes. A coefficient access may start
in the first cycle after reset.

Latencies
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - first pair of frame m at ``bins_i`` to channel c's token at ``cbm_seq.token_o``
     - 18 + 2c
   * - last pair of frame m at ``bins_i`` to slot 0 at ``cbm_seq.token_o``
     - 3
   * - ``chan_reset_i`` pulse to the first token that reflects it
     - 3
   * - ``cbm_mixer.token_i`` to ``cbm_mixer.token_o``
     - 8
   * - ``cbm_mf.token_i`` to ``cbm_mf.token_o``
     - 7
   * - first pair of frame m to channel c's filtered token
     - 33 + 2c
   * - ``ram_req_i.req`` to ``ram_rsp_o.ack``
     - 1

Every unit finishes its read-modify-write of a channel's state within two cycles of the
token, well before the channel's next token 16 cycles later, so no unit adds a sample of
delay.

Storage
^^^^^^^

All front-end state is in flops. The matched filter's delay lines hold 8 x 32 x 36 bits,
and each channel's 1,152 bits are read whole for every token. A one-port RAM cannot
deliver 33 samples in one cycle, so each channel's line is a separate register rather
than one array behind the RAM wrapper. The coefficients take 8 x 17 x 18 bits.
