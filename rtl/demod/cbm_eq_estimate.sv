module cbm_eq_estimate
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input eq_ctl_t ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic boundary_i,
    input logic block_due_i,
    input logic block_boundary_i,
    input logic clear_i,
    // requests carry the steps and search fields, and the control decides the refusal
    /* verilator lint_off UNUSEDSIGNAL */
    input eq_config_t config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic write_refused_i,
    input logic [NumChannels-1:0] acc_active_i,

    input  ram_req_t est_req_i,
    output ram_rsp_t est_rsp_o,

    input eq_result_t result_i[NumChannels],
    output logic [NumChannels-1:0] take_o,
    output eq_request_t request_o,
    output gen_t gen_o[NumChannels],
    output eq_block_t block_o,
    output logic [NumChannels-1:0] clear_o,

    output logic write_change_o,
    output logic track_start_o,
    output echo_state_e echo_o[NumChannels],
    output logic [NumChannels-1:0] saturation_o,
    output logic [NumChannels-1:0] limit_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned WordW = 6;
  localparam int unsigned ReqChannelW = RamAddrW - WordW;
  localparam int unsigned EchoW = $bits(echo_state_e);

  typedef logic [IndexW-1:0] index_t;

  // word offsets of the estimate window
  typedef enum logic [WordW-1:0] {
    WordGainRe = 6'd0,
    WordGainIm = 6'd1,
    WordDelay = 6'd2,
    WordAmp = 6'd3,
    WordState = 6'd4
  } est_word_e;

  // a written word past the estimate's width is held to its range, not wrapped
  localparam logic signed [ApbDataW-1:0] GainMax = ApbDataW'((2 ** (EqGainW - 1)) - 1);
  localparam logic signed [ApbDataW-1:0] GainMin = -ApbDataW'(2 ** (EqGainW - 1));
  localparam logic signed [ApbDataW-1:0] AmpMax = ApbDataW'((2 ** (EqAmpW - 1)) - 1);
  localparam logic signed [ApbDataW-1:0] AmpMin = -ApbDataW'(2 ** (EqAmpW - 1));

  function automatic logic signed [EqGainW-1:0] held_gain(input logic signed [ApbDataW-1:0] word);
    if (word > GainMax) return GainMax[EqGainW-1:0];
    if (word < GainMin) return GainMin[EqGainW-1:0];
    return word[EqGainW-1:0];
  endfunction

  function automatic logic signed [EqAmpW-1:0] held_amp(input logic signed [ApbDataW-1:0] word);
    if (word > AmpMax) return AmpMax[EqAmpW-1:0];
    if (word < AmpMin) return AmpMin[EqAmpW-1:0];
    return word[EqAmpW-1:0];
  endfunction

  function automatic logic [EqStepW-1:0] step_floor(input logic [EqStepW-1:0] step);
    return (step < EqStepW'(EqStepMin)) ? EqStepW'(EqStepMin) : step;
  endfunction

  // per-channel state
  eq_estimate_t estimate_q[NumChannels];
  eq_track_t track_q[NumChannels];
  gen_t gen_q[NumChannels];
  logic [NumChannels-1:0] form_q;
  logic [NumChannels-1:0] requested_q;
  gen_t requested_gen_q[NumChannels];

  index_t index;
  eq_result_t result;
  logic take;

  assign index  = index_t'(ctl_i.channel);
  assign result = result_i[index];

  // the engine drops a held result as soon as its generation passes, so a result present at a
  // block boundary is always current
  assign take   = block_boundary_i && result.valid;

  always_comb begin
    take_o = '0;
    clear_o = '0;
    take_o[index] = ctl_i.active && take;
    clear_o[index] = ctl_i.active && clear_i;
  end

  eq_estimate_t estimate_taken;
  eq_track_t track_next;

  always_comb begin
    estimate_taken = estimate_q[index];
    track_next = track_q[index];
    if (clear_i) begin
      estimate_taken = '0;
      estimate_taken.echo = EchoSearching;
      track_next = '0;
    end else if (take) begin
      estimate_taken = result.estimate;
      track_next = result.track;
    end
  end

  // estimate window, completing at the channel's next boundary
  logic [ReqChannelW-1:0] req_channel;
  logic [WordW-1:0] req_word;
  logic req_open;
  logic req_absent;
  logic req_unmapped;
  logic req_here;
  logic write_accepted;
  logic rsp_ack_q;
  logic rsp_err_q;
  logic [ApbDataW-1:0] rsp_rdata_q;
  logic [ApbDataW-1:0] read_data;

  assign req_channel = est_req_i.addr[RamAddrW-1:WordW];
  assign req_word = est_req_i.addr[WordW-1:0];
  assign req_open = est_req_i.req && !rsp_ack_q;
  assign req_absent = 32'(req_channel) >= NumChannels;
  assign req_unmapped = 32'(req_word) >= EqEstWords;
  assign req_here = req_open && !req_absent && boundary_i && ctl_i.active
      && (32'(req_channel) == 32'(ctl_i.channel));
  assign write_accepted = req_here && !req_unmapped && est_req_i.we && !write_refused_i;

  always_comb begin
    read_data = '0;
    case (req_word)
      WordGainRe: read_data = ApbDataW'(estimate_taken.gain_re);
      WordGainIm: read_data = ApbDataW'(estimate_taken.gain_im);
      WordDelay: read_data = ApbDataW'(estimate_taken.delay);
      WordAmp: read_data = ApbDataW'(estimate_taken.amp);
      WordState: read_data = ApbDataW'(estimate_taken.echo);
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ack_q   <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ack_q <= req_open && (req_absent || req_here);
      rsp_err_q <= req_open && (req_absent || (req_here && (req_unmapped
          || (est_req_i.we && write_refused_i))));
      if (req_here && !req_unmapped && !est_req_i.we) rsp_rdata_q <= read_data;
      else rsp_rdata_q <= '0;
    end
  end

  assign est_rsp_o = '{ack: rsp_ack_q, err: rsp_err_q, rdata: rsp_rdata_q};

  // estimate after the write
  eq_estimate_t estimate_next;

  always_comb begin
    estimate_next = estimate_taken;
    if (write_accepted) begin
      // an accepted write names a mapped word
      if (req_word == WordGainRe) estimate_next.gain_re = held_gain(est_req_i.wdata);
      if (req_word == WordGainIm) estimate_next.gain_im = held_gain(est_req_i.wdata);
      if (req_word == WordDelay) estimate_next.delay = est_req_i.wdata[EqDelayW-1:0];
      if (req_word == WordAmp) estimate_next.amp = held_amp(est_req_i.wdata);
      if (req_word == WordState) estimate_next.echo = echo_state_e'(est_req_i.wdata[EchoW-1:0]);
    end
  end

  // generation, advanced by a clear or a write
  gen_t gen_next;
  logic form_next;

  assign gen_next  = (clear_i || write_accepted) ? gen_q[index] + 1'b1 : gen_q[index];
  assign form_next = write_accepted || (form_q[index] && !clear_i);

  // request at the block boundary, a Form only while the channel does not adapt
  eq_request_t request;
  logic request_search;

  assign request_search = estimate_next.echo == EchoSearching || estimate_next.echo == EchoNone;

  always_comb begin
    request = '0;
    request.channel = ctl_i.channel;
    request.gen = gen_next;
    request.bank = acc_active_i[index];
    request.estimate = estimate_next;
    request.track = track_next;
    request.step_gain = step_floor(config_i.step_gain);
    request.step_delay = step_floor(config_i.step_delay);
    request.step_ref = step_floor(config_i.step_ref);
    request.threshold = config_i.threshold;
    request.floor = config_i.floor;
    request.lost = (config_i.lost == '0) ? EqLostW'(1) : config_i.lost;
    if (!ctl_i.adapting) request.kind = EqRequestForm;
    else if (request_search) request.kind = EqRequestSearch;
    else request.kind = EqRequestUpdate;
    request.valid = ctl_i.active && block_boundary_i && (ctl_i.adapting || form_next);
  end

  // the request waits two cycles so that the search sums hold the take before the engine reads
  eq_request_t request_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q[0] <= '0;
      request_q[1] <= '0;
    end else begin
      request_q[0] <= request;
      request_q[1] <= request_q[0];
    end
  end

  assign request_o = request_q[1];

  // block event for the sums
  always_comb begin
    block_o = '0;
    block_o.valid = ctl_i.active && (block_boundary_i || clear_i);
    block_o.channel = ctl_i.channel;
    block_o.handover = block_boundary_i;
    block_o.clear = clear_i;
    block_o.search = take ? result.search : EqSearchKeep;
  end

  // per-channel estimate state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_q <= '0;
      requested_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        estimate_q[c] <= '0;
        track_q[c] <= '0;
        gen_q[c] <= '0;
        requested_gen_q[c] <= '0;
      end
    end else if (ctl_i.active && boundary_i) begin
      estimate_q[index] <= estimate_next;
      track_q[index] <= track_next;
      gen_q[index] <= gen_next;
      if (block_boundary_i) begin
        form_q[index] <= 1'b0;
        requested_q[index] <= request.valid;
        requested_gen_q[index] <= request.gen;
      end else begin
        form_q[index] <= form_next;
        if (clear_i) requested_q[index] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      gen_o[c]  = gen_q[c];
      echo_o[c] = estimate_q[c].echo;
    end
  end

  assign write_change_o = write_accepted;
  assign track_start_o  = take && result.track_start;

  // flags of the taken result
  logic [NumChannels-1:0] saturation_q;
  logic [NumChannels-1:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturation_q <= '0;
      limit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        saturation_q[c] <= ctl_i.active && take && result.gain_saturation && index_t'(c) == index;
        limit_q[c] <= ctl_i.active && take && result.delay_limit && index_t'(c) == index;
      end
    end
  end

  assign saturation_o = saturation_q;
  assign limit_o = limit_q;

  // assertions
  logic deadline_due;
  logic result_ready;

  assign deadline_due = ctl_i.active && block_boundary_i && requested_q[index]
      && requested_gen_q[index] == gen_q[index];
  assign result_ready = result.valid && result.gen == gen_q[index];

  `CBM_ASSERT(a_deadline, !deadline_due || result_ready, clk_i, rst_ni)
  `CBM_ASSERT(a_take_at_block_boundary, !(|take_o) || (block_boundary_i && ctl_i.active), clk_i,
              rst_ni)
  `CBM_ASSERT(a_flip_with_gen, !(|take_o) || (result.valid && result.gen == gen_q[index]), clk_i,
              rst_ni)
  `CBM_ASSERT(a_request_at_block_boundary, !request.valid || block_boundary_i, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(
      a_request_outstanding,
      request.valid && requested_q[index] && requested_gen_q[index] == gen_q[index] && !result_ready,
      clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_clear_and_take, clear_i && take, clk_i, rst_ni)
  `CBM_ASSERT(a_ack_with_req, !rsp_ack_q || est_req_i.req, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_rsp_known, est_rsp_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_request_known, request_o.valid, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_flags_known, {saturation_o, limit_o}, clk_i, rst_ni)
  `CBM_COVER(c_take, ctl_i.active && take, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_stale_at_boundary,
                    ctl_i.active && block_due_i && result.valid && result.gen != gen_q[index],
                    clk_i, rst_ni)
  `CBM_COVER(c_track_start, ctl_i.active && take && result.track_start, clk_i, rst_ni)
  `CBM_COVER(c_window_end, ctl_i.active && take && result.search == EqSearchClear, clk_i, rst_ni)
  `CBM_COVER(c_form_request, request.valid && request.kind == EqRequestForm, clk_i, rst_ni)
  `CBM_COVER(c_clear_at_block_boundary, ctl_i.active && block_due_i && clear_i, clk_i, rst_ni)
  `CBM_COVER(c_write_refused, req_here && est_req_i.we && write_refused_i, clk_i, rst_ni)
  `CBM_COVER(c_write_accepted, write_accepted, clk_i, rst_ni)
  `CBM_COVER(c_write_at_block_boundary, write_accepted && block_boundary_i, clk_i, rst_ni)
  `CBM_COVER(c_unmapped, req_here && req_unmapped, clk_i, rst_ni)
  `CBM_COVER(c_gain_word_held,
             write_accepted && (req_word == WordGainRe || req_word == WordGainIm) && held_gain(
             est_req_i.wdata) != est_req_i.wdata[EqGainW-1:0], clk_i, rst_ni)
  `CBM_COVER(c_absent, req_open && req_absent, clk_i, rst_ni)

endmodule
