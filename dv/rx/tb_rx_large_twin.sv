`timescale 1ns / 1ps

module tb_rx_large_twin;
  tb_rx #(
      .NumInputs(2),
      .NumChannels(8),
      .Twin(1'b1)
  ) u_tb ();
endmodule
