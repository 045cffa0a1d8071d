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

  localparam int unsigned RecordW = RecordBeats * AxisDataW;
  localparam int unsigned StatusLowW = 7;
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(RecordBeats - 1);

  logic [RecordW-1:0] packed_record;
  logic [RecordW-1:0] packed_tx;
  logic [RecordW-1:0] tx_data;
  logic [RecordW-1:0] push_data;
  logic [RecordW-1:0] head;
  logic full;
  logic empty;
  logic push;
  logic pop;
  logic rx_drop;
  logic tx_offer;
  logic tx_try;
  logic tx_drop;
  logic tx_wait_q;
  logic [RecordW-1:0] tx_wait_data_q;
  logic [BeatW-1:0] beat_q;
  logic drop_q;
  logic [$clog2(Depth+1)-1:0] level;

  // beat 0 carries the header and timecode, beat 1 the time of arrival, beat 2 the rest of the
  // status and the record type
  always_comb begin
    packed_record = '0;
    packed_record[2:0] = record_i.channel;
    packed_record[6:3] = record_i.gen;
    packed_record[7] = record_i.crc_ok;
    packed_record[8] = record_i.polarity;
    packed_record[9] = record_i.slip;
    packed_record[10] = record_i.car_lock;
    packed_record[11] = record_i.sym_lock;
    packed_record[12] = record_i.frame_lock;
    packed_record[28:13] = record_i.esn0;
    packed_record[44:29] = record_i.crc_rx;
    packed_record[51:45] = record_i.timecode.status[StatusLowW-1:0];
    packed_record[53:52] = record_i.timecode.leap;
    packed_record[69:54] = record_i.timecode.ref_id;
    packed_record[79:70] = record_i.timecode.index;
    packed_record[127:80] = record_i.timecode.sec;
    packed_record[143:128] = record_i.toa.frac;
    packed_record[173:144] = record_i.toa.ns;
    packed_record[221:174] = record_i.toa.sec;
    packed_record[253:222] = record_i.epoch_count;
    packed_record[254] = record_i.toa_valid;
    packed_record[268:256] = record_i.timecode.status[TcStatusW-1:StatusLowW];
    packed_record[383:382] = RecordReceive;
  end

  // transmit record, timecode where a receive record has it
  always_comb begin
    packed_tx = '0;
    packed_tx[51:45] = tx_record_i.timecode.status[StatusLowW-1:0];
    packed_tx[53:52] = tx_record_i.timecode.leap;
    packed_tx[69:54] = tx_record_i.timecode.ref_id;
    packed_tx[79:70] = tx_record_i.timecode.index;
    packed_tx[127:80] = tx_record_i.timecode.sec;
    packed_tx[143:128] = tx_record_i.on_time.frac;
    packed_tx[173:144] = tx_record_i.on_time.ns;
    packed_tx[221:174] = tx_record_i.on_time.sec;
    packed_tx[229:222] = tx_record_i.jam_count;
    packed_tx[268:256] = tx_record_i.timecode.status[TcStatusW-1:StatusLowW];
    packed_tx[383:382] = RecordTransmit;
  end

  // a receive record takes the cycle; a transmit record that meets one waits in its stage
  // and enters in the first cycle without one
  assign tx_offer = tx_wait_q || tx_record_valid_i;
  assign tx_data = tx_wait_q ? tx_wait_data_q : packed_tx;
  assign tx_try = tx_offer && !record_valid_i;
  assign tx_drop = tx_try && full;
  assign rx_drop = record_valid_i && full;

  // a record enters whole or not at all
  assign push = (record_valid_i || tx_try) && !full;
  assign push_data = record_valid_i ? packed_record : tx_data;
  assign pop = tvalid_o && tready_i && (beat_q == LastBeat);

  cbm_fifo #(
      .Depth(Depth),
      .Width(RecordW)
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
      tx_wait_q <= tx_offer && record_valid_i;
    end
  end

  // the wait flag qualifies the stage
  always_ff @(posedge clk_i) begin
    if (tx_offer && record_valid_i) begin
      tx_wait_data_q <= tx_data;
    end
  end

  assign tvalid_o = !empty;
  assign tlast_o  = (beat_q == LastBeat);
  assign tdata_o  = head[beat_q*AxisDataW+:AxisDataW];
  assign drop_o   = drop_q;

  logic unused_level;
  assign unused_level = ^level;

  `CBM_ASSERT(a_tvalid_hold, tvalid_o && !tready_i |=> tvalid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_tdata_hold, tvalid_o && !tready_i |=> $stable(tdata_o) && $stable(tlast_o), clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_mid_record_empty, (beat_q != '0) && empty, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_beat_range, beat_q > LastBeat, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_tvalid_known, tvalid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_drop_when_full, record_valid_i && full |=> drop_o, clk_i, rst_ni)
  `CBM_ASSERT(a_tx_drop_when_full, tx_try && full |=> drop_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_one_tx_waits, tx_wait_q && tx_record_valid_i, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_two_drops, rx_drop && tx_drop, clk_i, rst_ni)
  `CBM_COVER(c_drop, drop_o, clk_i, rst_ni)
  `CBM_COVER(c_tx_drop, tx_drop, clk_i, rst_ni)
  `CBM_COVER(c_both_arrive, record_valid_i && tx_record_valid_i, clk_i, rst_ni)
  `CBM_COVER(c_backpressure, tvalid_o && !tready_i, clk_i, rst_ni)

endmodule
