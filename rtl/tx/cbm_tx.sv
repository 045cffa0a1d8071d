`include "cbm_assert.svh"

module cbm_tx
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 soft_rst_i,
    input  tx_cfg_t              cfg_i,
    input  local_time_t          time_i,
    input  epoch_tick_t          epoch_i,
    input  logic [  PeriodW-1:0] epoch_period_i,
    input  logic                 stepped_i,
    input  logic [JamCountW-1:0] jam_count_i,
    input  logic [          3:0] frame_phase_i,
    input  ram_req_t             ram_req_i,
    output ram_rsp_t             ram_rsp_o,
    output logic [     DacW-1:0] dac_data_o,
    output logic                 tx_on_o,
    output logic [          2:0] state_o,
    output logic                 saturation_o,
    output logic                 record_valid_o,
    output tx_record_t           record_o
);

  // a soft reset or a time step clears the symbol path at once
  logic clear;
  logic frame_busy;
  logic window_busy;
  logic framing;
  logic idle;
  logic take;
  tx_symbol_t symbol;
  tx_base_t base;
  tx_interp_t interp;

  assign clear = soft_rst_i || stepped_i;

  cbm_tx_frame u_frame (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .cfg_i         (cfg_i),
      .epoch_i       (epoch_i),
      .epoch_period_i(epoch_period_i),
      .jam_count_i   (jam_count_i),
      .take_i        (take),
      .symbol_o      (symbol),
      .busy_o        (frame_busy),
      .record_valid_o(record_valid_o),
      .record_o      (record_o)
  );

  cbm_tx_shape u_shape (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .idle_i       (idle),
      .time_i       (time_i),
      .frame_phase_i(frame_phase_i),
      .symbol_i     (symbol),
      .take_o       (take),
      .window_busy_o(window_busy),
      .ram_req_i    (ram_req_i),
      .ram_rsp_o    (ram_rsp_o),
      .base_o       (base)
  );

  cbm_tx_interp u_interp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear),
      .base_i  (base),
      .interp_o(interp)
  );

  cbm_tx_mix u_mix (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_rst_i  (soft_rst_i),
      .clear_i     (clear),
      .tune_i      (cfg_i.tune),
      .gain_i      (cfg_i.gain),
      .interp_i    (interp),
      .dac_data_o  (dac_data_o),
      .tx_on_o     (tx_on_o),
      .saturation_o(saturation_o)
  );

  assign framing = frame_busy || window_busy;
  assign idle = !cfg_i.enable && !framing && !tx_on_o;
  assign state_o = {idle, tx_on_o, framing};

  `CBM_ASSERT(a_idle_quiet, idle |-> !record_valid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_clear_quiet, $past(clear) |-> !tx_on_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_state_known, state_o, clk_i, rst_ni)

endmodule
