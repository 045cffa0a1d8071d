module cbm_seq_isolation
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 3,
    parameter int unsigned Observed    = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input bin_pair_t   bins_i         [NumInputs],
    input bin_sample_t sample_even_b_i[NumInputs],
    input bin_sample_t sample_odd_b_i [NumInputs],

    input chan_cfg_t cfg_a_i[NumChannels],
    input chan_cfg_t cfg_b_i[NumChannels],
    input logic [NumChannels-1:0] reset_a_i,
    input logic [NumChannels-1:0] reset_b_i,

    output token_t token_a_o,
    output token_t token_b_o
);

  // copy b sees the same frame grid with its own sample values
  bin_pair_t bins_b[NumInputs];

  for (genvar i = 0; i < NumInputs; i++) begin : g_bins_b
    always_comb begin
      bins_b[i] = bins_i[i];
      bins_b[i].sample_even = sample_even_b_i[i];
      bins_b[i].sample_odd = sample_odd_b_i[i];
    end
  end

  gen_t gen_a[NumChannels];
  gen_t gen_b[NumChannels];

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels)
  ) u_seq_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_i),
      .chan_cfg_i  (cfg_a_i),
      .chan_reset_i(reset_a_i),
      .token_o     (token_a_o),
      .gen_o       (gen_a)
  );

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels)
  ) u_seq_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_b),
      .chan_cfg_i  (cfg_b_i),
      .chan_reset_i(reset_b_i),
      .token_o     (token_b_o),
      .gen_o       (gen_b)
  );

  // the observed channel's own bin, as its capture stage selects it
  chan_cfg_t observed_cfg;
  logic observed_input_ok;
  logic observed_pair;
  bin_sample_t observed_a;
  bin_sample_t observed_b;

  assign observed_cfg = cfg_a_i[Observed];
  assign observed_input_ok = int'(observed_cfg.input_sel) < NumInputs;

  always_comb begin
    observed_pair = 1'b0;
    observed_a = '0;
    observed_b = '0;
    for (int i = 0; i < NumInputs; i++) begin
      if (observed_input_ok && (int'(observed_cfg.input_sel) == i)) begin
        observed_pair = bins_i[i].valid && observed_cfg.enable
            && (bins_i[i].bin_even[BinW-1:1] == observed_cfg.bin[BinW-1:1]);
        observed_a = observed_cfg.bin[0] ? bins_i[i].sample_odd : bins_i[i].sample_even;
        observed_b = observed_cfg.bin[0] ? sample_odd_b_i[i] : sample_even_b_i[i];
      end
    end
  end

  logic same_config;
  logic same_sample;
  logic observed_token;
  logic same_token;
  logic same_gen;

  assign same_config = (cfg_a_i[Observed] == cfg_b_i[Observed])
      && (reset_a_i[Observed] == reset_b_i[Observed]);
  assign same_sample = !observed_pair || (observed_a == observed_b);
  assign observed_token = (int'(token_a_o.channel) == Observed);
  assign same_token = (token_a_o == token_b_o);
  assign same_gen = (gen_a[Observed] == gen_b[Observed]);

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (same_config);
    assume (same_sample);
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (token_a_o.channel == token_b_o.channel);
      assert (!observed_token || same_token);
      assert (same_gen);
    end
  end
`else
  // stimulus rules, checked on the testbench's own inputs
  m_same_config :
  assume property (@(posedge clk_i) disable iff (!rst_ni) same_config);
  m_same_sample :
  assume property (@(posedge clk_i) disable iff (!rst_ni) same_sample);

  a_same_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_a_o.channel == token_b_o.channel)
  else $error("assertion a_same_grid failed");
  a_same_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) observed_token |-> same_token)
  else $error("assertion a_same_token failed");
  a_same_gen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_gen)
  else $error("assertion a_same_gen failed");
`endif

endmodule
