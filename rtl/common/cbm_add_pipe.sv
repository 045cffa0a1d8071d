// wide sum or difference registered Stages times, which shortens the adder only where
// synthesis retimes the stages into it
module cbm_add_pipe #(
  parameter int unsigned Width = 64,
  parameter int unsigned Stages = 2,
  parameter bit Subtract = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic valid_i,
  input  logic [Width-1:0] a_i,
  input  logic [Width-1:0] b_i,

  output logic valid_o,
  output logic [Width-1:0] sum_o,
  output logic carry_o
);

`include "cbm_assert.svh"

  logic [Width:0] sum;
  logic [Width:0] sum_q[Stages];
  logic [Stages-1:0] valid_q;

  if (Subtract) begin : g_subtract
    assign sum = {1'b0, a_i} - {1'b0, b_i};
  end else begin : g_add
    assign sum = {1'b0, a_i} + {1'b0, b_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        sum_q[stage] <= '0;
      end
    end else begin
      valid_q[0] <= valid_i;
      sum_q[0] <= sum;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        sum_q[stage] <= sum_q[stage-1];
      end
    end
  end

  // carry out, or borrow out when subtracting
  assign valid_o = valid_q[Stages-1];
  assign sum_o = sum_q[Stages-1][Width-1:0];
  assign carry_o = sum_q[Stages-1][Width];

  `CBM_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_sum_known, !valid_o || !$isunknown(sum_o), clk_i, rst_ni)

  if (Stages < 1) begin : g_stages_check
    $error("cbm_add_pipe needs at least one stage");
  end

endmodule
