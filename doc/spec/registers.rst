Registers
~~~~~~~~~

The register block (``cbm_regs``) is an APB4 slave on ``clk_i`` with a 16-bit byte address
and 32-bit data. It holds every configuration word of the block, the shadow copies that are
committed at an epoch boundary, the soft resets, the event counters, the interrupt status
and the coefficient RAM windows. The C header ``sw/cbm_regs.h`` gives every address, field
mask, shift and reset value below, and a test checks it against these tables and the RTL.

Address map
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Window
     - Base
     - Size
     - Contents
   * - global
     - 0x0000
     - 0x100
     - identity, commit, soft resets, interrupts, status, frame counter
   * - channelizer n
     - 0x0100 + n x 0x80
     - 0x80
     - control, sticky flags and counters of channelizer n
   * - channel c
     - 0x0400 + c x 0x80
     - 0x80
     - configuration, status and counters of channel c
   * - reference selector
     - 0x0800
     - 0x100
     - selector configuration
   * - discipline loop
     - 0x0900
     - 0x100
     - loop configuration, frequency word, integrator and its preload
   * - time NCO
     - 0x0A00
     - 0x100
     - NCO configuration, local time and the software time load
   * - record stream
     - 0x0B00
     - 0x100
     - drop counter
   * - transmitter
     - 0x0C00
     - 0x100
     - transmitter configuration, state and flags
   * - transmit pulse table
     - 0x3000
     - 0x800
     - pulse table words 0 to 511
   * - matched-filter coefficients of channel c
     - 0x2000 + c x 0x80
     - 0x80
     - taps 0 to 16, one word each
   * - equalizer estimate of channel c
     - 0x2800 + c x 0x100
     - 0x100
     - words 0 to 4, the gain, delay, amplitude and echo state
   * - window coefficients of channelizer n
     - 0x4000 + n x 0x800
     - 0x800
     - taps 0 to 511, one word each
   * - equalizer pulse table of channel c
     - 0x8000 + c x 0x800
     - 0x800
     - words 0 to 511, the value and slope of points 0 to 255

Address bits 1:0 are ignored, so every access is a word access. An address outside these
windows, or an offset that no table below lists, is unmapped.

The windows of channels c >= ``NumChannels`` and channelizers n >= ``NumInputs`` (and their
coefficient, estimate and pulse table windows) are absent in a build. Their listed registers
read as zero, and writes to them change nothing. A write to an RO register, or a
coefficient write with ``pstrb_i`` other than 0xF, ends with PSLVERR as in any window, and
other accesses complete without error. Their unlisted offsets are unmapped as anywhere else.

Bus protocol
^^^^^^^^^^^^

A register access has no wait state: PREADY is high in the first cycle of the access phase.
The block acts at the clock edge that ends the setup phase. A write takes effect at that
edge, and a read returns the value the register held in the setup cycle. The block ignores
``pprot_i``.

Writes honour ``pstrb_i`` byte by byte in every register whose access type is RW or SH.
For W1C and W1P registers only the bits in enabled byte lanes act. A WC register is cleared
by any write, whatever its data and strobes.

A coefficient access is forwarded to its unit as a ``ram_req_t``. The request is raised in
the cycle after the setup edge and held, with its address and data, until the unit asserts
``ack`` for one cycle. PREADY is asserted in the cycle after the ``ack``, with the unit's
``rdata`` on PRDATA and its ``err`` on PSLVERR. The window RAM of channelizer n takes word
address = tap. The matched-filter RAM, one port for all channels, takes word address
c x 32 + tap. The equalizer has two ports, each one for all channels. Its estimate port takes
word address c x 64 + w for word w of channel c's estimate window, and its pulse table port
takes word address c x 512 + w for word w of channel c's pulse table window. A coefficient
RAM has no write mask, so a write to any of these windows must have ``pstrb_i`` = 0xF.

