module cbm_timing
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
  import cbm_timing_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input mf_token_t mf_i,
    input logic [NumChannels-1:0] car_lock_i,

    output interp_token_t interp_next_o,
    output interp_token_t interp_o,

    // equalized stream, in the interpolator's slot timing
    input interp_token_t eq_next_i,
    input interp_token_t eq_i,

    output logic [NumChannels-1:0] sym_lock_o
);

  `include "cbm_assert.svh"

  logic signed [CorrW-1:0] corr[NumChannels];
  logic [NumChannels-1:0] sym_lock;
  timing_header_t step_header;
  timing_header_t s10_header;
  timing_header_t s15_header;
  timing_header_t s16_header;
  logic signed [NormW-1:0] s16_error;
  logic s17_update;
  logic s17_eye_update;
  logic signed [NormW-1:0] s17_error;
  logic signed [NormW-1:0] s17_eye;
  timing_header_t s18_header;
  logic s18_sym_lock;

  // interpolator
  cbm_timing_interp #(
      .NumChannels(NumChannels)
  ) u_interp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .mf_i(mf_i),
      .corr_i(corr),
      .sym_lock_i(sym_lock),
      .step_header_o(step_header),
      .s10_header_o(s10_header),
      .interp_next_o(interp_next_o),
      .interp_o(interp_o)
  );

  // gardner detector and normalization
  cbm_timing_detector #(
      .NumChannels(NumChannels)
  ) u_detector (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s10_header_i(s10_header),
      .interp_next_i(eq_next_i),
      .interp_i(eq_i),
      .sym_lock_i(sym_lock),
      .s15_header_o(s15_header),
      .s16_header_o(s16_header),
      .s16_error_o(s16_error),
      .s17_update_o(s17_update),
      .s17_eye_update_o(s17_eye_update),
      .s17_error_o(s17_error),
      .s17_eye_o(s17_eye)
  );

  // symbol lock
  cbm_timing_lock #(
      .NumChannels(NumChannels)
  ) u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .car_lock_i(car_lock_i),
      .s16_header_i(s16_header),
      .s17_eye_update_i(s17_eye_update),
      .s17_eye_i(s17_eye),
      .sym_lock_o(sym_lock),
      .s18_header_o(s18_header),
      .s18_sym_lock_o(s18_sym_lock)
  );

  // loop filter
  cbm_timing_filter #(
      .NumChannels(NumChannels)
  ) u_filter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .step_header_i(step_header),
      .s15_header_i(s15_header),
      .s16_header_i(s16_header),
      .s16_error_i(s16_error),
      .s17_update_i(s17_update),
      .s17_error_i(s17_error),
      .s18_header_i(s18_header),
      .s18_sym_lock_i(s18_sym_lock),
      .corr_o(corr)
  );

  assign sym_lock_o = sym_lock;

  // assertions
  `CBM_ASSERT(a_slot_spacing, mf_i.slot |=> !mf_i.slot, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_interp_known, interp_o, clk_i, rst_ni)
  `CBM_ASSERT(a_eq_slot_timing,
              eq_i.slot == interp_o.slot && (!eq_i.slot || eq_i.channel == interp_o.channel),
              clk_i, rst_ni)
  `CBM_ASSERT(a_eq_next_slot_timing,
              eq_next_i.slot == interp_next_o.slot && eq_next_i.channel == interp_next_o.channel
                  && eq_next_i.channel_reset == interp_next_o.channel_reset,
              clk_i, rst_ni)
  `CBM_COVER(c_strobe_on_time, interp_o.strobe && interp_o.on_time, clk_i, rst_ni)
  `CBM_COVER(c_strobe_mid, interp_o.strobe && !interp_o.on_time, clk_i, rst_ni)
  `CBM_COVER(c_sym_lock, interp_o.sym_lock, clk_i, rst_ni)

endmodule
