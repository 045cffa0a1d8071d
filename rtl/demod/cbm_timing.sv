module cbm_timing
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input mf_token_t mf_i,

    output interp_token_t interp_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SampleW = DemodW;
  localparam int unsigned CountW = 5;
  localparam int unsigned StepW = IntervalW + 1;
  localparam logic [StepW-1:0] StepMin = StepW'(1) << MuW;
  localparam logic [StepW-1:0] StepMax = StepW'(17) << MuW;
  localparam int unsigned CorrW = 42;
  localparam int unsigned CorrFracW = 40;
  localparam logic signed [63:0] CorrLimit = 64'sd1 <<< CorrFracW;
  localparam logic signed [63:0] IntegLimit = 64'sd1 <<< (CorrFracW - 12);
  localparam int unsigned IntegSumW = CorrW + 1;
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
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned CrossW = DiffW + SampleW;
  localparam int unsigned MetricW = CrossW + 2;
  localparam int unsigned PowerSumW = SquareW + 1;
  localparam int unsigned WarmupStrobes = 16;
  localparam int unsigned WarmupW = 5;
  localparam int unsigned NormW = 16;
  localparam int unsigned NormFracW = 12;
  localparam int unsigned ScaledW = MetricW + RecipW + 1;
  localparam int unsigned MantW = 11;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GainProductW = NormW + MantW + 1;
  localparam int unsigned LockFracW = 5;
  localparam int unsigned AcqPropBoost = 2;
  localparam int unsigned AcqIntegBoost = 4;
  localparam int unsigned LockAvgW = NormW + LockFracW + 1;

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [GainW-1:0] kp;
    logic [GainW-1:0] ki;
    logic [LockThreshW-1:0] lock_on;
    logic [LockThreshW-1:0] lock_off;
  } loop_cfg_t;
  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct packed {
    logic slot;
    channel_t channel;
    logic channel_reset;
    gen_t gen;
    logic data_valid;
    frame_t frame;
  } header_t;

  function automatic logic signed [NormW-1:0] sat_norm(input logic signed [63:0] v);
    if (v > 64'sd32767) return 16'sh7fff;
    if (v < -64'sd32768) return 16'sh8000;
    return v[NormW-1:0];
  endfunction

  function automatic logic signed [CorrW-1:0] sat_corr(input logic signed [63:0] v);
    if (v > 64'sd2199023255551) return {1'b0, {(CorrW - 1) {1'b1}}};
    if (v < -64'sd2199023255552) return {1'b1, {(CorrW - 1) {1'b0}}};
    return v[CorrW-1:0];
  endfunction

  function automatic sample_t sat_sample(input logic signed [63:0] v);
    if (v > 64'sd131071) return 18'sh1ffff;
    if (v < -64'sd131072) return 18'sh20000;
    return v[SampleW-1:0];
  endfunction

  function automatic logic signed [NormW-1:0] normalize(input logic signed [ScaledW-1:0] v,
                                                        input logic [NormExpW-1:0] exponent);
    logic signed [63:0] wide;
    wide = 64'(v) <<< NormFracW;
    return sat_norm(wide >>> (32'(exponent) + RecipFracW));
  endfunction

  function automatic logic signed [CorrW-1:0] apply_gain(input logic signed [GainProductW-1:0] v,
                                                         input logic [ShiftW-1:0] shift);
    return sat_corr(64'(v) <<< shift);
  endfunction


  // per-channel state
  logic [CountW-1:0] count_q[NumChannels];
  logic [MuW-1:0] mu_q[NumChannels];
  logic on_time_next_q[NumChannels];
  demod_sample_t [2:0] history_q[NumChannels];
  gen_t gen_q[NumChannels];
  logic signed [CorrW-1:0] corr_q[NumChannels];
  logic signed [CorrW-1:0] integ_q[NumChannels];
  demod_sample_t last_on_q[NumChannels];
  demod_sample_t last_mid_q[NumChannels];
  logic [PowerSumW-1:0] mid_power_q[NumChannels];
  logic [PowerAvgW-1:0] power_avg_q[NumChannels];
  norm_scale_t scale_q[NumChannels];
  logic [WarmupW-1:0] warmup_q[NumChannels];
  logic signed [LockAvgW-1:0] lock_avg_q[NumChannels];
  logic sym_lock_q[NumChannels];

  // pipeline registers, sN valid N cycles after mf_i
  header_t header_q[1:23];
  logic strobe_q[3:20];
  logic on_time_q[3:20];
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
  interp_token_t s11_q;
  sample_t s11_value_re_q;
  logic signed [DiffW-1:0] s11_diff_re_q;
  sample_t s11_mid_re_q;
  sample_t s11_last_on_re_q;
  sample_t s12_value_im_q;
  logic signed [DiffW-1:0] s12_diff_im_q;
  sample_t s12_mid_im_q;
  sample_t s12_last_on_im_q;
  logic signed [SquareW-1:0] s13_dot_q;
  logic signed [SquareW-1:0] s13_dot_re_q;
  logic signed [MetricW-1:0] s14_dot_q;
  logic s15_eye_update_q;
  logic s17_eye_update_q;
  logic s18_eye_update_q;
  logic [PowerSumW-1:0] last_on_power_q[NumChannels];
  logic [SquareW-1:0] s13_square_q;
  logic [SquareW-1:0] s13_square_re_q;
  logic signed [CrossW-1:0] s13_cross_q;
  logic signed [CrossW-1:0] s13_cross_re_q;
  logic [PowerSumW-1:0] s14_power_q;
  logic signed [MetricW-1:0] s14_error_q;
  logic s15_update_q;
  logic signed [ScaledW-1:0] s15_shared_q;
  logic signed [MetricW-1:0] s15_eye_q;
  norm_scale_t s15_scale_q;
  logic s16_update_q;
  logic s16_eye_update_q;
  logic signed [NormW-1:0] s16_error_q;
  logic [MantW-1:0] s16_kp_q;
  logic [NormExpW-1:0] s16_exp_q;
  logic s17_update_q;
  logic signed [NormW-1:0] s17_error_q;
  logic signed [NormW-1:0] s17_eye_q;
  logic s18_update_q;
  logic signed [GainProductW-1:0] s17_gain_q;
  logic signed [GainProductW-1:0] s18_prop_q;
  logic signed [LockAvgW-1:0] s18_lock_avg_q;
  logic s19_update_q;
  logic signed [CorrW-1:0] s19_prop_q;
  logic signed [CorrW-1:0] s19_integ_q;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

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
  assign s1_corr = s1_reset ? '0 : corr_q[s1_index];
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
      for (int g = 1; g <= 23; g++) header_q[g] <= '0;
      for (int g = 3; g <= 20; g++) begin
        strobe_q[g]  <= 1'b0;
        on_time_q[g] <= 1'b0;
      end
      for (int g = 3; g <= 10; g++) mu_pipe_q[g] <= '0;
    end else begin
      header_q[1] <= mf_header;
      for (int g = 2; g <= 23; g++) header_q[g] <= header_q[g-1];
      strobe_q[3]  <= s2_strobe;
      on_time_q[3] <= s2_on_time;
      mu_pipe_q[3] <= s2_mu;
      for (int g = 4; g <= 20; g++) begin
        strobe_q[g]  <= strobe_q[g-1];
        on_time_q[g] <= on_time_q[g-1];
      end
      for (int g = 4; g <= 10; g++) mu_pipe_q[g] <= mu_pipe_q[g-1];
    end
  end

  // interpolant and output token
  sample_t s9_value;
  sample_t s10_value[2];
  logic s10_active;
  logic s10_reset;
  index_t s10_index;
  interp_token_t s10_token;

  assign s9_value = sat_sample(
      ((64'(s9_x0_q) <<< SixthShift) + 64'(s9_scaled_q) + (64'sd1 <<< (SixthShift - 1)))
          >>> SixthShift
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s10_re_q <= '0;
    else s10_re_q <= s9_value;
  end

  assign s10_value[0] = s10_re_q;
  assign s10_value[1] = s9_value;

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
    s10_token.on_time = strobe_q[10] && on_time_q[10];
    s10_token.position.frame = header_q[10].frame - frame_t'(2);
    s10_token.position.frac = strobe_q[10] ? mu_pipe_q[10] : '0;
    if (strobe_q[10]) begin
      s10_token.sample.re = s10_value[0];
      s10_token.sample.im = s10_value[1];
    end
    s10_token.sym_lock = s10_active && !s10_reset && sym_lock_q[s10_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s11_q <= '0;
    else s11_q <= s10_token;
  end

  assign interp_o = s11_q;

  // gardner operands
  // The real parts are read a stage early and multiplied a cycle ahead of the imaginary
  // parts, so that both share the detector's multipliers.
  sample_t s10_last_on_re;
  sample_t s10_last_mid_re;
  logic s11_active;
  logic s11_reset;
  index_t s11_index;
  demod_sample_t s11_last_on;
  demod_sample_t s11_last_mid;

  assign s10_last_on_re = s10_reset ? '0 : last_on_q[s10_index].re;
  assign s10_last_mid_re = s10_reset ? '0 : last_mid_q[s10_index].re;
  assign s11_active = active(header_q[11].slot, header_q[11].channel);
  assign s11_reset = s11_active && header_q[11].channel_reset;
  assign s11_index = index_t'(header_q[11].channel);
  assign s11_last_on = s11_reset ? '0 : last_on_q[s11_index];
  assign s11_last_mid = s11_reset ? '0 : last_mid_q[s11_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        last_on_q[c]  <= '0;
        last_mid_q[c] <= '0;
      end
    end else if (s11_active) begin
      last_on_q[s11_index]  <= (strobe_q[11] && on_time_q[11]) ? s11_q.sample : s11_last_on;
      last_mid_q[s11_index] <= (strobe_q[11] && !on_time_q[11]) ? s11_q.sample : s11_last_mid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_value_re_q <= '0;
      s11_diff_re_q <= '0;
      s11_mid_re_q <= '0;
      s11_last_on_re_q <= '0;
      s12_value_im_q <= '0;
      s12_diff_im_q <= '0;
      s12_mid_im_q <= '0;
      s12_last_on_im_q <= '0;
    end else begin
      s11_value_re_q <= s10_token.sample.re;
      s11_diff_re_q <= DiffW'(s10_last_on_re) - DiffW'(s10_token.sample.re);
      s11_mid_re_q <= s10_last_mid_re;
      s11_last_on_re_q <= s10_last_on_re;
      s12_value_im_q <= s11_q.sample.im;
      s12_diff_im_q <= DiffW'(s11_last_on.im) - DiffW'(s11_q.sample.im);
      s12_mid_im_q <= s11_last_mid.im;
      s12_last_on_im_q <= s11_last_on.im;
    end
  end

  // detector products, the real parts first
  sample_t s12_value;
  logic signed [DiffW-1:0] s12_diff;
  sample_t s12_mid;
  sample_t s12_last_on;

  always_comb begin
    if (header_q[11].slot) begin
      s12_value = s11_value_re_q;
      s12_diff = s11_diff_re_q;
      s12_mid = s11_mid_re_q;
      s12_last_on = s11_last_on_re_q;
    end else begin
      s12_value = s12_value_im_q;
      s12_diff = s12_diff_im_q;
      s12_mid = s12_mid_im_q;
      s12_last_on = s12_last_on_im_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s13_square_q <= '0;
      s13_cross_q <= '0;
      s13_dot_q <= '0;
      s13_square_re_q <= '0;
      s13_cross_re_q <= '0;
      s13_dot_re_q <= '0;
    end else begin
      s13_square_q <= SquareW'(s12_value) * SquareW'(s12_value);
      s13_cross_q <= CrossW'(s12_diff) * CrossW'(s12_mid);
      s13_dot_q <= SquareW'(s12_last_on) * SquareW'(s12_value);
      s13_square_re_q <= s13_square_q;
      s13_cross_re_q <= s13_cross_q;
      s13_dot_re_q <= s13_dot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_power_q <= '0;
      s14_error_q <= '0;
      s14_dot_q   <= '0;
    end else begin
      s14_power_q <= PowerSumW'(s13_square_re_q) + PowerSumW'(s13_square_q);
      s14_error_q <= MetricW'(s13_cross_re_q) + MetricW'(s13_cross_q);
      s14_dot_q <= MetricW'(s13_dot_re_q) + MetricW'(s13_dot_q);
    end
  end

  // power average and eye metric
  // The channel's state is read at s13, a cycle before its write at s14, which
  // is safe because a channel's tokens never come on consecutive cycles.
  logic s13_reset;
  index_t s13_index;
  logic [PowerAvgW-1:0] s13_power_avg;
  logic [PowerAvgW-1:0] s14_power_avg_q;
  logic [PowerAvgW-1:0] s14_power_decay_q;
  norm_scale_t s14_scale_q;
  logic [WarmupW-1:0] s14_warmup_q;
  logic [PowerSumW-1:0] s14_mid_power_q;
  logic [PowerSumW-1:0] s14_last_on_power_q;

  assign s13_reset = active(header_q[13].slot, header_q[13].channel) && header_q[13].channel_reset;
  assign s13_index = index_t'(header_q[13].channel);
  assign s13_power_avg = power_avg_q[s13_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_power_avg_q <= '0;
      s14_power_decay_q <= '0;
      s14_scale_q <= '0;
      s14_warmup_q <= '0;
      s14_mid_power_q <= '0;
      s14_last_on_power_q <= '0;
    end else begin
      s14_power_avg_q <= s13_reset ? '0 : s13_power_avg;
      s14_power_decay_q <= s13_reset ? '0 : s13_power_avg - (s13_power_avg >> PowerFracW);
      s14_scale_q <= s13_reset ? '0 : scale_q[s13_index];
      s14_warmup_q <= s13_reset ? '0 : warmup_q[s13_index];
      s14_mid_power_q <= s13_reset ? '0 : mid_power_q[s13_index];
      s14_last_on_power_q <= s13_reset ? '0 : last_on_power_q[s13_index];
    end
  end

  logic s14_active;
  index_t s14_index;
  logic s14_on_time;
  logic s14_mid;
  logic [PowerAvgW-1:0] s14_power_avg;
  logic [WarmupW-1:0] s14_warmup;
  logic s14_primed;
  logic s14_ready;
  logic [PowerSumW-1:0] s14_mid_power;
  logic [PowerSumW-1:0] s14_last_on_power;
  logic [PowerSumW:0] s14_on_power_sum;
  logic [PowerAvgW-1:0] s14_power_avg_next;

  assign s14_active = active(header_q[14].slot, header_q[14].channel);
  assign s14_index = index_t'(header_q[14].channel);
  assign s14_on_time = s14_active && strobe_q[14] && on_time_q[14];
  assign s14_mid = s14_active && strobe_q[14] && !on_time_q[14];
  assign s14_power_avg = s14_power_avg_q;
  assign s14_warmup = s14_warmup_q;
  assign s14_primed = (s14_warmup != '0);
  assign s14_ready = (s14_warmup == WarmupW'(WarmupStrobes));
  assign s14_mid_power = s14_mid_power_q;
  assign s14_last_on_power = s14_last_on_power_q;
  assign s14_on_power_sum = (PowerSumW + 1)'(s14_last_on_power) + (PowerSumW + 1)'(s14_power_q);
  assign s14_power_avg_next = s14_primed
      ? s14_power_decay_q + PowerAvgW'(s14_power_q)
      : PowerAvgW'(s14_power_q) << PowerFracW;

  // The detectors use the scale taken before the previous on-time strobe. An average
  // that holds y(k-1) correlates with the Gardner output and shifts the lock point in
  // proportion to the noise power.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        power_avg_q[c] <= '0;
        scale_q[c] <= '0;
        warmup_q[c] <= '0;
        mid_power_q[c] <= '0;
        last_on_power_q[c] <= '0;
      end
    end else if (s14_active) begin
      power_avg_q[s14_index] <= s14_on_time ? s14_power_avg_next : s14_power_avg;
      scale_q[s14_index] <= s14_on_time ? power_scale(s14_power_avg) : s14_scale_q;
      warmup_q[s14_index] <= (s14_on_time && !s14_ready) ? s14_warmup + 1'b1 : s14_warmup;
      mid_power_q[s14_index] <= s14_mid ? s14_power_q : s14_mid_power;
      last_on_power_q[s14_index] <= s14_on_time ? s14_power_q : s14_last_on_power;
    end
  end

  // scale by the reciprocal of the power mantissa, then by its exponent
  // The error takes the multiplier in the slot's first cycle and the eye metric, which is
  // ready a cycle later, in its second.
  logic signed [MetricW-1:0] s14_shared_metric;
  logic [RecipW-1:0] s14_shared_recip;

  assign s14_shared_metric = header_q[14].slot ? s14_error_q : s15_eye_q;
  assign s14_shared_recip = header_q[14].slot ? s14_scale_q.recip : s15_scale_q.recip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s15_update_q <= 1'b0;
      s15_eye_update_q <= 1'b0;
      s15_shared_q <= '0;
      s15_eye_q <= '0;
      s15_scale_q <= '0;
    end else begin
      s15_update_q <= s14_on_time && s14_ready;
      s15_shared_q <= ScaledW'(s14_shared_metric) * ScaledW'($signed({1'b0, s14_shared_recip}));
      s15_eye_update_q <= s14_on_time && s14_ready && s14_dot_q[MetricW-1];
      s15_eye_q <= MetricW'(s14_on_power_sum >> 1) - MetricW'(s14_mid_power);
      s15_scale_q <= s14_scale_q;
    end
  end

  // loop settings of the channel, read a stage ahead of use
  index_t s16_index;
  loop_cfg_t s17_cfg_q;
  loop_cfg_t s18_cfg_q;

  assign s16_index = index_t'(header_q[16].channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_cfg_q <= '0;
      s18_cfg_q <= '0;
    end else begin
      s17_cfg_q <= '{
          kp: cfg_i[s16_index].tr_kp,
          ki: cfg_i[s16_index].tr_ki,
          lock_on: cfg_i[s16_index].sym_lock_on,
          lock_off: cfg_i[s16_index].sym_lock_off
      };
      s18_cfg_q <= s17_cfg_q;
    end
  end

  // the error is normalized a cycle ahead of the eye metric, and its proportional gain
  // product a cycle ahead of the integral one, which shares the multiplier
  index_t s15_index;

  assign s15_index = index_t'(header_q[15].channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_update_q <= 1'b0;
      s16_eye_update_q <= 1'b0;
      s16_error_q <= '0;
      s16_kp_q <= '0;
      s16_exp_q <= '0;
    end else begin
      s16_update_q <= s15_update_q;
      s16_eye_update_q <= s15_eye_update_q;
      s16_error_q <= normalize(s15_shared_q, s15_scale_q.exponent);
      s16_kp_q <= cfg_i[s15_index].tr_kp[MantW-1:0];
      s16_exp_q <= s15_scale_q.exponent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_update_q <= 1'b0;
      s17_eye_update_q <= 1'b0;
      s17_error_q <= '0;
      s17_eye_q <= '0;
    end else begin
      s17_update_q <= s16_update_q;
      s17_eye_update_q <= s16_eye_update_q;
      s17_error_q <= s16_error_q;
      s17_eye_q <= normalize(s15_shared_q, s16_exp_q);
    end
  end

  // loop gains and lock average, with the state read a cycle early as above
  logic s16_reset;
  logic signed [LockAvgW-1:0] s17_lock_avg_q;
  logic s18_sym_lock_q;

  assign s16_reset = active(header_q[16].slot, header_q[16].channel) && header_q[16].channel_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s17_lock_avg_q <= '0;
    else s17_lock_avg_q <= s16_reset ? '0 : lock_avg_q[s16_index];
  end

  logic s17_active;
  logic s17_reset;
  index_t s17_index;
  logic signed [LockAvgW-1:0] s17_lock_avg;
  logic signed [LockAvgW-1:0] s17_lock_avg_next;

  assign s17_active = active(header_q[17].slot, header_q[17].channel);
  assign s17_reset = s17_active && header_q[17].channel_reset;
  assign s17_index = index_t'(header_q[17].channel);
  assign s17_lock_avg = s17_lock_avg_q;
  assign s17_lock_avg_next = s17_eye_update_q
      ? s17_lock_avg + LockAvgW'(s17_eye_q) - (s17_lock_avg >>> LockFracW)
      : s17_lock_avg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) lock_avg_q[c] <= '0;
    end else if (s17_active) begin
      lock_avg_q[s17_index] <= s17_lock_avg_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_update_q <= 1'b0;
      s18_eye_update_q <= 1'b0;
      s17_gain_q <= '0;
      s18_prop_q <= '0;
      s18_lock_avg_q <= '0;
      s18_sym_lock_q <= 1'b0;
    end else begin
      s18_update_q <= s17_update_q;
      s18_eye_update_q <= s17_eye_update_q;
      s17_gain_q <= header_q[16].slot
          ? GainProductW'(s16_error_q) * GainProductW'($signed({1'b0, s16_kp_q}))
          : GainProductW'(s17_error_q) * GainProductW'($signed({1'b0, s17_cfg_q.ki[MantW-1:0]}));
      s18_prop_q <= s17_gain_q;
      s18_lock_avg_q <= s17_lock_avg_next;
      s18_sym_lock_q <= !s17_reset && sym_lock_q[s17_index];
    end
  end

  // symbol lock with hysteresis
  logic s18_active;
  index_t s18_index;
  logic signed [LockAvgW-LockFracW-1:0] s18_lock_level;
  logic s18_sym_lock;
  logic s18_sym_lock_next;

  assign s18_active = active(header_q[18].slot, header_q[18].channel);
  assign s18_index = index_t'(header_q[18].channel);
  assign s18_lock_level = (LockAvgW - LockFracW)'(s18_lock_avg_q >>> LockFracW);
  assign s18_sym_lock = s18_sym_lock_q;

  always_comb begin
    s18_sym_lock_next = s18_sym_lock;
    if (s18_eye_update_q) begin
      if (!s18_sym_lock && s18_lock_level > $signed({1'b0, s18_cfg_q.lock_on}))
        s18_sym_lock_next = 1'b1;
      else if (s18_sym_lock && s18_lock_level < $signed({1'b0, s18_cfg_q.lock_off}))
        s18_sym_lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) sym_lock_q[c] <= 1'b0;
    end else if (s18_active) begin
      sym_lock_q[s18_index] <= s18_sym_lock_next;
    end
  end

  // wider loop until symbol lock
  logic [  ShiftW:0] s18_prop_boost;
  logic [  ShiftW:0] s18_integ_boost;
  logic [ShiftW-1:0] s18_prop_shift;
  logic [ShiftW-1:0] s18_integ_shift;

  assign s18_prop_boost = (ShiftW + 1)'(s18_cfg_q.kp[GainW-1-:ShiftW])
      + (s18_sym_lock ? '0 : (ShiftW + 1)'(AcqPropBoost));
  assign s18_integ_boost = (ShiftW + 1)'(s18_cfg_q.ki[GainW-1-:ShiftW])
      + (s18_sym_lock ? '0 : (ShiftW + 1)'(AcqIntegBoost));
  assign s18_prop_shift = s18_prop_boost[ShiftW] ? '1 : s18_prop_boost[ShiftW-1:0];
  assign s18_integ_shift = s18_integ_boost[ShiftW] ? '1 : s18_integ_boost[ShiftW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_update_q <= 1'b0;
      s19_prop_q   <= '0;
      s19_integ_q  <= '0;
    end else begin
      s19_update_q <= s18_update_q;
      s19_prop_q   <= apply_gain(s18_prop_q, s18_prop_shift);
      s19_integ_q  <= apply_gain(s17_gain_q, s18_integ_shift);
    end
  end

  // integrator, read a cycle early
  logic s18_reset;
  logic signed [CorrW-1:0] s19_integ_read_q;

  assign s18_reset = s18_active && header_q[18].channel_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s19_integ_read_q <= '0;
    else s19_integ_read_q <= s18_reset ? '0 : integ_q[s18_index];
  end

  // The integrator sum takes two cycles and the correction sum one, each registered
  // before its clamp. The channel's next read 16 cycles later leaves time for both.
  logic s21_integ_valid;
  logic [IntegSumW-1:0] s21_integ_sum;

  cbm_add_pipe #(
      .Width(IntegSumW),
      .Stages(2)
  ) u_integ_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s19_update_q),
      .a_i(IntegSumW'(s19_integ_read_q)),
      .b_i(IntegSumW'(s19_integ_q)),
      .valid_o(s21_integ_valid),
      .sum_o(s21_integ_sum),
      /* verilator lint_off PINCONNECTEMPTY */
      .carry_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic s20_update_q;
  logic signed [CorrW-1:0] s20_prop_q;
  logic signed [CorrW-1:0] s20_integ_read_q;
  logic s21_update_q;
  logic signed [CorrW-1:0] s21_prop_q;
  logic signed [CorrW-1:0] s21_integ_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_update_q <= 1'b0;
      s20_prop_q <= '0;
      s20_integ_read_q <= '0;
      s21_update_q <= 1'b0;
      s21_prop_q <= '0;
      s21_integ_read_q <= '0;
    end else begin
      s20_update_q <= s19_update_q;
      s20_prop_q <= s19_prop_q;
      s20_integ_read_q <= s19_integ_read_q;
      s21_update_q <= s20_update_q;
      s21_prop_q <= s20_prop_q;
      s21_integ_read_q <= s20_integ_read_q;
    end
  end

  logic s21_active;
  index_t s21_index;
  logic signed [IntegSumW-1:0] s21_integ_signed;
  logic signed [CorrW-1:0] s21_integ_next;

  assign s21_active = active(header_q[21].slot, header_q[21].channel);
  assign s21_index = index_t'(header_q[21].channel);
  assign s21_integ_signed = $signed(s21_integ_sum);

  // the integrator only has to carry the symbol-rate offset, so it is held
  // to a small range to keep acquisition transients from winding it up
  always_comb begin
    s21_integ_next = s21_integ_read_q;
    if (s21_update_q) begin
      if (64'(s21_integ_signed) > IntegLimit) s21_integ_next = CorrW'(IntegLimit);
      else if (64'(s21_integ_signed) < -IntegLimit) s21_integ_next = CorrW'(-IntegLimit);
      else s21_integ_next = s21_integ_signed[CorrW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) integ_q[c] <= '0;
    end else if (s21_active) begin
      integ_q[s21_index] <= s21_integ_next;
    end
  end

  logic s22_update_q;
  logic signed [CorrW-1:0] s22_prop_q;
  logic signed [CorrW-1:0] s22_integ_q;
  logic s23_update_q;
  logic signed [IntegSumW-1:0] s23_corr_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s22_update_q <= 1'b0;
      s22_prop_q <= '0;
      s22_integ_q <= '0;
      s23_update_q <= 1'b0;
      s23_corr_sum_q <= '0;
    end else begin
      s22_update_q <= s21_update_q;
      s22_prop_q <= s21_prop_q;
      s22_integ_q <= s21_integ_next;
      s23_update_q <= s22_update_q;
      s23_corr_sum_q <= IntegSumW'(s22_prop_q) + IntegSumW'(s22_integ_q);
    end
  end

  // correction, read back by the step stage
  logic s23_active;
  index_t s23_index;
  logic signed [CorrW-1:0] s23_corr;
  logic s23_current;

  assign s23_active = active(header_q[23].slot, header_q[23].channel);
  assign s23_index = index_t'(header_q[23].channel);
  assign s23_corr = (64'(s23_corr_sum_q) > CorrLimit - 1) ? CorrW'(CorrLimit - 1)
      : (64'(s23_corr_sum_q) < -CorrLimit) ? CorrW'(-CorrLimit) : s23_corr_sum_q[CorrW-1:0];

  // a write from the generation before a reset would land after the reset
  // cleared the correction, so it is dropped
  assign s23_current = s23_active && (header_q[23].gen == gen_q[s23_index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        corr_q[c] <= '0;
        gen_q[c]  <= '0;
      end
    end else begin
      if (s23_current && s23_update_q) corr_q[s23_index] <= s23_corr;
      if (s1_active) gen_q[s1_index] <= header_q[1].gen;
      if (s1_reset) corr_q[s1_index] <= '0;
    end
  end

  // assertions
  `CBM_ASSERT(a_slot_spacing, mf_i.slot |=> !mf_i.slot, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_interp_known, interp_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_without_slot, interp_o.strobe && !interp_o.slot, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_on_time_without_strobe, interp_o.on_time && !interp_o.strobe, clk_i, rst_ni)
  `CBM_ASSERT(a_step_range, s2_step_q >= StepMin && s2_step_q <= StepMax, clk_i, rst_ni)
  `CBM_ASSERT(a_count_range, !s2_strobe || s2_sum[StepW:MuW] >= 1, clk_i, rst_ni)
  `CBM_COVER(c_strobe_on_time, interp_o.strobe && interp_o.on_time, clk_i, rst_ni)
  `CBM_COVER(c_strobe_mid, interp_o.strobe && !interp_o.on_time, clk_i, rst_ni)
  `CBM_COVER(c_strobe_adjacent, s2_strobe && s2_sum[StepW:MuW] == 1, clk_i, rst_ni)
  `CBM_COVER(c_sym_lock, interp_o.sym_lock, clk_i, rst_ni)
  `CBM_ASSERT(a_integ_sum_aligned, s21_integ_valid == s21_update_q, clk_i, rst_ni)

endmodule
