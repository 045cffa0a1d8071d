module cbm_eq_engine_update
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned MulW = 36,
    parameter int unsigned GradW = 55,
    parameter int unsigned CorrW = 49,
    parameter int unsigned DelayProductW = 65,
    parameter int unsigned GainPowerW = 56
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic signed [EqGainW-1:0] gain_re_i,
    input logic signed [EqGainW-1:0] gain_im_i,
    input logic [EqDelayW-1:0] delay_i,
    input logic signed [EqAmpW-1:0] amp_i,
    input logic [EqStepW-1:0] step_gain_i,
    input logic [EqStepW-1:0] step_delay_i,
    input logic [EqStepW-1:0] step_ref_i,
    input logic [EqFloorW-1:0] floor_i,

    input logic signed [GradW-1:0] value_sum_re_i,
    input logic signed [GradW-1:0] value_sum_im_i,
    input logic signed [GradW-1:0] slope_ahead_re_i,
    input logic signed [GradW-1:0] slope_ahead_im_i,
    input logic signed [GradW-1:0] slope_behind_re_i,
    input logic signed [GradW-1:0] slope_behind_im_i,
    input logic signed [GradW-1:0] amp_gradient_i,
    input logic signed [CorrW-1:0] correction_re_i,
    input logic signed [CorrW-1:0] correction_im_i,
    input logic signed [DelayProductW-1:0] delay_product_i,
    input logic [GainPowerW-1:0] gain_power_i,
    input logic [GainPowerW-1:0] amp_power_i,

    input logic round_i,
    input logic power_valid_i,
    input logic delay_valid_i,
    input logic correction_valid_i,

    output logic signed [MulW-1:0] ahead_op_re_o,
    output logic signed [MulW-1:0] ahead_op_im_o,
    output logic signed [MulW-1:0] behind_op_re_o,
    output logic signed [MulW-1:0] behind_op_im_o,
    output logic signed [MulW-1:0] delay_op_re_o,
    output logic signed [MulW-1:0] delay_op_im_o,

    output logic signed [EqAmpW-1:0] amp_o,
    output logic amp_ready_o,
    output logic signed [EqGainW-1:0] gain_re_o,
    output logic signed [EqGainW-1:0] gain_im_o,
    output logic gain_saturation_o,
    output logic [EqDelayW-1:0] delay_o,
    output logic delay_limit_o,
    output logic low_o,
    output logic ready_o
);

  `include "cbm_assert.svh"

  // fractions of the sums
  localparam int unsigned ValueSumFracW = EqTableValueFracW + EqErrFracW;
  localparam int unsigned SlopeSumFracW = EqTableSlopeFracW + EqErrFracW;
  localparam int unsigned GradientFracW = 10;
  localparam int unsigned GradientShift = SlopeSumFracW - GradientFracW;
  localparam int unsigned CorrFracW = EqDelayFracW + GradientFracW;
  localparam int unsigned CorrAlign = CorrFracW - ValueSumFracW;
  localparam int unsigned DelayProductFracW = EqGainFracW + GradientFracW;
  localparam int unsigned PowerFracW = 2 * EqGainFracW;

  // shifts of the updates before the step
  localparam int unsigned GainShift = CorrFracW - EqGainFracW;
  localparam int unsigned AmpShift = ValueSumFracW - EqAmpFracW;
  localparam int unsigned DelayShift = DelayProductFracW - EqDelayFracW;

  localparam int unsigned GainSumW = ((GradW + CorrAlign > CorrW) ? GradW + CorrAlign : CorrW) + 1;
  localparam int unsigned ShiftW = $clog2(DelayProductW + 1);
  localparam int unsigned ExponentW = $clog2(GainPowerW + 1);
  localparam int unsigned FloorShiftW = GainPowerW + (2 ** EqFloorW);
  localparam int unsigned DelayStepW = EqDelayW + 2;
  localparam logic [EqDelayW-1:0] DelayMin = EqDelayW'(EqSearchLagFirst << (EqDelayFracW - 1));
  localparam logic [EqDelayW-1:0] DelayMax = EqDelayW'(EqSearchLagLast << (EqDelayFracW - 1));
  localparam logic signed [DelayStepW:0] DelayNextMin = (DelayStepW + 1)'(DelayMin);
  localparam logic signed [DelayStepW:0] DelayNextMax = (DelayStepW + 1)'(DelayMax);

  typedef logic signed [GradW-1:0] grad_t;
  typedef logic signed [GainSumW-1:0] gain_sum_t;
  typedef logic signed [DelayProductW-1:0] delay_product_t;
  typedef logic signed [MulW-1:0] operand_t;

  // round to nearest, ties up, then hold to the operand range
  function automatic operand_t gradient_operand(input logic signed [GradW:0] value);
    logic signed [GradW+1:0] rounded;
    rounded = ((GradW + 2)'(value) + (GradW + 2)'(2 ** (GradientShift - 1))) >>> GradientShift;
    if (rounded > (GradW + 2)'((2 ** (MulW - 1)) - 1)) begin
      return operand_t'((2 ** (MulW - 1)) - 1);
    end else if (rounded < -(GradW + 2)'(2 ** (MulW - 1))) begin
      return operand_t'(-(2 ** (MulW - 1)));
    end
    return operand_t'(rounded);
  endfunction

  // every step below rounds in two cycles: a shift that keeps one more bit, then the half added
  function automatic logic signed [EqAmpW-1:0] hold_amp(input logic signed [GradW:0] value);
    if (value > (GradW + 1)'((2 ** (EqAmpW - 1)) - 1)) begin
      return EqAmpW'((2 ** (EqAmpW - 1)) - 1);
    end else if (value < -(GradW + 1)'(2 ** (EqAmpW - 1))) begin
      return EqAmpW'(-(2 ** (EqAmpW - 1)));
    end
    return EqAmpW'(value);
  endfunction

  // steps as they act
  logic [EqStepW-1:0] gain_step;
  logic [EqStepW-1:0] delay_step;
  logic [EqStepW-1:0] ref_step;

  assign gain_step  = (step_gain_i < EqStepW'(EqStepMin)) ? EqStepW'(EqStepMin) : step_gain_i;
  assign delay_step = (step_delay_i < EqStepW'(EqStepMin)) ? EqStepW'(EqStepMin) : step_delay_i;
  assign ref_step   = (step_ref_i < EqStepW'(EqStepMin)) ? EqStepW'(EqStepMin) : step_ref_i;

  // operands of the correction and delay products
  operand_t ahead_re_q, ahead_im_q, behind_re_q, behind_im_q, delay_re_q, delay_im_q;
  logic signed [GradW:0] slope_re_q, slope_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_re_q  <= '0;
      slope_im_q  <= '0;
      ahead_re_q  <= '0;
      ahead_im_q  <= '0;
      behind_re_q <= '0;
      behind_im_q <= '0;
      delay_re_q  <= '0;
      delay_im_q  <= '0;
    end else begin
      slope_re_q <= (GradW + 1)'(slope_ahead_re_i) - (GradW + 1)'(slope_behind_re_i);
      slope_im_q <= (GradW + 1)'(slope_ahead_im_i) - (GradW + 1)'(slope_behind_im_i);
      if (round_i) begin
        ahead_re_q  <= gradient_operand((GradW + 1)'(slope_ahead_re_i));
        ahead_im_q  <= gradient_operand((GradW + 1)'(slope_ahead_im_i));
        behind_re_q <= gradient_operand((GradW + 1)'(slope_behind_re_i));
        behind_im_q <= gradient_operand((GradW + 1)'(slope_behind_im_i));
        delay_re_q  <= gradient_operand(slope_re_q);
        delay_im_q  <= gradient_operand(slope_im_q);
      end
    end
  end

  // amplitude
  grad_t amp_shifted_q, amp_change_q;
  logic signed [EqAmpW-1:0] amp_q;
  logic [1:0] amp_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_shifted_q <= '0;
      amp_change_q <= '0;
      amp_q <= '0;
      amp_stage_q <= '0;
    end else begin
      amp_stage_q <= {amp_stage_q[0], round_i};
      if (round_i) begin
        amp_shifted_q <= amp_gradient_i >>> (ShiftW'(AmpShift - 1) + ShiftW'(ref_step));
      end
      if (amp_stage_q[0]) begin
        amp_change_q <= (amp_shifted_q + grad_t'(1)) >>> 1;
      end
      if (amp_stage_q[1]) begin
        amp_q <= hold_amp((GradW + 1)'(amp_i) + (GradW + 1)'(amp_change_q));
      end
    end
  end

  // delay exponent and gain floor
  logic [ExponentW-1:0] msb;
  logic [ExponentW-1:0] exponent_q;
  logic low_q;
  logic power_ready_q;
  logic [FloorShiftW-1:0] floor_power;

  always_comb begin
    msb = '0;
    for (int unsigned bit_index = 0; bit_index < GainPowerW; bit_index++) begin
      if (gain_power_i[bit_index]) begin
        msb = ExponentW'(bit_index);
      end
    end
  end

  assign floor_power = FloorShiftW'(gain_power_i) << floor_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_q <= '0;
      low_q <= 1'b0;
      power_ready_q <= 1'b0;
    end else if (start_i) begin
      power_ready_q <= 1'b0;
    end else if (power_valid_i) begin
      exponent_q <= (msb > ExponentW'(PowerFracW)) ? msb - ExponentW'(PowerFracW) : '0;
      low_q <= floor_power < FloorShiftW'(amp_power_i);
      power_ready_q <= 1'b1;
    end
  end

  // delay step, normalized by the gain's power
  delay_product_t delay_shifted_q, delay_rounded;
  logic signed [DelayStepW-1:0] delay_change_q;
  logic [1:0] delay_stage_q;
  logic signed [DelayStepW:0] delay_next;
  logic [EqDelayW-1:0] delay_q;
  logic delay_limit_q;
  logic delay_ready_q;

  assign delay_rounded = (delay_shifted_q + delay_product_t'(1)) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_shifted_q <= '0;
      delay_change_q  <= '0;
      delay_stage_q   <= '0;
    end else begin
      delay_stage_q <= {delay_stage_q[0], delay_valid_i};
      if (delay_valid_i) begin
        delay_shifted_q <= delay_product_i >>>
            (ShiftW'(DelayShift - 1) + ShiftW'(delay_step) + ShiftW'(exponent_q));
      end
      if (delay_stage_q[0]) begin
        if (delay_rounded > DelayProductW'((2 ** (DelayStepW - 1)) - 1)) begin
          delay_change_q <= DelayStepW'((2 ** (DelayStepW - 1)) - 1);
        end else if (delay_rounded < -DelayProductW'(2 ** (DelayStepW - 1))) begin
          delay_change_q <= DelayStepW'(-(2 ** (DelayStepW - 1)));
        end else begin
          delay_change_q <= DelayStepW'(delay_rounded);
        end
      end
    end
  end

  assign delay_next = $signed(
      (DelayStepW + 1)'({1'b0, delay_i})
  ) - (DelayStepW + 1)'(delay_change_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
      delay_limit_q <= 1'b0;
      delay_ready_q <= 1'b0;
    end else if (start_i) begin
      delay_ready_q <= 1'b0;
      delay_limit_q <= 1'b0;
    end else if (delay_stage_q[1]) begin
      delay_ready_q <= 1'b1;
      if (low_q) begin
        delay_q <= delay_i;
        delay_limit_q <= 1'b0;
      end else if (delay_next < DelayNextMin) begin
        delay_q <= DelayMin;
        delay_limit_q <= 1'b1;
      end else if (delay_next > DelayNextMax) begin
        delay_q <= DelayMax;
        delay_limit_q <= 1'b1;
      end else begin
        delay_q <= EqDelayW'(delay_next);
        delay_limit_q <= 1'b0;
      end
    end
  end

  // gain step
  gain_sum_t gain_total_re_q, gain_total_im_q;
  gain_sum_t gain_shifted_re_q, gain_shifted_im_q;
  gain_sum_t gain_change_re_q, gain_change_im_q;
  logic [2:0] gain_stage_q;
  logic [ShiftW-1:0] gain_shift;

  assign gain_shift = ShiftW'(GainShift - 1) + ShiftW'(gain_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_total_re_q <= '0;
      gain_total_im_q <= '0;
      gain_shifted_re_q <= '0;
      gain_shifted_im_q <= '0;
      gain_change_re_q <= '0;
      gain_change_im_q <= '0;
      gain_stage_q <= '0;
    end else begin
      gain_stage_q <= {gain_stage_q[1:0], correction_valid_i};
      if (correction_valid_i) begin
        gain_total_re_q <= (gain_sum_t'(value_sum_re_i) <<< CorrAlign) +
            gain_sum_t'(correction_re_i);
        gain_total_im_q <= (gain_sum_t'(value_sum_im_i) <<< CorrAlign) +
            gain_sum_t'(correction_im_i);
      end
      if (gain_stage_q[0]) begin
        gain_shifted_re_q <= gain_total_re_q >>> gain_shift;
        gain_shifted_im_q <= gain_total_im_q >>> gain_shift;
      end
      if (gain_stage_q[1]) begin
        gain_change_re_q <= (gain_shifted_re_q + gain_sum_t'(1)) >>> 1;
        gain_change_im_q <= (gain_shifted_im_q + gain_sum_t'(1)) >>> 1;
      end
    end
  end

  logic signed [GainSumW:0] gain_next_re, gain_next_im;
  logic gain_high_re, gain_low_re, gain_high_im, gain_low_im;
  logic signed [EqGainW-1:0] gain_re_q, gain_im_q;
  logic gain_saturation_q;
  logic gain_ready_q;

  assign gain_next_re = (GainSumW + 1)'(gain_re_i) + (GainSumW + 1)'(gain_change_re_q);
  assign gain_next_im = (GainSumW + 1)'(gain_im_i) + (GainSumW + 1)'(gain_change_im_q);
  assign gain_high_re = gain_next_re > (GainSumW + 1)'((2 ** (EqGainW - 1)) - 1);
  assign gain_low_re  = gain_next_re < -(GainSumW + 1)'(2 ** (EqGainW - 1));
  assign gain_high_im = gain_next_im > (GainSumW + 1)'((2 ** (EqGainW - 1)) - 1);
  assign gain_low_im  = gain_next_im < -(GainSumW + 1)'(2 ** (EqGainW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_re_q <= '0;
      gain_im_q <= '0;
      gain_saturation_q <= 1'b0;
      gain_ready_q <= 1'b0;
    end else if (start_i) begin
      gain_ready_q <= 1'b0;
      gain_saturation_q <= 1'b0;
    end else if (gain_stage_q[2]) begin
      gain_ready_q <= 1'b1;
      gain_saturation_q <= gain_high_re || gain_low_re || gain_high_im || gain_low_im;
      if (gain_high_re) gain_re_q <= EqGainW'((2 ** (EqGainW - 1)) - 1);
      else if (gain_low_re) gain_re_q <= EqGainW'(-(2 ** (EqGainW - 1)));
      else gain_re_q <= EqGainW'(gain_next_re);
      if (gain_high_im) gain_im_q <= EqGainW'((2 ** (EqGainW - 1)) - 1);
      else if (gain_low_im) gain_im_q <= EqGainW'(-(2 ** (EqGainW - 1)));
      else gain_im_q <= EqGainW'(gain_next_im);
    end
  end

  assign ahead_op_re_o = ahead_re_q;
  assign ahead_op_im_o = ahead_im_q;
  assign behind_op_re_o = behind_re_q;
  assign behind_op_im_o = behind_im_q;
  assign delay_op_re_o = delay_re_q;
  assign delay_op_im_o = delay_im_q;
  assign amp_o = amp_q;
  assign amp_ready_o = amp_stage_q == '0;
  assign gain_re_o = gain_re_q;
  assign gain_im_o = gain_im_q;
  assign gain_saturation_o = gain_saturation_q;
  assign delay_o = delay_q;
  assign delay_limit_o = delay_limit_q;
  assign low_o = low_q;
  assign ready_o = gain_ready_q && delay_ready_q;

  // assertions
  `CBM_ASSERT(a_power_before_delay, delay_valid_i |-> power_ready_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ready_known, ready_o, clk_i, rst_ni)
  `CBM_COVER(c_delay_limit, delay_stage_q[1] && !low_q && (delay_next < DelayNextMin), clk_i,
             rst_ni)
  `CBM_COVER(c_gain_saturation, gain_stage_q[2] && (gain_high_re || gain_low_im), clk_i, rst_ni)

  if (GradientShift < 1 || CorrAlign < 0 || DelayShift < 1 || AmpShift < 1 || GainShift < 1 ||
      EqGainFracW != EqAmpFracW) begin : g_format_check
    $error("cbm_eq_engine_update: unexpected number formats");
  end

endmodule
