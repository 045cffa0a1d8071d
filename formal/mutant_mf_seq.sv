module cbm_mutant_mf_seq
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 1,
    parameter int unsigned NumChannels = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input bin_pair_t bins_i[NumInputs],
    input seq_cfg_t cfg_i[NumChannels],
    input logic [NumChannels-1:0] chan_reset_i
);

  token_t token;
  gen_t gen[NumChannels];

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_i),
      .cfg_i       (cfg_i),
      .chan_reset_i(chan_reset_i),
      .token_o     (token),
      .gen_o       (gen)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    if (started) begin
      assert (!token.data_valid || (int'(token.channel) < NumChannels));
    end
  end
`endif

endmodule
