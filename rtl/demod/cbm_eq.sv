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

    input  ram_req_t tap_req_i,
    output ram_rsp_t tap_rsp_o,

    output interp_token_t eq_next_o,
    output interp_token_t eq_o,
    output eq_state_t state_o[NumChannels],
    output logic [EqSettleW-1:0] settle_count_o[NumChannels],
    output logic [NumChannels-1:0] path_o,
    output logic [NumChannels-1:0] change_o,
    output logic [NumChannels-1:0] saturation_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  typedef logic [IndexW-1:0] index_t;

  eq_ctl_t ctl;
  /* verilator lint_off UNUSEDSIGNAL */
  eq_point_t emit;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_t tap_read_channel;
  logic [$clog2(EqTaps)-1:0] tap_read_tap;
  logic tap_read_im;
  eq_tap_t tap_read_data;
  eq_tap_write_t tap_write;
  logic [EqPulseTerms-1:0][EqPulseW-1:0] pulse[NumChannels];
  logic [EqIsiTerms-1:0][EqPulseW-1:0] isi[NumChannels];
  eq_coef_t [EqTaps-1:0] taps[NumChannels];
  demod_sample_t sample[NumChannels];

  // boundaries, path mode and tap access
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
      .tap_req_i(tap_req_i),
      .tap_rsp_o(tap_rsp_o),
      .tap_read_channel_o(tap_read_channel),
      .tap_read_tap_o(tap_read_tap),
      .tap_read_im_o(tap_read_im),
      .tap_read_data_i(tap_read_data),
      .tap_write_o(tap_write),
      .ctl_o(ctl),
      .pulse_o(pulse),
      .isi_o(isi),
      .state_o(state_o),
      .settle_count_o(settle_count_o),
      .path_o(path_o),
      .change_o(change_o)
  );

  // delay, decisions and regressors
  eq_tag_t tag;
  demod_sample_t x;
  eq_decision_t [EqPairs-1:0] on_list;
  eq_mid_t [EqPairs-1:0] mid_list;
  eq_decision_t [EqPulseTerms-1:0] decisions;
  eq_decision_t regressor;
  logic mid_write;
  channel_t mid_write_channel;
  eq_mid_t mid_write_value;

  cbm_eq_history #(
      .NumChannels(NumChannels)
  ) u_history (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(ctl),
      .interp_next_i(interp_next_i),
      .mid_write_i(mid_write),
      .mid_write_channel_i(mid_write_channel),
      .mid_write_value_i(mid_write_value),
      .emit_o(emit),
      .tag_o(tag),
      .x_o(x),
      .on_list_o(on_list),
      .mid_list_o(mid_list),
      .decisions_o(decisions),
      .regressor_o(regressor)
  );

  // output products, sum, error and amplitude
  eq_tag_t product_tag;
  logic signed [EqMulPW-1:0] product[EqPairs];
  eq_err_t error;
  eq_decision_t [EqPairs-1:0] product_on_list;

  cbm_eq_filter #(
      .NumChannels(NumChannels)
  ) u_filter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(interp_next_i.slot),
      .ctl_i(ctl),
      .tag_i(tag),
      .x_i(x),
      .on_list_i(on_list),
      .mid_list_i(mid_list),
      .decisions_i(decisions),
      .regressor_i(regressor),
      .taps_i(taps),
      .pulse_i(pulse),
      .isi_i(isi),
      .mid_write_o(mid_write),
      .mid_write_channel_o(mid_write_channel),
      .mid_write_value_o(mid_write_value),
      .sample_o(sample),
      .product_tag_o(product_tag),
      .product_o(product),
      .error_o(error),
      .on_list_o(product_on_list)
  );

  // tap store and update
  cbm_eq_taps #(
      .NumChannels(NumChannels)
  ) u_taps (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(ctl),
      .tap_write_i(tap_write),
      .tap_read_channel_i(tap_read_channel),
      .tap_read_tap_i(tap_read_tap),
      .tap_read_im_i(tap_read_im),
      .tap_read_data_o(tap_read_data),
      .product_tag_i(product_tag),
      .product_i(product),
      .error_i(error),
      .on_list_i(product_on_list),
      .taps_o(taps),
      .saturation_o(saturation_o)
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

  // assertions
  `CBM_ASSERT_NEVER(a_strobe_without_slot, eq_o.strobe && !eq_o.slot, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_on_time_without_strobe, eq_o.on_time && !eq_o.strobe, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_spacing, equalized_strobe && strobe_last_q[index_t'(ctl.channel)],
                    clk_i, rst_ni)
  `CBM_ASSERT(a_undelayed_exact, !(ctl.active && !ctl.path) || eq_next_o == interp_next_i, clk_i,
              rst_ni)
  `CBM_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_state_known, path_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_change_known, change_o, clk_i, rst_ni)
  `CBM_COVER(c_equalized_strobe, ctl.active && ctl.path && token.strobe, clk_i, rst_ni)
  `CBM_COVER(c_path_move, ctl.active && ctl.path && !path_o[index_t'(ctl.channel)], clk_i, rst_ni)

endmodule
