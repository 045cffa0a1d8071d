module cbm_eq_engine_search
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned MulW = 36,
    parameter int unsigned ProductW = 64,
    localparam int unsigned LagW = EqSearchLagW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input eq_sum_t acc_i,
    input eq_search_sum_t search_i,
    input logic sample_i,
    input logic scan_i,
    input logic peak_sample_i,

    input logic square_valid_i,
    // the squares and the threshold product are known to be narrower than a product
    /* verilator lint_off UNUSEDSIGNAL */
    input logic signed [ProductW-1:0] square_re_i,
    input logic signed [ProductW-1:0] square_im_i,
    input logic threshold_valid_i,
    input logic signed [ProductW-1:0] threshold_product_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic memory_valid_i,
    input logic [LagW-1:0] memory_lag_i,

    output logic signed [MulW-1:0] scan_re_o,
    output logic signed [MulW-1:0] scan_im_o,
    output logic signed [MulW-1:0] noise_o,
    output logic noise_valid_o,
    output logic [LagW-1:0] peak_lag_o,

    output logic done_o,
    output logic start_track_o,
    output logic memory_valid_o,
    output logic [LagW-1:0] memory_lag_o,
    output logic [EqDelayW-1:0] delay_o,
    output logic signed [EqGainW-1:0] gain_re_o,
    output logic signed [EqGainW-1:0] gain_im_o
);

  `include "cbm_assert.svh"

  // the squares keep SigW bits of the largest sum, so the noise fits one operand
  localparam int unsigned SumW = EqSearchW + 1;
  localparam int unsigned SigW = (MulW - 7) / 2;
  localparam int unsigned SquareW = 2 * SigW + 2;
  localparam int unsigned NoiseW = SquareW + 5;
  localparam int unsigned ShiftW = $clog2(SumW + 1);
  localparam int unsigned CountW = $clog2(EqSearchLags + 1);
  localparam int unsigned CompareW = NoiseW + EqThreshW + 1;
  localparam int unsigned StartShift = EqErrFracW + EqStartGainShift - EqGainFracW;
  localparam logic [EqDelayW-1:0] DelayMin = EqDelayW'(EqSearchLagFirst << (EqDelayFracW - 1));
  localparam logic [EqDelayW-1:0] DelayMax = EqDelayW'(EqSearchLagLast << (EqDelayFracW - 1));
  localparam logic [EqDelayW:0] EighthSymbol = (EqDelayW + 1)'(2 ** (EqDelayFracW - 3));

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [SquareW-1:0] power_t;

  // the sums of a lag, registered before any use
  sum_t value_re_q, value_im_q;
  logic sample_q, scan_q, peak_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_re_q <= '0;
      value_im_q <= '0;
      sample_q <= 1'b0;
      scan_q <= 1'b0;
      peak_sample_q <= 1'b0;
    end else begin
      sample_q <= sample_i;
      scan_q <= scan_i;
      peak_sample_q <= peak_sample_i;
      if (sample_i || scan_i || peak_sample_i) begin
        value_re_q <= SumW'(search_i.re) + SumW'(acc_i.re);
        value_im_q <= SumW'(search_i.im) + SumW'(acc_i.im);
      end
    end
  end

  // largest magnitude over the window's lags
  logic [  SumW-1:0] magnitude_q;
  logic [ShiftW-1:0] msb;
  logic [ShiftW-1:0] shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
    end else if (start_i) begin
      magnitude_q <= '0;
    end else if (sample_q) begin
      magnitude_q <= magnitude_q | (value_re_q ^ {SumW{value_re_q[SumW-1]}})
          | (value_im_q ^ {SumW{value_im_q[SumW-1]}});
    end
  end

  always_comb begin
    msb = '0;
    for (int unsigned bit_index = 0; bit_index < SumW; bit_index++) begin
      if (magnitude_q[bit_index]) begin
        msb = ShiftW'(bit_index);
      end
    end
  end

  assign shift = (msb + ShiftW'(1) > ShiftW'(SigW)) ? msb + ShiftW'(1) - ShiftW'(SigW) : '0;

  // scaled sums for the squares, round to nearest, ties up
  function automatic logic signed [MulW-1:0] scale(input sum_t value, input logic [ShiftW-1:0] by);
    logic signed [SumW:0] half;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SumW:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    half   = (SumW + 1)'(1) <<< by;
    half   = half >>> 1;
    scaled = ((SumW + 1)'(value) + half) >>> by;
    return MulW'(scaled);
  endfunction

  logic signed [MulW-1:0] scan_re_q, scan_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_re_q <= '0;
      scan_im_q <= '0;
    end else if (scan_q) begin
      scan_re_q <= scale(value_re_q, shift);
      scan_im_q <= scale(value_im_q, shift);
    end
  end

  // peak, its neighbours and the total over the lag stream
  power_t power;
  power_t previous_q, peak_q, before_q, after_q;
  logic after_open_q;
  logic [NoiseW-1:0] total_q;
  logic [CountW-1:0] count_q;
  logic [LagW-1:0] peak_lag_q;
  logic [NoiseW-1:0] excluded_q;
  logic [NoiseW-1:0] noise_q;
  logic [1:0] noise_stage_q;
  logic noise_valid_q;

  assign power = SquareW'(square_re_i) + SquareW'(square_im_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
      peak_q <= '0;
      before_q <= '0;
      after_q <= '0;
      after_open_q <= 1'b0;
      total_q <= '0;
      count_q <= '0;
      peak_lag_q <= '0;
      excluded_q <= '0;
      noise_q <= '0;
      noise_stage_q <= '0;
      noise_valid_q <= 1'b0;
    end else if (start_i) begin
      previous_q <= '0;
      peak_q <= '0;
      before_q <= '0;
      after_q <= '0;
      after_open_q <= 1'b0;
      total_q <= '0;
      count_q <= '0;
      peak_lag_q <= LagW'(EqSearchLagFirst);
      noise_stage_q <= '0;
      noise_valid_q <= 1'b0;
    end else begin
      if (square_valid_i) begin
        count_q <= count_q + CountW'(1);
        previous_q <= power;
        total_q <= total_q + NoiseW'(power);
        if (count_q == '0 || power > peak_q) begin
          peak_q <= power;
          peak_lag_q <= LagW'(EqSearchLagFirst) + LagW'(count_q);
          before_q <= (count_q == '0) ? '0 : previous_q;
          after_q <= '0;
          after_open_q <= 1'b1;
        end else if (after_open_q) begin
          after_q <= power;
          after_open_q <= 1'b0;
        end
      end
      // the noise is ready two cycles after the last lag
      noise_stage_q <= {noise_stage_q[0], count_q == CountW'(EqSearchLags)};
      noise_valid_q <= noise_valid_q || noise_stage_q[1];
      excluded_q <= NoiseW'(peak_q) + NoiseW'(before_q) + NoiseW'(after_q);
      noise_q <= total_q - excluded_q;
    end
  end

  // start gain from the peak's own sum
  logic signed [SumW:0] start_re, start_im;
  logic signed [EqGainW-1:0] gain_re_q, gain_im_q;
  logic start_high_re, start_low_re, start_high_im, start_low_im;

  assign start_re = ((SumW + 1)'(value_re_q) + (SumW + 1)'(2 ** (StartShift - 1))) >>> StartShift;
  assign start_im = ((SumW + 1)'(value_im_q) + (SumW + 1)'(2 ** (StartShift - 1))) >>> StartShift;
  assign start_high_re = start_re > (SumW + 1)'((2 ** (EqGainW - 1)) - 1);
  assign start_low_re = start_re < -(SumW + 1)'(2 ** (EqGainW - 1));
  assign start_high_im = start_im > (SumW + 1)'((2 ** (EqGainW - 1)) - 1);
  assign start_low_im = start_im < -(SumW + 1)'(2 ** (EqGainW - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_re_q <= '0;
      gain_im_q <= '0;
    end else if (peak_sample_q) begin
      if (start_high_re) gain_re_q <= EqGainW'((2 ** (EqGainW - 1)) - 1);
      else if (start_low_re) gain_re_q <= EqGainW'(-(2 ** (EqGainW - 1)));
      else gain_re_q <= EqGainW'(start_re);
      if (start_high_im) gain_im_q <= EqGainW'((2 ** (EqGainW - 1)) - 1);
      else if (start_low_im) gain_im_q <= EqGainW'(-(2 ** (EqGainW - 1)));
      else gain_im_q <= EqGainW'(start_im);
    end
  end

  // detection, start delay and the two-window rule
  logic [CompareW-1:0] peak_scaled;
  logic detect;
  logic near;
  logic [EqDelayW:0] centre;
  logic [EqDelayW:0] start_delay;
  logic done_q, start_q, memory_valid_q;
  logic [LagW-1:0] memory_lag_q;
  logic [EqDelayW-1:0] delay_q;

  assign peak_scaled = CompareW'(peak_q) << EqThreshFracW;
  assign detect = peak_scaled >= CompareW'(threshold_product_i);
  assign near = (peak_lag_q >= memory_lag_i) ? (peak_lag_q - memory_lag_i <= LagW'(1))
                                             : (memory_lag_i - peak_lag_q <= LagW'(1));
  assign centre = (EqDelayW + 1)'(peak_lag_q) << (EqDelayFracW - 1);
  assign start_delay = (after_q > before_q) ? centre + EighthSymbol : centre - EighthSymbol;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      start_q <= 1'b0;
      memory_valid_q <= 1'b0;
      memory_lag_q <= '0;
      delay_q <= '0;
    end else if (start_i) begin
      done_q  <= 1'b0;
      start_q <= 1'b0;
    end else if (threshold_valid_i) begin
      done_q <= 1'b1;
      start_q <= detect && memory_valid_i && near;
      memory_valid_q <= detect && !(memory_valid_i && near);
      memory_lag_q <= (detect && !(memory_valid_i && near)) ? peak_lag_q : '0;
      if (start_delay < (EqDelayW + 1)'(DelayMin)) begin
        delay_q <= DelayMin;
      end else if (start_delay > (EqDelayW + 1)'(DelayMax)) begin
        delay_q <= DelayMax;
      end else begin
        delay_q <= EqDelayW'(start_delay);
      end
    end
  end

  assign scan_re_o = scan_re_q;
  assign scan_im_o = scan_im_q;
  assign noise_o = MulW'(noise_q);
  assign noise_valid_o = noise_valid_q;
  assign peak_lag_o = peak_lag_q;
  assign done_o = done_q;
  assign start_track_o = start_q;
  assign memory_valid_o = memory_valid_q;
  assign memory_lag_o = memory_lag_q;
  assign delay_o = delay_q;
  assign gain_re_o = gain_re_q;
  assign gain_im_o = gain_im_q;

  // assertions
  `CBM_ASSERT_NEVER(a_square_overrun, square_valid_i && count_q >= CountW'(EqSearchLags), clk_i,
                    rst_ni)
  logic signed [MulW-1:0] scaled_re;

  assign scaled_re = scale(value_re_q, shift);

  `CBM_ASSERT_NEVER(a_scan_range,
                    scan_q && ((scaled_re > MulW'(2 ** SigW)) || (scaled_re < -MulW'(2 ** SigW))),
                    clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_threshold_early, threshold_valid_i && !noise_valid_q, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_noise_negative, noise_valid_q && noise_q[NoiseW-1], clk_i, rst_ni)
  `CBM_COVER(c_detect, threshold_valid_i && detect, clk_i, rst_ni)
  `CBM_COVER(c_track_start, threshold_valid_i && detect && memory_valid_i && near, clk_i, rst_ni)

  if (NoiseW + 1 > MulW || StartShift < 1) begin : g_width_check
    $error("cbm_eq_engine_search: noise wider than the multiplier operand");
  end

endmodule
