module cbm_carrier_detect
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels,
    parameter int unsigned IndexW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic scale_read_i,
    input logic [IndexW-1:0] scale_index_i,
    input interp_token_t token_i[1:13],
    input logic active_i[1:13],
    input logic reset_i[1:13],
    input logic on_time_i[1:13],
    input logic [IndexW-1:0] index_i[1:13],
    input interp_token_t eq_token_i[1:5],
    input logic eq_active_i[1:5],
    input logic eq_reset_i[1:5],
    input logic eq_on_time_i[1:5],
    input logic [IndexW-1:0] eq_index_i[1:5],
    input eq_state_t eq_state_i[NumChannels],
    input logic [NumChannels-1:0] car_lock_i,

    output symbol_token_t symbol_o,
    output logic [NumChannels-1:0] lock_loss_o,
    output logic update_o,
    output logic signed [NormW-1:0] phase_error_o,
    output logic signed [NormW-1:0] balance_o,
    output logic signed [NormW-1:0] freq_error_o,
    output logic [2*DemodW:0] power_o,
    output logic [2*DemodW:0] power_mean_o
);

  `include "cbm_assert.svh"

  localparam int unsigned SampleW = DemodW;
  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned SumW = SquareW + 1;
  localparam int unsigned MetricW = SumW + 2;
  localparam int unsigned WarmupStrobes = 16;
  localparam int unsigned WarmupW = 5;
  localparam int unsigned ScaledW = MetricW + RecipW + 1;
  localparam int unsigned AmpProductW = SampleW + AmpW + 1;
  localparam int unsigned ScaledSymbolW = 16;
  localparam int unsigned ScaledFracW = 4;
  localparam int unsigned ScaledSquareW = 2 * ScaledSymbolW;

  typedef logic [IndexW-1:0] index_t;

  function automatic logic signed [ScaledSymbolW-1:0] sat_scaled(
      input logic signed [AmpProductW-1:0] v);
    if (v > AmpProductW'(32767)) return 16'sh7fff;
    if (v < -AmpProductW'(32768)) return 16'sh8000;
    return v[ScaledSymbolW-1:0];
  endfunction

  // stage flags and tokens from the unit's pipeline
  interp_token_t token_q[1:13];
  logic active_c[1:13];
  logic reset_c[1:13];
  logic on_time_c[1:13];
  index_t index_c[1:13];
  interp_token_t eq_q[1:5];
  logic eq_active_c[1:5];
  logic eq_reset_c[1:5];
  logic eq_on_time_c[1:5];
  index_t eq_index_c[1:5];

  assign token_q = token_i;
  assign active_c = active_i;
  assign reset_c = reset_i;
  assign on_time_c = on_time_i;
  assign index_c = index_i;
  assign eq_q = eq_token_i;
  assign eq_active_c = eq_active_i;
  assign eq_reset_c = eq_reset_i;
  assign eq_on_time_c = eq_on_time_i;
  assign eq_index_c = eq_index_i;

  // per-channel state
  demod_sample_t last_on_q[NumChannels];
  logic [PowerAvgW-1:0] power_avg_q[NumChannels];
  logic [LevelAvgW-1:0] level_avg_q[NumChannels];
  amp_scale_t amp_scale_q[NumChannels];
  logic [WarmupW-1:0] warmup_q[NumChannels];
  logic level_primed_q[NumChannels];
  logic last_car_lock_q[NumChannels];
  logic last_sym_lock_q[NumChannels];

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
      c1_amp_scale_q <= scale_read_i ? amp_scale_q[scale_index_i] : '0;

      c2_amp_product_q[0] <= AmpProductW'(eq_q[1].sample.re) * AmpProductW'($signed(
          {1'b0, c1_amp_scale_q.amp}
      ));
      c2_amp_product_q[1] <= AmpProductW'(eq_q[1].sample.im) * AmpProductW'($signed(
          {1'b0, c1_amp_scale_q.amp}
      ));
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
      c2_left = '{
          token_q[3].sample.re,
          token_q[3].sample.im,
          token_q[3].sample.im,
          token_q[3].sample.re
      };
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

  // power of the equalized interpolant for the level average
  logic [SquareW-1:0] c3_eq_square_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_eq_square_q <= '{default: '0};
    end else begin
      c3_eq_square_q[0] <= SquareW'(eq_q[2].sample.re) * SquareW'(eq_q[2].sample.re);
      c3_eq_square_q[1] <= SquareW'(eq_q[2].sample.im) * SquareW'(eq_q[2].sample.im);
    end
  end

  // sums, the dot and cross products a cycle after the others
  logic [SumW-1:0] c4_power_q;
  logic [SumW-1:0] c4_eq_power_q;
  logic signed [MetricW-1:0] c4_balance_q;
  logic signed [MetricW-1:0] c4_iq_q;
  logic signed [MetricW-1:0] c5_dot_q;
  logic signed [MetricW-1:0] c5_cross_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_power_q <= '0;
      c4_eq_power_q <= '0;
      c4_balance_q <= '0;
      c4_iq_q <= '0;
      c5_dot_q <= '0;
      c5_cross_q <= '0;
    end else begin
      c4_power_q <= SumW'(MetricW'(c3_product_q[0]) + MetricW'(c3_product_q[1]));
      c4_eq_power_q <= SumW'(c3_eq_square_q[0]) + SumW'(c3_eq_square_q[1]);
      c4_balance_q <= MetricW'(c3_product_q[0]) - MetricW'(c3_product_q[1]);
      c4_iq_q <= MetricW'(c3_product_q[2]);
      c5_dot_q <= MetricW'(c3_product_q[0]) + MetricW'(c3_product_q[1]);
      c5_cross_q <= MetricW'(c3_product_q[2]) - MetricW'(c3_product_q[3]);
    end
  end

  // power average, output token and lock-loss events
  // The channel's state is read at c3, a cycle before its write at c4, which
  // is safe because a channel's tokens never come on consecutive cycles. The power average
  // follows the undelayed stream, and the level average, locks and token the equalized one.
  logic [PowerAvgW-1:0] c3_power_avg;
  logic [PowerAvgW-1:0] c4_power_avg_q;
  logic [PowerAvgW-1:0] c4_power_decay_q;
  logic [LevelAvgW-1:0] c3_level_avg;
  logic [LevelAvgW-1:0] c4_level_avg_q;
  logic [LevelAvgW-1:0] c4_level_decay_q;
  logic [WarmupW-1:0] c4_warmup_q;
  logic c4_level_primed_q;
  logic c4_car_lock_q;
  logic c4_last_car_lock_q;
  logic c4_last_sym_lock_q;

  assign c3_power_avg = power_avg_q[index_c[3]];
  assign c3_level_avg = level_avg_q[eq_index_c[3]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_power_avg_q <= '0;
      c4_power_decay_q <= '0;
      c4_level_avg_q <= '0;
      c4_level_decay_q <= '0;
      c4_warmup_q <= '0;
      c4_level_primed_q <= 1'b0;
      c4_car_lock_q <= 1'b0;
      c4_last_car_lock_q <= 1'b0;
      c4_last_sym_lock_q <= 1'b0;
    end else begin
      c4_power_avg_q <= reset_c[3] ? '0 : c3_power_avg;
      c4_power_decay_q <= reset_c[3] ? '0 : c3_power_avg - (c3_power_avg >> PowerFracW);
      c4_warmup_q <= reset_c[3] ? '0 : warmup_q[index_c[3]];
      c4_level_avg_q <= eq_reset_c[3] ? '0 : c3_level_avg;
      c4_level_decay_q <= eq_reset_c[3] ? '0 : c3_level_avg - (c3_level_avg >> LevelFracW);
      c4_level_primed_q <= !eq_reset_c[3] && level_primed_q[eq_index_c[3]];
      c4_car_lock_q <= eq_active_c[3] && !eq_reset_c[3] && car_lock_i[eq_index_c[3]];
      c4_last_car_lock_q <= last_car_lock_q[eq_index_c[3]];
      c4_last_sym_lock_q <= last_sym_lock_q[eq_index_c[3]];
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
  assign c4_level_avg_next = c4_level_primed_q
      ? c4_level_decay_q + LevelAvgW'(c4_eq_power_q)
      : LevelAvgW'(c4_eq_power_q) << LevelFracW;
  assign c4_car_lock = c4_car_lock_q;
  assign c4_sym_lock = eq_q[4].sym_lock;
  assign c4_soft_wide = ((ScaledSymbolW + 1)'(c4_scaled_q)
      + (ScaledSymbolW + 1)'(1 <<< (ScaledFracW - 1))) >>> ScaledFracW;
  assign c4_power = PowerW'((c4_scaled_square_q[0] + c4_scaled_square_q[1]
      + ScaledSquareW'(1 << (2 * ScaledFracW - 1))) >> (2 * ScaledFracW));
  assign c4_lost = eq_active_c[4] && !eq_reset_c[4]
      && ((c4_last_car_lock_q && !c4_car_lock) || (c4_last_sym_lock_q && !c4_sym_lock));

  always_comb begin
    c4_symbol = '0;
    c4_symbol.slot = eq_q[4].slot;
    c4_symbol.channel = eq_q[4].channel;
    c4_symbol.channel_reset = eq_q[4].channel_reset;
    c4_symbol.gen = eq_q[4].gen;
    c4_symbol.strobe = eq_on_time_c[4];
    c4_symbol.position = eq_q[4].position;
    c4_symbol.car_lock = c4_car_lock;
    c4_symbol.sym_lock = c4_sym_lock;
    if (eq_active_c[4]) c4_symbol.eq = eq_state_i[eq_index_c[4]];
    if (eq_on_time_c[4]) begin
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
        warmup_q[c] <= '0;
      end
    end else if (active_c[4]) begin
      power_avg_q[index_c[4]] <= on_time_c[4] ? c4_power_avg_next : c4_power_avg;
      warmup_q[index_c[4]] <= (on_time_c[4] && !c4_ready) ? c4_warmup + 1'b1 : c4_warmup;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        level_avg_q[c] <= '0;
        level_primed_q[c] <= 1'b0;
        last_car_lock_q[c] <= 1'b0;
        last_sym_lock_q[c] <= 1'b0;
      end
    end else if (eq_active_c[4]) begin
      level_avg_q[eq_index_c[4]] <= eq_on_time_c[4] ? c4_level_avg_next : c4_level_avg_q;
      level_primed_q[eq_index_c[4]] <= eq_on_time_c[4] || c4_level_primed_q;
      last_car_lock_q[eq_index_c[4]] <= c4_car_lock;
      last_sym_lock_q[eq_index_c[4]] <= c4_sym_lock;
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
      if (c4_lost) c5_lost_q[eq_index_c[4]] <= 1'b1;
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
    end else if (eq_on_time_c[5]) begin
      amp_scale_q[eq_index_c[5]] <= level_scale(c5_level_avg_q);
    end else if (eq_reset_c[5]) begin
      amp_scale_q[eq_index_c[5]] <= '0;
    end
  end
  assign lock_loss_o = c5_lost_q;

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
  assign c5_shared_recip  = token_q[5].slot ? c5_scale_q.recip : c6_recip_q;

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
      c7_phase_error_q <= normalize(64'(c6_shared_q), c6_exp_q);
      c7_balance_q <= normalize(64'(c6_balance_q), c6_exp_q);
      c8_freq_error_q <= normalize(64'(c6_shared_q), c7_exp_q);
    end
  end

  assign power_o = c4_power_q;
  assign power_mean_o = SumW'(c4_power_avg >> PowerFracW);
  assign update_o = c7_update_q;
  assign phase_error_o = c7_phase_error_q;
  assign balance_o = c7_balance_q;
  assign freq_error_o = c8_freq_error_q;

  // assertions
  `CBM_ASSERT_KNOWN(a_symbol_known, symbol_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_lock_loss_known, lock_loss_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_strobe_without_slot, symbol_o.strobe && !symbol_o.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_lock_loss_onehot, $onehot0(lock_loss_o), clk_i, rst_ni)
  `CBM_ASSERT(a_power_from_strobe, symbol_o.strobe || symbol_o.power == '0, clk_i, rst_ni)
  `CBM_ASSERT(a_update_on_time, c5_update_q |-> on_time_c[5], clk_i, rst_ni)
  `CBM_COVER(c_car_lock, symbol_o.car_lock, clk_i, rst_ni)
  `CBM_COVER(c_lock_loss, |lock_loss_o, clk_i, rst_ni)

endmodule
