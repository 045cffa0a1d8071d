module cbm_epoch_arith
  import cbm_pkg::*;
#(
    localparam int unsigned SumW = 48,
    localparam int unsigned PosW = FrameW + MuW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [SumW-1:0] sum0_i,
    input logic [SumW-1:0] sum1_i,
    input logic [PosW-1:0] newest_i,
    input frame_t stamp_frame_i,
    input local_time_t stamp_time_i,
    input logic [IncW-1:0] increment_i,
    input logic signed [GroupDelayW-1:0] group_delay_i,
    input moments_t moments_i,

    output logic busy_o,
    output logic done_o,
    output toa_time_t toa_o,
    output logic toa_range_ok_o,
    output logic [EsN0W-1:0] esn0_o
);

  `include "cbm_assert.svh"

  // iterative engines
  localparam int unsigned MulAW = 64;
  localparam int unsigned MulBW = 40;
  localparam int unsigned DivNW = 64;
  localparam int unsigned DivDW = 42;
  localparam int unsigned SqrtInW = 82;
  localparam int unsigned SqrtOutW = SqrtInW / 2;
  localparam int unsigned RemW = SqrtOutW + 2;
  localparam int unsigned CountW = 7;
  localparam int unsigned MulCountW = $clog2(MulBW);

  // fixed-point formats
  localparam int unsigned NumW = SumW + 10;
  localparam int unsigned DeltaW = 40;
  localparam int unsigned OffsetW = 80;
  localparam int unsigned TimeW = 48;
  localparam int unsigned EsN0FracW = 8;
  localparam logic [DivDW-1:0] IcptDivisor = DivDW'(260);
  localparam logic [DivNW-1:0] IcptHalf = DivNW'(130);
  localparam int unsigned IcptRemW = 9;
  localparam logic signed [TimeW-1:0] SecondUnits = TimeW'(64'(NsPerSecond) << ToaFracW);
  localparam int unsigned DeltaFullW = PosW + 5;

  typedef enum logic [4:0] {
    StIdle,
    StRelative,
    StRelative2,
    StNumerator,
    StNumerator2,
    StIcptStart,
    StIcptDivide,
    StIntercept,
    StDelta,
    StRange,
    StConvMultiply,
    StOffset,
    StOffset2,
    StTimeSum,
    StTimeStore,
    StTimeWrap,
    StSquareM2,
    StScaleM4,
    StDifference,
    StSqrt,
    StRatio,
    StRatioDivide,
    StRatioRound,
    StDone
  } state_e;

  state_e state_q;
  logic [CountW-1:0] count_q;

  // operands
  logic [SumW-1:0] sum0_q;
  logic [SumW-1:0] sum1_q;
  logic [PosW-1:0] newest_q;
  frame_t stamp_frame_q;
  local_time_t stamp_time_q;
  logic [IncW-1:0] increment_q;
  logic signed [GroupDelayW-1:0] group_delay_q;
  moments_t moments_q;

  // intermediates
  logic signed [SumW-1:0] rel0_q;
  logic signed [SumW-1:0] rel1_q;
  logic signed [NumW-1:0] part_q;
  logic signed [NumW-1:0] num_q;
  logic signed [PosW-1:0] delta_q;
  logic signed [DeltaFullW-1:0] delta_full_q;
  logic signed [DeltaW-1:0] conv_q;
  logic signed [OffsetW-1:0] offset_q;
  logic signed [TimeW-1:0] time_q;
  logic [OffsetW-1:0] stamp_round_q;
  logic [SecW-1:0] sec_q;
  logic [2*MulBW-1:0] m2_square_q;
  logic signed [SqrtInW-1:0] diff_q;

  // shift-add multiplier, one bit of b per cycle, started by the sequence
  logic mul_busy_q;
  logic [MulCountW-1:0] mul_count_q;
  logic [MulAW-1:0] mul_a_q;
  logic [MulAW-1:0] mul_hi_q;
  logic [MulBW-1:0] mul_b_q;
  logic mul_start;
  logic [MulAW-1:0] mul_a_start;
  logic [MulBW-1:0] mul_b_start;
  logic mul_done;
  logic [MulAW:0] mul_sum;
  logic [MulAW+MulBW-1:0] mul_product;

  assign mul_sum = {1'b0, mul_hi_q} + {1'b0, (mul_b_q[0] ? mul_a_q : '0)};
  assign mul_product = {mul_hi_q, mul_b_q};
  assign mul_done = mul_busy_q && (mul_count_q == MulCountW'(MulBW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q <= 1'b0;
      mul_count_q <= '0;
      mul_a_q <= '0;
      mul_hi_q <= '0;
      mul_b_q <= '0;
    end else if (mul_start) begin
      mul_busy_q <= 1'b1;
      mul_count_q <= '0;
      mul_a_q <= mul_a_start;
      mul_b_q <= mul_b_start;
      mul_hi_q <= '0;
    end else if (mul_busy_q) begin
      mul_busy_q <= !mul_done;
      mul_count_q <= mul_count_q + 1'b1;
      mul_hi_q <= mul_sum[MulAW:1];
      mul_b_q <= {mul_sum[0], mul_b_q[MulBW-1:1]};
    end
  end

  // restoring divider, quotient shifts into the dividend register
  logic [DivNW-1:0] div_n_q;
  logic [DivDW-1:0] div_d_q;
  logic [DivDW-1:0] div_rem_q;
  logic [DivDW:0] div_shifted;
  logic [DivDW+1:0] div_trial;
  logic [DivDW+1:0] div_trial_q;
  logic div_phase_q;
  logic [IcptRemW+1:0] icpt_trial;

  assign div_shifted = {div_rem_q, div_n_q[DivNW-1]};
  assign div_trial   = (DivDW + 2)'(div_shifted) - (DivDW + 2)'(div_d_q);

  // the intercept's remainder stays below its divisor of 260, so its trial needs few bits
  assign icpt_trial  = {1'b0, div_shifted[IcptRemW:0]} - (IcptRemW + 2)'(IcptDivisor);

  // restoring square root
  logic [SqrtInW-1:0] sqrt_x_q;
  logic [SqrtOutW-1:0] sqrt_root_q;
  logic [RemW-3:0] sqrt_rem_q;
  logic [RemW-1:0] sqrt_shifted;
  logic [RemW:0] sqrt_trial;
  logic [RemW:0] sqrt_trial_q;
  logic sqrt_phase_q;

  // the remainder stays below 2^41 until the last step, whose remainder is not kept
  assign sqrt_shifted = {sqrt_rem_q, sqrt_x_q[SqrtInW-1-:2]};
  assign sqrt_trial = {1'b0, sqrt_shifted} - {1'b0, sqrt_root_q, 2'b01};

  // intercept and conversion helpers
  logic num_negative;
  logic [DeltaW-1:0] icpt_bits;
  logic [OffsetW-1:0] conv_scaled;
  logic signed [OffsetW-1:0] time_sum;
  logic signed [NumW-1:0] rel0_wide;
  logic signed [NumW-1:0] rel1_wide;
  logic [SumW-1:0] newest_times64;
  logic [SumW-1:0] newest_times2048;
  logic [SumW-1:0] newest_times32;
  logic [NumW-1:0] num_shift8;
  logic [NumW-1:0] num_shift1;
  logic [NumW-1:0] part_shift2;
  logic [NumW-1:0] part_shift1;
  logic [DivNW-1:0] num_extended;
  logic [DeltaFullW-1:0] delta_scaled;
  logic [DeltaFullW-1:0] conv_extended;
  logic [OffsetW-1:0] delay_scaled;
  logic [SqrtInW-1:0] square_doubled;
  logic [SqrtInW-1:0] m4_scaled;
  logic signed [MulBW+1:0] ratio_den;
  logic [DivNW:0] ratio_rounded;

  // intercept sign and dividend
  assign num_negative = num_q[NumW-1];
  assign num_extended = DivNW'(num_q);

  assign icpt_bits = DeltaW'(div_n_q);
  assign conv_scaled = mul_product[MuW+:OffsetW];

  // the rounding half is added to the stamp ahead of time
  assign time_sum = $signed(stamp_round_q) + offset_q;

  // each product starts in the first cycle of its step
  always_comb begin
    mul_start = 1'b0;
    mul_a_start = '0;
    mul_b_start = '0;
    if (count_q == '0) begin
      unique case (state_q)
        StConvMultiply: begin
          mul_start = 1'b1;
          mul_a_start = MulAW'(increment_q);
          mul_b_start = conv_q[DeltaW-1] ? MulBW'(-conv_q) : MulBW'(conv_q);
        end
        StSquareM2: begin
          mul_start = 1'b1;
          mul_a_start = MulAW'(moments_q.m2);
          mul_b_start = MulBW'(moments_q.m2);
        end
        StScaleM4: begin
          mul_start = 1'b1;
          mul_a_start = MulAW'(moments_q.m4);
          mul_b_start = MulBW'(moments_q.count);
        end
        default: ;
      endcase
    end
  end

  assign rel0_wide = NumW'(rel0_q);
  assign rel1_wide = NumW'(rel1_q);

  assign newest_times64 = SumW'(newest_q) << 6;
  assign newest_times2048 = SumW'(newest_q) << 11;
  assign newest_times32 = SumW'(newest_q) << 5;

  // 254 S0 = 256 S0 - 2 S0 and 6 S1 = 4 S1 + 2 S1
  assign num_shift8 = rel0_wide <<< 8;
  assign num_shift1 = rel0_wide <<< 1;
  assign part_shift2 = rel1_wide <<< 2;
  assign part_shift1 = rel1_wide <<< 1;
  assign delta_scaled = DeltaFullW'(delta_q) <<< 4;
  assign conv_extended = DeltaFullW'(conv_q);
  assign delay_scaled = OffsetW'(group_delay_q) <<< (NsFracW - ToaFracW);
  assign square_doubled = SqrtInW'(m2_square_q) <<< 1;
  assign m4_scaled = SqrtInW'(mul_product);
  assign ratio_den = (MulBW + 2)'(moments_q.m2) - (MulBW + 2)'(sqrt_root_q);
  assign ratio_rounded = ({1'b0, div_n_q} + 1'b1) >> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
      sum0_q <= '0;
      sum1_q <= '0;
      newest_q <= '0;
      stamp_frame_q <= '0;
      stamp_time_q <= '0;
      increment_q <= '0;
      group_delay_q <= '0;
      moments_q <= '0;
      rel0_q <= '0;
      rel1_q <= '0;
      part_q <= '0;
      num_q <= '0;
      delta_q <= '0;
      delta_full_q <= '0;
      conv_q <= '0;
      offset_q <= '0;
      time_q <= '0;
      stamp_round_q <= '0;
      sec_q <= '0;
      m2_square_q <= '0;
      diff_q <= '0;
      div_trial_q <= '0;
      div_phase_q <= 1'b0;
      div_n_q <= '0;
      div_d_q <= '0;
      div_rem_q <= '0;
      sqrt_x_q <= '0;
      sqrt_root_q <= '0;
      sqrt_rem_q <= '0;
      sqrt_trial_q <= '0;
      sqrt_phase_q <= 1'b0;
      toa_o <= '0;
      toa_range_ok_o <= 1'b0;
      esn0_o <= '0;
      done_o <= 1'b0;
    end else begin
      done_o  <= 1'b0;
      count_q <= count_q + 1'b1;

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            sum0_q <= sum0_i;
            sum1_q <= sum1_i;
            newest_q <= newest_i;
            stamp_frame_q <= stamp_frame_i;
            stamp_time_q <= stamp_time_i;
            increment_q <= increment_i;
            group_delay_q <= group_delay_i;
            moments_q <= moments_i;
            state_q <= StRelative;
          end
        end

        // sums relative to the newest position: S0 - 64 p, S1 - 2016 p
        StRelative: begin
          rel0_q <= sum0_q - newest_times64;
          rel1_q <= sum1_q - newest_times2048;
          delta_q <= newest_q - {stamp_frame_q, MuW'(0)};
          stamp_round_q <= OffsetW'({stamp_time_q.ns, stamp_time_q.frac})
                         + (OffsetW'(1) << (NsFracW - ToaFracW - 1));
          state_q <= StRelative2;
        end

        StRelative2: begin
          rel1_q <= rel1_q + newest_times32;
          state_q <= StNumerator;
        end

        // 254 S0 - 6 S1
        StNumerator: begin
          num_q <= num_shift8 - num_shift1;
          part_q <= part_shift2 + part_shift1;
          state_q <= StNumerator2;
        end

        StNumerator2: begin
          num_q <= num_q - part_q;
          state_q <= StIcptStart;
        end

        // |num| + 130, which rounds half away from zero in the divide below
        StIcptStart: begin
          div_n_q <= num_negative ? IcptHalf - num_extended : num_extended + IcptHalf;
          div_rem_q <= '0;
          div_d_q <= IcptDivisor;
          count_q <= '0;
          state_q <= StIcptDivide;
        end

        // (|num| + 130) / 260
        StIcptDivide: begin
          div_n_q <= {div_n_q[DivNW-2:0], !icpt_trial[IcptRemW+1]};
          div_rem_q <= icpt_trial[IcptRemW+1] ? DivDW'(div_shifted[IcptRemW:0])
                                              : DivDW'(icpt_trial[IcptRemW:0]);
          if (count_q == CountW'(DivNW - 1)) begin
            state_q <= StIntercept;
          end
        end

        // the sign is restored in 40 bits, where the most negative quotient keeps its value
        StIntercept: begin
          conv_q  <= num_negative ? -$signed(icpt_bits) : $signed(icpt_bits);
          state_q <= StDelta;
        end

        // 16 D plus the intercept
        StDelta: begin
          delta_full_q <= delta_scaled + conv_extended;
          state_q <= StRange;
        end

        StRange: begin
          conv_q <= DeltaW'(delta_full_q);
          toa_range_ok_o <= (delta_full_q[DeltaFullW-1:DeltaW-1] == '0)
                         || (delta_full_q[DeltaFullW-1:DeltaW-1] == '1);
          state_q <= StConvMultiply;
          count_q <= '0;
        end

        // |D| times the increment
        StConvMultiply: begin
          if (mul_done) begin
            state_q <= StOffset;
          end
        end

        // the product with the sign of D
        StOffset: begin
          offset_q <= conv_q[DeltaW-1] ? -$signed(conv_scaled) : $signed(conv_scaled);
          state_q <= StOffset2;
        end

        // group delay is in 2^-16 ns, the offset in 2^-48 ns
        StOffset2: begin
          offset_q <= offset_q - $signed(delay_scaled);
          state_q <= StTimeSum;
        end

        StTimeSum: begin
          time_q  <= TimeW'(time_sum >>> (NsFracW - ToaFracW));
          state_q <= StTimeWrap;
        end

        StTimeWrap: begin
          if (time_q < 0) begin
            time_q <= time_q + SecondUnits;
            sec_q  <= stamp_time_q.sec - 1'b1;
          end else if (time_q >= SecondUnits) begin
            time_q <= time_q - SecondUnits;
            sec_q  <= stamp_time_q.sec + 1'b1;
          end else begin
            sec_q <= stamp_time_q.sec;
          end
          state_q <= StTimeStore;
        end

        StTimeStore: begin
          toa_o.sec <= sec_q;
          toa_o.ns <= time_q[ToaFracW+:NsW];
          toa_o.frac <= time_q[ToaFracW-1:0];
          state_q <= StSquareM2;
          count_q <= '0;
        end

        // m2 squared
        StSquareM2: begin
          if (mul_done) begin
            state_q <= StScaleM4;
            count_q <= '0;
          end
        end

        // count times m4
        StScaleM4: begin
          if (count_q == '0) begin
            m2_square_q <= mul_product[2*MulBW-1:0];
          end
          if (mul_done) begin
            state_q <= StDifference;
          end
        end

        // 2 m2^2 - n m4
        StDifference: begin
          diff_q <= square_doubled - m4_scaled;
          state_q <= StSqrt;
          count_q <= '0;
        end

        // two cycles a step, with the trial registered before it is taken
        StSqrt: begin
          if (count_q == '0) begin
            if (diff_q <= 0) begin
              esn0_o  <= '0;
              state_q <= StDone;
            end
            sqrt_x_q <= diff_q;
            sqrt_root_q <= '0;
            sqrt_rem_q <= '0;
            sqrt_phase_q <= 1'b0;
          end else if (!sqrt_phase_q) begin
            sqrt_trial_q <= sqrt_trial;
            sqrt_phase_q <= 1'b1;
            count_q <= count_q;
          end else begin
            sqrt_x_q <= sqrt_x_q << 2;
            sqrt_root_q <= {sqrt_root_q[SqrtOutW-2:0], !sqrt_trial_q[RemW]};
            sqrt_rem_q <= sqrt_trial_q[RemW] ? sqrt_shifted[RemW-3:0] : sqrt_trial_q[RemW-3:0];
            sqrt_phase_q <= 1'b0;
            if (count_q == CountW'(SqrtOutW)) begin
              state_q <= StRatio;
            end
          end
        end

        // Es/N0 = R / (m2 - R) with R = sqrt(2 m2^2 - n m4), one extra bit for rounding
        StRatio: begin
          if (ratio_den <= 0) begin
            esn0_o  <= '1;
            state_q <= StDone;
          end else begin
            div_d_q <= DivDW'(ratio_den);
            state_q <= StRatioDivide;
          end
          count_q   <= '0;
          div_rem_q <= '0;
        end

        StRatioDivide: begin
          // two cycles a step, with the trial registered before it is taken
          if (count_q == '0) begin
            div_n_q <= DivNW'(sqrt_root_q) << (EsN0FracW + 1);
            div_phase_q <= 1'b0;
          end else if (!div_phase_q) begin
            div_trial_q <= div_trial;
            div_phase_q <= 1'b1;
            count_q <= count_q;
          end else begin
            div_n_q <= {div_n_q[DivNW-2:0], !div_trial_q[DivDW+1]};
            div_rem_q <= div_trial_q[DivDW+1] ? div_shifted[DivDW-1:0] : div_trial_q[DivDW-1:0];
            div_phase_q <= 1'b0;
            if (count_q == CountW'(DivNW)) begin
              state_q <= StRatioRound;
            end
          end
        end

        StRatioRound: begin
          esn0_o  <= (ratio_rounded > (DivNW + 1)'({EsN0W{1'b1}})) ? '1 : EsN0W'(ratio_rounded);
          state_q <= StDone;
        end

        StDone: begin
          done_o  <= 1'b1;
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (state_q != StIdle);

  `CBM_ASSERT_NEVER(a_start_busy, start_i && busy_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_mul_start_busy, mul_start && mul_busy_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_divisor_zero,
                    (state_q == StIcptDivide || state_q == StRatioDivide) && div_d_q == '0, clk_i,
                    rst_ni)
  `CBM_ASSERT_NEVER(a_offset_range,
                    state_q == StOffset && mul_product[MulAW+MulBW-1:MuW+OffsetW] != '0, clk_i,
                    rst_ni)
  `CBM_COVER(c_saturated, done_o && esn0_o == '1, clk_i, rst_ni)

endmodule
