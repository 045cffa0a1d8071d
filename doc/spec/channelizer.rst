Channelizer
~~~~~~~~~~~

Each input has its own channelizer (``cbm_chz``), a 2x-oversampled 32-bin polyphase
analysis bank. The structure is the polyphase sub-band filter of *Implementation of a
MPEG 1 Layer I Audio Decoder with Variable Bit Lengths* (section 2.11, The Polyphase
Synthesis Sub-band Filter) run in the analysis direction: a 512-tap prototype window
weights the newest 512 samples, its products are summed into 32 branches, and the
matrixing stage is a 32-point FFT that takes two branches per cycle as the window
produces them. The input is real, so bins 1 to 15 are the used bins and bins 17 to 31
are their conjugates.

The channelizer has four stages, each in its own module:

1. ``cbm_chz_input`` converts the ADC word and removes the DC offset.
2. ``cbm_chz_window`` keeps the sample history (``cbm_chz_hist``) and the coefficient
   store (``cbm_chz_coef``), and forms two branch sums per cycle on 32 multipliers.
3. ``cbm_chz_fft`` applies the circular shift of odd frames and computes the transform:
   a first radix-2 stage splits even from odd bins, and two 16-point single-path delay
   feedback pipelines (``cbm_chz_sdf``) finish them.
4. The output register rounds to ``BinSampleW`` and labels the pair with its frame.

A single ``cbm_chz_frame`` counts frames for the whole block, and every channelizer
follows it.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - block clock and synchronized reset
   * - ``soft_rst_i``
     - in
     - logic
     - one-cycle soft reset of this channelizer
   * - ``cfg_i``
     - in
     - ``chz_cfg_t``
     - ``enable``, ``dc_enable``, ``dc_shift``
   * - ``adc_data_i``
     - in
     - logic [13:0]
     - offset-binary sample
   * - ``adc_valid_i``, ``adc_overrange_i``
     - in
     - logic
     - ADC flags of the same cycle
   * - ``frame_i``, ``frame_phase_i``
     - in
     - ``frame_t``, logic [3:0]
     - from ``cbm_chz_frame``
   * - ``ram_req_i``, ``ram_rsp_o``
     - in, out
     - ``ram_req_t``, ``ram_rsp_t``
     - coefficient store access from the register block
   * - ``bins_o``
     - out
     - ``bin_pair_t``
     - two bins per cycle
   * - ``events_o``
     - out
     - ``chz_events_t``
     - one-cycle event pulses

``cbm_chz_frame`` has ``clk_i`` and ``rst_ni`` in, and ``frame_o`` (32 bits) and
``frame_phase_o`` (4 bits) out. Both are zero in the first cycle after reset. The phase
counts 0 to 15 every cycle and the frame steps when the phase wraps to 0, wrapping itself
at 2^32. The sample presented on the ADC bus in a cycle where ``frame_o`` = m and
``frame_phase_o`` = p is sample n = 16m + p, and frame m is the samples 16m to 16m + 15.

Configuration
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``enable``
     - 1
     - 0
     - runs the window and delivers bins; while 0 the coefficient store is open to APB
   * - ``dc_enable``
     - 1
     - 0
     - enables DC removal; while 0 the estimate is held at zero
   * - ``dc_shift``
     - 5
     - 0
     - loop gain 2^-dc_shift of the DC estimate

Input and DC removal
^^^^^^^^^^^^^^^^^^^^

The ADC word is converted to two's complement x (bit 13 inverted). A sample with
``adc_valid_i`` low enters as x = 0. The DC estimate d follows a first-order loop, and the
stage delivers y to the history:

.. math::

   y[n] = x[n] - d[n], \qquad d[n+1] = d[n] + 2^{-s}\,(x[n] - d[n])

with s = ``dc_shift`` and d = 0 after reset, after a soft reset and while ``dc_enable`` is
0. The estimate has 24 fraction bits and each shift rounds down. ``dc_enable`` and
``dc_shift`` are registered inside the stage together with the sample, so a change applies
from the sample that was on the bus with it. y is rounded half up to
four fraction bits and saturated to 20 bits (``HistW``, ``HistFracW``), which leaves two
bits of headroom above the ADC range. Above a shift of 24 the update is coarser than the
estimate's LSB, and the estimate can settle up to 2^(s-24) ADC LSBs away from the mean.

Filter bank
^^^^^^^^^^^

