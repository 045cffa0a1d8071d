// product registered Stages times, which shortens the multiplier only where
// synthesis retimes the stages into it
module cbm_mul_pipe #(
  parameter int unsigned AW = 18,
  parameter int unsigned BW = 18,
  parameter int unsigned Stages = 2,
  parameter bit Signed = 1'b1,
  localparam int unsigned PW = AW + BW
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic valid_i,
  input  logic [AW-1:0] a_i,
  input  logic [BW-1:0] b_i,

  output logic valid_o,
  output logic [PW-1:0] product_o
);

`include "cbm_assert.svh"

  logic [PW-1:0] product;
  logic [PW-1:0] product_q[Stages];
  logic [Stages-1:0] valid_q;

  if (Signed) begin : g_signed
    assign product = PW'($signed(a_i) * $signed(b_i));
  end else begin : g_unsigned
    assign product = PW'(a_i * b_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        product_q[stage] <= '0;
      end
    end else begin
      valid_q[0] <= valid_i;
      product_q[0] <= product;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        product_q[stage] <= product_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign product_o = product_q[Stages-1];

  `CBM_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `CBM_ASSERT(a_product_known, !valid_o || !$isunknown(product_o), clk_i, rst_ni)

  if (Stages < 1) begin : g_stages_check
    $error("cbm_mul_pipe needs at least one stage");
  end

endmodule
