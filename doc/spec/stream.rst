Record stream
~~~~~~~~~~~~~

The record stream (``cbm_record``) sends every epoch record to software over the 128-bit
AXI4-Stream master port. Each record is two beats, and ``rec_tlast_o`` is high on the second.
Records enter a FIFO of eight whole records and leave in the order in which the epoch unit
issued them.

Flow
^^^^

The epoch unit presents at most one record per cycle, with a one-cycle valid. A record
issued in cycle t is in the FIFO at the end of t, so its first beat is offered from cycle
t + 1 and its second beat at the earliest in cycle t + 2. ``rec_tvalid_o`` stays high while
the FIFO holds a record. While ``rec_tready_i`` is low, ``rec_tdata_o`` and ``rec_tlast_o``
hold their values, and a record is never cut or interleaved with another.

A record issued while the FIFO holds eight records is dropped whole, even when a record
leaves in the same cycle. The drop adds one to ``REC_DROP_COUNT`` and sets the stream-drop
interrupt status bit, both at the end of cycle t + 1. Records already in the FIFO are not
affected.

While the block is in reset ``rec_tvalid_o`` is low, and a reset empties the FIFO, including
a record of which one beat has left. A record issued in the first cycle after the reset
release is offered in the next cycle.

Beat layout
^^^^^^^^^^^

Bit numbers are within the 128-bit beat. The fields are those of ``epoch_record_t`` and
have the meaning that the frame and epoch units give them.

.. list-table:: Beat 0, header and timecode (``rec_tlast_o`` low)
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

.. list-table:: Beat 1, time of arrival (``rec_tlast_o`` high)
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
   * - 127
     - zero

``epoch_record_t`` is 268 bits wide and two beats hold 256. Status bits 19:7 of the timecode
are not carried because the signal format sets them to zero. A master that sends other
values in those bits, with a valid CRC, loses them on the stream, although the CRC check
covers them.
