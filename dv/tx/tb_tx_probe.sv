package tb_tx_probe_pkg;

  // unrounded output of the output stage, in the cycle it is shown
  longint level_raw;
endpackage

module tb_tx_probe (
    input logic signed [63:0] level_i
);
  always @(level_i) tb_tx_probe_pkg::level_raw = level_i;
endmodule
