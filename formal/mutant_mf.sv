module cbm_mutant_mf
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input mf_token_t token_i,
    input chan_cfg_t chan_cfg_i[NumChannels],
    input ram_req_t  ram_req_i
);

  localparam int unsigned HeaderDelay = 6;

  ram_rsp_t ram_rsp_gold;
  ram_rsp_t ram_rsp_gate;
  mf_token_t token_gold;
  mf_token_t token_gate;
  logic [NumChannels-1:0] saturation_gold;
  logic [NumChannels-1:0] saturation_gate;

  // the configuration binds u_gate to the faulted copy
  cbm_mf #(
      .NumChannels(NumChannels)
  ) u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .token_i     (token_i),
      .chan_cfg_i  (chan_cfg_i),
      .ram_req_i   (ram_req_i),
      .ram_rsp_o   (ram_rsp_gold),
      .token_o     (token_gold),
      .saturation_o(saturation_gold)
  );

  cbm_mf #(
      .NumChannels(NumChannels)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .token_i     (token_i),
      .chan_cfg_i  (chan_cfg_i),
      .ram_req_i   (ram_req_i),
      .ram_rsp_o   (ram_rsp_gate),
      .token_o     (token_gate),
      .saturation_o(saturation_gate)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // per-channel lines and coefficients
  logic [NumChannels-1:0] same_channel;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign same_channel[c] = (u_gold.g_chan[c].line_q == u_gate.g_chan[c].line_q)
        && (u_gold.g_chan[c].coef_q == u_gate.g_chan[c].coef_q);
  end

  // The product pipelines are black boxes in both copies. Their outputs are taken equal in
  // both, which holds for pipelines that leave reset together while their inputs are
  // asserted equal below.
  logic [MfUnique-1:0] same_feed;
  logic [MfUnique-1:0] same_tap;

  for (genvar k = 0; k < MfUnique; k++) begin : g_tap
    assign same_feed[k] = (u_gold.operand_q1[k] == u_gate.operand_q1[k])
        && (u_gold.coef_q1[k] == u_gate.coef_q1[k]);
    assign same_tap[k] = (u_gold.pre_re_q1[k] == u_gate.pre_re_q1[k])
        && (u_gold.pre_im_q1[k] == u_gate.pre_im_q1[k]);
  end

  // headers, sums and output stage
  logic same_pipeline;
  logic headers_in_range;

  always_comb begin
    same_pipeline = (u_gold.rsp_q == u_gate.rsp_q)
        && (u_gold.group_q4 == u_gate.group_q4)
        && (u_gold.group_valid_q4 == u_gate.group_valid_q4)
        && (u_gold.total_q5 == u_gate.total_q5)
        && (u_gold.total_valid_q5 == u_gate.total_valid_q5)
        && (u_gold.re_q6 == u_gate.re_q6)
        && (u_gold.re_clip_q6 == u_gate.re_clip_q6)
        && (u_gold.token_q == u_gate.token_q)
        && (u_gold.saturation_q == u_gate.saturation_q);
    for (int i = 0; i < HeaderDelay; i++) begin
      if (u_gold.header_delay_q[i] != u_gate.header_delay_q[i]) begin
        same_pipeline = 1'b0;
      end
    end
  end

  // the input contract, carried by the header delay line
  assign headers_in_range = !u_gold.header_delay_q[0].data_valid
      || (int'(u_gold.header_delay_q[0].channel) < NumChannels);

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (u_gold.product_valid == u_gate.product_valid);
    for (int k = 0; k < MfUnique; k++) begin
      assume (u_gold.product_q3[k] == u_gate.product_q3[k]);
    end

    // every token with data names a present channel
    if (rst_ni && token_i.data_valid) begin
      assume (int'(token_i.channel) < NumChannels);
    end
  end

  // outputs and pipeline inputs, then the invariants that make them inductive
  always_comb begin
    if (started) begin
      assert (ram_rsp_gold == ram_rsp_gate);
      assert (token_gold == token_gate);
      assert (saturation_gold == saturation_gate);
      assert ((u_gold.operand_valid_q1 == u_gate.operand_valid_q1) && (&same_feed));

`ifndef OUTPUTS_ONLY
      assert (&same_channel);
      assert (&same_tap);
      assert (same_pipeline);
      assert (headers_in_range);
`endif
    end
  end
`endif

endmodule

config cbm_mutant_mf_config;
  design work.cbm_mutant_mf;
  default liblist work;
  instance cbm_mutant_mf.u_gate liblist gate work;
endconfig
