module cbm_fifo_order #(
    parameter  int unsigned Depth  = 8,
    parameter  int unsigned Width  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_i,
    input logic [Width-1:0] push_data_i,
    input logic pop_i,
    input logic track_i,

    output logic full_o,
    output logic empty_o
);

  logic [ Width-1:0] pop_data;
  logic [CountW-1:0] count;

  cbm_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .full_o     (full_o),
      .pop_i      (pop_i),
      .pop_data_o (pop_data),
      .empty_o    (empty_o),
      .count_o    (count)
  );

  // reference count and one tracked entry, picked by track_i at its push
  logic [CountW-1:0] model_count_q;
  logic tracked_q;
  logic [Width-1:0] tracked_data_q;
  logic [CountW-1:0] ahead_q;
  logic push;
  logic pop;
  logic tracked_out;

  assign push = push_i && !full_o;
  assign pop = pop_i && !empty_o;
  assign tracked_out = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountW'(push) - CountW'(pop);
      if (tracked_q) begin
        if (tracked_out) begin
          tracked_q <= 1'b0;
        end else if (pop) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (push && track_i) begin
        tracked_q <= 1'b1;
        tracked_data_q <= push_data_i;
        ahead_q <= model_count_q - CountW'(pop);
      end
    end
  end

  logic count_ok;
  logic flags_ok;

  assign count_ok = (count == model_count_q);
  assign flags_ok = (empty_o == (model_count_q == '0)) && (full_o == (model_count_q == CountW'(Depth)));

`ifdef FORMAL
  logic order_ok;
  logic inside_ok;

  assign order_ok  = !tracked_out || (pop_data == tracked_data_q);
  assign inside_ok = !tracked_q || (ahead_q < model_count_q);

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (!(push_i && full_o));
    assume (!(pop_i && empty_o));
  end

  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      assert (count_ok);
      assert (flags_ok);
      assert (order_ok);
      assert (inside_ok);
    end
  end
`else
  // the FIFO's own contract, checked on the testbench's inputs
  m_no_push_full :
  assume property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !push_i);
  m_no_pop_empty :
  assume property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !pop_i);

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok)
  else $error("assertion a_count failed");
  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_ok)
  else $error("assertion a_flags failed");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_out |-> pop_data == tracked_data_q)
  else $error("assertion a_order failed");
  a_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_q |-> ahead_q < model_count_q)
  else $error("assertion a_inside failed");
`endif

endmodule
