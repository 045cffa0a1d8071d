module cbm_timing_interp
  import cbm_pkg::*;
  import cbm_timing_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input mf_token_t mf_i,

    input logic signed [CorrW-1:0] corr_i[NumChannels],
    input logic [NumChannels-1:0] sym_lock_i,

    output timing_header_t step_header_o,
    output timing_header_t s10_header_o,
    output interp_token_t interp_next_o,
    output interp_token_t interp_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SampleW = DemodW;
  localparam int unsigned CountW = 5;
  localparam int unsigned StepW = IntervalW + 1;
  localparam logic [StepW-1:0] StepMin = StepW'(1) << MuW;
  localparam logic [StepW-1:0] StepMax = StepW'(17) << MuW;
  localparam int unsigned CoefW = 23;
  localparam int unsigned GuardW = 4;
  localparam int unsigned HornerW = CoefW + GuardW + 1;
  localparam int unsigned MuMulW = 16;
  localparam int unsigned MuSignedW = MuMulW + 1;
  localparam int unsigned ProductW = HornerW + MuSignedW;
  localparam int unsigned SixthW = 18;
  localparam logic signed [SixthW-1:0] Sixth = 18'sd43691;
  localparam int unsigned SixthShift = 18 + GuardW;
  localparam int unsigned CoefProductW = CoefW + MuSignedW;
  localparam int unsigned HornerSumW = ProductW + 1;
  localparam int unsigned SixthProductW = HornerW + SixthW;

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    logic channel_reset;
    gen_t gen;
    logic data_valid;
    frame_t frame;
  } header_t;

  function automatic sample_t sat_sample(input logic signed [63:0] v);
    if (v > 64'sd131071) return 18'sh1ffff;
    if (v < -64'sd131072) return 18'sh20000;
    return v[SampleW-1:0];
  endfunction

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // per-channel state
  logic [CountW-1:0] count_q[NumChannels];
  logic [MuW-1:0] mu_q[NumChannels];
  logic on_time_next_q[NumChannels];
  demod_sample_t [2:0] history_q[NumChannels];

  // pipeline registers, sN valid N cycles after mf_i
  header_t header_q[1:10];
  logic strobe_q[3:10];
  logic on_time_q[3:10];
  logic [MuW-1:0] mu_pipe_q[3:10];

  demod_sample_t s1_sample_q;
  logic [StepW-1:0] s2_step_q;
  demod_sample_t s2_sample_q;
  logic signed [MuSignedW-1:0] s2_mu_signed;
  logic signed [CoefW-1:0] s3_c1_q;
  logic signed [CoefW-1:0] s3_c2_q;
  logic signed [CoefW-1:0] s3_c3_q;
  sample_t s3_x0_q;
  logic signed [MuSignedW-1:0] s3_mu_q;
  logic signed [CoefW-1:0] s3_spare_c1_q;
  logic signed [CoefW-1:0] s3_spare_c2_q;
  logic signed [CoefW-1:0] s3_spare_c3_q;
  sample_t s3_spare_x0_q;
  logic signed [MuSignedW-1:0] s3_spare_mu_q;
  logic signed [CoefW-1:0] s4_c1_q;
  logic signed [CoefW-1:0] s4_c2_q;
  logic signed [CoefProductW-1:0] s4_m3_q;
  sample_t s4_x0_q;
  logic signed [MuSignedW-1:0] s4_mu_q;
  logic signed [CoefW-1:0] s5_c1_q;
  logic signed [HornerW-1:0] s5_h2_q;
  sample_t s5_x0_q;
  logic signed [MuSignedW-1:0] s5_mu_q;
  logic signed [CoefW-1:0] s6_c1_q;
  logic signed [ProductW-1:0] s6_m2_q;
  sample_t s6_x0_q;
  logic signed [MuSignedW-1:0] s6_mu_q;
  logic signed [HornerW-1:0] s7_h1_q;
  sample_t s7_x0_q;
  logic signed [MuSignedW-1:0] s7_mu_q;
  logic signed [ProductW-1:0] s8_m1_q;
  sample_t s8_x0_q;
  logic signed [SixthProductW-1:0] s9_scaled_q;
  sample_t s9_x0_q;
  sample_t s10_re_q;
  frame_t s10_frame_q;
  interp_token_t s11_q;

  // input register
  header_t mf_header;
  assign mf_header = '{
          slot: mf_i.slot,
          channel: mf_i.channel,
          channel_reset: mf_i.channel_reset,
          gen: mf_i.gen,
          data_valid: mf_i.data_valid,
          frame: mf_i.frame
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_sample_q <= '0;
    else s1_sample_q <= mf_i.sample;
  end

  assign step_header_o = '{
          slot: header_q[1].slot,
          channel: header_q[1].channel,
          channel_reset: header_q[1].channel_reset,
          gen: header_q[1].gen
      };

  // step from nominal interval and loop correction
  logic s1_active;
  logic s1_reset;
  index_t s1_index;
  logic signed [CorrW-1:0] s1_corr;
  logic signed [StepW+1:0] s1_step_raw;
  logic [StepW-1:0] s1_step;

  assign s1_active = active(header_q[1].slot, header_q[1].channel);
  assign s1_reset = s1_active && header_q[1].channel_reset;
  assign s1_index = index_t'(header_q[1].channel);
  assign s1_corr = s1_reset ? '0 : corr_i[s1_index];
  assign s1_step_raw = (StepW + 2)'($signed(
      {1'b0, cfg_i[s1_index].interval}
  )) + (StepW + 2)'(s1_corr >>> (CorrFracW - MuW));

  always_comb begin
    if (s1_step_raw < $signed({2'b0, StepMin})) s1_step = StepMin;
    else if (s1_step_raw > $signed({2'b0, StepMax})) s1_step = StepMax;
    else s1_step = s1_step_raw[StepW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_step_q   <= StepMin;
      s2_sample_q <= '0;
    end else begin
      s2_step_q   <= s1_step;
      s2_sample_q <= s1_sample_q;
    end
  end

  // interpolant schedule
  logic s2_active;
  logic s2_reset;
  logic s2_data;
  index_t s2_index;
  logic [CountW-1:0] s2_count;
  logic [MuW-1:0] s2_mu;
  logic s2_on_time;
  demod_sample_t [2:0] s2_history;
  logic s2_strobe;
  logic [StepW:0] s2_sum;

  assign s2_active = active(header_q[2].slot, header_q[2].channel);
  assign s2_reset = s2_active && header_q[2].channel_reset;
  assign s2_index = index_t'(header_q[2].channel);
  assign s2_data = s2_active && header_q[2].data_valid && cfg_i[s2_index].enable;
  assign s2_count = s2_reset ? '0 : count_q[s2_index];
  assign s2_mu = s2_reset ? '0 : mu_q[s2_index];
  assign s2_on_time = s2_reset ? 1'b1 : on_time_next_q[s2_index];
  assign s2_history = s2_reset ? '0 : history_q[s2_index];
  assign s2_strobe = s2_data && (s2_count == '0);
  assign s2_sum = (StepW + 1)'(s2_mu) + (StepW + 1)'(s2_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        count_q[c] <= '0;
        mu_q[c] <= '0;
        on_time_next_q[c] <= 1'b1;
        history_q[c] <= '0;
      end
    end else if (s2_active) begin
      if (s2_strobe) begin
        count_q[s2_index] <= CountW'(s2_sum[StepW:MuW] - 1'b1);
        mu_q[s2_index] <= s2_sum[MuW-1:0];
        on_time_next_q[s2_index] <= !s2_on_time;
      end else begin
        count_q[s2_index] <= (s2_data && !s2_reset) ? s2_count - 1'b1 : s2_count;
        mu_q[s2_index] <= s2_mu;
        on_time_next_q[s2_index] <= s2_on_time;
      end
      if (s2_data) history_q[s2_index] <= {s2_history[1:0], s2_sample_q};
      else history_q[s2_index] <= s2_history;
    end
  end

  // farrow coefficients, scaled by six
  sample_t s2_x[2][4];
  logic signed [CoefW-1:0] s2_c1[2];
  logic signed [CoefW-1:0] s2_c2[2];
  logic signed [CoefW-1:0] s2_c3[2];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      s2_x[0][k] = s2_history[2-k].re;
      s2_x[1][k] = s2_history[2-k].im;
    end
    s2_x[0][3] = s2_sample_q.re;
    s2_x[1][3] = s2_sample_q.im;
    for (int p = 0; p < 2; p++) begin
      s2_c3[p] = -CoefW'(s2_x[p][0]) + CoefW'(3) * CoefW'(s2_x[p][1]) - CoefW'(3) * CoefW'(s2_x[p][2])
          + CoefW'(s2_x[p][3]);
      s2_c2[p] = CoefW'(3) * CoefW'(s2_x[p][0]) - CoefW'(6) * CoefW'(s2_x[p][1]) + CoefW'(3) * CoefW'(s2_x[p][2]);
      s2_c1[p] = -CoefW'(2) * CoefW'(s2_x[p][0]) - CoefW'(3) * CoefW'(s2_x[p][1]) + CoefW'(6) * CoefW'(s2_x[p][2])
          - CoefW'(s2_x[p][3]);
    end
  end

  // horner steps in mu
  // The real part enters the chain in the slot's first cycle and the imaginary part in
  // its second, so that both share every multiplier. The imaginary part's coefficients
  // wait a cycle in the spare registers.
  assign s2_mu_signed = $signed({1'b0, s2_mu[MuW-1-:MuMulW]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_c1_q <= '0;
      s3_c2_q <= '0;
      s3_c3_q <= '0;
      s3_x0_q <= '0;
      s3_mu_q <= '0;
      s3_spare_c1_q <= '0;
      s3_spare_c2_q <= '0;
      s3_spare_c3_q <= '0;
      s3_spare_x0_q <= '0;
      s3_spare_mu_q <= '0;
      s4_c1_q <= '0;
      s4_c2_q <= '0;
      s4_m3_q <= '0;
      s4_x0_q <= '0;
      s4_mu_q <= '0;
      s5_c1_q <= '0;
      s5_h2_q <= '0;
      s5_x0_q <= '0;
      s5_mu_q <= '0;
      s6_c1_q <= '0;
      s6_m2_q <= '0;
      s6_x0_q <= '0;
      s6_mu_q <= '0;
      s7_h1_q <= '0;
      s7_x0_q <= '0;
      s7_mu_q <= '0;
      s8_m1_q <= '0;
      s8_x0_q <= '0;
      s9_scaled_q <= '0;
      s9_x0_q <= '0;
    end else begin
      if (header_q[2].slot) begin
        s3_c1_q <= s2_c1[0];
        s3_c2_q <= s2_c2[0];
        s3_c3_q <= s2_c3[0];
        s3_x0_q <= s2_x[0][1];
        s3_mu_q <= s2_mu_signed;
      end else begin
        s3_c1_q <= s3_spare_c1_q;
        s3_c2_q <= s3_spare_c2_q;
        s3_c3_q <= s3_spare_c3_q;
        s3_x0_q <= s3_spare_x0_q;
        s3_mu_q <= s3_spare_mu_q;
      end
      s3_spare_c1_q <= s2_c1[1];
      s3_spare_c2_q <= s2_c2[1];
      s3_spare_c3_q <= s2_c3[1];
      s3_spare_x0_q <= s2_x[1][1];
      s3_spare_mu_q <= s2_mu_signed;

      s4_c1_q <= s3_c1_q;
      s4_c2_q <= s3_c2_q;
      s4_m3_q <= CoefProductW'(s3_c3_q) * CoefProductW'(s3_mu_q);
      s4_x0_q <= s3_x0_q;
      s4_mu_q <= s3_mu_q;

      s5_c1_q <= s4_c1_q;
      s5_h2_q <= HornerW'(((HornerSumW'(s4_c2_q) <<< MuMulW) + HornerSumW'(s4_m3_q))
          >>> (MuMulW - GuardW));
      s5_x0_q <= s4_x0_q;
      s5_mu_q <= s4_mu_q;

      s6_c1_q <= s5_c1_q;
      s6_m2_q <= ProductW'(s5_h2_q) * ProductW'(s5_mu_q);
      s6_x0_q <= s5_x0_q;
      s6_mu_q <= s5_mu_q;

      s7_h1_q <= HornerW'(((HornerSumW'(s6_c1_q) <<< (MuMulW + GuardW)) + HornerSumW'(s6_m2_q))
          >>> MuMulW);
      s7_x0_q <= s6_x0_q;
      s7_mu_q <= s6_mu_q;

      s8_m1_q <= ProductW'(s7_h1_q) * ProductW'(s7_mu_q);
      s8_x0_q <= s7_x0_q;

      s9_scaled_q <= SixthProductW'(HornerW'(s8_m1_q >>> MuMulW)) * SixthProductW'(Sixth);
      s9_x0_q <= s8_x0_q;
    end
  end

  // token header and schedule pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 1; g <= 10; g++) header_q[g] <= '0;
      for (int g = 3; g <= 10; g++) begin
        strobe_q[g]  <= 1'b0;
        on_time_q[g] <= 1'b0;
        mu_pipe_q[g] <= '0;
      end
    end else begin
      header_q[1] <= mf_header;
      for (int g = 2; g <= 10; g++) header_q[g] <= header_q[g-1];
      strobe_q[3]  <= s2_strobe;
      on_time_q[3] <= s2_on_time;
      mu_pipe_q[3] <= s2_mu;
      for (int g = 4; g <= 10; g++) strobe_q[g] <= strobe_q[g-1];
      for (int g = 4; g <= 9; g++) begin
        on_time_q[g] <= on_time_q[g-1];
        mu_pipe_q[g] <= mu_pipe_q[g-1];
      end
      on_time_q[10] <= strobe_q[9] && on_time_q[9];
      mu_pipe_q[10] <= strobe_q[9] ? mu_pipe_q[9] : '0;
    end
  end

  // interpolant and output token
  // The fields that are zero off a strobe are zeroed, and the frame is taken back by two,
  // before their stage-10 registers, so that interp_next_o carries them straight from flops.
  // Only the imaginary part and sym_lock leave through logic. The equalizer returns the
  // real part to the detector in the same cycle.
  sample_t s9_value;
  logic s10_active;
  logic s10_reset;
  index_t s10_index;
  interp_token_t s10_token;

  assign s9_value = sat_sample(
      ((64'(s9_x0_q) <<< SixthShift) + 64'(s9_scaled_q) + (64'sd1 <<< (SixthShift - 1)))
          >>> SixthShift
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_re_q <= '0;
      s10_frame_q <= -frame_t'(2);
    end else begin
      s10_re_q <= strobe_q[9] ? s9_value : '0;
      s10_frame_q <= header_q[9].frame - frame_t'(2);
    end
  end

  assign s10_active = active(header_q[10].slot, header_q[10].channel);
  assign s10_reset  = s10_active && header_q[10].channel_reset;
  assign s10_index  = index_t'(header_q[10].channel);

  always_comb begin
    s10_token = '0;
    s10_token.slot = header_q[10].slot;
    s10_token.channel = header_q[10].channel;
    s10_token.channel_reset = header_q[10].channel_reset;
    s10_token.gen = header_q[10].gen;
    s10_token.strobe = strobe_q[10];
    s10_token.on_time = on_time_q[10];
    s10_token.position.frame = s10_frame_q;
    s10_token.position.frac = mu_pipe_q[10];
    s10_token.sample.re = s10_re_q;
    if (strobe_q[10]) s10_token.sample.im = s9_value;
    s10_token.sym_lock = s10_active && !s10_reset && sym_lock_i[s10_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s11_q <= '0;
    else s11_q <= s10_token;
  end

  assign s10_header_o = '{
          slot: header_q[10].slot,
          channel: header_q[10].channel,
          channel_reset: header_q[10].channel_reset,
          gen: header_q[10].gen
      };
  assign interp_next_o = s10_token;
  assign interp_o = s11_q;

  // assertions
  `CBM_ASSERT(a_step_range, s2_step_q >= StepMin && s2_step_q <= StepMax, clk_i, rst_ni)
  `CBM_ASSERT(a_count_range, !s2_strobe || s2_sum[StepW:MuW] >= 1, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_without_slot, interp_o.strobe && !interp_o.slot, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_on_time_without_strobe, interp_o.on_time && !interp_o.strobe, clk_i, rst_ni)
  `CBM_COVER(c_strobe_adjacent, s2_strobe && s2_sum[StepW:MuW] == 1, clk_i, rst_ni)

endmodule
