module tb_eq_8;
  tb_eq #(.NumChannels(8)) u_tb ();
endmodule
