module cbm_seq_isolation
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 3,
    parameter int unsigned Observed    = 0,
    // input whose channelizer may stop in copy b only; NumInputs for none
    parameter int unsigned Stopped     = NumInputs,
    // the stop may come before the first frame has realigned the output frame
    parameter bit          FromReset   = 1'b0,
    // the other inputs may cut a frame too, in both copies
    parameter bit          OtherCut    = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input bin_pair_t   bins_i         [NumInputs],
    input bin_sample_t sample_even_b_i[NumInputs],
    input bin_sample_t sample_odd_b_i [NumInputs],

    input seq_cfg_t cfg_a_i[NumChannels],
    input seq_cfg_t cfg_b_i[NumChannels],
    input logic [NumChannels-1:0] reset_a_i,
    input logic [NumChannels-1:0] reset_b_i,

    input frame_t frame_i,
    input logic [$clog2(FrameCycles)-1:0] frame_phase_i,
    input logic [NumInputs-1:0] run_b_i,

    output token_t token_a_o,
    output token_t token_b_o
);

  localparam bit StopCase = (Stopped < NumInputs);
  localparam int unsigned StopIndex = StopCase ? Stopped : 0;
  localparam int unsigned FramePhaseW = $clog2(FrameCycles);

  // copy b sees the same frame grid with its own sample values, and the stopped
  // input's pairs only while run_b_i is high
  bin_pair_t bins_b[NumInputs];

  for (genvar i = 0; i < NumInputs; i++) begin : g_bins_b
    always_comb begin
      bins_b[i] = bins_i[i];
      bins_b[i].valid = bins_i[i].valid && (run_b_i[i] || (i != Stopped));
      bins_b[i].sample_even = sample_even_b_i[i];
      bins_b[i].sample_odd = sample_odd_b_i[i];
    end
  end

  gen_t gen_a[NumChannels];
  gen_t gen_b[NumChannels];

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_seq_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_i),
      .cfg_i       (cfg_a_i),
      .chan_reset_i(reset_a_i),
      .token_o     (token_a_o),
      .gen_o       (gen_a)
  );

  cbm_seq #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .BinsDelay  (cbm_chz_pkg::ChzOffsetCycles)
  ) u_seq_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bins_i      (bins_b),
      .cfg_i       (cfg_b_i),
      .chan_reset_i(reset_b_i),
      .token_o     (token_b_o),
      .gen_o       (gen_b)
  );

  // the observed channel's own bin, as its capture stage selects it
  seq_cfg_t observed_cfg;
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

  // channelizer contract: every input follows the shared frame counter, both
  // valid inputs show the same pair, and a frame starts only at its first pair,
  // so a stop or soft reset cuts a frame and delivery resumes with a whole one
  frame_t grid_frame_q;
  logic [FramePhaseW-1:0] grid_phase_q;
  logic grid_seen_q;
  logic [NumInputs-1:0] valid_a_q;
  logic [NumInputs-1:0] valid_b_q;
  logic [NumInputs-1:0] valid_a;
  logic [NumInputs-1:0] valid_b;

  for (genvar i = 0; i < NumInputs; i++) begin : g_valid
    assign valid_a[i] = bins_i[i].valid;
    assign valid_b[i] = bins_b[i].valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_frame_q <= '0;
      grid_phase_q <= '0;
      grid_seen_q <= 1'b0;
      valid_a_q <= '0;
      valid_b_q <= '0;
    end else begin
      grid_frame_q <= frame_i;
      grid_phase_q <= frame_phase_i;
      grid_seen_q <= 1'b1;
      valid_a_q <= valid_a;
      valid_b_q <= valid_b;
    end
  end

  logic grid_steps;
  logic pairs_on_grid;
  logic pairs_lockstep;
  logic frames_whole;
  logic contract;

  assign grid_steps = !grid_seen_q || ((frame_phase_i == grid_phase_q + 1'b1)
      && (frame_i == grid_frame_q + FrameW'(grid_phase_q == '1)));

  always_comb begin
    pairs_on_grid = 1'b1;
    pairs_lockstep = 1'b1;
    frames_whole = 1'b1;
    for (int i = 0; i < NumInputs; i++) begin
      if (valid_a[i] && bins_i[i].frame != frame_i) pairs_on_grid = 1'b0;
      if (valid_a[i] && valid_a[0] && bins_i[i].bin_even != bins_i[0].bin_even) begin
        pairs_lockstep = 1'b0;
      end
      if ((valid_a[i] && !valid_a_q[i]) || (valid_b[i] && !valid_b_q[i])) begin
        if (frame_phase_i != '0) frames_whole = 1'b0;
      end
    end
  end

  // the stop waits until both copies have seen a whole frame, unless FromReset is set
  logic stop_allowed;
  logic others_whole;

  assign stop_allowed = FromReset || run_b_i[StopIndex]
      || (u_seq_a.grid_locked_q && u_seq_b.grid_locked_q);

  always_comb begin
    others_whole = 1'b1;
    for (int i = 0; i < NumInputs; i++) begin
      if (i != Stopped && valid_a_q[i] && !valid_a[i] && frame_phase_i != '0) begin
        others_whole = OtherCut;
      end
    end
  end

  assign contract = !StopCase || (grid_steps && pairs_on_grid && pairs_lockstep && frames_whole
      && stop_allowed && others_whole && (int'(observed_cfg.input_sel) != Stopped));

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
    if (rst_ni) begin
      assume (contract);
    end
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
  m_contract :
  assume property (@(posedge clk_i) disable iff (!rst_ni) contract);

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
