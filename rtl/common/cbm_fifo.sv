// synchronous FIFO in flops, first-word fall-through
module cbm_fifo #(
  parameter int unsigned Depth = 16,
  parameter int unsigned Width = 128,
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic push_i,
  input  logic [Width-1:0] push_data_i,
  output logic full_o,

  input  logic pop_i,
  output logic [Width-1:0] pop_data_o,
  output logic empty_o,

  output logic [CountW-1:0] count_o
);

`include "cbm_assert.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop = pop_i && !empty_o;
  assign full_o = (count_q == CountW'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign pop_data_o = mem_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // storage needs no reset, the pointers qualify it
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  `CBM_ASSERT_NEVER(a_push_full, push_i && full_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_pop_empty, pop_i && empty_o, clk_i, rst_ni)
  `CBM_ASSERT(a_count_range, count_q <= CountW'(Depth), clk_i, rst_ni)
  `CBM_ASSERT(a_data_known, empty_o || !$isunknown(pop_data_o), clk_i, rst_ni)

endmodule
