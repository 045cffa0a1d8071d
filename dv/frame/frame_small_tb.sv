module tb_frame_small;

  // the small build's two channels
  tb_frame #(
      .NumChannels(2),
      .Active(2)
  ) u_tb ();

endmodule
