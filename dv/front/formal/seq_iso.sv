module seq_iso
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 2,
    parameter int unsigned Disturbed   = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input bin_pair_t bins_i[NumInputs],
    input seq_cfg_t cfg_a_i[NumChannels],
    input seq_cfg_t cfg_b_i[NumChannels],
    input logic [NumChannels-1:0] reset_a_i,
    input logic [NumChannels-1:0] reset_b_i
);

  token_t token_a;
  token_t token_b;
  gen_t gen_a[NumChannels];
  gen_t gen_b[NumChannels];

  // two sequencers that differ only in one channel's routing and resets
  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_i),
      .cfg_i       (cfg_a_i),
      .chan_reset_i(reset_a_i),
      .token_o     (token_a),
      .gen_o       (gen_a)
  );

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_i),
      .cfg_i       (cfg_b_i),
      .chan_reset_i(reset_b_i),
      .token_o     (token_b),
      .gen_o       (gen_b)
  );

  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (c != Disturbed) begin
        assume (cfg_a_i[c].enable == cfg_b_i[c].enable);
        assume (cfg_a_i[c].input_sel == cfg_b_i[c].input_sel);
        assume (cfg_a_i[c].bin == cfg_b_i[c].bin);
        assume (reset_a_i[c] == reset_b_i[c]);
      end
    end
  end

  // every other channel's tokens and generation match bit for bit
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      assert (token_a.channel == token_b.channel);
      if (int'(token_a.channel) != Disturbed) begin
        assert (token_a == token_b);
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (c != Disturbed) begin
          assert (gen_a[c] == gen_b[c]);
        end
      end
    end
  end

endmodule