.. list-table:: PSLVERR
   :header-rows: 1

   * - Case
     - Effect
   * - unmapped address, read or write
     - PSLVERR, no change, PRDATA zero
   * - write to an RO register
     - PSLVERR, no change
   * - matched-filter tap 17 to 31
     - PSLVERR, not forwarded
   * - equalizer estimate window word 5 to 63
     - PSLVERR, not forwarded
   * - coefficient, estimate or pulse table write with ``pstrb_i`` other than 0xF
     - PSLVERR, not forwarded
   * - coefficient access that the unit refuses (its channelizer or channel runs)
     - PSLVERR from the unit's ``err``, no change
   * - estimate write while the channel's applied configuration has both ``ON`` and
       ``ADAPT`` of ``CHAN_EQ_CTRL`` set
     - PSLVERR from the equalizer's ``err``, no change
   * - pulse table access while the channel's applied ``ON`` is set
     - PSLVERR from the equalizer's ``err``, no change

While the block is in reset, PREADY is low. The first access may start in the first cycle
after the synchronized reset release. A reset in the middle of an access abandons it,
and its coefficient request falls at the first clock edge of the reset.

Access types
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - value
     - takes effect at once
   * - SH
     - shadow value, or the active value while ``GLOBAL_CFG_VIEW.ACTIVE`` is 1
     - shadow only, active at the next commit
   * - RO
     - value
     - PSLVERR
   * - W1C
     - sticky bits
     - a 1 clears the bit
   * - WC
     - counter
     - any write clears the counter
   * - W1P
     - zero (``GLOBAL_COMMIT`` bit 0 reads the armed flag)
     - a 1 gives a one-cycle pulse

Shadow registers and commit
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Configuration that must change together is written to shadow registers (type SH): every
field of ``chan_cfg_t`` except ``enable``, and every field of ``sel_cfg_t``, ``dpll_cfg_t``
and ``nco_cfg_t``. The units see only the active copies. A commit copies every shadow to its
active copy in one cycle. ``CHAN_CTRL.ENABLE`` and the whole channelizer control act at once.

Software arms a commit by writing 1 to ``GLOBAL_COMMIT.ARM``. The commit then lands at the
first edge at which the time NCO's epoch tick is high, which clears the armed flag. A tick
in the setup cycle of the arming write does not commit. Writing 1 to ``GLOBAL_COMMIT.NOW``
commits at the edge after the setup edge, which also clears a pending arm. This is meant for
start-up, before the epoch tick runs.

.. list-table:: Commit timing, edges counted from the write's setup edge E
   :header-rows: 1

   * - Event
     - Result
   * - ``NOW`` written at E
     - copy at E + 1, new configuration and retune pulses in the cycle after E + 1
   * - ``ARM`` written at E, tick high in the cycle ending at edge T > E
     - copy at T, new configuration in the cycle after T
   * - shadow write whose setup edge is the commit edge
     - the copy takes the previous shadow value, the new value waits for the next commit
   * - ``ARM`` written at the commit edge
     - the commit lands and the block is armed again
   * - time jam while armed
     - no change, the commit lands at the first epoch tick after the jam

The time NCO gives no epoch tick in the step cycle of a jam or software load and resumes
the tick at the first epoch boundary more than 1,023 ns after the new time, so an armed
commit lands within one epoch period and 1,024 ns of the step. A seconds rollover that
coincides with an epoch tick is an ordinary tick.

A commit that changes a channel's ``input_sel``, ``bin`` or ``tune`` pulses that channel's
retune output for one cycle, in the first cycle in which the new configuration is seen. A
retune acts on the channel as a soft reset does.

Soft resets, time load and preload
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A 1 written to a bit of ``GLOBAL_SOFT_RESET`` gives a one-cycle pulse to channelizer n
(bit n), channel c (bit 8 + c), the discipline loop and selector (bit 16) or the transmitter
(bit 17) in the cycle
after the setup edge. Several bits may be written together.