With c_j the stored coefficient of tap j (a signed 18-bit integer) and y in ADC LSBs, the
bins of frame m are

.. math::

   X_k[m] = (-1)^{km}\; 2^{-13} \sum_{j=0}^{511} c_j\, y[16m + 15 - j]\;
            e^{+i 2\pi jk/32}, \qquad k = 0 \ldots 31

The factor (-1)^km is the circular shift by 16 of odd frames, which the design applies by
exchanging the two branch lanes. A tone at frequency f (cycles per sample) appears in bin
k with the prototype's response at f - k/32. History before reset, and before a soft
reset, counts as zero.

The output LSB is 2^13 times the product of a coefficient LSB and an ADC LSB. For the
delivered prototype, a full-scale tone at a bin center gives about 2^20, 18 dB below the
24-bit full scale. The largest possible output is the sum of the absolute coefficients
times the largest magnitude of y, which for that prototype is 0.48 of full scale, so its bins cannot
saturate for any ADC input. A coefficient set with a larger absolute sum can saturate, and
the flags below report it.

The stored prototype (``dv/chz/cases/prototype.hex``) is a Kaiser-windowed sinc with
beta 7.8 and its 6 dB point at the bin spacing, scaled so that its largest tap is 131071.
Its passband ripple is 0.002 dB up to 0.845 bin spacings and its stopband is below
-77.4 dB from 1.155 bin spacings, which is where components alias onto the passband of a
neighbouring bin at the 20.83 MS/s bin rate.

Bin order and latency
^^^^^^^^^^^^^^^^^^^^^

A frame leaves as 16 consecutive pairs. The pair in output cycle i (0 to 15) of the frame
carries bin ``bin_even`` = 2r in ``sample_even`` and bin 2r + 1 in ``sample_odd``, where r is
i with its four bits reversed. The order is 0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6,
22, 14, 30 for ``bin_even``.

The first pair of frame m (bins 0 and 1) is on ``bins_o`` 44 cycles after the cycle in
which sample 16m + 15 is on the ADC bus, and the other pairs follow in the next 15
cycles. ``bins_o.frame`` is m. The latency is fixed and does not depend on the
configuration.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - input conversion and configuration register, input share of the DC update, DC
       removal, rounding
     - 4
   * - history read of the first branch pair, products (two stages), two adder levels,
       rounding
     - 7
   * - first FFT stage (sum and difference, twiddle product in two stages, sum and rounding)
     - 4
   * - FFT stages 2 to 5 (delay 8, 4, 2, 1 plus pipeline)
     - 28
   * - output rounding
     - 1

Group delay
^^^^^^^^^^^

The prototype is symmetric, so the filter bank has the same group delay in every bin, half
its length less one sample. A bin sample of frame m describes the input at sample
16m + 15 - 255.5 = 16m - 240.5, which is 255.5 samples before the newest sample of the
frame. The circular shift and the FFT add no delay, and neither does the pipeline,
because the bins carry their frame number. A time of arrival must therefore be taken from
``bins_o.frame`` and not from the cycle in which a pair leaves, since the pairs of a frame
leave over 16 cycles in bit-reversed order.

The DC removal is a first-order notch, (1 - z^-1) / (1 - (1 - 2^-s) z^-1), whose delay
depends on frequency and therefore on the bin. It is largest in bin 1 and falls with the
square of the bin number. At the bin centres the delay from the ADC sample to the bin
output, in ADC samples, is:

.. list-table::
   :header-rows: 1

   * - Bin
     - ``dc_shift`` 10
     - ``dc_shift`` 16 (reset value)
   * - 1
     - 255.525
     - 255.500
   * - 2
     - 255.506
     - 255.500
   * - 3
     - 255.503
     - 255.500
   * - 4 to 15
     - 255.500 to 255.502
     - 255.500

``chz_group_delay`` measures these figures on the bit-level model of the sizing section,
which ``chz_noise`` ties to the RTL. For every used bin it steps a complex tone (a cosine
and a sine run separately) by 0.02 bin spacings across the bin centre and takes the
delay from the phase step of the bin output, referred to the newest sample of each frame.
It fails if the prototype is not symmetric, if a bin's delay differs from that of the
prototype and notch by more than 0.005 samples, or if the delays with the notch's share
removed spread by more than 0.005 samples over bins 1 to 15.

Word lengths
^^^^^^^^^^^^

