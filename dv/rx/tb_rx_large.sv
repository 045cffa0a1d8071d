`timescale 1ns / 1ps

module tb_rx_large;
  tb_rx #(
      .NumInputs  (2),
      .NumChannels(8)
  ) u_tb ();
endmodule
