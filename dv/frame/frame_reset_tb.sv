module tb_frame_reset;

  // clean channels, block reset while channel 0 collects the timecode of epoch 4
  tb_frame #(
      .Impair(1'b0),
      .ResetSymbol(1180)
  ) u_tb ();

endmodule
