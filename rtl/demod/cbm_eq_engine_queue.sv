module cbm_eq_engine_queue
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels,
    localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input eq_request_t request_i,
    input gen_t gen_i[NumChannels],

    input logic pop_i,
    output eq_request_t head_o,
    output logic empty_o,
    output logic head_stale_o,

    input logic done_i,
    input channel_t done_channel_i
);

  `include "cbm_assert.svh"

  logic [$bits(eq_request_t)-1:0] head_bits;
  logic full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumChannels + 1)-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  cbm_fifo #(
      .Depth(NumChannels),
      .Width($bits(eq_request_t))
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(request_i.valid),
      .push_data_i(request_i),
      .full_o(full),
      .pop_i(pop_i),
      .pop_data_o(head_bits),
      .empty_o(empty_o),
      .count_o(count)
  );

  assign head_o = eq_request_t'(head_bits);
  assign head_stale_o = head_o.gen != gen_i[IndexW'(head_o.channel)];

  // assertions
  logic [NumChannels-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (request_i.valid && (IndexW'(request_i.channel) == IndexW'(c))) begin
          pending_q[c] <= 1'b1;
        end else if ((pop_i && head_stale_o && (IndexW'(head_o.channel) == IndexW'(c))) ||
                     (done_i && (done_channel_i == channel_t'(c)))) begin
          pending_q[c] <= 1'b0;
        end
      end
    end
  end

  `CBM_ASSERT_NEVER(a_queue_overflow, request_i.valid && full, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_pop_empty, pop_i && empty_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_request_range, request_i.valid && 32'(request_i.channel) >= NumChannels,
                    clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_two_requests, request_i.valid && pending_q[IndexW'(request_i.channel)],
                    clk_i, rst_ni)
  `CBM_COVER(c_queue_two, 32'(count) >= 2, clk_i, rst_ni)

`ifndef SYNTHESIS
  // every request is served within one pass of the queue
  localparam int unsigned WaitLimit = NumChannels * (EqEngineCycles + 1);
  int unsigned wait_q[NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) wait_q[c] <= 0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        wait_q[c] <= pending_q[c] ? wait_q[c] + 1 : 0;
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_wait
    `CBM_ASSERT_NEVER(a_request_wait, wait_q[c] > WaitLimit, clk_i, rst_ni)
  end
`endif

endmodule