Every rounding in the channelizer is half up (add half an LSB, then floor), and every
result is saturated to its width. The widths are named in ``cbm_chz_pkg`` and were chosen
by the word-length sweep in the sizing section.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - LSB
   * - history sample y
     - 20
     - 2^-4 ADC LSB
   * - window coefficient
     - 18
     - integer
   * - window product, after dropping 10 bits (floor)
     - 28
     - 2^10 product LSB
   * - branch sum, with 8 product LSBs added back for the floors
     - 22
     - 2^15 product LSB
   * - FFT data, all stages
     - 26
     - same as the branch sum
   * - twiddle, cos and sin of 2 pi t/32 for t = 0 to 15
     - 20
     - 2^-18
   * - bin output
     - 24
     - 2^17 product LSB

Events
^^^^^^

``events_o`` carries one-cycle pulses. The register block counts and latches them.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulse
   * - ``sample_invalid``
     - the cycle after a cycle with ``adc_valid_i`` low
   * - ``overrange``
     - the cycle after a cycle with both ``adc_valid_i`` and ``adc_overrange_i`` high
   * - ``saturation[s]``
     - a value of stage s was beyond its range before rounding and was clipped
   * - ``overflow[s]``
     - a value of stage s was in range but its rounding carried it out, and it was clipped

Stage s is 0 for DC removal, 1 for the window and 2 to 6 for FFT stages 1 to 5. The output
rounding belongs to stage 6. Only values of frames that are being delivered raise stage 1
to 6 pulses. The pulses come from the pipeline, a few cycles after the sample or branch
that caused them.

Note that the widths leave exactly the headroom that the data can reach. The DC stage
cannot saturate, because the magnitude of y stays far below the 2^15 ADC LSBs that the history holds.
FFT stages 1 to 4 have the full growth of a branch sum clipped to 22 bits (at most 2^25
after four stages), so they can reach their limit only through the rounding of a twiddle
product at the very edge of the range, and no test has made them do so. With every
coefficient at 131071 and a full-scale constant input, the window saturates, FFT stage 5
saturates, and the output rounding of the clipped bin raises the stage 5 overflow. The
DC stage cannot overflow either, and the window overflows only for a branch sum that lies
within half an LSB of its limit.

Enable and soft reset
^^^^^^^^^^^^^^^^^^^^^

The input stage and the history run in every cycle after reset, whether the channelizer
is enabled or not, so a channelizer that is enabled again continues from the history it
has kept. While ``enable`` is 0, ``bins_o.valid`` is 0 and every frame in the pipeline is
dropped. If ``enable`` is first 1 in the cycle that carries sample n on the ADC bus, the
first frame delivered is the first frame whose last sample is n - 5 or later. Frames are
delivered whole, from pair 0 to pair 15, except the frame that is leaving when ``enable``
falls or a soft reset comes, which is cut at that cycle.

A soft reset clears the history, the DC estimate and the FFT pipeline, and keeps the
coefficient store and the frame counter. Samples on the ADC bus in the soft-reset cycle
and later enter the history. Earlier samples count as zero, and the DC estimate restarts
from zero at the sample of the soft-reset cycle. The first frame delivered after a soft
reset is the frame that contains that sample, and no earlier frame is delivered after it.
Between two and four frames are lost in the ``chz_soft_reset`` test, which counts the
whole frames delivered in the 45 frames after the reset, so the pipeline latency is part
of the count.

Coefficient store
^^^^^^^^^^^^^^^^^

The coefficients sit in one 16-word by 576-bit one-port RAM behind ``cbm_ram_sp``. Word t
holds taps t + 16q for q = 0 to 31, which are the 32 coefficients that the window needs in
its read cycle t. Over APB, word address a (0 to 511) of the channelizer's window is tap a.
A read returns the 18-bit coefficient sign-extended to 32 bits, and a write takes bits 17
to 0 of the data. Because the RAM has no write mask, a write reads the whole word, merges
the tap and writes it back. The store has no reset value and keeps its contents through the
block reset. A reset that falls during a write leaves every other tap as it was and the tap
written with its old or its new value.

.. list-table::
   :header-rows: 1

   * - Request
     - Outcome
     - ``ack`` after the request is first seen
   * - read while ``enable`` is 0
     - ``rdata`` = the tap, ``err`` = 0
     - 3 cycles
   * - write while ``enable`` is 0
     - tap written, ``rdata`` = 0, ``err`` = 0
     - 4 cycles
   * - any access while ``enable`` is 1
     - ``err`` = 1, nothing changes
     - 1 cycle
   * - address 512 or above
     - ``err`` = 1, nothing changes
     - 1 cycle

