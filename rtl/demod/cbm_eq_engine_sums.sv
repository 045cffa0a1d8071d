module cbm_eq_engine_sums #(
    parameter int unsigned ProductW = 72,
    parameter int unsigned GradW = 55,
    parameter int unsigned CorrW = 49,
    parameter int unsigned DelayProductW = 65,
    parameter int unsigned GainPowerW = 56
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic gain_power_i,
    input logic amp_power_i,
    input logic point_re_i,
    input logic point_im_i,
    input logic grid_i,
    input logic delay_i,
    input logic correction_i,
    input logic correction_last_i,
    input logic used_i,
    input logic negative_i,
    // the engine's products are known to be narrower than a full product
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [ProductW-1:0] product0_i,
    input logic signed [ProductW-1:0] product1_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic signed [GradW-1:0] value_sum_re_o,
    output logic signed [GradW-1:0] value_sum_im_o,
    output logic signed [GradW-1:0] ahead_sum_re_o,
    output logic signed [GradW-1:0] ahead_sum_im_o,
    output logic signed [GradW-1:0] behind_sum_re_o,
    output logic signed [GradW-1:0] behind_sum_im_o,
    output logic signed [GradW-1:0] amp_gradient_o,
    output logic signed [CorrW-1:0] correction_re_o,
    output logic signed [CorrW-1:0] correction_im_o,
    output logic signed [DelayProductW-1:0] delay_product_o,
    output logic [GainPowerW-1:0] gain_power_o,
    output logic [GainPowerW-1:0] amp_power_o,
    output logic power_valid_o,
    output logic delay_valid_o,
    output logic correction_valid_o
);

  `include "cbm_assert.svh"

  typedef logic signed [GradW-1:0] grad_t;

  grad_t value_sum_re_q, value_sum_im_q;
  grad_t ahead_sum_re_q, ahead_sum_im_q, behind_sum_re_q, behind_sum_im_q;
  grad_t amp_gradient_q;
  logic signed [CorrW-1:0] correction_re_q, correction_im_q;
  logic signed [DelayProductW-1:0] delay_product_q;
  logic [GainPowerW-1:0] gain_power_q, amp_power_q;
  logic power_valid_q, delay_valid_q, correction_valid_q;
  grad_t product0, product1;

  assign product0 = grad_t'(product0_i);
  assign product1 = grad_t'(product1_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_sum_re_q <= '0;
      value_sum_im_q <= '0;
      ahead_sum_re_q <= '0;
      ahead_sum_im_q <= '0;
      behind_sum_re_q <= '0;
      behind_sum_im_q <= '0;
      amp_gradient_q <= '0;
      correction_re_q <= '0;
      correction_im_q <= '0;
      delay_product_q <= '0;
      gain_power_q <= '0;
      amp_power_q <= '0;
      power_valid_q <= 1'b0;
      delay_valid_q <= 1'b0;
      correction_valid_q <= 1'b0;
    end else begin
      power_valid_q <= amp_power_i;
      delay_valid_q <= delay_i;
      correction_valid_q <= correction_last_i;
      if (clear_i) begin
        value_sum_re_q  <= '0;
        value_sum_im_q  <= '0;
        ahead_sum_re_q  <= '0;
        ahead_sum_im_q  <= '0;
        behind_sum_re_q <= '0;
        behind_sum_im_q <= '0;
        amp_gradient_q  <= '0;
        correction_re_q <= '0;
        correction_im_q <= '0;
      end else begin
        if (gain_power_i) begin
          gain_power_q <= GainPowerW'(product0_i) + GainPowerW'(product1_i);
        end
        if (amp_power_i) begin
          amp_power_q <= GainPowerW'(product0_i);
        end

        // point rows, the slope split by the side of zero
        if (point_re_i && used_i) begin
          value_sum_re_q <= value_sum_re_q + product0;
          if (negative_i) behind_sum_re_q <= behind_sum_re_q + product1;
          else ahead_sum_re_q <= ahead_sum_re_q + product1;
        end
        if (point_im_i && used_i) begin
          value_sum_im_q <= value_sum_im_q + product0;
          if (negative_i) behind_sum_im_q <= behind_sum_im_q + product1;
          else ahead_sum_im_q <= ahead_sum_im_q + product1;
        end

        // grid rows
        if (grid_i) begin
          amp_gradient_q <= amp_gradient_q + product0;
        end

        // delay product and the gain's correction
        if (delay_i) begin
          delay_product_q <= DelayProductW'(product0_i) + DelayProductW'(product1_i);
        end
        if (correction_i) begin
          correction_re_q <= correction_re_q + CorrW'(product0_i);
          correction_im_q <= correction_im_q + CorrW'(product1_i);
        end
      end
    end
  end

  assign value_sum_re_o = value_sum_re_q;
  assign value_sum_im_o = value_sum_im_q;
  assign ahead_sum_re_o = ahead_sum_re_q;
  assign ahead_sum_im_o = ahead_sum_im_q;
  assign behind_sum_re_o = behind_sum_re_q;
  assign behind_sum_im_o = behind_sum_im_q;
  assign amp_gradient_o = amp_gradient_q;
  assign correction_re_o = correction_re_q;
  assign correction_im_o = correction_im_q;
  assign delay_product_o = delay_product_q;
  assign gain_power_o = gain_power_q;
  assign amp_power_o = amp_power_q;
  assign power_valid_o = power_valid_q;
  assign delay_valid_o = delay_valid_q;
  assign correction_valid_o = correction_valid_q;

  // assertions
  logic [7:0] kinds;

  assign kinds = {
    gain_power_i, amp_power_i, point_re_i, point_im_i, grid_i, delay_i, correction_i, clear_i
  };

  `CBM_ASSERT(a_one_kind, $onehot0(kinds), clk_i, rst_ni)
  `CBM_ASSERT(a_last_is_correction, correction_last_i |-> correction_i, clk_i, rst_ni)
  logic products_fit;

  assign products_fit = (ProductW'(product0) == product0_i) && (ProductW'(product1) == product1_i);

  `CBM_ASSERT_NEVER(a_point_product_range, (point_re_i || point_im_i) && !products_fit, clk_i,
                    rst_ni)

endmodule
