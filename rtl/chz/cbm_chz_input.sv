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

  logic signed [AdcW-1:0] adc_q;
  logic [FftIndexW-1:0] phase1_q;
  logic parity1_q;
  logic kept1_q;
  logic kept2_q;
  logic kept3_q;
  logic invalid_q;
  logic overrange_q;

  logic signed [DcAccW-1:0] adc_scaled;
  logic signed [DcAccW-1:0] estimate_q;
  logic signed [DcAccW-1:0] estimate_d;
  logic [DcAccW-1:0] estimate_drop;
  logic [DcAccW-1:0] adc_gain;
  logic [DcAccW-1:0] carry_save_sum;
  logic [DcAccW-1:0] carry_save_carry;
  logic signed [DiffW-1:0] diff_q;
  logic [FftIndexW-1:0] phase2_q;
  logic parity2_q;

  logic signed [HistW-1:0] rounded;
  logic round_saturation;
  logic round_overflow;
  logic signed [HistW-1:0] sample_q;
  logic [FftIndexW-1:0] phase3_q;
  logic parity3_q;
  logic saturation_q;
  logic overflow_q;

  // offset binary to two's complement, invalid samples become zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
      phase1_q <= '0;
      parity1_q <= 1'b0;
      kept1_q <= 1'b0;
      invalid_q <= 1'b0;
      overrange_q <= 1'b0;
    end else begin
      adc_q <= adc_valid_i ? {~adc_data_i[AdcW-1], adc_data_i[AdcW-2:0]} : '0;
      phase1_q <= phase_i;
      parity1_q <= parity_i;
      kept1_q <= 1'b1;
      invalid_q <= !adc_valid_i;
      overrange_q <= adc_valid_i && adc_overrange_i;
    end
  end

  // dc tracking loop, est += (x - est) >> shift written as est - est>>shift + x>>shift
  assign adc_scaled = DcAccW'(adc_q) <<< DcFracW;

  // three operands into one carry-save row, then a chunked add
  assign estimate_drop = ~(estimate_q >>> dc_shift_i);
  assign adc_gain = adc_scaled >>> dc_shift_i;
  assign carry_save_sum = estimate_q ^ estimate_drop ^ adc_gain;
  assign carry_save_carry = {
    (estimate_q[DcAccW-2:0] & estimate_drop[DcAccW-2:0])
                             | (estimate_q[DcAccW-2:0] & adc_gain[DcAccW-2:0])
                             | (estimate_drop[DcAccW-2:0] & adc_gain[DcAccW-2:0]),
    1'b0
  };

  always_comb begin
    estimate_d = '0;
    if (dc_enable_i) begin
      estimate_d = DcAccW'(add_prefix(AddW'(carry_save_sum), AddW'(carry_save_carry), 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
      diff_q <= '0;
      phase2_q <= '0;
      parity2_q <= 1'b0;
      kept2_q <= 1'b0;
    end else if (clear_i) begin
      estimate_q <= '0;
      diff_q <= '0;
      phase2_q <= phase1_q;
      parity2_q <= parity1_q;
      kept2_q <= 1'b0;
    end else begin
      estimate_q <= estimate_d;
      diff_q <= DiffW'(adc_scaled) - DiffW'(estimate_q);
      phase2_q <= phase1_q;
      parity2_q <= parity1_q;
      kept2_q <= kept1_q;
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
      phase3_q <= '0;
      parity3_q <= 1'b0;
      kept3_q <= 1'b0;
      saturation_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      sample_q <= clear_i ? '0 : rounded;
      phase3_q <= phase2_q;
      parity3_q <= parity2_q;
      kept3_q <= !clear_i && kept2_q;
      saturation_q <= !clear_i && round_saturation;
      overflow_q <= !clear_i && round_overflow;
    end
  end

  assign sample_o = sample_q;
  assign phase_o = phase3_q;
  assign parity_o = parity3_q;
  assign kept_o = kept3_q;
  assign sample_invalid_o = invalid_q;
  assign overrange_o = overrange_q;
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  `CBM_ASSERT(PhaseFollows, phase3_q == $past(phase_i, 3), clk_i, rst_ni)
  `CBM_ASSERT(InvalidIsZero, invalid_q |-> (adc_q == '0), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(EstimateWithoutDc, !$past(dc_enable_i) && (estimate_q != '0), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(SampleKnown, sample_q, clk_i, rst_ni)

endmodule