``NCO_LOAD.GO`` pulses the time NCO's software load for one cycle, with the value held in
``NCO_LOAD_NS``, ``NCO_LOAD_SEC_LO``, ``NCO_LOAD_SEC_HI``, ``NCO_LOAD_FRAC_LO`` and
``NCO_LOAD_FRAC_HI``. ``DPLL_PRELOAD.GO`` pulses the frequency integrator preload with the
64-bit value of ``DPLL_PRELOAD_HI`` and ``DPLL_PRELOAD_LO``. Both pulses come in the cycle
after the setup edge, and the value registers keep their contents. The time NCO applies a
load a fixed number of cycles after its pulse. It then sets interrupt status bit 10 and
steps ``NCO_JAM_COUNT``.

Counters
^^^^^^^^

Every channel counts the eight ``chan_events_t`` pulses in 16-bit counters, and every
channelizer counts invalid and overrange samples in 32-bit counters. The record stream's drop
counter is 16 bits. A counter adds one for every cycle in which its event is high and
saturates at its largest value. Any write to a counter clears it at the setup edge. An event
in the setup cycle of the clear leaves the counter at 1.

Interrupts
^^^^^^^^^^

An event sets its ``GLOBAL_INT_STATUS`` bit at the end of the cycle in which it is high.
A 1 written to a status bit clears it at the setup edge, but an event in the setup cycle
leaves the bit set. ``irq_o`` is the registered OR of the status bits whose
``GLOBAL_INT_ENABLE`` bits are set, so it rises two cycles after the event and falls one
cycle after the clearing edge. The channelizers' ``CHZ_FLAGS`` and the channels' ``CHAN_FLAGS``
bits are sticky in the same way.

.. list-table:: Interrupt status and enable bits
   :header-rows: 1

   * - Bits
     - Source
   * - 0
     - reference switch
   * - 1
     - reference lost
   * - 2
     - holdover entered
   * - 3
     - time jam
   * - 4
     - frequency integrator saturated
   * - 5
     - TIME_VALID set
   * - 6
     - stream record dropped
   * - 7
     - commit landed
   * - 9:8
     - channelizer n, any stage saturation or rounding overflow (bit 8 + n)
   * - 10
     - software time load applied by the time NCO
   * - 11
     - transmit output saturation
   * - 23:16
     - channel c, lock loss or frame lock loss (bit 16 + c)
   * - 31:24
     - channel c, CRC error, cycle slip, request overrun, index mismatch, outlier, or a
       flag that sets a ``CHAN_FLAGS`` bit (bit 24 + c)

Coherent reads
^^^^^^^^^^^^^^

