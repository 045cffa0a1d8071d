module cbm_eq_engine_form
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned ProductW = 72,
    parameter int unsigned FineW = 35,
    localparam int unsigned RowW = EqRowIndexW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ref_i,
    input logic interp_i,
    input logic tap_i,
    input logic [RowW-1:0] row_i,
    input logic used_i,
    input logic used_second_i,
    input logic signed [EqTableValueW-1:0] value_i,
    input logic signed [EqTableValueW-1:0] value_second_i,
    // the engine's products are known to be narrower than a full product
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [ProductW-1:0] product0_i,
    input logic signed [ProductW-1:0] product1_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic fine_pair_i,
    input logic fine_second_i,
    output logic signed [FineW-1:0] fine_o,
    output logic fine_used_o,

    output logic tap_write_o,
    output logic [RowW-1:0] tap_row_o,
    output eq_coef_t tap_h_o,
    output eq_ref_t tap_f_o,
    output logic last_o
);

  `include "cbm_assert.svh"

  localparam int unsigned FineFracW = EqDelayFracW + EqTableSlopeFracW;
  localparam int unsigned FineShift = FineFracW - EqTableValueFracW;
  localparam int unsigned RefShift = EqAmpFracW + EqTableValueFracW - EqRefFracW;
  localparam int unsigned RefSumW = EqAmpW + EqTableValueW;
  localparam int unsigned TapShift = EqGainFracW + FineFracW - EqTapFracW;
  localparam int unsigned TapSumW = EqGainW + FineW;

  typedef logic signed [FineW-1:0] fine_t;

  // reference rows, A g rounded to nearest, ties up
  logic signed [RefSumW-1:0] ref_sum;
  logic signed [RefSumW:0] ref_rounded;
  eq_ref_t ref_value;
  eq_ref_t ref_q[EqRows];

  assign ref_sum = RefSumW'(product0_i);
  assign ref_rounded = ((RefSumW + 1)'(ref_sum) + (RefSumW + 1)'(2 ** (RefShift - 1))) >>> RefShift;

  always_comb begin
    if (ref_rounded > (RefSumW + 1)'((2 ** (EqRefW - 1)) - 1)) begin
      ref_value = eq_ref_t'((2 ** (EqRefW - 1)) - 1);
    end else if (ref_rounded < -(RefSumW + 1)'(2 ** (EqRefW - 1))) begin
      ref_value = eq_ref_t'(-(2 ** (EqRefW - 1)));
    end else begin
      ref_value = eq_ref_t'(ref_rounded);
    end
  end

  // pulse at the tap's argument, exact, for two pairs in flight
  fine_t fine_q[2][2];
  logic fine_used_q[2][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < EqRows; row++) begin
        ref_q[row] <= '0;
      end
      for (int unsigned pair = 0; pair < 2; pair++) begin
        fine_q[pair][0] <= '0;
        fine_q[pair][1] <= '0;
        fine_used_q[pair][0] <= 1'b0;
        fine_used_q[pair][1] <= 1'b0;
      end
    end else begin
      if (ref_i) begin
        ref_q[row_i] <= ref_value;
      end
      if (interp_i) begin
        fine_q[row_i[1]][0] <= (fine_t'(value_i) <<< FineShift) + fine_t'(product0_i);
        fine_q[row_i[1]][1] <= (fine_t'(value_second_i) <<< FineShift) + fine_t'(product1_i);
        fine_used_q[row_i[1]][0] <= used_i;
        fine_used_q[row_i[1]][1] <= used_second_i;
      end
    end
  end

  assign fine_o = fine_q[fine_pair_i][fine_second_i];
  assign fine_used_o = fine_used_q[fine_pair_i][fine_second_i];

  // echo taps, a g rounded to nearest, ties up, and held to the tap range
  logic signed [TapSumW:0] tap_re_rounded, tap_im_rounded;
  eq_coef_t tap_value;

  assign tap_re_rounded =
      ((TapSumW + 1)'(TapSumW'(product0_i)) + (TapSumW + 1)'(2 ** (TapShift - 1))) >>> TapShift;
  assign tap_im_rounded =
      ((TapSumW + 1)'(TapSumW'(product1_i)) + (TapSumW + 1)'(2 ** (TapShift - 1))) >>> TapShift;

  always_comb begin
    if (tap_re_rounded > (TapSumW + 1)'((2 ** (EqTapW - 1)) - 1)) begin
      tap_value.re = eq_tap_t'((2 ** (EqTapW - 1)) - 1);
    end else if (tap_re_rounded < -(TapSumW + 1)'(2 ** (EqTapW - 1))) begin
      tap_value.re = eq_tap_t'(-(2 ** (EqTapW - 1)));
    end else begin
      tap_value.re = eq_tap_t'(tap_re_rounded);
    end
    if (tap_im_rounded > (TapSumW + 1)'((2 ** (EqTapW - 1)) - 1)) begin
      tap_value.im = eq_tap_t'((2 ** (EqTapW - 1)) - 1);
    end else if (tap_im_rounded < -(TapSumW + 1)'(2 ** (EqTapW - 1))) begin
      tap_value.im = eq_tap_t'(-(2 ** (EqTapW - 1)));
    end else begin
      tap_value.im = eq_tap_t'(tap_im_rounded);
    end
    if (!used_i) begin
      tap_value = '0;
    end
  end

  // tap store write
  logic tap_write_q;
  logic [RowW-1:0] tap_row_q;
  eq_coef_t tap_h_q;
  eq_ref_t tap_f_q;
  logic last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_write_q <= 1'b0;
      tap_row_q <= '0;
      tap_h_q <= '0;
      tap_f_q <= '0;
      last_q <= 1'b0;
    end else begin
      tap_write_q <= tap_i;
      last_q <= tap_i && (32'(row_i) == EqRows - 1);
      if (tap_i) begin
        tap_row_q <= row_i;
        tap_h_q   <= tap_value;
        tap_f_q   <= (32'(row_i) < EqRows) ? ref_q[row_i] : '0;
      end
    end
  end

  assign tap_write_o = tap_write_q;
  assign tap_row_o = tap_row_q;
  assign tap_h_o = tap_h_q;
  assign tap_f_o = tap_f_q;
  assign last_o = last_q;

  // assertions
  `CBM_ASSERT(a_one_kind, $onehot0({ref_i, interp_i, tap_i}), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_row_range, (ref_i || tap_i) && 32'(row_i) >= EqRows, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_interp_odd_row, interp_i && row_i[0], clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_fine_range, interp_i && (ProductW'(fine_t'(product0_i)) != product0_i),
                    clk_i, rst_ni)

endmodule
