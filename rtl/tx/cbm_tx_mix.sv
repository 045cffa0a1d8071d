`include "cbm_assert.svh"

module cbm_tx_mix
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
  import cbm_sincos_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        soft_rst_i,
    input  logic                        clear_i,
    input  logic        [   PhaseW-1:0] tune_i,
    input  logic        [  TxGainW-1:0] gain_i,
    input  tx_interp_t                  interp_i,
    output logic        [     DacW-1:0] dac_data_o,
    output logic                        tx_on_o,
    output logic                        saturation_o
);

  localparam int unsigned GainFracW = TxGainW - 2;
  localparam int unsigned GainProductW = TxInterpW + TxGainW + 1;
  localparam int unsigned GainShift = TxInterpFracW + GainFracW - TxScaledFracW;
  localparam int unsigned GainScaledW = GainProductW - GainShift;
  localparam int unsigned CosFracW = SinW - 1;
  localparam int unsigned CarrierProductW = TxScaledW + SinW;
  localparam int unsigned LevelShift = TxScaledFracW + CosFracW - TxDacShift - TxLevelFracW;
  localparam int unsigned LevelCodeW = TxLevelW - TxLevelFracW;
  localparam int unsigned OnDelay = 7;

  localparam logic signed [GainProductW-1:0] GainHalf = GainProductW'(1) <<< (GainShift - 1);
  localparam logic signed [TxScaledW-1:0] ScaledMax = {1'b0, {(TxScaledW - 1) {1'b1}}};
  localparam logic signed [TxScaledW-1:0] ScaledMin = {1'b1, {(TxScaledW - 1) {1'b0}}};
  localparam logic signed [CarrierProductW-1:0] LevelHalf =
      CarrierProductW'(1) <<< (LevelShift - 1);
  localparam logic signed [TxLevelW-1:0] CodeHalf = TxLevelW'(1) <<< (TxLevelFracW - 1);
  localparam logic signed [DacW-1:0] DacMax = {1'b0, {(DacW - 1) {1'b1}}};
  localparam logic signed [DacW-1:0] DacMin = {1'b1, {(DacW - 1) {1'b0}}};
  localparam logic [DacW-1:0] MidScale = {1'b1, {(DacW - 1) {1'b0}}};

  // carrier phase and cosine
  logic [PhaseW-1:0] phase_q;
  logic signed [SinW-1:0] sine;
  logic signed [SinW-1:0] cosine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (soft_rst_i) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + tune_i;
    end
  end

  cbm_sincos u_sincos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_q[PhaseW-1-:SinPhaseW]),
      .sin_o  (sine),
      .cos_o  (cosine)
  );

  // sample times gain
  logic [TxGainW-1:0] gain_q;
  logic gain_valid;
  logic [GainProductW-1:0] gain_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      gain_q <= gain_i;
    end
  end

  // one product stage, so that rounding and matching get a stage each
  cbm_mul_pipe #(
      .AW(TxInterpW),
      .BW(TxGainW + 1),
      .Stages(1),
      .Signed(1'b1)
  ) u_gain_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      (interp_i.sample),
      .b_i      ({1'b0, gain_q}),
      .valid_o  (gain_valid),
      .product_o(gain_product)
  );

  // the table's cosine peaks at 2^17 - 1, so the scaled sample is raised by 2^-17 to match
  logic signed [GainScaledW-1:0] gain_scaled_q;
  logic signed [GainScaledW-1:0] gain_matched;
  logic signed [TxScaledW-1:0] scaled_q;

  assign gain_matched = gain_scaled_q + (gain_scaled_q >>> CosFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_scaled_q <= '0;
    end else begin
      gain_scaled_q <= GainScaledW'((signed'(gain_product) + GainHalf) >>> GainShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else if (gain_matched > GainScaledW'(ScaledMax)) begin
      scaled_q <= ScaledMax;
    end else if (gain_matched < GainScaledW'(ScaledMin)) begin
      scaled_q <= ScaledMin;
    end else begin
      scaled_q <= TxScaledW'(gain_matched);
    end
  end

  // times the carrier
  logic carrier_valid;
  logic [CarrierProductW-1:0] carrier_product;

  cbm_mul_pipe #(
      .AW(TxScaledW),
      .BW(SinW),
      .Stages(2),
      .Signed(1'b1)
  ) u_carrier_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      (scaled_q),
      .b_i      (cosine),
      .valid_o  (carrier_valid),
      .product_o(carrier_product)
  );

  // level in DAC codes with fraction bits, then the code
  logic signed [TxLevelW-1:0] level_full;
  logic signed [TxLevelW-1:0] level_q;
  logic signed [LevelCodeW-1:0] code;
  logic [OnDelay-1:0] on_q;
  logic [DacW-1:0] dac_q;
  logic saturation_q;

  assign level_full = TxLevelW'((signed'(carrier_product) + LevelHalf) >>> LevelShift);
  assign code = LevelCodeW'((level_q + CodeHalf) >>> TxLevelFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      on_q <= '0;
      dac_q <= MidScale;
      saturation_q <= 1'b0;
    end else begin
      level_q <= level_full;
      on_q <= (clear_i || soft_rst_i) ? '0 : {on_q[OnDelay-2:0], interp_i.active};
      saturation_q <= 1'b0;
      if (clear_i || soft_rst_i || !on_q[OnDelay-2]) begin
        dac_q <= MidScale;
      end else if (code > LevelCodeW'(DacMax)) begin
        dac_q <= {1'b1, DacMax[DacW-2:0]};
        saturation_q <= 1'b1;
      end else if (code < LevelCodeW'(DacMin)) begin
        dac_q <= {1'b0, DacMin[DacW-2:0]};
        saturation_q <= 1'b1;
      end else begin
        dac_q <= {~code[DacW-1], code[DacW-2:0]};
      end
    end
  end

  assign dac_data_o = dac_q;
  assign tx_on_o = on_q[OnDelay-1];
  assign saturation_o = saturation_q;

  `CBM_ASSERT(a_products_valid,
              (gain_valid && carrier_valid) || !($past(rst_ni, 1) && $past(rst_ni, 2)), clk_i,
              rst_ni)
  `CBM_ASSERT(a_off_mid_scale, !tx_on_o |-> dac_data_o == MidScale, clk_i, rst_ni)
  `CBM_ASSERT(a_saturation_on, saturation_o |-> tx_on_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_dac_known, {dac_data_o, tx_on_o}, clk_i, rst_ni)

  // the full product fits the level without saturation
  if (CarrierProductW - LevelShift != TxLevelW) begin : g_level_check
    $error("the level width must match the carrier product");
  end

  // unused quadrature output of the shared table
  logic unused_sine;
  assign unused_sine = ^sine;

endmodule
