module cbm_regs_counter #(
    parameter int unsigned Width = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic inc_i,
    input logic clear_i,
    output logic [Width-1:0] count_o
);

  `include "cbm_assert.svh"

  logic [Width-1:0] count_q;
  logic [Width-1:0] count_d;

  // a clear in the cycle of an increment leaves one count
  always_comb begin
    count_d = count_q;
    if (clear_i) begin
      count_d = Width'(inc_i);
    end else if (inc_i && (count_q != '1)) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  `CBM_ASSERT(a_saturates, (count_q == '1) && inc_i && !clear_i |=> count_q == '1, clk_i, rst_ni)
  `CBM_ASSERT(a_clear_inc, clear_i && inc_i |=> count_q == Width'(1), clk_i, rst_ni)
  `CBM_COVER(c_clear_inc, clear_i && inc_i, clk_i, rst_ni)

endmodule
