module cbm_epoch
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels  = MaxChannels,
    parameter int unsigned EpochLatency = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    input logic request_i,
    // the request strobe stands in for the event's detect and complete flags
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_event_t request_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input toa_snapshot_t request_snapshot_i,
    input logic [JamCountW-1:0] request_jam_count_i,
    input chan_cfg_t cfg_i[NumChannels],

    output logic record_valid_o,
    output epoch_record_t record_o,
    output logic [NumChannels-1:0] request_overrun_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SumW = 48;
  localparam int unsigned PosW = FrameW + MuW;
  localparam int unsigned TimerW = $clog2(EpochLatency) + 1;

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    gen_t gen;
    timecode_t timecode;
    logic [CrcW-1:0] crc_rx;
    logic crc_ok;
    logic polarity;
    logic slip;
    logic car_lock;
    logic sym_lock;
    logic frame_lock;
    eq_state_t eq;
    logic [EpochCountW-1:0] epoch_count;
    logic toa_allowed;
  } fields_t;

  typedef struct packed {
    logic [SumW-1:0] sum0;
    logic [SumW-1:0] sum1;
    logic [PosW-1:0] newest;
    frame_t stamp_frame;
    local_time_t stamp_time;
    logic [IncW-1:0] increment;
    logic signed [GroupDelayW-1:0] group_delay;
    moments_t moments;
  } operands_t;

  typedef struct packed {
    toa_time_t toa;
    logic toa_range_ok;
    logic [EsN0W-1:0] esn0;
  } results_t;

  // request entry
  index_t request_index;
  logic request_ok;
  logic [TimerW-1:0] timer_q;
  logic [NumChannels-1:0] pending_q;
  logic [NumChannels-1:0] done_q;
  logic [TimerW-1:0] due_q[NumChannels];
  fields_t fields_q[NumChannels];
  operands_t operands_q[NumChannels];
  results_t results_q[NumChannels];

  assign request_index = index_t'(request_event_i.channel);
  assign request_ok = request_i && (int'(request_event_i.channel) < int'(NumChannels));

  // service order
  logic [NumChannels-1:0] waiting;
  logic serve;
  index_t serve_index;
  index_t serving_q;
  logic arith_busy;
  logic arith_done;
  toa_time_t arith_toa;
  logic arith_range_ok;
  logic [EsN0W-1:0] arith_esn0;

  assign waiting = pending_q & ~done_q;

  always_comb begin
    serve_index = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (waiting[c]) begin
        serve_index = index_t'(c);
      end
    end
  end

  assign serve = (|waiting) && !arith_busy && !arith_done;

  cbm_epoch_arith u_arith (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(serve),
      .sum0_i(operands_q[serve_index].sum0),
      .sum1_i(operands_q[serve_index].sum1),
      .newest_i(operands_q[serve_index].newest),
      .stamp_frame_i(operands_q[serve_index].stamp_frame),
      .stamp_time_i(operands_q[serve_index].stamp_time),
      .increment_i(operands_q[serve_index].increment),
      .group_delay_i(operands_q[serve_index].group_delay),
      .moments_i(operands_q[serve_index].moments),
      .busy_o(arith_busy),
      .done_o(arith_done),
      .toa_o(arith_toa),
      .toa_range_ok_o(arith_range_ok),
      .esn0_o(arith_esn0)
  );

  // release on a fixed timer
  logic [NumChannels-1:0] due;
  logic release_any;
  index_t release_index;

  always_comb begin
    due = '0;
    release_index = '0;
    for (int c = 0; c < NumChannels; c++) begin
      due[c] = pending_q[c] && (due_q[c] == timer_q);
      if (due[c]) begin
        release_index = index_t'(c);
      end
    end
  end

  assign release_any = |due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      pending_q <= '0;
      done_q <= '0;
      serving_q <= '0;
      request_overrun_o <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        due_q[c] <= '0;
        fields_q[c] <= '0;
        operands_q[c] <= '0;
        results_q[c] <= '0;
      end
    end else begin
      timer_q <= timer_q + 1'b1;
      request_overrun_o <= '0;

      if (serve) begin
        serving_q <= serve_index;
      end
      if (arith_done) begin
        done_q[serving_q] <= 1'b1;
        results_q[serving_q].toa <= arith_toa;
        results_q[serving_q].toa_range_ok <= arith_range_ok;
        results_q[serving_q].esn0 <= arith_esn0;
      end

      if (release_any) begin
        pending_q[release_index] <= 1'b0;
        done_q[release_index] <= 1'b0;
      end

      // an entry already pending keeps its request and the newer one is dropped
      if (request_ok && pending_q[request_index] && !due[request_index]) begin
        request_overrun_o[request_index] <= 1'b1;
      end else if (request_ok) begin
        pending_q[request_index] <= 1'b1;
        done_q[request_index] <= 1'b0;
        due_q[request_index] <= timer_q + TimerW'(EpochLatency - 1);
        fields_q[request_index].gen <= request_event_i.gen;
        fields_q[request_index].timecode <= request_event_i.timecode;
        fields_q[request_index].crc_rx <= request_event_i.crc_rx;
        fields_q[request_index].crc_ok <= request_event_i.crc_ok;
        fields_q[request_index].polarity <= request_event_i.polarity;
        fields_q[request_index].slip <= request_event_i.slip;
        fields_q[request_index].car_lock <= request_event_i.car_lock;
        fields_q[request_index].sym_lock <= request_event_i.sym_lock;
        fields_q[request_index].frame_lock <= request_event_i.frame_lock;
        fields_q[request_index].eq <= request_event_i.eq;
        fields_q[request_index].epoch_count <= request_snapshot_i.stamp.epoch_count;
        fields_q[request_index].toa_allowed <= request_snapshot_i.window_valid
            && (request_snapshot_i.first_jam_count == request_jam_count_i)
            && request_event_i.crc_ok;
        operands_q[request_index].sum0 <= request_snapshot_i.sum0;
        operands_q[request_index].sum1 <= SumW'(request_snapshot_i.sum1);
        operands_q[request_index].newest <= request_snapshot_i.newest;
        operands_q[request_index].stamp_frame <= request_snapshot_i.stamp.frame;
        operands_q[request_index].stamp_time <= request_snapshot_i.stamp.time_stamp;
        operands_q[request_index].increment <= request_snapshot_i.stamp.increment;
        operands_q[request_index].group_delay <= cfg_i[request_index].group_delay;
        operands_q[request_index].moments <= request_event_i.moments;
      end
    end
  end

  // record
  fields_t  release_fields;
  results_t release_results;

  assign release_fields  = fields_q[release_index];
  assign release_results = results_q[release_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o <= 1'b0;
      record_o <= '0;
    end else begin
      record_valid_o <= release_any;
      if (release_any) begin
        record_o.channel <= channel_t'(release_index);
        record_o.gen <= release_fields.gen;
        record_o.timecode <= release_fields.timecode;
        record_o.crc_rx <= release_fields.crc_rx;
        record_o.crc_ok <= release_fields.crc_ok;
        record_o.polarity <= release_fields.polarity;
        record_o.slip <= release_fields.slip;
        record_o.car_lock <= release_fields.car_lock;
        record_o.sym_lock <= release_fields.sym_lock;
        record_o.frame_lock <= release_fields.frame_lock;
        record_o.esn0 <= release_results.esn0;
        record_o.toa <= release_results.toa;
        record_o.toa_valid <= release_fields.toa_allowed && release_results.toa_range_ok;
        record_o.epoch_count <= release_fields.epoch_count;
        record_o.eq <= release_fields.eq;
      end
    end
  end

  `CBM_ASSERT(a_done_at_release, release_any |-> done_q[release_index], clk_i, rst_ni)
  `CBM_ASSERT(a_one_release, $onehot0(due), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_request_channel,
                    request_i && int'(request_event_i.channel) >= int'(NumChannels), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_record_valid_known, record_valid_o, clk_i, rst_ni)
  `CBM_COVER(c_overrun, |request_overrun_o, clk_i, rst_ni)
  `CBM_COVER(c_all_waiting, &waiting, clk_i, rst_ni)

endmodule
