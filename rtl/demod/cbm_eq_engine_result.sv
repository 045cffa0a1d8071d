module cbm_eq_engine_result
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels,
    localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input eq_request_t request_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic signed [EqAmpW-1:0] amp_i,
    input logic signed [EqGainW-1:0] gain_re_i,
    input logic signed [EqGainW-1:0] gain_im_i,
    input logic gain_saturation_i,
    input logic [EqDelayW-1:0] delay_i,
    input logic delay_limit_i,
    input logic low_i,

    input logic start_track_i,
    input logic memory_valid_i,
    input logic [EqSearchLagW-1:0] memory_lag_i,
    input logic [EqDelayW-1:0] start_delay_i,
    input logic signed [EqGainW-1:0] start_gain_re_i,
    input logic signed [EqGainW-1:0] start_gain_im_i,

    output logic warm_o,
    output logic window_end_o,
    output logic track_end_o,

    input logic complete_i,
    input logic [NumChannels-1:0] take_i,
    input gen_t gen_i[NumChannels],
    output eq_result_t result_o[NumChannels]
);

  `include "cbm_assert.svh"

  // track counters and the end of a track
  logic [EqLostW-1:0] low_next;
  logic [EqLostW-1:0] lost_limit;
  logic track_end;

  assign low_next = (request_i.track.low_blocks == '1) ? request_i.track.low_blocks :
      request_i.track.low_blocks + 1'b1;
  assign lost_limit = (request_i.lost == '0) ? EqLostW'(1) : request_i.lost;
  assign track_end = low_i && (low_next >= lost_limit);

  // the first window after a clear begins after the warm-up blocks
  logic warm;
  logic window_end;
  logic [EqWindowCountW:0] window_last;

  assign warm = (request_i.kind == EqRequestSearch) && (request_i.estimate.echo == EchoSearching) &&
      (32'(request_i.track.window_blocks) < EqWarmBlocks);
  assign window_last = (request_i.estimate.echo == EchoSearching) ?
      (EqWindowCountW + 1)'(EqWarmBlocks + EqSearchBlocks - 1) :
      (EqWindowCountW + 1)'(EqSearchBlocks - 1);
  assign window_end = (request_i.kind == EqRequestSearch) &&
      ((EqWindowCountW + 1)'(request_i.track.window_blocks) >= window_last);

  // result of the request
  eq_result_t result;

  always_comb begin
    result = '0;
    result.valid = 1'b1;
    result.gen = request_i.gen;
    result.estimate = request_i.estimate;
    result.track = request_i.track;
    result.search = EqSearchKeep;
    unique case (request_i.kind)
      EqRequestUpdate: begin
        result.estimate.amp = amp_i;
        result.estimate.delay = delay_i;
        result.gain_saturation = gain_saturation_i;
        result.delay_limit = delay_limit_i;
        if (track_end) begin
          result.estimate.gain_re = '0;
          result.estimate.gain_im = '0;
          result.estimate.echo = EchoNone;
          result.track = '0;
          result.search = EqSearchClear;
        end else begin
          result.estimate.gain_re = gain_re_i;
          result.estimate.gain_im = gain_im_i;
          result.track.low_blocks = low_i ? low_next : '0;
          if (!low_i) begin
            result.estimate.echo = delay_limit_i ? EchoLimit : EchoTracking;
          end
        end
      end
      EqRequestSearch: begin
        result.estimate.amp = amp_i;
        if (!window_end) begin
          result.track.window_blocks = request_i.track.window_blocks + 1'b1;
          result.search = warm ? EqSearchKeep : EqSearchAdd;
        end else begin
          result.track.window_blocks = '0;
          result.track.memory_valid = memory_valid_i;
          result.track.memory_lag = memory_lag_i;
          result.search = EqSearchClear;
          result.estimate.gain_re = '0;
          result.estimate.gain_im = '0;
          result.estimate.echo = EchoNone;
          if (start_track_i) begin
            result.estimate.gain_re = start_gain_re_i;
            result.estimate.gain_im = start_gain_im_i;
            result.estimate.delay = start_delay_i;
            result.estimate.echo = EchoTracking;
            result.track.low_blocks = '0;
            result.track_start = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // results held until taken; a result that its channel's generation has passed is dropped
  eq_result_t result_q[NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : g_result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_q[c] <= '0;
      end else if (complete_i && (IndexW'(request_i.channel) == IndexW'(c))) begin
        result_q[c] <= result;
      end else if (take_i[c] || (result_q[c].gen != gen_i[c])) begin
        result_q[c].valid <= 1'b0;
      end
    end

    assign result_o[c] = result_q[c];

    `CBM_ASSERT_NEVER(a_take_without_result, take_i[c] && !result_q[c].valid, clk_i, rst_ni)
    `CBM_ASSERT_NEVER(a_complete_and_take,
                      complete_i && take_i[c] && (IndexW'(request_i.channel) == IndexW'(c)), clk_i,
                      rst_ni)
    `CBM_ASSERT_KNOWN(a_valid_known, result_q[c].valid, clk_i, rst_ni)
  end

  assign warm_o = warm;
  assign window_end_o = window_end;
  assign track_end_o = track_end;

  `CBM_ASSERT_NEVER(a_complete_stale,
                    complete_i && (request_i.gen != gen_i[IndexW'(request_i.channel)]), clk_i,
                    rst_ni)
  `CBM_COVER(c_track_end, complete_i && request_i.kind == EqRequestUpdate && track_end, clk_i,
             rst_ni)
  `CBM_COVER(c_track_start, complete_i && result.track_start, clk_i, rst_ni)

endmodule
