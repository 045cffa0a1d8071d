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
   * - ``increment_i``
     - in
     - ``IncW``
     - the time NCO's increment in force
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

Frame schedule
^^^^^^^^^^^^^^

The framer runs one epoch ahead, because a pulse starts up to six symbols before its
center. At local epoch tick e it latches the active transmit configuration and the fields
of the frame whose on-time point is t = tick(e+1) + ``offset``. The frame is named by tick
e+1 whatever the sign of the offset: its timecode carries the local seconds of tick e+1,
its epoch number within the second modulo 1024, and ``ref_id``, ``leap`` and ``status``
from the configuration. The offset must lie within half an epoch period of zero.

Symbol k of the frame is centered at t + k T in local time, so the transmitted symbols
follow the discipline loop's steering. Each frame is the sync word, the timecode, the CRC
and PN fill, as the signal format defines them, up to the next frame's on-time point. An
epoch must be a whole number of symbols (``epoch_len`` x T = P).
