module cbm_record
  import cbm_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input epoch_record_t record_i,
    input logic record_valid_i,
    input tx_record_t tx_record_i,
    input logic tx_record_valid_i,

    output logic [AxisDataW-1:0] tdata_o,
    output logic tvalid_o,
    input logic tready_i,
    output logic tlast_o,

    output logic drop_o
);

  `include "cbm_assert.svh"

  // a transmit record is held in the fields of a receive record, on-time point as the time of
  // arrival and jam count as the epoch count, because the beats put them at the same bits
  typedef struct packed {
    logic transmit;
    epoch_record_t fields;
  } stored_record_t;

  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned ImageW = (2 ** BeatW) * AxisDataW;
  localparam int unsigned StoredW = $bits(stored_record_t);
  localparam int unsigned FlopArrayBits = 4096;
  localparam int unsigned StatusLowW = 7;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);

  stored_record_t stored_tx;
  stored_record_t push_data;
  stored_record_t head;
  // the beat counter's unused values read zero beats, so that the output is defined in every
  // state of the counter and not only in those reached from reset
  logic [ImageW-1:0] packed_record;
  tx_record_t tx_data;
  logic full;
  logic empty;
  logic push;
  logic pop;
  logic rx_drop;
  logic tx_offer;
  logic tx_try;
  logic tx_drop;
  logic tx_wait_load;
  logic tx_wait_q;
  tx_record_t tx_wait_data_q;
  logic [BeatW-1:0] beat_q;
  logic drop_q;
  logic [$clog2(Depth+1)-1:0] level;

  // a receive record takes the cycle; a transmit record that meets one waits in its stage
  // and enters in the first cycle without one
  assign tx_offer = tx_wait_q || tx_record_valid_i;
  assign tx_data = tx_wait_q ? tx_wait_data_q : tx_record_i;
  assign tx_try = tx_offer && !record_valid_i;
  assign tx_drop = tx_try && full;
  assign rx_drop = record_valid_i && full;
  assign tx_wait_load = tx_offer && record_valid_i;

  always_comb begin
    stored_tx = '0;
    stored_tx.transmit = 1'b1;
    stored_tx.fields.timecode = tx_data.timecode;
    stored_tx.fields.toa = tx_data.on_time;
    stored_tx.fields.epoch_count = EpochCountW'(tx_data.jam_count);
  end

  // a record enters whole or not at all
  assign push = (record_valid_i || tx_try) && !full;
  assign push_data = record_valid_i ? stored_record_t'({1'b0, record_i}) : stored_tx;
  assign pop = tvalid_o && tready_i && (beat_q == LastBeat);

  cbm_fifo #(
      .Depth(Depth),
      .Width(StoredW)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push),
      .push_data_i(push_data),
      .full_o(full),
      .pop_i(pop),
      .pop_data_o(head),
      .empty_o(empty),
      .count_o(level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      drop_q <= 1'b0;
      tx_wait_q <= 1'b0;
    end else begin
      if (tvalid_o && tready_i) begin
        beat_q <= (beat_q == LastBeat) ? '0 : beat_q + 1'b1;
      end
      drop_q <= rx_drop || tx_drop;
      tx_wait_q <= tx_wait_load;
    end
  end

  // the wait flag qualifies the stage
  always_ff @(posedge clk_i) begin
    if (tx_wait_load) begin
      tx_wait_data_q <= tx_data;
    end
  end

  // beat 0 carries the header and timecode, beat 1 the time of arrival, beat 2 the rest of the
  // status and the record type
  always_comb begin
    packed_record = '0;
    packed_record[2:0] = head.fields.channel;
    packed_record[6:3] = head.fields.gen;
    packed_record[7] = head.fields.crc_ok;
    packed_record[8] = head.fields.polarity;
    packed_record[9] = head.fields.slip;
    packed_record[10] = head.fields.car_lock;
    packed_record[11] = head.fields.sym_lock;
    packed_record[12] = head.fields.frame_lock;
    packed_record[28:13] = head.fields.esn0;
    packed_record[44:29] = head.fields.crc_rx;
    packed_record[51:45] = head.fields.timecode.status[StatusLowW-1:0];
    packed_record[53:52] = head.fields.timecode.leap;
    packed_record[69:54] = head.fields.timecode.ref_id;
    packed_record[79:70] = head.fields.timecode.index;
    packed_record[127:80] = head.fields.timecode.sec;
    packed_record[143:128] = head.fields.toa.frac;
    packed_record[173:144] = head.fields.toa.ns;
    packed_record[221:174] = head.fields.toa.sec;
    packed_record[253:222] = head.fields.epoch_count;
    packed_record[254] = head.fields.toa_valid;
    packed_record[268:256] = head.fields.timecode.status[TcStatusW-1:StatusLowW];
    packed_record[272] = head.fields.eq.on;
    packed_record[273] = head.fields.eq.adapt;
    packed_record[274] = head.fields.eq.settled;
    packed_record[276:275] = head.fields.eq.echo;
    packed_record[383:382] = head.transmit ? RecordTransmit : RecordReceive;
  end

  assign tvalid_o = !empty;
  assign tlast_o  = (beat_q == LastBeat);
  assign tdata_o  = packed_record[beat_q*AxisDataW+:AxisDataW];
  assign drop_o   = drop_q;

  logic unused_level;
  assign unused_level = ^level;

  if (Depth * StoredW > FlopArrayBits) begin : g_depth_check
    $error("cbm_record keeps its FIFO in flops, which holds no more than 4,096 bits");
  end

  `CBM_ASSERT(a_tvalid_hold, tvalid_o && !tready_i |=> tvalid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_tdata_hold, tvalid_o && !tready_i |=> $stable(tdata_o) && $stable(tlast_o), clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_mid_record_empty, (beat_q != '0) && empty, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_beat_range, beat_q > LastBeat, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_tvalid_known, tvalid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_drop_when_full, record_valid_i && full |=> drop_o, clk_i, rst_ni)
  `CBM_ASSERT(a_tx_drop_when_full, tx_try && full |=> drop_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_two_drops, rx_drop && tx_drop, clk_i, rst_ni)

  // a second transmit record that met a full stage would be lost without a drop, and transmit
  // records come one per epoch
  `CBM_ASSERT_NEVER(a_tx_wait_overwrite, tx_wait_q && tx_record_valid_i, clk_i, rst_ni)

  `CBM_COVER(c_drop, drop_o, clk_i, rst_ni)
  `CBM_COVER(c_tx_drop, tx_drop, clk_i, rst_ni)
  `CBM_COVER(c_both_arrive, record_valid_i && tx_record_valid_i, clk_i, rst_ni)
  `CBM_COVER(c_tx_wait_used, tx_wait_q, clk_i, rst_ni)
  `CBM_COVER(c_tx_wait_enters, tx_wait_q && push && !record_valid_i, clk_i, rst_ni)
  `CBM_COVER(c_backpressure, tvalid_o && !tready_i, clk_i, rst_ni)

endmodule