Reading ``NCO_TIME_NS`` returns the nanoseconds of local time in the setup cycle and latches
the seconds and fraction of the same cycle into ``NCO_TIME_SEC_LO``, ``NCO_TIME_SEC_HI``,
``NCO_TIME_FRAC_LO`` and ``NCO_TIME_FRAC_HI``. Reading ``DPLL_FREQ_LO`` latches
``DPLL_FREQ_HI`` (the frequency word's bits 39:32, sign-extended), and reading
``DPLL_INTEG_LO`` latches ``DPLL_INTEG_HI``. In the same way ``SEL_BUILDOUT_LO`` latches
``SEL_BUILDOUT_HI`` (build-out bits 39:32, sign-extended) and ``NCO_INCREMENT_LO`` latches
``NCO_INCREMENT_HI``. A latched word holds until its low word is read again and is zero
after reset.

Global registers
^^^^^^^^^^^^^^^^

Reset values marked "live" follow the block's state and have no fixed value. ``build`` is
0x00000201 in the small build and 0x00000802 in the large build.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``GLOBAL_ID``
     - 0x00
     - RO
     - 0x43424D01
     - block identifier
   * - ``GLOBAL_BUILD``
     - 0x04
     - RO
     - build
     - 3:0 ``NumInputs``, 11:8 ``NumChannels``
   * - ``GLOBAL_COMMIT``
     - 0x08
     - W1P
     - 0x00000000
     - 0 ARM (reads 1 while armed), 1 NOW
   * - ``GLOBAL_CFG_VIEW``
     - 0x0C
     - RW
     - 0x00000000
     - 0 ACTIVE, SH registers read their active copies
   * - ``GLOBAL_SOFT_RESET``
     - 0x10
     - W1P
     - 0x00000000
     - 1:0 channelizer n, 15:8 channel c, 16 discipline loop and selector, 17 transmitter
   * - ``GLOBAL_INT_STATUS``
     - 0x14
     - W1C
     - 0x00000000
     - interrupt bits
   * - ``GLOBAL_INT_ENABLE``
     - 0x18
     - RW
     - 0x00000000
     - interrupt bits, all 32 writable
   * - ``GLOBAL_STATUS``
     - 0x1C
     - RO
     - 0x00000000
     - 0 TIME_VALID, 5:4 loop state (0 idle, 1 acquire, 2 track, 3 holdover),
       8 reference valid, 14:12 reference channel
   * - ``GLOBAL_FRAME``
     - 0x20
     - RO
     - live
     - global frame counter

Channelizer registers
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``CHZ_CTRL``
     - 0x00
     - RW
     - 0x00001002
     - 0 ``enable``, 1 ``dc_enable``, 12:8 ``dc_shift``
   * - ``CHZ_FLAGS``
     - 0x04
     - W1C
     - 0x00000000
     - 0 overrange, 14:8 saturation of stage 0 to 6, 22:16 rounding overflow of stage 0 to 6
   * - ``CHZ_INVALID_COUNT``
     - 0x08
     - WC
     - 0x00000000
     - samples with valid low, 32 bits
   * - ``CHZ_OVERRANGE_COUNT``
     - 0x0C
     - WC
     - 0x00000000
     - overrange samples, 32 bits

Channel registers
^^^^^^^^^^^^^^^^^

The epoch period of channel c is in nanoseconds, the interval in bin samples (unsigned
Q4.20) and the group delay in signed 2^-16 ns. The reset interval 0x42AAAB is the
half-symbol interval at 2.5 MBd.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``CHAN_CTRL``
     - 0x00
     - RW
     - 0x00000000
     - 0 ``enable``
   * - ``CHAN_ROUTE``
     - 0x04
     - SH
     - 0x00010100
     - 0 ``input_sel``, 12:8 ``bin``, 16 ``fll_enable``, 17 ``third_enable``,
       27:24 ``priority_level``
   * - ``CHAN_TUNE``
     - 0x08
     - SH
     - 0x00000000
     - ``tune``
   * - ``CHAN_INTERVAL``
     - 0x0C
     - SH
     - 0x0042AAAB
     - 23:0 ``interval``
   * - ``CHAN_EPOCH_LEN``
     - 0x10
     - SH
     - 0x000009C4
     - 13:0 ``epoch_len`` in symbols
   * - ``CHAN_EPOCH_PERIOD``
     - 0x14
     - SH
     - 0x000F4240
     - 29:0 ``epoch_period``
   * - ``CHAN_TR_GAIN``
     - 0x18
     - SH
     - 0x27AC6C71
     - 15:0 ``tr_kp``, 31:16 ``tr_ki``
   * - ``CHAN_CR_GAIN``
     - 0x1C
     - SH
     - 0x67686486
     - 15:0 ``cr_kp``, 31:16 ``cr_ki``
   * - ``CHAN_CR_AID``
     - 0x20
     - SH
     - 0x00007685
     - 15:0 ``cr_kf``, 31:16 ``cr_k3``
   * - ``CHAN_CAR_LOCK``
     - 0x24
     - SH
     - 0x04000800
     - 15:0 ``car_lock_on``, 31:16 ``car_lock_off``
   * - ``CHAN_SYM_LOCK``
     - 0x28
     - SH
     - 0x04000800
     - 15:0 ``sym_lock_on``, 31:16 ``sym_lock_off``
   * - ``CHAN_SYNC``
     - 0x2C
     - SH
     - 0x0304999A
     - 15:0 ``sync_thresh``, the fraction of a full match (unsigned Q0.16) relative to
       the channel's averaged soft-symbol power, 23:16 ``fly_window``,
       27:24 ``miss_limit``
   * - ``CHAN_GROUP_DELAY``
     - 0x30
     - SH
     - 0x00000000
     - ``group_delay``
   * - ``CHAN_STATUS``
     - 0x34
     - RO
     - 0x00000000
     - 0 carrier lock, 1 symbol lock, 2 frame lock, 3 frame polarity (1 for an inverted
       sync word)
   * - ``CHAN_FLAGS``
     - 0x38
     - W1C
     - 0x00000000
     - 0 mixer product saturation, 1 matched filter output saturation, 2 ``EQ_SAT``
       equalizer gain at its range, 3 ``EQ_LIMIT`` equalizer delay at a limit
   * - ``CHAN_CRC_ERRORS``
     - 0x40
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_CYCLE_SLIPS``
     - 0x44
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_LOCK_LOSSES``
     - 0x48
     - WC
     - 0x00000000
     - 15:0 count of carrier or symbol lock losses
   * - ``CHAN_SYNC_MISSES``
     - 0x4C
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_FRAME_LOCK_LOSSES``
     - 0x50
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_REQUEST_OVERRUNS``
     - 0x54
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_INDEX_MISMATCHES``
     - 0x58
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_OUTLIERS``
     - 0x5C
     - WC
     - 0x00000000
     - 15:0 count
   * - ``CHAN_EQ_CTRL``
     - 0x60
     - SH
     - 0x0007DC00
     - 0 ``ON`` (``eq_enable``), 1 ``ADAPT`` (``eq_adapt``), 11:8 ``STEP_GAIN``
       (``eq_step_gain``), 15:12 ``STEP_DELAY`` (``eq_step_delay``), 19:16 ``STEP_REF``
       (``eq_step_ref``)
   * - ``CHAN_EQ_SEARCH``
     - 0x64
     - SH
     - 0x100A0C30
     - 15:0 ``THRESHOLD`` (``eq_threshold``), 20:16 ``FLOOR`` (``eq_floor``, 0 to 31),
       31:24 ``LOST`` (``eq_lost``)
   * - ``CHAN_EQ_STATUS``
     - 0x70
     - RO
     - 0x00000000
     - 0 on, 1 adapting, 2 settled, 3 equalized path, 5:4 echo state, 31:16 settle count
   * - ``CHAN_EQ_CLEAR``
     - 0x74
     - W1P
     - 0x00000000
     - 0 GO, clears the estimate at the channel's next token boundary

The equalizer registers are described in Equalizer, Registers. A step below 4 acts as 4 and
a ``LOST`` of 0 acts as 1, and the fields read back the value written.

The loop gains and lock thresholds reset to the 2.5 MBd column of the recommended settings
in Timing and carrier recovery, which matches the reset interval. Other symbol rates need
their own settings. ``sync_thresh`` resets to 0x999A, so a hit needs a correlation of about
0.6 of a full match at the channel's measured soft-symbol level, whatever the input level.

Reference selector registers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``SEL_OUTLIER_THRESH``
     - 0x00
     - SH
     - 0x000A0000
     - ``outlier_thresh``, 10 ns after reset
   * - ``SEL_SWITCH_MARGIN``
     - 0x04
     - SH
     - 0x00000200
     - ``switch_margin``, an Es/N0 margin of 2.0 after reset
   * - ``SEL_BUILDOUT_STEP``
     - 0x08
     - SH
     - 0x00000040
     - ``buildout_step``, 2^-10 ns per reference epoch after reset
   * - ``SEL_QUALITY``
     - 0x0C
     - SH
     - 0x044803FB
     - 15:0 ``min_esn0`` (6 dB after reset), 19:16 ``crc_window``, 23:20 ``offset_avg_shift``,
       31:24 ``lost_epochs``
   * - ``SEL_REF_ENABLE``
     - 0x10
     - SH
     - 0x000000FF
     - 7:0 ``ref_enable``, channel c may be taken as reference (bit c)
   * - ``SEL_ELIGIBLE``
     - 0x20
     - RO
     - 0x00000000
     - 7:0 eligible channels (bit c for channel c)
   * - ``SEL_BUILDOUT_LO``
     - 0x24
     - RO
     - 0x00000000
     - build-out bits 31:0, latches ``SEL_BUILDOUT_HI``
   * - ``SEL_BUILDOUT_HI``
     - 0x28
     - RO
     - 0x00000000
     - build-out bits 39:32, sign-extended
   * - ``SEL_EQ_SETTLE``
     - 0x2C
     - SH
     - 0x00001388
     - 15:0 ``eq_settle``, the settle threshold in symbols (5,000 after reset)

The build-out is signed, in 2^-16 ns. The settle threshold is described in Equalizer,
Settle count and reference selection.

Discipline loop registers
^^^^^^^^^^^^^^^^^^^^^^^^^

Acquisition step i (0 to 3) has its three registers at 0x10 + 16 i. The fourth word of
each step is unmapped.

The reset gain words suit the reset epoch period of 1 ms and the 3.0 ns increment, with a
damping of 0.707. The loop tracks at a bandwidth of 1 Hz and acquires in steps of 8, 4 and
2 Hz, each held for about four loop time constants. Step 3 has a dwell of zero and is passed
over. The loop itself resets disabled.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``DPLL_CTRL``
     - 0x00
     - SH
     - 0x00000400
     - 0 ``enable``, 1 ``third_enable``, 11:8 ``hold_avg_shift``
   * - ``DPLL_KP``
     - 0x04
     - SH
     - 0x0689705F
     - ``kp``
   * - ``DPLL_KI``
     - 0x08
     - SH
     - 0x10BBA665
     - ``ki``
   * - ``DPLL_ACQ_KP0``
     - 0x10
     - SH
     - 0x0389705F
     - ``acq[0].kp``
   * - ``DPLL_ACQ_KI0``
     - 0x14
     - SH
     - 0x0ABBA665
     - ``acq[0].ki``
   * - ``DPLL_ACQ_DWELL0``
     - 0x18
     - SH
     - 0x000000FA
     - 15:0 ``acq[0].dwell``
   * - ``DPLL_ACQ_KP1``
     - 0x20
     - SH
     - 0x0489705F
     - ``acq[1].kp``
   * - ``DPLL_ACQ_KI1``
     - 0x24
     - SH
     - 0x0CBBA665
     - ``acq[1].ki``
   * - ``DPLL_ACQ_DWELL1``
     - 0x28
     - SH
     - 0x000001F4
     - 15:0 ``acq[1].dwell``
   * - ``DPLL_ACQ_KP2``
     - 0x30
     - SH
     - 0x0589705F
     - ``acq[2].kp``
   * - ``DPLL_ACQ_KI2``
     - 0x34
     - SH
     - 0x0EBBA665
     - ``acq[2].ki``
   * - ``DPLL_ACQ_DWELL2``
     - 0x38
     - SH
     - 0x000003E8
     - 15:0 ``acq[2].dwell``
   * - ``DPLL_ACQ_KP3``
     - 0x40
     - SH
     - 0x00000000
     - ``acq[3].kp``
   * - ``DPLL_ACQ_KI3``
     - 0x44
     - SH
     - 0x00000000
     - ``acq[3].ki``
   * - ``DPLL_ACQ_DWELL3``
     - 0x48
     - SH
     - 0x00000000
     - 15:0 ``acq[3].dwell``
   * - ``DPLL_FREQ_LO``
     - 0x50
     - RO
     - 0x00000000
     - frequency word bits 31:0, latches ``DPLL_FREQ_HI``
   * - ``DPLL_FREQ_HI``
     - 0x54
     - RO
     - 0x00000000
     - frequency word bits 39:32, sign-extended
   * - ``DPLL_INTEG_LO``
     - 0x58
     - RO
     - 0x00000000
     - integrator bits 31:0, latches ``DPLL_INTEG_HI``
   * - ``DPLL_INTEG_HI``
     - 0x5C
     - RO
     - 0x00000000
     - integrator bits 63:32
   * - ``DPLL_PRELOAD_LO``
     - 0x60
     - RW
     - 0x00000000
     - preload bits 31:0
   * - ``DPLL_PRELOAD_HI``
     - 0x64
     - RW
     - 0x00000000
     - preload bits 63:32
   * - ``DPLL_PRELOAD``
     - 0x68
     - W1P
     - 0x00000000
     - 0 GO
   * - ``DPLL_STATUS``
     - 0x70
     - RO
     - 0x00000000
     - 1:0 acquisition step, 8 integrator saturated (sticky in the loop)

Time NCO registers
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``NCO_INC_LO``
     - 0x00
     - SH
     - 0x00000000
     - ``nominal_inc`` bits 31:0
   * - ``NCO_INC_HI``
     - 0x04
     - SH
     - 0x00030000
     - 19:0 ``nominal_inc`` bits 51:32, 3.0 ns after reset
   * - ``NCO_EPOCH_PERIOD``
     - 0x08
     - SH
     - 0x000F4240
     - 29:0 ``epoch_period``, 1 ms after reset
   * - ``NCO_PROG_PERIOD``
     - 0x0C
     - SH
     - 0x000003E8
     - 29:0 ``prog_period``, 1 us after reset
   * - ``NCO_CODE_SCALE``
     - 0x10
     - SH
     - 0x55555555
     - ``code_scale``, 2^32 / 3.0 after reset
   * - ``NCO_TIME_NS``
     - 0x20
     - RO
     - live
     - 29:0 local time ns, latches the other time words
   * - ``NCO_TIME_SEC_LO``
     - 0x24
     - RO
     - live
     - seconds bits 31:0
   * - ``NCO_TIME_SEC_HI``
     - 0x28
     - RO
     - live
     - 15:0 seconds bits 47:32
   * - ``NCO_TIME_FRAC_LO``
     - 0x2C
     - RO
     - live
     - fraction bits 31:0
   * - ``NCO_TIME_FRAC_HI``
     - 0x30
     - RO
     - live
     - 15:0 fraction bits 47:32
   * - ``NCO_LOAD_NS``
     - 0x40
     - RW
     - 0x00000000
     - 29:0 load ns
   * - ``NCO_LOAD_SEC_LO``
     - 0x44
     - RW
     - 0x00000000
     - load seconds bits 31:0
   * - ``NCO_LOAD_SEC_HI``
     - 0x48
     - RW
     - 0x00000000
     - 15:0 load seconds bits 47:32
   * - ``NCO_LOAD_FRAC_LO``
     - 0x4C
     - RW
     - 0x00000000
     - load fraction bits 31:0
   * - ``NCO_LOAD_FRAC_HI``
     - 0x50
     - RW
     - 0x00000000
     - 15:0 load fraction bits 47:32
   * - ``NCO_LOAD``
     - 0x54
     - W1P
     - 0x00000000
     - 0 GO
   * - ``NCO_INCREMENT_LO``
     - 0x60
     - RO
     - live
     - increment in force bits 31:0, latches ``NCO_INCREMENT_HI``
   * - ``NCO_INCREMENT_HI``
     - 0x64
     - RO
     - live
     - 19:0 increment in force bits 51:32
   * - ``NCO_EPOCH_COUNT``
     - 0x68
     - RO
     - live
     - local epoch count
   * - ``NCO_JAM_COUNT``
     - 0x6C
     - RO
     - 0x00000000
     - 7:0 jam count (loop jams and software loads)

Record stream registers
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``REC_DROP_COUNT``
     - 0x00
     - WC
     - 0x00000000
     - 15:0 records dropped because the stream FIFO was full

Transmitter registers
^^^^^^^^^^^^^^^^^^^^^

Every configuration register of the transmitter is a shadow register. The framer reads the
active copies at the epoch tick, as the transmitter section describes.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Access
     - Reset
     - Fields
   * - ``TX_CTRL``
     - 0x00
     - SH
     - 0x00000000
     - 0 ``enable``
   * - ``TX_PERIOD_LO``
     - 0x04
     - SH
     - 0x00000000
     - symbol period T, fraction bits 31:0 (2^-32 ns)
   * - ``TX_PERIOD_HI``
     - 0x08
     - SH
     - 0x00000190
     - 9:0 symbol period T, whole nanoseconds (400 ns, 2.5 MBd, after reset)
   * - ``TX_RECIP``
     - 0x0C
     - SH
     - 0x51EB851F
     - ``recip``, 1/T in 2^-39 symbols per nanosecond
   * - ``TX_OFFSET_LO``
     - 0x10
     - SH
     - 0x00000000
     - ``offset`` bits 31:0, signed, 2^-16 ns
   * - ``TX_OFFSET_HI``
     - 0x14
     - SH
     - 0x00000000
     - 7:0 ``offset`` bits 39:32
   * - ``TX_EPOCH_LEN``
     - 0x18
     - SH
     - 0x000009C4
     - 13:0 ``epoch_len``, symbols per epoch (2,500 after reset)
   * - ``TX_TUNE``
     - 0x1C
     - SH
     - 0x00000000
     - ``tune``, carrier tuning word, 2^-32 cycles per clock
   * - ``TX_GAIN``
     - 0x20
     - SH
     - 0x00004000
     - 15:0 ``gain``
   * - ``TX_TIMECODE``
     - 0x24
     - SH
     - 0x00000000
     - 15:0 ``ref_id``, 17:16 ``leap``
   * - ``TX_TC_STATUS``
     - 0x28
     - SH
     - 0x00000000
     - 19:0 ``status``
   * - ``TX_STATE``
     - 0x30
     - RO
     - 0x00000004
     - 0 framing (a frame is latched or being sent), 1 ``tx_on_o``, 2 idle (pulse table open)
   * - ``TX_FLAGS``
     - 0x34
     - W1C
     - 0x00000000
     - 0 output saturation

Coefficient windows
^^^^^^^^^^^^^^^^^^^

Each coefficient is one word, read and written whole. The units define which bits they
keep and refuse an access while their channelizer or channel runs. The register block
keeps no copy.

The equalizer estimate window of channel c (0x2800 + c x 0x100) holds the channel's
estimate in words 0 to 4, in the formats of Equalizer, Estimate window. An access completes
at the channel's next token boundary, within two of its tokens (32 cycles). Reads are
accepted at any time. The equalizer refuses a write while the channel's applied
``CHAN_EQ_CTRL`` has both ``ON`` and ``ADAPT`` set.

The equalizer pulse table window of channel c (0x8000 + c x 0x800) holds the value of
point i in word 2i and its slope in word 2i + 1, in the formats of Equalizer, Pulse table
window. A write of an even word is staged in the equalizer and the write of the following
odd word writes the point, so each point is written as its even word followed by its odd
word. An access completes within 256 cycles. The equalizer refuses any access while the
channel's applied ``ON`` is set.

The transmit pulse table window (0x3000 to 0x37FF, word w at 0x3000 + 4 w) is forwarded to
the transmitter in the same way. The transmitter refuses an access unless it is idle
(``TX_STATE`` bit 2 set), and the access then ends with PSLVERR and changes nothing. A write
with any byte strobe clear ends with PSLVERR without reaching the table.
