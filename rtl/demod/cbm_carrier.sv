module cbm_carrier
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input interp_token_t interp_i,

    // equalized stream, in the same slot timing, and the equalizer state for the tokens
    input interp_token_t eq_i,
    input eq_state_t eq_state_i[NumChannels],

    output symbol_token_t symbol_o,
    output carrier_corr_t corr_o[NumChannels],
    output logic [NumChannels-1:0] lock_loss_o,
    output logic [NumChannels-1:0] car_lock_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned LockLevelW = NormW + 1;

  typedef logic [IndexW-1:0] index_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // pipeline registers, cN valid N cycles after interp_i
  interp_token_t token_q[1:13];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 1; g <= 13; g++) token_q[g] <= '0;
    end else begin
      token_q[1] <= interp_i;
      for (int g = 2; g <= 13; g++) token_q[g] <= token_q[g-1];
    end
  end

  logic   active_c [1:13];
  logic   reset_c  [1:13];
  logic   on_time_c[1:13];
  index_t index_c  [1:13];

  for (genvar g = 1; g <= 13; g++) begin : gen_stage_flags
    assign active_c[g]  = active(token_q[g].slot, token_q[g].channel);
    assign reset_c[g]   = active_c[g] && token_q[g].channel_reset;
    assign on_time_c[g] = active_c[g] && token_q[g].strobe && token_q[g].on_time;
    assign index_c[g]   = index_t'(token_q[g].channel);
  end

  // equalized stream, staged as far as the symbol path reads it
  interp_token_t eq_q[1:5];
  logic eq_active_c[1:5];
  logic eq_reset_c[1:5];
  logic eq_on_time_c[1:5];
  index_t eq_index_c[1:5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 1; g <= 5; g++) eq_q[g] <= '0;
    end else begin
      eq_q[1] <= eq_i;
      for (int g = 2; g <= 5; g++) eq_q[g] <= eq_q[g-1];
    end
  end

  for (genvar g = 1; g <= 5; g++) begin : gen_eq_stage_flags
    assign eq_active_c[g]  = active(eq_q[g].slot, eq_q[g].channel);
    assign eq_reset_c[g]   = eq_active_c[g] && eq_q[g].channel_reset;
    assign eq_on_time_c[g] = eq_active_c[g] && eq_q[g].strobe && eq_q[g].on_time;
    assign eq_index_c[g]   = index_t'(eq_q[g].channel);
  end

  // detectors, normalization and output token
  logic [NumChannels-1:0] car_lock;
  logic c7_update;
  logic signed [NormW-1:0] c7_phase_error;
  logic signed [NormW-1:0] c7_balance;
  logic signed [NormW-1:0] c8_freq_error;
  logic [2*DemodW:0] c4_power;
  logic [2*DemodW:0] c4_power_mean;

  cbm_carrier_detect #(
      .NumChannels(NumChannels),
      .IndexW(IndexW)
  ) u_detect (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .scale_read_i(active(eq_i.slot, eq_i.channel) && !eq_i.channel_reset),
      .scale_index_i(index_t'(eq_i.channel)),
      .token_i(token_q),
      .active_i(active_c),
      .reset_i(reset_c),
      .on_time_i(on_time_c),
      .index_i(index_c),
      .eq_token_i(eq_q),
      .eq_active_i(eq_active_c),
      .eq_reset_i(eq_reset_c),
      .eq_on_time_i(eq_on_time_c),
      .eq_index_i(eq_index_c),
      .eq_state_i(eq_state_i),
      .car_lock_i(car_lock),
      .symbol_o(symbol_o),
      .lock_loss_o(lock_loss_o),
      .update_o(c7_update),
      .phase_error_o(c7_phase_error),
      .balance_o(c7_balance),
      .freq_error_o(c8_freq_error),
      .power_o(c4_power),
      .power_mean_o(c4_power_mean)
  );

  // carrier lock, signal presence, restart and hold
  logic c8_restart;
  logic c8_hold;
  logic c8_car_lock;
  logic signed [LockLevelW-1:0] c8_lock_level;
  logic c8_quarter;

  cbm_carrier_lock #(
      .NumChannels(NumChannels),
      .IndexW(IndexW),
      .NormW(NormW),
      .LockLevelW(LockLevelW)
  ) u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .active_i(active_c),
      .reset_i(reset_c),
      .index_i(index_c),
      .update_i(c7_update),
      .balance_i(c7_balance),
      .power_i(c4_power),
      .power_mean_i(c4_power_mean),
      .car_lock_o(car_lock),
      .restart_o(c8_restart),
      .hold_o(c8_hold),
      .lock_o(c8_car_lock),
      .level_o(c8_lock_level),
      .quarter_o(c8_quarter)
  );

  // loop filter and corrections
  cbm_carrier_loop #(
      .NumChannels(NumChannels),
      .IndexW(IndexW),
      .NormW(NormW),
      .LockLevelW(LockLevelW)
  ) u_loop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .token_i(token_q),
      .active_i(active_c),
      .reset_i(reset_c),
      .index_i(index_c),
      .update_i(c7_update),
      .phase_error_i(c7_phase_error),
      .freq_error_i(c8_freq_error),
      .restart_i(c8_restart),
      .hold_i(c8_hold),
      .car_lock_i(c8_car_lock),
      .lock_level_i(c8_lock_level),
      .quarter_i(c8_quarter),
      .corr_o(corr_o)
  );

  assign car_lock_o = car_lock;

  // assertions
  `CBM_ASSERT(a_slot_spacing, interp_i.slot |=> !interp_i.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_eq_slot_timing,
              eq_i.slot == interp_i.slot && (!eq_i.slot || eq_i.channel == interp_i.channel),
              clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_car_lock_known, car_lock, clk_i, rst_ni)
  `CBM_ASSERT(a_update_on_time, c7_update |-> on_time_c[7], clk_i, rst_ni)

endmodule
