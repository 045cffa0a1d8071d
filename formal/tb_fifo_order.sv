module tb_fifo_order;

  localparam int unsigned Width = 4;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // one checker per depth, each with its own queue model and stimulus
  for (genvar k = 0; k < 2; k++) begin : g_depth
    localparam int unsigned Depth = (k == 0) ? 8 : 5;

    logic push;
    logic [Width-1:0] push_data;
    logic pop;
    logic track;
    logic full;
    logic empty;
    logic [Width-1:0] expected[$];
    int unsigned fills = 0;

    cbm_fifo_order #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .push_i     (push),
        .push_data_i(push_data),
        .pop_i      (pop),
        .track_i    (track),
        .full_o     (full),
        .empty_o    (empty)
    );

    // bursts of pushes and pops so that the FIFO fills and drains
    always @(negedge clk) begin
      int unsigned bias;
      bias = ($time / 2000) % 2 == 0 ? 3 : 1;
      push <= rst_n && !full && ($urandom_range(0, 3) < bias);
      pop <= rst_n && !empty && ($urandom_range(0, 3) >= bias);
      push_data <= Width'($urandom);
      track <= ($urandom_range(0, 3) == 0);
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        expected.delete();
      end else begin
        if (pop) begin
          if (expected.size() == 0) begin
            failed++;
            $error("depth %0d: pop from an empty model", Depth);
          end else if (u_dut.pop_data !== expected[0]) begin
            failed++;
            $error("depth %0d: popped %h, expected %h", Depth, u_dut.pop_data, expected[0]);
            void'(expected.pop_front());
          end else begin
            passed++;
            void'(expected.pop_front());
          end
        end
        if (push) expected.push_back(push_data);
        if (full) fills++;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);

    if (g_depth[0].fills == 0 || g_depth[1].fills == 0) begin
      failed++;
      $error("a FIFO never filled");
    end
    $display("full cycles %0d and %0d", g_depth[0].fills, g_depth[1].fills);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FIFO order check failed");
    $finish;
  end

endmodule
