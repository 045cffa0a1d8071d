module cbm_eq
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],
    input logic [EqSettleW-1:0] settle_thresh_i,
    input logic [NumChannels-1:0] clear_i,
    input logic [NumChannels-1:0] car_lock_i,
    input logic [NumChannels-1:0] sym_lock_i,

    input interp_token_t interp_next_i,
    // the undelayed stream is interp_next_i registered, as eq_o is eq_next_o
    /* verilator lint_off UNUSEDSIGNAL */
    input interp_token_t interp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  ram_req_t est_req_i,
    output ram_rsp_t est_rsp_o,
    input  ram_req_t table_req_i,
    output ram_rsp_t table_rsp_o,

    output interp_token_t eq_next_o,
    output interp_token_t eq_o,
    output eq_state_t state_o[NumChannels],
    output logic [EqSettleW-1:0] settle_count_o[NumChannels],
    output logic [NumChannels-1:0] path_o,
    output logic [NumChannels-1:0] change_o,
    output logic [NumChannels-1:0] saturation_o,
    output logic [NumChannels-1:0] limit_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  typedef logic [IndexW-1:0] index_t;

  // boundaries, configuration, path mode and settle count
  eq_ctl_t ctl;
  logic boundary;
  logic block_due;
  logic block_boundary;
  logic clear_now;
  eq_config_t config_now;
  logic write_refused;
  logic [NumChannels-1:0] applied_on;
  /* verilator lint_off UNUSEDSIGNAL */
  eq_point_t emit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_change;
  logic track_start;
  logic [NumChannels-1:0] table_change;
  echo_state_e echo[NumChannels];

  cbm_eq_control #(
      .NumChannels(NumChannels)
  ) u_control (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .settle_thresh_i(settle_thresh_i),
      .clear_i(clear_i),
      .car_lock_i(car_lock_i),
      .sym_lock_i(sym_lock_i),
      .interp_next_i(interp_next_i),
      .emit_on_time_i(emit.on_time),
      .write_change_i(write_change),
      .track_start_i(track_start),
      .table_change_i(table_change),
      .echo_i(echo),
      .ctl_o(ctl),
      .boundary_o(boundary),
      .block_due_o(block_due),
      .block_boundary_o(block_boundary),
      .clear_o(clear_now),
      .config_o(config_now),
      .write_refused_o(write_refused),
      .applied_on_o(applied_on),
      .state_o(state_o),
      .settle_count_o(settle_count_o),
      .path_o(path_o),
      .change_o(change_o)
  );

  // estimate, generations, takes and requests
  logic [NumChannels-1:0] acc_active;
  eq_result_t result[NumChannels];
  logic [NumChannels-1:0] take;
  eq_request_t request;
  gen_t gen[NumChannels];
  eq_block_t block;
  logic [NumChannels-1:0] tap_clear;

  cbm_eq_estimate #(
      .NumChannels(NumChannels)
  ) u_estimate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(ctl),
      .boundary_i(boundary),
      .block_due_i(block_due),
      .block_boundary_i(block_boundary),
      .clear_i(clear_now),
      .config_i(config_now),
      .write_refused_i(write_refused),
      .acc_active_i(acc_active),
      .est_req_i(est_req_i),
      .est_rsp_o(est_rsp_o),
      .result_i(result),
      .take_o(take),
      .request_o(request),
      .gen_o(gen),
      .block_o(block),
      .clear_o(tap_clear),
      .write_change_o(write_change),
      .track_start_o(track_start),
      .echo_o(echo),
      .saturation_o(saturation_o),
      .limit_o(limit_o)
  );

  // delay, hold and decisions
  eq_tag_t tag;
  demod_sample_t x;
  eq_window_t window;

  cbm_eq_history #(
      .NumChannels(NumChannels)
  ) u_history (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(ctl),
      .interp_next_i(interp_next_i),
      .emit_o(emit),
      .tag_o(tag),
      .x_o(x),
      .window_o(window)
  );

  // tap store
  channel_t tap_read_channel;
  logic tap_read_phase;
  logic tap_read_im;
  eq_tap_t tap_h[EqLags];
  eq_ref_t tap_f[EqLags];
  logic tap_write;
  channel_t tap_write_channel;
  logic [EqRowIndexW-1:0] tap_write_row;
  eq_coef_t tap_write_h;
  eq_ref_t tap_write_f;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumChannels-1:0] tap_active;
  /* verilator lint_on UNUSEDSIGNAL */

  cbm_eq_taps #(
      .NumChannels(NumChannels)
  ) u_taps (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .take_i(take),
      .clear_i(tap_clear),
      .write_i(tap_write),
      .write_channel_i(tap_write_channel),
      .write_row_i(tap_write_row),
      .write_h_i(tap_write_h),
      .write_f_i(tap_write_f),
      .read_channel_i(tap_read_channel),
      .read_phase_i(tap_read_phase),
      .read_im_i(tap_read_im),
      .read_h_o(tap_h),
      .read_f_o(tap_f),
      .active_o(tap_active)
  );

  // output and error sums, accumulators and search sums
  channel_t acc_channel;
  logic acc_bank;
  logic [EqRowIndexW-1:0] acc_row;
  eq_sum_t acc;
  logic [EqSearchIndexW-1:0] search_row;
  eq_search_sum_t search;
  demod_sample_t sample[NumChannels];

  cbm_eq_sum #(
      .NumChannels(NumChannels)
  ) u_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(interp_next_i.slot),
      .tag_i(tag),
      .x_i(x),
      .window_i(window),
      .block_i(block),
      .tap_channel_o(tap_read_channel),
      .tap_phase_o(tap_read_phase),
      .tap_im_o(tap_read_im),
      .tap_h_i(tap_h),
      .tap_f_i(tap_f),
      .acc_channel_i(acc_channel),
      .acc_bank_i(acc_bank),
      .acc_row_i(acc_row),
      .acc_o(acc),
      .search_row_i(search_row),
      .search_o(search),
      .acc_active_o(acc_active),
      .sample_o(sample)
  );

  // shared block-update engine and pulse table
  cbm_eq_engine #(
      .NumChannels(NumChannels)
  ) u_engine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request),
      .gen_i(gen),
      .acc_channel_o(acc_channel),
      .acc_bank_o(acc_bank),
      .acc_row_o(acc_row),
      .acc_i(acc),
      .search_row_o(search_row),
      .search_i(search),
      .tap_write_o(tap_write),
      .tap_channel_o(tap_write_channel),
      .tap_row_o(tap_write_row),
      .tap_h_o(tap_write_h),
      .tap_f_o(tap_write_f),
      .result_o(result),
      .take_i(take),
      .applied_on_i(applied_on),
      .table_req_i(table_req_i),
      .table_rsp_o(table_rsp_o),
      .table_change_o(table_change)
  );

  // output stream, a per-slot select by the channel's path
  interp_token_t token;

  always_comb begin
    token = interp_next_i;
    if (ctl.active && ctl.path) begin
      token.strobe  = 1'b0;
      token.on_time = 1'b0;
      token.sample  = '0;
      if (ctl.kind == EqUpdate && ctl.output_valid) begin
        token.strobe   = 1'b1;
        token.on_time  = emit.on_time;
        token.position = emit.position;
        token.sample   = sample[index_t'(ctl.channel)];
      end
    end
  end

  interp_token_t eq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) eq_q <= '0;
    else eq_q <= token;
  end

  assign eq_next_o = token;
  assign eq_o = eq_q;

  // strobe spacing per channel on the equalized path
  // the undelayed path passes the interpolator's strobes, which keep their own spacing rules
  logic equalized_strobe;
  logic [NumChannels-1:0] strobe_last_q;

  assign equalized_strobe = ctl.active && ctl.path && token.strobe && !ctl.channel_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_last_q <= '0;
    end else if (ctl.active) begin
      strobe_last_q[index_t'(ctl.channel)] <= equalized_strobe;
    end
  end

  // engine contract seen from the datapath
  logic [NumChannels-1:0] result_pending;
  logic tap_write_stale;
  eq_state_t [NumChannels-1:0] state_packed;
  logic [NumChannels-1:0][EqSettleW-1:0] settle_packed;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      result_pending[c] = result[c].valid;
      state_packed[c]   = state_o[c];
      settle_packed[c]  = settle_count_o[c];
    end
  end

  assign tap_write_stale = tap_write && result_pending[index_t'(tap_write_channel)];

  // assertions
  `CBM_ASSERT_NEVER(a_strobe_without_slot, eq_o.strobe && !eq_o.slot, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_on_time_without_strobe, eq_o.on_time && !eq_o.strobe, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_spacing, equalized_strobe && strobe_last_q[index_t'(ctl.channel)],
                    clk_i, rst_ni)
  `CBM_ASSERT(a_strobe_in_update, !equalized_strobe || ctl.kind == EqUpdate, clk_i, rst_ni)
  `CBM_ASSERT(a_undelayed_exact, !(ctl.active && !ctl.path) || eq_next_o == interp_next_i, clk_i,
              rst_ni)
  `CBM_ASSERT(a_slot_spacing, interp_next_i.slot |=> !interp_next_i.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_take_on_slot, !(|take) || interp_next_i.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_request_range, !request.valid || 32'(request.channel) < NumChannels, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_write_after_result, tap_write_stale, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_path_known, path_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_change_known, change_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_flags_known, {saturation_o, limit_o}, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_rsp_known, {est_rsp_o, table_rsp_o}, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_status_known, {state_packed, settle_packed}, clk_i, rst_ni)
  `CBM_COVER(c_equalized_strobe, ctl.active && ctl.path && token.strobe, clk_i, rst_ni)
  `CBM_COVER(c_path_move, ctl.active && ctl.path && !path_o[index_t'(ctl.channel)], clk_i, rst_ni)

endmodule
