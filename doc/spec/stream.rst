Record stream
~~~~~~~~~~~~~

The record stream (``cbm_record``) sends every epoch record and every transmit record to
software over the 128-bit AXI4-Stream master port. Each record is three beats, and
``rec_tlast_o`` is high on the third. Records enter a FIFO of eight whole records and leave in
the order in which they entered it. The FIFO holds each record's fields and its type (274 bits
a record, in flops), and the three beats are formed from the oldest record as it leaves.

Flow
^^^^

The epoch unit presents at most one receive record per cycle, and the transmitter at most
one transmit record per epoch, each with a one-cycle valid. A record issued in cycle t is in
the FIFO at the end of t, so its first beat is offered from cycle t + 1. The FIFO takes one
record per cycle, and a receive record has the cycle. When both arrive in the same cycle the
receive record enters first, and the transmit record waits in a one-record stage until the
first cycle without a receive record, in which it enters. ``rec_tvalid_o`` stays high while
the FIFO holds a record. While ``rec_tready_i`` is low, ``rec_tdata_o`` and ``rec_tlast_o`` hold their
values, and a record is never cut or interleaved with another.

A record that arrives while the FIFO cannot take it whole is dropped whole, even when a
record leaves in the same cycle. A waiting transmit record is dropped in the same way in the
cycle in which it would enter, and a reset clears the stage. Each drop adds one to ``REC_DROP_COUNT`` and sets the
stream-drop interrupt status bit, both at the end of cycle t + 1. Records already in the
FIFO are not affected.

While the block is in reset ``rec_tvalid_o`` is low, and a reset empties the FIFO, including
a record of which some beats have left. A record issued in the first cycle after the reset
release is offered in the next cycle.

Beat layout
^^^^^^^^^^^

Bit numbers are within the 128-bit beat. Bits 127:126 of the third beat give the record
type: 0 for a receive record and 1 for a transmit record. Bits not listed are zero.

Receive records carry the fields of ``epoch_record_t``, with the meaning that the frame and
epoch units give them. The equalizer state is the one at the sync detection, as Equalizer,
Settle count and reference selection describes. A channel whose equalizer is off has its
on, adapting and settled bits zero, and its echo state is that of its estimate, which is
searching after a reset or a clear.

.. list-table:: Receive record, beat 0, header and timecode
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - ``channel``
   * - 6:3
     - ``gen``, the channel's generation count
   * - 7
     - ``crc_ok``
   * - 8
     - ``polarity``
   * - 9
     - ``slip``
   * - 10
     - ``car_lock``
   * - 11
     - ``sym_lock``
   * - 12
     - ``frame_lock``
   * - 28:13
     - ``esn0``, unsigned Q8.8
   * - 44:29
     - ``crc_rx``, the received CRC
   * - 51:45
     - ``timecode.status`` bits 6:0
   * - 53:52
     - ``timecode.leap``
   * - 69:54
     - ``timecode.ref_id``
   * - 79:70
     - ``timecode.index``
   * - 127:80
     - ``timecode.sec``

.. list-table:: Receive record, beat 1, time of arrival
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ``toa.frac``, 2^-16 ns
   * - 45:16
     - ``toa.ns``
   * - 93:46
     - ``toa.sec``
   * - 125:94
     - ``epoch_count``, the local epoch count of the snapshot
   * - 126
     - ``toa_valid``

.. list-table:: Receive record, beat 2 (``rec_tlast_o`` high)
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0
     - ``timecode.status`` bits 19:7
   * - 16
     - ``eq.on``, the channel's equalizer is on
   * - 17
     - ``eq.adapt``, the channel's equalizer is adapting
   * - 18
     - ``eq.settled``, the channel's equalizer is settled
   * - 20:19
     - ``eq.echo``, the echo state (0 searching, 1 no echo, 2 tracking, 3 at a limit)
   * - 127:126
     - record type, 0

A transmit record gives the timecode of one transmitted frame and its scheduled on-time
point in local time (``tx_record_t``). The timecode fields sit where a receive record has
them.

.. list-table:: Transmit record
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 51:45
     - ``timecode.status`` bits 6:0
   * - 0
     - 53:52
     - ``timecode.leap``
   * - 0
     - 69:54
     - ``timecode.ref_id``
   * - 0
     - 79:70
     - ``timecode.index``
   * - 0
     - 127:80
     - ``timecode.sec``
   * - 1
     - 15:0
     - ``on_time.frac``, 2^-16 ns
   * - 1
     - 45:16
     - ``on_time.ns``
   * - 1
     - 93:46
     - ``on_time.sec``
   * - 1
     - 101:94
     - ``jam_count``, the time NCO's jam count when the frame was latched
   * - 2
     - 12:0
     - ``timecode.status`` bits 19:7
   * - 2
     - 127:126
     - record type, 1
