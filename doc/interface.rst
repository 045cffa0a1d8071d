Cimbalom-PSK interface specification
====================================

Cimbalom-PSK receives BPSK timecode carriers from real ADC streams, measures the time of
arrival of every epoch against a local time scale and disciplines that time scale to the
best carrier. This document specifies what is seen at the ports and registers. It is the
reference for the register header, the reference model and the tests.

Builds
------

One parameterized top, ``cbm_top``, serves both builds. The build tops only set its
parameters.

.. list-table::
   :header-rows: 1

   * - Build top
     - ``NumInputs``
     - ``NumChannels``
     - Use
   * - ``cbm_top_large``
     - 2
     - 8
     - multi-carrier module
   * - ``cbm_top_small``
     - 1
     - 2
     - single-cable module

The slot schedule always has eight slots. In the small build slots 2 to 7 carry no data.
Registers of absent channels and channelizers read as zero, and writes to them have no
effect. A write to an RO register of them ends with PSLVERR, as elsewhere.

Ports
-----

Every port is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - block clock and ADC sample clock, 333.33 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``adc_data_i``
     - in
     - ``NumInputs`` x 14
     - ADC sample, offset binary
   * - ``adc_valid_i``
     - in
     - ``NumInputs``
     - sample valid
   * - ``adc_overrange_i``
     - in
     - ``NumInputs``
     - ADC overrange
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``rec_tdata_o``
     - out
     - 128
     - epoch record stream data
   * - ``rec_tvalid_o``
     - out
     - 1
     - stream valid
   * - ``rec_tready_i``
     - in
     - 1
     - stream ready
   * - ``rec_tlast_o``
     - out
     - 1
     - last beat of a record
   * - ``pps_strobe_o``, ``pps_code_o``
     - out
     - 1, 16
     - PPS edge strobe and sub-cycle code
   * - ``ref10m_strobe_o``, ``ref10m_code_o``
     - out
     - 1, 16
     - 10 MHz edge strobe and sub-cycle code
   * - ``prog_strobe_o``, ``prog_code_o``
     - out
     - 1, 16
     - programmable-period edge strobe and sub-cycle code
   * - ``dac_data_o``
     - out
     - 14
     - transmit DAC sample, offset binary, mid-scale 0x2000 while idle
   * - ``tx_on_o``
     - out
     - 1
     - a transmitted frame's samples are on ``dac_data_o``
   * - ``time_valid_o``
     - out
     - 1
     - local time has been jammed to the master and is disciplined
   * - ``irq_o``
     - out
     - 1
     - interrupt, registered OR of the enabled status bits

Clock and reset
---------------

There is one clock. The ADC buses, APB, the stream and every output are synchronous to it,
so the block has no clock-domain crossing.

``rst_ni`` is asserted asynchronously and released through a two-stage synchronizer.
While it is asserted, and until the synchronized release, the APB slave holds
``pready_o`` low, the stream holds ``rec_tvalid_o`` low, the ADC buses are ignored and
every strobe output, ``tx_on_o`` and ``irq_o`` are low and ``dac_data_o`` is mid-scale.
Every register then holds its reset value, local time is zero and the frame counter
restarts at zero. An APB access may start in the first cycle after the synchronized
release. Local time starts in the sixth cycle after that one, in which the four edge
generators strobe with code 0, and ``NCO_TIME`` and ``NCO_INCREMENT`` read zero before it.
``rst_ni`` must be low over at least one rising edge of ``clk_i``, so that the
synchronizer holds the block's internal reset over the three edges that a retimed netlist
needs.

Soft resets are register bits that act for one cycle. None of them blocks APB or the stream.

.. list-table::
   :header-rows: 1

   * - Soft reset
     - Clears
     - Keeps
   * - channelizer n
     - sample history, DC estimate, FFT pipeline and the channelizer's status pulses
     - window coefficient RAM, configuration, counters, frame counter
   * - channel c
     - channel c's state in every demodulator unit, in order with its data: mixer phase,
       matched-filter delay line, timing and carrier loops, lock detectors, correlator
       history, frame lock, ToA sums. The channel's generation count is incremented.
     - configuration, matched-filter coefficients, counters, an epoch request already queued
   * - discipline loop
     - loop integrators, acquisition step, selector state and build-out, holdover averages
     - local time, which keeps running at the nominal increment, and the configuration
   * - transmitter
     - framer, shaper, interpolator and output stage; ``dac_data_o`` is mid-scale and
       ``tx_on_o`` low from the next cycle
     - configuration, pulse table, ``TX_FLAGS``

The window coefficient RAMs and the transmit and equalizer pulse tables have no reset value
and keep their contents through the block reset as well. A block reset that falls during a
write leaves every other word as it was and the word written with its old or its new value.

