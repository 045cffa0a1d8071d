module cbm_eq_engine_mul #(
    parameter int unsigned AW = 28,
    parameter int unsigned BW = 36,
    parameter int unsigned Stages = 3,
    parameter int unsigned TagW = 8,
    localparam int unsigned ProductW = AW + BW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input logic [TagW-1:0] tag_i,
    input logic signed [AW-1:0] a0_i,
    input logic signed [BW-1:0] b0_i,
    input logic signed [AW-1:0] a1_i,
    input logic signed [BW-1:0] b1_i,

    output logic valid_o,
    output logic [TagW-1:0] tag_o,
    output logic signed [ProductW-1:0] product0_o,
    output logic signed [ProductW-1:0] product1_o
);

  `include "cbm_assert.svh"

  // operands registered ahead of the multipliers, the tag alongside the product
  logic signed [AW-1:0] a0_q, a1_q;
  logic signed [BW-1:0] b0_q, b1_q;
  logic [TagW-1:0] tag_q[Stages+1];
  logic [Stages:0] valid_q;
  logic valid1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a0_q <= '0;
      b0_q <= '0;
      a1_q <= '0;
      b1_q <= '0;
      valid_q <= '0;
      for (int unsigned stage = 0; stage <= Stages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      a0_q <= a0_i;
      b0_q <= b0_i;
      a1_q <= a1_i;
      b1_q <= b1_i;
      valid_q <= {valid_q[Stages-1:0], valid_i};
      tag_q[0] <= tag_i;
      for (int unsigned stage = 1; stage <= Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  cbm_mul_pipe #(
      .AW(AW),
      .BW(BW),
      .Stages(Stages),
      .Signed(1'b1)
  ) u_mul0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q[0]),
      .a_i(a0_q),
      .b_i(b0_q),
      .valid_o(valid_o),
      .product_o(product0_o)
  );

  cbm_mul_pipe #(
      .AW(AW),
      .BW(BW),
      .Stages(Stages),
      .Signed(1'b1)
  ) u_mul1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q[0]),
      .a_i(a1_q),
      .b_i(b1_q),
      .valid_o(valid1),
      .product_o(product1_o)
  );

  assign tag_o = tag_q[Stages];

  `CBM_ASSERT(a_valid_aligned, valid_o == valid_q[Stages] && valid1 == valid_o, clk_i, rst_ni)

endmodule