The store takes a new request one cycle after its ``ack``. The window and APB never share
the RAM in one cycle. The window reads only while ``enable`` is 1 and no access is in
progress. An access that has started finishes even if ``enable`` rises meanwhile, and
frames whose reads fell in that time are not delivered. An access may start in the first
cycle after reset or after a soft reset.

Accuracy
^^^^^^^^

The target is that in every used bin the added RMS error, the channelizer's output minus
a double-precision model of the same filter bank on the same 14-bit samples, is at least
12 dB below the quantization noise of a 14-bit ADC in that bin. The model uses the stored
coefficients, so their rounding is part of the prototype and not of the added error.

The ADC's rounding noise is white with a variance of 1/12 LSB^2. Every bin is a weighted
sum of 512 samples with weights of magnitude 2^-13 times that of c_j, so the noise in a bin has the
power

.. math::

   N_q = \frac{1}{12}\, 2^{-26} \sum_{j=0}^{511} c_j^2

which is 18.22 LSB RMS for the delivered prototype. The DC notch (shift 10 in the tests)
is far narrower than a bin and is neglected. The limit on the added error is therefore
4.58 LSB RMS.

The testbench (``dv/chz/tb_chz.sv``) holds a double-precision model written from the
equations above. Each accuracy case runs 320 frames with DC removal at shift 10 and compares
every delivered bin. Results from ``make chz-report``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Test
     - Worst used bin
     - Added error in the worst bin
     - Added error in the best bin
   * - full-scale tone at 5.3 bin spacings
     - ``chz_tone_fs``
     - 10
     - 19.8 dB below N_q
     - 24.0 dB below N_q
   * - -40 dBFS tone at 5.3 bin spacings
     - ``chz_tone_m40``
     - 5
     - 19.0 dB below N_q
     - 28.6 dB below N_q
   * - white Gaussian noise, 2048 LSB RMS
     - ``chz_noise``
     - 11
     - 22.0 dB below N_q
     - 23.1 dB below N_q

Each test fails if any bin from 1 to 15 is less than 12 dB below N_q. ``chz_noise``
also replays its ADC samples through the bit-level model of the sizing section and
requires every delivered bin to match it exactly.

The bin response is checked by ``chz_sweep``. The testbench steps 55 tones of -6 dBFS
(bin 5 +- 2.5 spacings in steps of 0.1, and four tones elsewhere), lets the history fill
with each tone, and records the mean magnitude of every bin over 16 frames.
``dv/chz/check_response.py`` computes the prototype's response with
``scipy.signal.freqz`` at f - k/32 and at the image frequency -f - k/32, and requires
every measured magnitude to lie between the difference and the sum of the two, within
100 LSB plus 10^-4 of the expected value. The tolerance covers the tone's own 14-bit
quantization spurs. All 1,760 points pass, and the 125 points within 40 dB of the peak
whose image is 40 dB weaker deviate from freqz by at most 0.005 dB.

Other tests
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``chz_saturation``
     - the saturation and overflow pulses listed under Events, and no others, that they
       stop when the input is quiet, and a window overflow alone from a coefficient set
       whose branch sum rounds past its limit
   * - ``chz_events``
     - one ``sample_invalid`` and one ``overrange`` pulse per event, one cycle after the
       port, with 1% of samples invalid and 1% overrange, and invalid samples entering as
       zero (every bin within 64 LSB of the model)
   * - ``chz_ram``
     - accesses in the first cycle after reset and after a soft reset, sign extension,
       the out-of-range address, refused reads and writes while running with the store
       unchanged, and the bins of a random store loaded over the port
   * - ``chz_soft_reset``
     - six soft resets at random phases in white noise, every delivered bin against the
       model restarted at the reset, the first frame delivered after each reset, output
       back within four frames, and enable dropped and raised three times with the first
       frame after each rise and no bins while disabled
   * - ``chz_reset_edge``
     - four block resets low over a single rising edge in white noise with the assertions
       on, every delivered bin against the model restarted at the reset, and every tap kept
   * - ``chz_ram_random_start``, ``chz_soft_reset_random_start``
     - the same cases with every register of ``cbm_chz`` started from random values
   * - ``chz_group_delay``
     - the group delay of every used bin, under Group delay
