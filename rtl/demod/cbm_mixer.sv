module cbm_mixer
  import cbm_pkg::*;
  import cbm_sincos_pkg::*;
#(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned CorrHoldTokens = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input token_t token_i,
    input logic [PhaseW-1:0] tune_i[NumChannels],
    input carrier_corr_t corr_i[NumChannels],

    output mf_token_t token_o,
    output logic [NumChannels-1:0] saturation_o
);

  `include "cbm_assert.svh"

  localparam int unsigned SinLatency = 4;
  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned HoldW = $clog2(CorrHoldTokens + 1);
  localparam int unsigned ProductW = BinSampleW + SinW;
  localparam int unsigned SumW = ProductW + 1;
  // sine amplitude is 2^17 and the output keeps the top DemodW bits of the bin sample
  localparam int unsigned OutShift = (SinW - 1) + (BinSampleW - DemodW);
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (OutShift - 1);
  localparam logic signed [DemodW-1:0] OutMax = {1'b0, {(DemodW - 1) {1'b1}}};
  localparam logic signed [DemodW-1:0] OutMin = {1'b1, {(DemodW - 1) {1'b0}}};

  typedef struct packed {
    logic slot;
    channel_t channel;
    frame_t frame;
    logic data_valid;
    logic channel_reset;
    gen_t gen;
  } header_t;

  header_t header_in;

  assign header_in = '{
          slot: token_i.slot,
          channel: token_i.channel,
          frame: token_i.frame,
          data_valid: token_i.data_valid,
          channel_reset: token_i.channel_reset,
          gen: token_i.gen
      };

  // channel context read
  logic [HoldW-1:0] hold_q[NumChannels];
  logic corr_hold;
  logic in_range;
  logic [IndexW-1:0] index;
  logic [PhaseW-1:0] acc_q[NumChannels];
  logic [PhaseW-1:0] acc_read;
  logic [PhaseW-1:0] tune_read;
  carrier_corr_t corr_read;

  assign in_range  = (int'(token_i.channel) < NumChannels);
  assign index     = token_i.channel[IndexW-1:0];
  assign acc_read  = in_range ? acc_q[index] : '0;
  assign tune_read = in_range ? tune_i[index] : '0;
  assign corr_read = (in_range && !corr_hold) ? corr_i[index] : '0;

  // corrections are ignored for the first tokens after a reset, because the
  // carrier loop clears them only when the reset token reaches it and the old
  // lock must not reach the new channel
  assign corr_hold = token_i.channel_reset || (in_range && (hold_q[index] != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        hold_q[c] <= '0;
      end
    end else if (token_i.slot && in_range) begin
      if (token_i.channel_reset) begin
        hold_q[index] <= HoldW'(CorrHoldTokens - 1);
      end else if (hold_q[index] != '0) begin
        hold_q[index] <= hold_q[index] - 1'b1;
      end
    end
  end

  header_t header_q1;
  bin_sample_t sample_q1;
  logic update_q1;
  logic [PhaseW-1:0] acc_q1;
  logic [PhaseW-1:0] tune_q1;
  logic [PhaseW-1:0] corr_freq_q1;
  logic [CarrierPhaseW-1:0] corr_phase_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q1 <= '0;
      sample_q1 <= '0;
      update_q1 <= 1'b0;
      acc_q1 <= '0;
      tune_q1 <= '0;
      corr_freq_q1 <= '0;
      corr_phase_q1 <= '0;
    end else begin
      header_q1 <= header_in;
      sample_q1 <= token_i.sample;
      update_q1 <= token_i.slot && in_range;
      acc_q1 <= token_i.channel_reset ? '0 : acc_read;
      tune_q1 <= tune_read;
      corr_freq_q1 <= corr_read.freq;
      corr_phase_q1 <= corr_read.phase;
    end
  end

  // accumulator write-back and mixing phase
  // The step is summed with the accumulator here rather than at the read, to
  // keep the channel select out of the adder's cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        acc_q[c] <= '0;
      end
    end else if (update_q1) begin
      acc_q[header_q1.channel[IndexW-1:0]] <= acc_q1 + tune_q1 + corr_freq_q1;
    end
  end

  logic [SinPhaseW-1:0] phase_q2;
  header_t header_q2;
  bin_sample_t sample_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q2  <= '0;
      header_q2 <= '0;
      sample_q2 <= '0;
    end else begin
      phase_q2 <= SinPhaseW'((acc_q1 + {corr_phase_q1, {(PhaseW - CarrierPhaseW) {1'b0}}}) >>
                             (PhaseW - SinPhaseW));
      header_q2 <= header_q1;
      sample_q2 <= sample_q1;
    end
  end

  // sine and cosine, with the sample delayed to match
  logic signed [SinW-1:0] sin_value;
  logic signed [SinW-1:0] cos_value;

  cbm_sincos u_sincos (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_q2),
      .sin_o  (sin_value),
      .cos_o  (cos_value)
  );

  header_t header_delay_q[SinLatency];
  bin_sample_t sample_delay_q[SinLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SinLatency; i++) begin
        header_delay_q[i] <= '0;
        sample_delay_q[i] <= '0;
      end
    end else begin
      header_delay_q[0] <= header_q2;
      sample_delay_q[0] <= sample_q2;
      for (int i = 1; i < SinLatency; i++) begin
        header_delay_q[i] <= header_delay_q[i-1];
        sample_delay_q[i] <= sample_delay_q[i-1];
      end
    end
  end

  header_t header_q6;
  bin_sample_t sample_q6;

  assign header_q6 = header_delay_q[SinLatency-1];
  assign sample_q6 = sample_delay_q[SinLatency-1];

  // sample times exp(-j phase)
  typedef logic signed [ProductW-1:0] product_t;

  product_t re_cos_q7;
  product_t im_sin_q7;
  product_t im_cos_q7;
  product_t re_sin_q7;
  logic [3:0] product_valid;
  header_t header_q7;

  cbm_mul_pipe #(
      .AW(BinSampleW),
      .BW(SinW),
      .Stages(1)
  ) u_re_cos (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(header_q6.data_valid),
      .a_i(sample_q6.re),
      .b_i(cos_value),
      .valid_o(product_valid[0]),
      .product_o(re_cos_q7)
  );

  cbm_mul_pipe #(
      .AW(BinSampleW),
      .BW(SinW),
      .Stages(1)
  ) u_im_sin (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(header_q6.data_valid),
      .a_i(sample_q6.im),
      .b_i(sin_value),
      .valid_o(product_valid[1]),
      .product_o(im_sin_q7)
  );

  cbm_mul_pipe #(
      .AW(BinSampleW),
      .BW(SinW),
      .Stages(1)
  ) u_im_cos (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(header_q6.data_valid),
      .a_i(sample_q6.im),
      .b_i(cos_value),
      .valid_o(product_valid[2]),
      .product_o(im_cos_q7)
  );

  cbm_mul_pipe #(
      .AW(BinSampleW),
      .BW(SinW),
      .Stages(1)
  ) u_re_sin (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(header_q6.data_valid),
      .a_i(sample_q6.re),
      .b_i(sin_value),
      .valid_o(product_valid[3]),
      .product_o(re_sin_q7)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q7 <= '0;
    end else begin
      header_q7 <= header_q6;
    end
  end

  // round half up, then saturate
  localparam int unsigned WideW = SumW - OutShift;

  logic signed [WideW-1:0] re_wide;
  logic signed [WideW-1:0] im_wide;
  logic re_clip;
  logic im_clip;

  assign re_wide = WideW'((SumW'(re_cos_q7) + SumW'(im_sin_q7) + RoundHalf) >>> OutShift);
  assign im_wide = WideW'((SumW'(im_cos_q7) - SumW'(re_sin_q7) + RoundHalf) >>> OutShift);
  assign re_clip = (re_wide > WideW'(OutMax)) || (re_wide < WideW'(OutMin));
  assign im_clip = (im_wide > WideW'(OutMax)) || (im_wide < WideW'(OutMin));

  function automatic logic signed [DemodW-1:0] saturate(logic signed [WideW-1:0] value, logic clip);
    if (!clip) begin
      return value[DemodW-1:0];
    end
    return value[WideW-1] ? OutMin : OutMax;
  endfunction

  mf_token_t token_q;
  logic [NumChannels-1:0] saturation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      saturation_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        saturation_q[c] <= header_q7.data_valid && (re_clip || im_clip) &&
            (int'(header_q7.channel) == c);
      end
      token_q.slot <= header_q7.slot;
      token_q.channel <= header_q7.channel;
      token_q.frame <= header_q7.frame;
      token_q.data_valid <= header_q7.data_valid;
      token_q.channel_reset <= header_q7.channel_reset;
      token_q.gen <= header_q7.gen;
      token_q.sample.re <= header_q7.data_valid ? saturate(re_wide, re_clip) : '0;
      token_q.sample.im <= header_q7.data_valid ? saturate(im_wide, im_clip) : '0;
    end
  end

  assign token_o = token_q;
  assign saturation_o = saturation_q;

  `CBM_ASSERT(a_slot_spacing, token_i.slot |=> !token_i.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_reset_on_slot, token_i.channel_reset |-> token_i.slot, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_header_known, header_in, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_out_known, token_o, clk_i, rst_ni)
  `CBM_ASSERT(a_products_aligned, product_valid == {4{header_q7.data_valid}}, clk_i, rst_ni)
  `CBM_ASSERT(a_saturation_with_data, |saturation_o |-> token_o.data_valid, clk_i, rst_ni)
  `CBM_COVER(c_saturated, header_q7.data_valid && (re_clip || im_clip), clk_i, rst_ni)

endmodule
