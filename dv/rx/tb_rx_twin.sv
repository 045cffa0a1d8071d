`timescale 1ns / 1ps

module tb_rx_twin;
  tb_rx #(
      .NumInputs(1),
      .NumChannels(2),
      .Twin(1'b1)
  ) u_tb ();
endmodule
