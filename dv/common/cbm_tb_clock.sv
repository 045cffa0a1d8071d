module cbm_tb_clock #(
    parameter longint WatchdogCycles = 0,
    parameter bit CountInReset = 1'b1,
    parameter int ResetCycles = 0
) (
    input logic rst_ni,
    output logic clk_o,
    output logic rst_no,
    output longint cycle_o
);

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog = WatchdogCycles;

  always #1 clk = !clk;

  // a +WATCHDOG=N plusarg replaces the bench's limit
  initial void'($value$plusargs("WATCHDOG=%d", watchdog));

  // reset released at the ResetCycles-th rising edge, for benches that take it from here;
  // a bench thread waiting on the event resumes in that edge, ahead of the release
  event released;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    ->released;
  end

  // a limit of zero leaves the bench to bound its own run
  always @(posedge clk) begin
    if (CountInReset || rst_ni) cycle <= cycle + 1;
    if (watchdog != 0 && cycle > watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    end
  end

  assign clk_o   = clk;
  assign rst_no  = rst_n;
  assign cycle_o = cycle;

endmodule
