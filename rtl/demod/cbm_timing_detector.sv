module cbm_timing_detector
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
  import cbm_timing_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // the detector reads the slot header and samples of the tokens
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_header_t s10_header_i,
    input interp_token_t interp_next_i,
    input interp_token_t interp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumChannels-1:0] sym_lock_i,

    output timing_header_t s15_header_o,
    output timing_header_t s16_header_o,
    output logic signed [NormW-1:0] s16_error_o,
    output logic s17_update_o,
    output logic s17_eye_update_o,
    output logic signed [NormW-1:0] s17_error_o,
    output logic signed [NormW-1:0] s17_eye_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SampleW = DemodW;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned CrossW = DiffW + SampleW;
  localparam int unsigned MetricW = CrossW + 2;
  localparam int unsigned PowerSumW = SquareW + 1;
  localparam int unsigned WarmupStrobes = 16;
  localparam int unsigned WarmupW = 5;
  localparam int unsigned ScaledW = MetricW + RecipW + 1;
  localparam int unsigned TrackFracW = 8;
  localparam int unsigned TimingAvgW = PowerAvgW + TrackFracW - PowerFracW;

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [SampleW-1:0] sample_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // per-channel state
  demod_sample_t last_on_q[NumChannels];
  demod_sample_t last_mid_q[NumChannels];
  logic signed [PowerSumW-1:0] mid_balance_q[NumChannels];
  logic signed [PowerSumW-1:0] last_on_balance_q[NumChannels];
  logic [TimingAvgW-1:0] power_avg_q[NumChannels];
  norm_scale_t scale_q[NumChannels];
  logic [WarmupW-1:0] warmup_q[NumChannels];

  // pipeline registers, sN valid N cycles after the unit's input
  timing_header_t header_q[12:16];
  logic strobe_q[12:14];
  logic on_time_q[12:14];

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
  logic [SquareW-1:0] s13_square_q;
  logic [SquareW-1:0] s13_square_re_q;
  logic signed [CrossW-1:0] s13_cross_q;
  logic signed [CrossW-1:0] s13_cross_re_q;
  logic signed [MetricW-1:0] s14_dot_q;
  logic [PowerSumW-1:0] s14_power_q;
  logic signed [PowerSumW-1:0] s14_balance_q;
  logic signed [MetricW-1:0] s14_error_q;
  logic s15_update_q;
  logic s15_eye_update_q;
  logic signed [ScaledW-1:0] s15_shared_q;
  logic signed [MetricW-1:0] s15_eye_q;
  norm_scale_t s15_scale_q;
  logic s16_update_q;
  logic s16_eye_update_q;
  logic signed [NormW-1:0] s16_error_q;
  logic [NormExpW-1:0] s16_exp_q;
  logic s17_update_q;
  logic s17_eye_update_q;
  logic signed [NormW-1:0] s17_error_q;
  logic signed [NormW-1:0] s17_eye_q;

  // slot header past the interpolator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 12; g <= 16; g++) header_q[g] <= '0;
      for (int g = 12; g <= 14; g++) begin
        strobe_q[g]  <= 1'b0;
        on_time_q[g] <= 1'b0;
      end
    end else begin
      header_q[12] <= '{
          slot: interp_i.slot,
          channel: interp_i.channel,
          channel_reset: interp_i.channel_reset,
          gen: interp_i.gen
      };
      strobe_q[12] <= interp_i.strobe;
      on_time_q[12] <= interp_i.on_time;
      for (int g = 13; g <= 16; g++) header_q[g] <= header_q[g-1];
      for (int g = 13; g <= 14; g++) begin
        strobe_q[g]  <= strobe_q[g-1];
        on_time_q[g] <= on_time_q[g-1];
      end
    end
  end

  // gardner operands
  // The real parts are read a stage early and multiplied a cycle ahead of the imaginary
  // parts, so that both share the detector's multipliers. At that stage the channel's
  // state is looked up by the interpolator's own header, which the equalized token
  // repeats, so that only the equalizer's choice of sample reaches the subtraction.
  logic s10_active;
  logic s10_reset;
  index_t s10_index;
  sample_t s10_last_on_re;
  sample_t s10_last_mid_re;
  logic s11_active;
  logic s11_reset;
  index_t s11_index;
  demod_sample_t s11_last_on;
  demod_sample_t s11_last_mid;

  assign s10_active = active(s10_header_i.slot, s10_header_i.channel);
  assign s10_reset = s10_active && s10_header_i.channel_reset;
  assign s10_index = index_t'(s10_header_i.channel);
  assign s10_last_on_re = s10_reset ? '0 : last_on_q[s10_index].re;
  assign s10_last_mid_re = s10_reset ? '0 : last_mid_q[s10_index].re;
  assign s11_active = active(interp_i.slot, interp_i.channel);
  assign s11_reset = s11_active && interp_i.channel_reset;
  assign s11_index = index_t'(interp_i.channel);
  assign s11_last_on = s11_reset ? '0 : last_on_q[s11_index];
  assign s11_last_mid = s11_reset ? '0 : last_mid_q[s11_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        last_on_q[c]  <= '0;
        last_mid_q[c] <= '0;
      end
    end else if (s11_active) begin
      last_on_q[s11_index]  <= interp_i.on_time ? interp_i.sample : s11_last_on;
      last_mid_q[s11_index] <= (interp_i.strobe && !interp_i.on_time) ? interp_i.sample : s11_last_mid;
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
      s11_value_re_q <= interp_next_i.sample.re;
      s11_diff_re_q <= DiffW'(s10_last_on_re) - DiffW'(interp_next_i.sample.re);
      s11_mid_re_q <= s10_last_mid_re;
      s11_last_on_re_q <= s10_last_on_re;
      s12_value_im_q <= interp_i.sample.im;
      s12_diff_im_q <= DiffW'(s11_last_on.im) - DiffW'(interp_i.sample.im);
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
    if (interp_i.slot) begin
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
      s14_balance_q <= '0;
      s14_error_q <= '0;
      s14_dot_q   <= '0;
    end else begin
      s14_power_q <= PowerSumW'(s13_square_re_q) + PowerSumW'(s13_square_q);
      s14_balance_q <= PowerSumW'(s13_square_re_q) - PowerSumW'(s13_square_q);
      s14_error_q <= MetricW'(s13_cross_re_q) + MetricW'(s13_cross_q);
      s14_dot_q <= MetricW'(s13_dot_re_q) + MetricW'(s13_dot_q);
    end
  end

  // power average and eye metric
  // The channel's state is read at s13, a cycle before its write at s14, which
  // is safe because a channel's tokens never come on consecutive cycles.
  logic s13_reset;
  index_t s13_index;
  logic s13_locked;
  logic [TimingAvgW-1:0] s13_power_avg;
  logic s14_locked_q;
  logic [TimingAvgW-1:0] s14_power_avg_q;
  logic [TimingAvgW-1:0] s14_power_decay_q;
  norm_scale_t s14_scale_q;
  logic [WarmupW-1:0] s14_warmup_q;
  logic signed [PowerSumW-1:0] s14_mid_balance_q;
  logic signed [PowerSumW-1:0] s14_last_on_balance_q;

  assign s13_reset = active(header_q[13].slot, header_q[13].channel) && header_q[13].channel_reset;
  assign s13_index = index_t'(header_q[13].channel);
  assign s13_power_avg = power_avg_q[s13_index];
  assign s13_locked = !s13_reset && sym_lock_i[s13_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s14_locked_q <= 1'b0;
      s14_power_avg_q <= '0;
      s14_power_decay_q <= '0;
      s14_scale_q <= '0;
      s14_warmup_q <= '0;
      s14_mid_balance_q <= '0;
      s14_last_on_balance_q <= '0;
    end else begin
      s14_locked_q <= s13_locked;
      s14_power_avg_q <= s13_reset ? '0 : s13_power_avg;
      s14_power_decay_q <= s13_reset ? '0
          : s13_power_avg - (s13_power_avg >> (s13_locked ? TrackFracW : PowerFracW));
      s14_scale_q <= s13_reset ? '0 : scale_q[s13_index];
      s14_warmup_q <= s13_reset ? '0 : warmup_q[s13_index];
      s14_mid_balance_q <= s13_reset ? '0 : mid_balance_q[s13_index];
      s14_last_on_balance_q <= s13_reset ? '0 : last_on_balance_q[s13_index];
    end
  end

  logic s14_active;
  index_t s14_index;
  logic s14_on_time;
  logic s14_mid;
  logic [TimingAvgW-1:0] s14_power_avg;
  logic [TimingAvgW-1:0] s14_power_add;
  logic [WarmupW-1:0] s14_warmup;
  logic s14_primed;
  logic s14_ready;
  logic signed [PowerSumW-1:0] s14_mid_balance;
  logic signed [PowerSumW-1:0] s14_last_on_balance;
  logic signed [PowerSumW:0] s14_on_balance_sum;
  logic [TimingAvgW-1:0] s14_power_avg_next;

  assign s14_active = active(header_q[14].slot, header_q[14].channel);
  assign s14_index = index_t'(header_q[14].channel);
  assign s14_on_time = s14_active && strobe_q[14] && on_time_q[14];
  assign s14_mid = s14_active && strobe_q[14] && !on_time_q[14];
  assign s14_power_avg = s14_power_avg_q;
  assign s14_warmup = s14_warmup_q;
  assign s14_primed = (s14_warmup != '0);
  assign s14_ready = (s14_warmup == WarmupW'(WarmupStrobes));
  assign s14_mid_balance = s14_mid_balance_q;
  assign s14_last_on_balance = s14_last_on_balance_q;
  assign s14_on_balance_sum = (PowerSumW + 1)'(s14_last_on_balance)
      + (PowerSumW + 1)'(s14_balance_q);
  assign s14_power_add = s14_locked_q
      ? TimingAvgW'(s14_power_q)
      : TimingAvgW'(s14_power_q) << (TrackFracW - PowerFracW);
  assign s14_power_avg_next = s14_primed
      ? s14_power_decay_q + s14_power_add
      : TimingAvgW'(s14_power_q) << TrackFracW;

  // The detectors use the scale taken before the previous on-time strobe. An average
  // that holds y(k-1) correlates with the Gardner output and shifts the lock point in
  // proportion to the noise power.
  // Under symbol lock the average spans 256 strobes instead of 16. The pulses' overlap
  // makes every recent power term depend on the same symbols as the Gardner output, and
  // with a 16-strobe average that moved the lock point by about 1 ns at 2.5 MBd.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        power_avg_q[c] <= '0;
        scale_q[c] <= '0;
        warmup_q[c] <= '0;
        mid_balance_q[c] <= '0;
        last_on_balance_q[c] <= '0;
      end
    end else if (s14_active) begin
      power_avg_q[s14_index] <= s14_on_time ? s14_power_avg_next : s14_power_avg;
      scale_q[s14_index] <= s14_on_time
          ? power_scale(PowerAvgW'(s14_power_avg >> (TrackFracW - PowerFracW))) : s14_scale_q;
      warmup_q[s14_index] <= (s14_on_time && !s14_ready) ? s14_warmup + 1'b1 : s14_warmup;
      mid_balance_q[s14_index] <= s14_mid ? s14_balance_q : s14_mid_balance;
      last_on_balance_q[s14_index] <= s14_on_time ? s14_balance_q : s14_last_on_balance;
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
      s15_eye_q <= MetricW'(s14_on_balance_sum >>> 1) - MetricW'(s14_mid_balance);
      s15_scale_q <= s14_scale_q;
    end
  end

  // the error is normalized a cycle ahead of the eye metric
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_update_q <= 1'b0;
      s16_eye_update_q <= 1'b0;
      s16_error_q <= '0;
      s16_exp_q <= '0;
    end else begin
      s16_update_q <= s15_update_q;
      s16_eye_update_q <= s15_eye_update_q;
      s16_error_q <= normalize(64'(s15_shared_q), s15_scale_q.exponent);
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
      s17_eye_q <= normalize(64'(s15_shared_q), s16_exp_q);
    end
  end

  assign s15_header_o = header_q[15];
  assign s16_header_o = header_q[16];
  assign s16_error_o = s16_error_q;
  assign s17_update_o = s17_update_q;
  assign s17_eye_update_o = s17_eye_update_q;
  assign s17_error_o = s17_error_q;
  assign s17_eye_o = s17_eye_q;

  // assertions
  `CBM_ASSERT(a_warmup_range, s14_warmup <= WarmupW'(WarmupStrobes), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_eye_without_update, s17_eye_update_q && !s17_update_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_error_known, s16_error_q, clk_i, rst_ni)
  `CBM_COVER(c_error_saturated, s16_update_q && (s16_error_q == 16'sh7fff || s16_error_q == 16'sh8000),
             clk_i, rst_ni)

endmodule
