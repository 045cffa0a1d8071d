`include "cbm_assert.svh"

module cbm_chz_input
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        dc_enable_i,
    input  logic        [ DcShiftW-1:0] dc_shift_i,
    input  logic        [     AdcW-1:0] adc_data_i,
    input  logic                        adc_valid_i,
    input  logic                        adc_overrange_i,
    input  logic        [FftIndexW-1:0] phase_i,
    input  logic                        parity_i,
    output logic signed [    HistW-1:0] sample_o,
    output logic        [FftIndexW-1:0] phase_o,
    output logic                        parity_o,
    output logic                        kept_o,
    output logic                        sample_invalid_o,
    output logic                        overrange_o,
    output logic                        saturation_o,
    output logic                        overflow_o
);

  localparam int unsigned DiffW = DcAccW + 1;

  logic signed [AdcW-1:0] adc_value;
  logic signed [AdcW-1:0] adc_q;
  logic [FftIndexW-1:0] phase1_q;
  logic parity1_q;
  logic kept1_q;
  logic invalid_q;
  logic overrange_q;
  logic dc_enable_q;
  logic [DcShiftW-1:0] dc_shift_q;

  logic signed [DcAccW-1:0] adc_scaled;
  logic signed [DcAccW-1:0] scaled_q;
  logic signed [DcAccW-1:0] gain_q;
  logic dc_enable2_q;
  logic [DcShiftW-1:0] dc_shift2_q;
  logic clear_q;
  logic [FftIndexW-1:0] phase2_q;
  logic parity2_q;
  logic kept2_q;

  logic signed [DcAccW-1:0] estimate_q;
  logic signed [DcAccW-1:0] estimate_d;
  logic signed [DiffW-1:0] diff_q;
  logic [FftIndexW-1:0] phase3_q;
  logic parity3_q;
  logic kept3_q;

  logic signed [HistW-1:0] rounded;
  logic round_saturation;
  logic round_overflow;
  logic signed [HistW-1:0] sample_q;
  logic [FftIndexW-1:0] phase4_q;
  logic parity4_q;
  logic kept4_q;
  logic saturation_q;
  logic overflow_q;

  // offset binary to two's complement, invalid samples become zero
  assign adc_value = adc_valid_i ? {~adc_data_i[AdcW-1], adc_data_i[AdcW-2:0]} : '0;

  // The configuration comes from the register block across the die. It is registered beside
  // the sample, so that no path from the register block passes through the shifters, and a
  // change applies from the sample that was on the bus with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
      phase1_q <= '0;
      parity1_q <= 1'b0;
      kept1_q <= 1'b0;
      invalid_q <= 1'b0;
      overrange_q <= 1'b0;
      dc_enable_q <= 1'b0;
      dc_shift_q <= '0;
    end else begin
      adc_q <= adc_value;
      phase1_q <= phase_i;
      parity1_q <= parity_i;
      kept1_q <= 1'b1;
      invalid_q <= !adc_valid_i;
      overrange_q <= adc_valid_i && adc_overrange_i;
      dc_enable_q <= dc_enable_i;
      dc_shift_q <= dc_shift_i;
    end
  end

  // input share of the dc update, a cycle ahead of the loop
  assign adc_scaled = DcAccW'(adc_q) <<< DcFracW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
      gain_q <= '0;
      dc_enable2_q <= 1'b0;
      dc_shift2_q <= '0;
      clear_q <= 1'b0;
      phase2_q <= '0;
      parity2_q <= 1'b0;
      kept2_q <= 1'b0;
    end else begin
      scaled_q <= adc_scaled;
      gain_q <= adc_scaled >>> dc_shift_q;
      dc_enable2_q <= dc_enable_q;
      dc_shift2_q <= dc_shift_q;
      clear_q <= clear_i;
      phase2_q <= phase1_q;
      parity2_q <= parity1_q;
      kept2_q <= !clear_i && kept1_q;
    end
  end

  // dc tracking loop, each shift rounds down on its own
  always_comb begin
    estimate_d = '0;
    if (dc_enable2_q) begin
      estimate_d = estimate_q - (estimate_q >>> dc_shift2_q) + gain_q;
    end
  end

  // A soft reset drops the three samples in flight. The estimate is cleared in the following
  // cycle too, because the sample of the soft-reset cycle reaches the loop two cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
      diff_q <= '0;
      phase3_q <= '0;
      parity3_q <= 1'b0;
      kept3_q <= 1'b0;
    end else begin
      estimate_q <= (clear_i || clear_q) ? '0 : estimate_d;
      diff_q <= (clear_i || clear_q) ? '0 : DiffW'(scaled_q) - DiffW'(estimate_q);
      phase3_q <= phase2_q;
      parity3_q <= parity2_q;
      kept3_q <= !clear_i && kept2_q;
    end
  end

  // round to the history format
  cbm_chz_round #(
      .InW  (DiffW),
      .OutW (HistW),
      .Shift(DcFracW - HistFracW)
  ) u_round (
      .value_i     (diff_q),
      .value_o     (rounded),
      .saturation_o(round_saturation),
      .overflow_o  (round_overflow)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      phase4_q <= '0;
      parity4_q <= 1'b0;
      kept4_q <= 1'b0;
      saturation_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      sample_q <= clear_i ? '0 : rounded;
      phase4_q <= phase3_q;
      parity4_q <= parity3_q;
      kept4_q <= !clear_i && kept3_q;
      saturation_q <= !clear_i && round_saturation;
      overflow_q <= !clear_i && round_overflow;
    end
  end

  assign sample_o = sample_q;
  assign phase_o = phase4_q;
  assign parity_o = parity4_q;
  assign kept_o = kept4_q;
  assign sample_invalid_o = invalid_q;
  assign overrange_o = overrange_q;
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  // the reset must be high at every edge of the span, because a reset that falls after an
  // edge sampled high has cleared the pipeline as well
  `CBM_ASSERT(PhaseFollows, $past(rst_ni, 1) && $past(rst_ni, 2) && $past(rst_ni, 3) && $past
                            (rst_ni, 4) |-> (phase4_q == $past(phase_i, 4)), clk_i, rst_ni)
  `CBM_ASSERT(InvalidIsZero, invalid_q |-> (adc_q == '0), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(EstimateWithoutDc, !$past(dc_enable2_q) && (estimate_q != '0), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(SampleKnown, sample_q, clk_i, rst_ni)

endmodule
