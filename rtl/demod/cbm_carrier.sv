module cbm_carrier
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input interp_token_t interp_i,

    output symbol_token_t symbol_o,
    output carrier_corr_t corr_o[NumChannels],
    output logic [NumChannels-1:0] lock_loss_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SampleW = DemodW;
  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned SumW = SquareW + 1;
  localparam int unsigned MetricW = SumW + 2;
  localparam int unsigned WarmupStrobes = 16;
  localparam int unsigned WarmupW = 5;
  localparam int unsigned NormW = 16;
  localparam int unsigned NormFracW = 12;
  localparam int unsigned ScaledW = MetricW + RecipW + 1;
  localparam int unsigned MantW = 11;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GainProductW = NormW + MantW + 1;
  localparam int unsigned LockFracW = 6;
  localparam int unsigned LockAvgW = NormW + LockFracW + 1;
  localparam int unsigned LoopW = 48;
  localparam int unsigned DriftSumW = LoopW + 1;
  localparam int unsigned FreqSumW = LoopW + 2;
  localparam int unsigned PhaseAccW = 40;
  localparam int unsigned AmpProductW = SampleW + AmpW + 1;
  localparam int unsigned ScaledSymbolW = 16;
  localparam int unsigned ScaledFracW = 4;
  localparam int unsigned ScaledSquareW = 2 * ScaledSymbolW;
  localparam int unsigned RestartStrobes = 1024;
  localparam int unsigned MissW = $clog2(RestartStrobes);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [GainW-1:0] kp;
    logic [GainW-1:0] ki;
    logic [GainW-1:0] kf;
    logic [GainW-1:0] k3;
    logic fll_enable;
    logic third_enable;
    logic [LockThreshW-1:0] lock_on;
    logic [LockThreshW-1:0] lock_off;
  } loop_cfg_t;
  typedef logic signed [LoopW-1:0] loop_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  function automatic logic signed [NormW-1:0] sat_norm(input logic signed [63:0] v);
    if (v > 64'sd32767) return 16'sh7fff;
    if (v < -64'sd32768) return 16'sh8000;
    return v[NormW-1:0];
  endfunction

  function automatic loop_t sat_loop(input logic signed [63:0] v);
    if (v > 64'sd140737488355327) return {1'b0, {(LoopW - 1) {1'b1}}};
    if (v < -64'sd140737488355328) return {1'b1, {(LoopW - 1) {1'b0}}};
    return v[LoopW-1:0];
  endfunction

  function automatic logic signed [NormW-1:0] normalize(input logic signed [ScaledW-1:0] v,
                                                        input logic [NormExpW-1:0] exponent);
    logic signed [63:0] wide;
    wide = 64'(v) <<< NormFracW;
    return sat_norm(wide >>> (32'(exponent) + RecipFracW));
  endfunction

  function automatic logic signed [ScaledSymbolW-1:0] sat_scaled(
      input logic signed [AmpProductW-1:0] v);
    if (v > AmpProductW'(32767)) return 16'sh7fff;
    if (v < -AmpProductW'(32768)) return 16'sh8000;
    return v[ScaledSymbolW-1:0];
  endfunction

  function automatic loop_t apply_gain(input logic signed [GainProductW-1:0] v,
                                       input logic [ShiftW-1:0] shift);
    return sat_loop(64'(v) <<< shift);
  endfunction

  // the frequency-locked aid runs one shift slower near lock
  function automatic logic [ShiftW-1:0] aid_shift(input logic [ShiftW-1:0] shift,
                                                  input logic near);
    if (near && shift != '0) return shift - 1'b1;
    return shift;
  endfunction

  function automatic logic signed [GainProductW-1:0] times_mantissa(
      input logic signed [NormW-1:0] v, input logic [MantW-1:0] mantissa);
    return GainProductW'(v) * GainProductW'($signed({1'b0, mantissa}));
  endfunction

  // per-channel state
  demod_sample_t last_on_q[NumChannels];
  logic [PowerAvgW-1:0] power_avg_q[NumChannels];
  logic [LevelAvgW-1:0] level_avg_q[NumChannels];
  amp_scale_t amp_scale_q[NumChannels];
  logic [WarmupW-1:0] warmup_q[NumChannels];
  logic last_car_lock_q[NumChannels];
  logic last_sym_lock_q[NumChannels];
  logic signed [LockAvgW-1:0] lock_avg_q[NumChannels];
  logic car_lock_q[NumChannels];
  logic [MissW-1:0] miss_q[NumChannels];
  loop_t drift_q[NumChannels];
  loop_t freq_q[NumChannels];
  logic [PhaseAccW-1:0] phase_q[NumChannels];

  // pipeline registers, cN valid N cycles after interp_i
  interp_token_t token_q[1:13];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 1; g <= 13; g++) token_q[g] <= '0;
    end else begin
      token_q[1] <= interp_i;
      for (int g = 2; g <= 13; g++) token_q[g] <= token_q[g-1];
    end
  end

  logic   active_c [1:13];
  logic   reset_c  [1:13];
  logic   on_time_c[1:13];
  index_t index_c  [1:13];

  for (genvar g = 1; g <= 13; g++) begin : gen_stage_flags
    assign active_c[g]  = active(token_q[g].slot, token_q[g].channel);
    assign reset_c[g]   = active_c[g] && token_q[g].channel_reset;
    assign on_time_c[g] = active_c[g] && token_q[g].strobe && token_q[g].on_time;
    assign index_c[g]   = index_t'(token_q[g].channel);
  end

  // previous on-time symbol
  demod_sample_t c1_last_on;

  assign c1_last_on = reset_c[1] ? '0 : last_on_q[index_c[1]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) last_on_q[c] <= '0;
    end else if (active_c[1]) begin
      last_on_q[index_c[1]] <= on_time_c[1] ? token_q[1].sample : c1_last_on;
    end
  end

  demod_sample_t c2_last_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c2_last_on_q <= '0;
    else c2_last_on_q <= c1_last_on;
  end

  // soft symbol scaling
  // The channel's scale is read as the token enters and written back at c5 of its
  // on-time strobe, which is safe because a channel's tokens are 16 cycles apart.
  amp_scale_t c1_amp_scale_q;
  logic signed [AmpProductW-1:0] c2_amp_product_q[2];
  logic [AmpShiftW-1:0] c2_amp_shift_q;
  logic signed [ScaledSymbolW-1:0] c3_scaled_q[2];
  logic signed [ScaledSymbolW-1:0] c4_scaled_q;
  logic [ScaledSquareW-1:0] c4_scaled_square_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_amp_scale_q <= '0;
      c2_amp_product_q <= '{default: '0};
      c2_amp_shift_q <= '0;
      c3_scaled_q <= '{default: '0};
      c4_scaled_q <= '0;
      c4_scaled_square_q <= '{default: '0};
    end else begin
      c1_amp_scale_q <= (active(interp_i.slot, interp_i.channel) && !interp_i.channel_reset)
          ? amp_scale_q[index_t'(interp_i.channel)] : '0;

      c2_amp_product_q[0] <= AmpProductW'(token_q[1].sample.re)
          * AmpProductW'($signed({1'b0, c1_amp_scale_q.amp}));
      c2_amp_product_q[1] <= AmpProductW'(token_q[1].sample.im)
          * AmpProductW'($signed({1'b0, c1_amp_scale_q.amp}));
      c2_amp_shift_q <= c1_amp_scale_q.shift;

      for (int k = 0; k < 2; k++)
        c3_scaled_q[k] <= sat_scaled(c2_amp_product_q[k] >>> c2_amp_shift_q);

      c4_scaled_q <= c3_scaled_q[0];
      for (int k = 0; k < 2; k++)
        c4_scaled_square_q[k] <= ScaledSquareW'(c3_scaled_q[k]) * ScaledSquareW'(c3_scaled_q[k]);
    end
  end

  // products, shared over the two cycles of a slot
  // In the slot's first cycle the multipliers form the power and phase terms of the new
  // interpolant, and in its second cycle its dot and cross products with the previous
  // on-time interpolant, whose results come a cycle later.
  demod_sample_t c3_last_on_q;
  logic signed [SampleW-1:0] c2_left[4];
  logic signed [SampleW-1:0] c2_right[4];
  logic signed [SquareW-1:0] c3_product_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c3_last_on_q <= '0;
    else c3_last_on_q <= c2_last_on_q;
  end

  always_comb begin
    if (token_q[2].slot) begin
      c2_left  = '{token_q[2].sample.re, token_q[2].sample.im, token_q[2].sample.re, '0};
      c2_right = '{token_q[2].sample.re, token_q[2].sample.im, token_q[2].sample.im, '0};
    end else begin
      c2_left  = '{token_q[3].sample.re, token_q[3].sample.im, token_q[3].sample.im,
                   token_q[3].sample.re};
      c2_right = '{c3_last_on_q.re, c3_last_on_q.im, c3_last_on_q.re, c3_last_on_q.im};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 4; k++) c3_product_q[k] <= '0;
    end else begin
      for (int k = 0; k < 4; k++) c3_product_q[k] <= SquareW'(c2_left[k]) * SquareW'(c2_right[k]);
    end
  end

  // sums, the dot and cross products a cycle after the others
  logic [SumW-1:0] c4_power_q;
  logic signed [MetricW-1:0] c4_balance_q;
  logic signed [MetricW-1:0] c4_iq_q;
  logic signed [MetricW-1:0] c5_dot_q;
  logic signed [MetricW-1:0] c5_cross_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_power_q <= '0;
      c4_balance_q <= '0;
      c4_iq_q <= '0;
      c5_dot_q <= '0;
      c5_cross_q <= '0;
    end else begin
      c4_power_q <= SumW'(MetricW'(c3_product_q[0]) + MetricW'(c3_product_q[1]));
      c4_balance_q <= MetricW'(c3_product_q[0]) - MetricW'(c3_product_q[1]);
      c4_iq_q <= MetricW'(c3_product_q[2]);
      c5_dot_q <= MetricW'(c3_product_q[0]) + MetricW'(c3_product_q[1]);
      c5_cross_q <= MetricW'(c3_product_q[2]) - MetricW'(c3_product_q[3]);
    end
  end

  // power average, output token and lock-loss events
  // The channel's state is read at c3, a cycle before its write at c4, which
  // is safe because a channel's tokens never come on consecutive cycles.
  logic [PowerAvgW-1:0] c3_power_avg;
  logic [PowerAvgW-1:0] c4_power_avg_q;
  logic [PowerAvgW-1:0] c4_power_decay_q;
  logic [LevelAvgW-1:0] c3_level_avg;
  logic [LevelAvgW-1:0] c4_level_avg_q;
  logic [LevelAvgW-1:0] c4_level_decay_q;
  logic [WarmupW-1:0] c4_warmup_q;
  logic c4_car_lock_q;
  logic c4_last_car_lock_q;
  logic c4_last_sym_lock_q;

  assign c3_power_avg = power_avg_q[index_c[3]];
  assign c3_level_avg = level_avg_q[index_c[3]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_power_avg_q <= '0;
      c4_power_decay_q <= '0;
      c4_level_avg_q <= '0;
      c4_level_decay_q <= '0;
      c4_warmup_q <= '0;
      c4_car_lock_q <= 1'b0;
      c4_last_car_lock_q <= 1'b0;
      c4_last_sym_lock_q <= 1'b0;
    end else begin
      c4_power_avg_q <= reset_c[3] ? '0 : c3_power_avg;
      c4_power_decay_q <= reset_c[3] ? '0 : c3_power_avg - (c3_power_avg >> PowerFracW);
      c4_level_avg_q <= reset_c[3] ? '0 : c3_level_avg;
      c4_level_decay_q <= reset_c[3] ? '0 : c3_level_avg - (c3_level_avg >> LevelFracW);
      c4_warmup_q <= reset_c[3] ? '0 : warmup_q[index_c[3]];
      c4_car_lock_q <= active_c[3] && !reset_c[3] && car_lock_q[index_c[3]];
      c4_last_car_lock_q <= last_car_lock_q[index_c[3]];
      c4_last_sym_lock_q <= last_sym_lock_q[index_c[3]];
    end
  end

  logic [PowerAvgW-1:0] c4_power_avg;
  logic [WarmupW-1:0] c4_warmup;
  logic c4_primed;
  logic c4_ready;
  logic [PowerAvgW-1:0] c4_power_avg_next;
  logic c4_car_lock;
  logic c4_sym_lock;
  logic [LevelAvgW-1:0] c4_level_avg_next;
  logic signed [ScaledSymbolW:0] c4_soft_wide;
  logic [PowerW-1:0] c4_power;
  symbol_token_t c4_symbol;
  logic c4_lost;

  assign c4_power_avg = c4_power_avg_q;
  assign c4_warmup = c4_warmup_q;
  assign c4_primed = (c4_warmup != '0);
  assign c4_ready = (c4_warmup == WarmupW'(WarmupStrobes));
  assign c4_power_avg_next = c4_primed
      ? c4_power_decay_q + PowerAvgW'(c4_power_q)
      : PowerAvgW'(c4_power_q) << PowerFracW;
  assign c4_level_avg_next = c4_primed
      ? c4_level_decay_q + LevelAvgW'(c4_power_q)
      : LevelAvgW'(c4_power_q) << LevelFracW;
  assign c4_car_lock = c4_car_lock_q;
  assign c4_sym_lock = token_q[4].sym_lock;
  assign c4_soft_wide = ((ScaledSymbolW + 1)'(c4_scaled_q)
      + (ScaledSymbolW + 1)'(1 <<< (ScaledFracW - 1))) >>> ScaledFracW;
  assign c4_power = PowerW'((c4_scaled_square_q[0] + c4_scaled_square_q[1]
      + ScaledSquareW'(1 << (2 * ScaledFracW - 1))) >> (2 * ScaledFracW));
  assign c4_lost = active_c[4] && !reset_c[4]
      && ((c4_last_car_lock_q && !c4_car_lock) || (c4_last_sym_lock_q && !c4_sym_lock));

  always_comb begin
    c4_symbol = '0;
    c4_symbol.slot = token_q[4].slot;
    c4_symbol.channel = token_q[4].channel;
    c4_symbol.channel_reset = token_q[4].channel_reset;
    c4_symbol.gen = token_q[4].gen;
    c4_symbol.strobe = on_time_c[4];
    c4_symbol.position = token_q[4].position;
    c4_symbol.car_lock = c4_car_lock;
    c4_symbol.sym_lock = c4_sym_lock;
    if (on_time_c[4]) begin
      if (c4_soft_wide > (ScaledSymbolW + 1)'((1 <<< (SoftW - 1)) - 1))
        c4_symbol.soft_symbol = {1'b0, {(SoftW - 1) {1'b1}}};
      else if (c4_soft_wide < -(ScaledSymbolW + 1)'(1 <<< (SoftW - 1)))
        c4_symbol.soft_symbol = {1'b1, {(SoftW - 1) {1'b0}}};
      else c4_symbol.soft_symbol = c4_soft_wide[SoftW-1:0];
      c4_symbol.power = c4_power;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        power_avg_q[c] <= '0;
        level_avg_q[c] <= '0;
        warmup_q[c] <= '0;
        last_car_lock_q[c] <= 1'b0;
        last_sym_lock_q[c] <= 1'b0;
      end
    end else if (active_c[4]) begin
      power_avg_q[index_c[4]] <= on_time_c[4] ? c4_power_avg_next : c4_power_avg;
      level_avg_q[index_c[4]] <= on_time_c[4] ? c4_level_avg_next : c4_level_avg_q;
      warmup_q[index_c[4]] <= (on_time_c[4] && !c4_ready) ? c4_warmup + 1'b1 : c4_warmup;
      last_car_lock_q[index_c[4]] <= c4_car_lock;
      last_sym_lock_q[index_c[4]] <= c4_sym_lock;
    end
  end

  symbol_token_t c5_symbol_q;
  logic [NumChannels-1:0] c5_lost_q;
  logic c5_update_q;
  norm_scale_t c5_scale_q;
  logic [LevelAvgW-1:0] c5_level_avg_q;
  logic signed [MetricW-1:0] c5_iq_q;
  logic signed [MetricW-1:0] c5_balance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c5_symbol_q <= '0;
      c5_lost_q <= '0;
      c5_update_q <= 1'b0;
      c5_scale_q <= '0;
      c5_level_avg_q <= '0;
      c5_iq_q <= '0;
      c5_balance_q <= '0;
    end else begin
      c5_symbol_q <= c4_symbol;
      c5_lost_q   <= '0;
      if (c4_lost) c5_lost_q[index_c[4]] <= 1'b1;
      c5_update_q <= on_time_c[4] && c4_ready;
      c5_scale_q <= power_scale(c4_power_avg);
      c5_level_avg_q <= c4_level_avg_next;
      c5_iq_q <= c4_iq_q;
      c5_balance_q <= c4_balance_q;
    end
  end

  assign symbol_o = c5_symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) amp_scale_q[c] <= '0;
    end else if (on_time_c[5]) begin
      amp_scale_q[index_c[5]] <= level_scale(c5_level_avg_q);
    end else if (reset_c[5]) begin
      amp_scale_q[index_c[5]] <= '0;
    end
  end
  assign lock_loss_o = c5_lost_q;

  // loop settings of the channel, read a stage ahead of use
  loop_cfg_t c7_cfg_q;
  loop_cfg_t c8_cfg_q;
  logic c9_third_q;
  logic c9_fll_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c7_cfg_q <= '0;
      c8_cfg_q <= '0;
      c9_third_q <= 1'b0;
      c9_fll_enable_q <= 1'b0;
    end else begin
      c7_cfg_q <= '{
          kp: cfg_i[index_c[6]].cr_kp,
          ki: cfg_i[index_c[6]].cr_ki,
          kf: cfg_i[index_c[6]].cr_kf,
          k3: cfg_i[index_c[6]].cr_k3,
          fll_enable: cfg_i[index_c[6]].fll_enable,
          third_enable: cfg_i[index_c[6]].third_enable,
          lock_on: cfg_i[index_c[6]].car_lock_on,
          lock_off: cfg_i[index_c[6]].car_lock_off
      };
      c8_cfg_q <= c7_cfg_q;
      c9_third_q <= c8_cfg_q.third_enable;
      c9_fll_enable_q <= c8_cfg_q.fll_enable;
    end
  end

  // scale by the reciprocal of the power mantissa, then by its exponent
  // The frequency error follows the phase error by a cycle and shares its multiplier.
  logic c6_update_q;
  logic [NormExpW-1:0] c6_exp_q;
  logic [RecipW-1:0] c6_recip_q;
  logic signed [MetricW-1:0] c6_freq_error_q;
  logic signed [MetricW-1:0] c5_shared_metric;
  logic [RecipW-1:0] c5_shared_recip;
  logic signed [ScaledW-1:0] c6_shared_q;
  logic signed [ScaledW-1:0] c6_balance_q;

  assign c5_shared_metric = token_q[5].slot ? c5_iq_q : c6_freq_error_q;
  assign c5_shared_recip = token_q[5].slot ? c5_scale_q.recip : c6_recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c6_update_q <= 1'b0;
      c6_exp_q <= '0;
      c6_recip_q <= '0;
      c6_freq_error_q <= '0;
      c6_shared_q <= '0;
      c6_balance_q <= '0;
    end else begin
      c6_update_q <= c5_update_q;
      c6_exp_q <= c5_scale_q.exponent;
      c6_recip_q <= c5_scale_q.recip;
      c6_freq_error_q <= c5_dot_q[MetricW-1] ? -c5_cross_q : c5_cross_q;
      c6_shared_q <= ScaledW'(c5_shared_metric) * ScaledW'($signed({1'b0, c5_shared_recip}));
      c6_balance_q <= ScaledW'(c5_balance_q) * ScaledW'($signed({1'b0, c5_scale_q.recip}));
    end
  end

  logic c7_update_q;
  logic [NormExpW-1:0] c7_exp_q;
  logic signed [NormW-1:0] c7_phase_error_q;
  logic signed [NormW-1:0] c7_balance_q;
  logic signed [NormW-1:0] c8_freq_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c7_update_q <= 1'b0;
      c7_exp_q <= '0;
      c7_phase_error_q <= '0;
      c7_balance_q <= '0;
      c8_freq_error_q <= '0;
    end else begin
      c7_update_q <= c6_update_q;
      c7_exp_q <= c6_exp_q;
      c7_phase_error_q <= normalize(c6_shared_q, c6_exp_q);
      c7_balance_q <= normalize(c6_balance_q, c6_exp_q);
      c8_freq_error_q <= normalize(c6_shared_q, c7_exp_q);
    end
  end

  // loop gains and lock average
  logic signed [LockAvgW-1:0] c7_lock_avg;
  logic signed [LockAvgW-1:0] c7_lock_avg_next;

  assign c7_lock_avg = reset_c[7] ? '0 : lock_avg_q[index_c[7]];
  assign c7_lock_avg_next = c7_update_q
      ? c7_lock_avg + LockAvgW'(c7_balance_q) - (c7_lock_avg >>> LockFracW)
      : c7_lock_avg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) lock_avg_q[c] <= '0;
    end else if (active_c[7]) begin
      lock_avg_q[index_c[7]] <= c7_lock_avg_next;
    end
  end

  // restart after a long absence of carrier lock
  // without a signal the frequency-locked aid walks the frequency integrator out of its
  // pull-in range within a few thousand symbols, so the loop is cleared instead
  logic [MissW-1:0] c7_miss;
  logic c7_car_lock;
  logic [MissW-1:0] c8_miss_q;
  logic c8_restart_q;

  assign c7_miss = reset_c[7] ? '0 : miss_q[index_c[7]];
  assign c7_car_lock = !reset_c[7] && car_lock_q[index_c[7]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_miss_q <= '0;
      c8_restart_q <= 1'b0;
    end else begin
      c8_miss_q <= c7_miss;
      c8_restart_q <= c7_update_q && !c7_car_lock && (c7_miss == MissW'(RestartStrobes - 1));
    end
  end

  // the proportional and drift products in the slot's first cycle, the integral and
  // frequency-locked aid's in its second
  logic c8_update_q;
  logic signed [NormW-1:0] c8_phase_error_q;
  logic signed [GainProductW-1:0] c8_phase_gain_q;
  logic signed [GainProductW-1:0] c8_shared_q;
  logic signed [LockAvgW-1:0] c8_lock_avg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_update_q <= 1'b0;
      c8_phase_error_q <= '0;
      c8_phase_gain_q <= '0;
      c8_shared_q <= '0;
      c8_lock_avg_q <= '0;
    end else begin
      c8_update_q <= c7_update_q;
      c8_phase_error_q <= c7_phase_error_q;
      c8_phase_gain_q <= token_q[7].slot ? times_mantissa(c7_phase_error_q, c7_cfg_q.kp[MantW-1:0])
          : times_mantissa(c8_phase_error_q, c8_cfg_q.ki[MantW-1:0]);
      c8_shared_q <= token_q[7].slot ? times_mantissa(c7_phase_error_q, c7_cfg_q.k3[MantW-1:0])
          : times_mantissa(c8_freq_error_q, c8_cfg_q.kf[MantW-1:0]);
      c8_lock_avg_q <= c7_lock_avg_next;
    end
  end

  // carrier lock with hysteresis
  logic signed [LockAvgW-LockFracW-1:0] c8_lock_level;
  logic c8_car_lock;
  logic c8_car_lock_next;
  logic [ShiftW-1:0] c9_fll_shift_q;

  assign c8_lock_level = (LockAvgW - LockFracW)'(c8_lock_avg_q >>> LockFracW);
  assign c8_car_lock   = !reset_c[8] && car_lock_q[index_c[8]];

  always_comb begin
    c8_car_lock_next = c8_car_lock;
    if (c8_update_q) begin
      if (!c8_car_lock && c8_lock_level > $signed({1'b0, c8_cfg_q.lock_on}))
        c8_car_lock_next = 1'b1;
      else if (c8_car_lock && c8_lock_level < $signed({1'b0, c8_cfg_q.lock_off}))
        c8_car_lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c9_fll_shift_q <= '0;
    else
      c9_fll_shift_q <= aid_shift(
          c8_cfg_q.kf[GainW-1-:ShiftW],
          c8_lock_level > $signed({2'b0, c8_cfg_q.lock_off[LockThreshW-1:1]})
      );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) car_lock_q[c] <= 1'b0;
    end else if (active_c[8]) begin
      car_lock_q[index_c[8]] <= c8_car_lock_next;
    end
  end

  logic [MissW-1:0] c8_miss_next;

  always_comb begin
    c8_miss_next = c8_miss_q;
    if (c8_update_q) c8_miss_next = (c8_car_lock || c8_restart_q) ? '0 : c8_miss_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) miss_q[c] <= '0;
    end else if (active_c[8]) begin
      miss_q[index_c[8]] <= c8_miss_next;
    end
  end

  logic c9_update_q;
  logic c9_restart_q;
  logic c9_car_lock_q;
  logic [PhaseAccW-1:0] c9_prop_q;
  logic [ShiftW-1:0] c9_integ_shift_q;
  loop_t c9_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c9_update_q <= 1'b0;
      c9_restart_q <= 1'b0;
      c9_car_lock_q <= 1'b0;
      c9_prop_q <= '0;
      c9_integ_shift_q <= '0;
      c9_drift_q <= '0;
    end else begin
      c9_update_q <= c8_update_q;
      c9_restart_q <= c8_restart_q;
      c9_car_lock_q <= c8_car_lock;
      c9_prop_q <= PhaseAccW'(apply_gain(c8_phase_gain_q, c8_cfg_q.kp[GainW-1-:ShiftW]));
      c9_integ_shift_q <= c8_cfg_q.ki[GainW-1-:ShiftW];
      c9_drift_q <= apply_gain(c8_shared_q, c8_cfg_q.k3[GainW-1-:ShiftW]);
    end
  end

  // drift and frequency integrators
  // Every wide sum has a cycle of its own and is registered before its saturation, and
  // the drift sum takes two. The channel's state is read at c8, c10 and c11 and written
  // back at c11 and c13, long before its next token 16 cycles later.
  loop_t c9_drift_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c9_drift_read_q <= '0;
    else
      c9_drift_read_q <= (reset_c[8] || c8_restart_q || !c8_cfg_q.third_enable) ? '0
          : drift_q[index_c[8]];
  end

  logic c11_drift_valid;
  logic [DriftSumW-1:0] c11_drift_sum;

  cbm_add_pipe #(
      .Width(DriftSumW),
      .Stages(2)
  ) u_drift_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(c9_update_q && c9_third_q),
      .a_i(DriftSumW'(c9_drift_read_q)),
      .b_i(DriftSumW'(c9_drift_q)),
      .valid_o(c11_drift_valid),
      .sum_o(c11_drift_sum),
      /* verilator lint_off PINCONNECTEMPTY */
      .carry_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic c10_update_q;
  logic c10_restart_q;
  logic [PhaseAccW-1:0] c10_prop_q;
  loop_t c10_integ_q;
  loop_t c10_fll_q;
  loop_t c10_drift_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c10_update_q <= 1'b0;
      c10_restart_q <= 1'b0;
      c10_prop_q <= '0;
      c10_integ_q <= '0;
      c10_fll_q <= '0;
      c10_drift_keep_q <= '0;
    end else begin
      c10_update_q <= c9_update_q;
      c10_restart_q <= c9_restart_q;
      c10_prop_q <= c9_prop_q;
      c10_integ_q <= apply_gain(c8_phase_gain_q, c9_integ_shift_q);
      c10_fll_q <= (c9_fll_enable_q && !c9_car_lock_q) ? apply_gain(c8_shared_q, c9_fll_shift_q)
          : '0;
      c10_drift_keep_q <= c9_drift_read_q;
    end
  end

  // phase and frequency state, read a cycle before the sums that use it
  logic c10_third_q;
  logic [PhaseAccW-1:0] c10_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c10_third_q <= 1'b0;
    else c10_third_q <= c9_third_q;
  end

  assign c10_phase = (reset_c[10] || c10_restart_q) ? '0 : phase_q[index_c[10]];

  logic c11_update_q;
  logic c11_restart_q;
  logic c11_drift_update_q;
  logic signed [DriftSumW-1:0] c11_gain_sum_q;
  loop_t c11_drift_keep_q;
  logic [PhaseAccW-1:0] c11_phase_q;
  logic [PhaseAccW-1:0] c11_prop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c11_update_q <= 1'b0;
      c11_restart_q <= 1'b0;
      c11_drift_update_q <= 1'b0;
      c11_gain_sum_q <= '0;
      c11_drift_keep_q <= '0;
      c11_phase_q <= '0;
      c11_prop_q <= '0;
    end else begin
      c11_update_q <= c10_update_q;
      c11_restart_q <= c10_restart_q;
      c11_drift_update_q <= c10_update_q && c10_third_q;
      c11_gain_sum_q <= DriftSumW'(c10_integ_q) + DriftSumW'(c10_fll_q);
      c11_drift_keep_q <= c10_drift_keep_q;
      c11_phase_q <= c10_phase;
      c11_prop_q <= c10_prop_q;
    end
  end

  loop_t c11_freq;
  loop_t c11_drift;

  assign c11_freq = (reset_c[11] || c11_restart_q) ? '0 : freq_q[index_c[11]];

  assign c11_drift = c11_drift_update_q ? sat_loop(64'($signed(c11_drift_sum))) : c11_drift_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) drift_q[c] <= '0;
    end else if (active_c[11]) begin
      drift_q[index_c[11]] <= c11_drift;
    end
  end

  logic c12_update_q;
  logic signed [FreqSumW-1:0] c12_freq_part_q;
  loop_t c12_drift_q;
  loop_t c12_freq_q;
  logic [PhaseAccW-1:0] c12_phase_q;
  logic [PhaseAccW-1:0] c12_phase_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c12_update_q <= 1'b0;
      c12_freq_part_q <= '0;
      c12_drift_q <= '0;
      c12_freq_q <= '0;
      c12_phase_q <= '0;
      c12_phase_sum_q <= '0;
    end else begin
      c12_update_q <= c11_update_q;
      c12_freq_part_q <= FreqSumW'(c11_freq) + FreqSumW'(c11_gain_sum_q);
      c12_drift_q <= c11_drift;
      c12_freq_q <= c11_freq;
      c12_phase_q <= c11_phase_q;
      c12_phase_sum_q <= c11_phase_q + c11_prop_q;
    end
  end

  logic c13_update_q;
  logic signed [FreqSumW-1:0] c13_freq_sum_q;
  loop_t c13_freq_q;
  logic [PhaseAccW-1:0] c13_phase_q;
  logic [PhaseAccW-1:0] c13_phase_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c13_update_q <= 1'b0;
      c13_freq_sum_q <= '0;
      c13_freq_q <= '0;
      c13_phase_q <= '0;
      c13_phase_sum_q <= '0;
    end else begin
      c13_update_q <= c12_update_q;
      c13_freq_sum_q <= c12_freq_part_q + FreqSumW'(c12_drift_q);
      c13_freq_q <= c12_freq_q;
      c13_phase_q <= c12_phase_q;
      c13_phase_sum_q <= c12_phase_sum_q;
    end
  end

  // frequency and phase corrections
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        freq_q[c]  <= '0;
        phase_q[c] <= '0;
      end
    end else if (active_c[13]) begin
      if (c13_update_q) begin
        freq_q[index_c[13]]  <= sat_loop(64'(c13_freq_sum_q));
        phase_q[index_c[13]] <= c13_phase_sum_q;
      end else begin
        freq_q[index_c[13]]  <= c13_freq_q;
        phase_q[index_c[13]] <= c13_phase_q;
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_corr
    assign corr_o[c].freq  = freq_q[c][LoopW-1-:PhaseW];
    assign corr_o[c].phase = phase_q[c][PhaseAccW-1-:CarrierPhaseW];
  end

  // assertions
  `CBM_ASSERT(a_slot_spacing, interp_i.slot |=> !interp_i.slot, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_symbol_known, symbol_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_lock_loss_known, lock_loss_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_without_slot, symbol_o.strobe && !symbol_o.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_lock_loss_onehot, $onehot0(lock_loss_o), clk_i, rst_ni)
  `CBM_ASSERT(a_power_from_strobe, symbol_o.strobe || symbol_o.power == '0, clk_i, rst_ni)
  `CBM_COVER(c_car_lock, symbol_o.car_lock, clk_i, rst_ni)
  `CBM_COVER(c_lock_loss, |lock_loss_o, clk_i, rst_ni)
  `CBM_ASSERT(a_restart_unlocked, c8_restart_q |-> c8_update_q && !c8_car_lock, clk_i, rst_ni)
  `CBM_COVER(c_restart, c8_restart_q, clk_i, rst_ni)
  `CBM_ASSERT(a_drift_sum_aligned, c11_drift_valid == c11_drift_update_q, clk_i, rst_ni)

endmodule
