module cbm_tb_clock #(
    parameter longint WatchdogCycles = 0,
    parameter bit CountInReset = 1'b1
) (
    input logic rst_ni,
    output logic clk_o,
    output longint cycle_o
);

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  // a limit of zero leaves the bench to bound its own run
  always @(posedge clk) begin
    if (CountInReset || rst_ni) cycle <= cycle + 1;
    if (WatchdogCycles != 0 && cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  assign clk_o   = clk;
  assign cycle_o = cycle;

endmodule
