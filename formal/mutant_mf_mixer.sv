module cbm_mutant_mf_mixer
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input token_t token_i,
    input logic [PhaseW-1:0] tune_i[NumChannels],
    input carrier_corr_t corr_i[NumChannels]
);

  mf_token_t token;
  logic [NumChannels-1:0] saturation;

  cbm_mixer #(
      .NumChannels(NumChannels)
  ) u_mixer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .token_i     (token_i),
      .tune_i      (tune_i),
      .corr_i      (corr_i),
      .token_o     (token),
      .saturation_o(saturation)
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
    if (rst_ni && token_i.data_valid) begin
      assume (int'(token_i.channel) < NumChannels);
    end
    if (started) begin
      assert (!token.data_valid || (int'(token.channel) < NumChannels));
    end
  end
`endif

endmodule