A committed configuration that changes a channel's input, bin or tuning word acts as a
soft reset of that channel (a retune).

Signal format
-------------

The master transmits BPSK, +1 for bit 0 and -1 for bit 1, with root-raised-cosine
shaping of roll-off 0.25 or 0.35. The symbol rate is set at run time from 1.25 to 5 MBd.
The bin sample rate is 333.333 MHz / 16 = 20.833 MS/s, so a symbol lasts 4.17 to
16.67 bin samples.

An epoch holds L symbols, where L is 250 to 10,000.

.. list-table::
   :header-rows: 1

   * - Symbols
     - Content
   * - 0 to 63
     - sync word 0xC10C53D1C96ECD5F, most significant bit first
   * - 64 to 159
     - 96-bit timecode, most significant bit first
   * - 160 to 175
     - CRC-16 of the timecode, most significant bit first
   * - 176 to L-1
     - PN fill

The timecode fields are:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 95:48
     - seconds
     - master seconds of the second that holds the epoch's start
   * - 47:38
     - index
     - epoch number n within that second, modulo 1024
   * - 37:22
     - reference ID
     - master's identifier
   * - 21:20
     - leap
     - 0 none, 1 insert, 2 delete
   * - 19:0
     - status
     - bit 0 start of second (n = 0), bit 1 master time valid, other bits zero

The CRC-16 has generator x^16 + x^15 + x^2 + 1 (0x8005), initial value 0xFFFF, no
reflection and no final XOR (the CRC-16/CMS parameters, check value 0xAEE7 for the
ASCII string "123456789"). It covers the 96 timecode bits in transmission order.

The PN fill is a nine-stage sequence x^9 + x^5 + 1, seeded with 0x1FF at symbol 176 of
every epoch. In Fibonacci form the output bit is stage 8 and the state shifts as
``s = {s[7:0], s[8] ^ s[4]}``.

The epoch period P = L / symbol rate must be a whole number of nanoseconds that divides
one second. Epoch n of a second starts at master time seconds + n P, and the on-time point
of an epoch is the center of its first sync symbol.

Time of arrival reference
-------------------------

An ADC sample is numbered by the cycle in which it is on the ADC data pins, and the
sample on the pins in the cycle in which the frame counter steps to frame F is sample 16F.
Local time is that of ``time_o`` in the same cycle. A record's ToA is the local time of the
on-time point as the position grid sees it, less the channel's ``group_delay``.

The position grid lags the pins by a fixed nominal delay of 496.5 ADC samples, which is
1,489.5 ns at the nominal 3.0 ns cycle. The polyphase bank contributes 240.5 samples (its
group delay of 255.5 samples less the 15 by which the frame's stamp precedes its newest
sample) and the matched filter 256 samples (16 bin samples). The mixer, the interpolator
and the carrier loop add none. The DC notch adds most in bin 1, where its delay is 0.5,
1.39 and 2.40 samples at ``dc_shift`` 0, 1 and 2, 0.41 at 6 and at most 0.025 from
``dc_shift`` 10 on. With ``group_delay`` set to 1,489.5 ns (0x05D1_8000 in 2^-16 ns)
the ToA refers to the ADC pins. Delays before the pins, such as the cable, the analog
front end and the converter's pipeline, are added to the same register.

The 496.5 samples are the delay of the linear path. The ToA also carries the timing loop's
offset on the frame. Every frame repeats the sync word, nearly the same timecode and the
same PN fill, so the detector's self-noise from the intersymbol interference of the pulse
and the 33-tap matched filter does not average out from epoch to epoch. It leaves the
strobes off the symbol centers by an amount that is fixed for a given pulse, symbol rate,
matched filter and set of loop gains, but is not a group delay of any stage. It is not
included in the 496.5 samples and is calibrated with the rest of the link. The first eight
records after a channel acquires, at the shortest epoch of 250 symbols and at each of the three
recommended rates, also carry the timing loop's settling, with ``toa_valid`` set. The loop runs
at its settling gains for the first 1,024 strobes under symbol lock and reaches its tracking
point about 2,000 symbols after acquisition, so at longer epochs fewer records are affected.
The accuracy of those records is free and is left to the selector's outlier test. The ToA
targets are measured from the eleventh epoch after the signal's onset (``make
test-rx_toa_target``).

Units
-----

.. include:: spec/channelizer.rst
.. include:: spec/front_end.rst
.. include:: spec/loops.rst
.. include:: spec/equalizer.rst
.. include:: spec/frame.rst
.. include:: spec/time.rst
.. include:: spec/transmit.rst
.. include:: spec/stream.rst
.. include:: spec/registers.rst
