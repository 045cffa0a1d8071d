package tb_tx_probe_pkg;
  import cbm_pkg::*;

  // unrounded output of the output stage, in the cycle it is shown
  longint level_raw;
  bit level_seen = 1'b0;
endpackage

module tb_tx_probe (
    input logic clk_i,
    input logic signed [63:0] level_i
);
  always @(level_i) begin
    tb_tx_probe_pkg::level_raw = level_i;
    tb_tx_probe_pkg::level_seen = 1'b1;
  end
endmodule
