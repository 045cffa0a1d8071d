module cbm_eq_taps
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input eq_ctl_t ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input eq_tap_write_t tap_write_i,
    // reads come only for mapped channels
    /* verilator lint_off UNUSEDSIGNAL */
    input channel_t tap_read_channel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(EqTaps)-1:0] tap_read_tap_i,
    input logic tap_read_im_i,
    output eq_tap_t tap_read_data_o,

    input eq_tag_t product_tag_i,
    input logic signed [EqMulPW-1:0] product_i[EqPairs],
    input eq_err_t error_i,
    input eq_decision_t [EqPairs-1:0] on_list_i,

    output eq_coef_t [EqTaps-1:0] taps_o[NumChannels],
    output logic [NumChannels-1:0] saturation_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned ScaleShift = EqErrFracW + EqPulseFracW - EqTapFracW;
  localparam int unsigned MinShift = EqStepMin + ScaleShift;
  localparam int unsigned DeltaW = EqMulPW - MinShift + 2;
  localparam int unsigned NewW = DeltaW + 1;
  localparam int unsigned ShiftW = $clog2(EqMulPW);
  localparam logic signed [NewW-1:0] TapMax = NewW'((2 ** (EqTapW - 1)) - 1);
  localparam logic signed [NewW-1:0] TapMin = -NewW'(2 ** (EqTapW - 1));

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [EqMulPW-1:0] product_t;
  typedef logic signed [DeltaW-1:0] delta_t;

  // round to nearest, ties up, after the step's shift
  function automatic delta_t round_shift(input product_t value, input logic [ShiftW-1:0] shift);
    /* verilator lint_off UNUSEDSIGNAL */
    product_t floored;
    /* verilator lint_on UNUSEDSIGNAL */
    floored = value >>> (shift - 1'b1);
    return DeltaW'((DeltaW'(floored) + DeltaW'(1)) >>> 1);
  endfunction

  // tap store
  eq_coef_t [EqTaps-1:0] taps_q[NumChannels];

  // update terms, 2^-S e s for every tap of the output's part
  eq_tag_t tag;
  logic adapt;
  logic [ShiftW-1:0] shift;
  product_t error_scaled;
  delta_t on_up;
  delta_t on_down;
  delta_t delta_mid[EqPairs];
  delta_t delta_on[EqPairs];
  delta_t delta_q[EqTaps];
  eq_coef_t [EqTaps-1:0] read_update;
  eq_tap_t current_q[EqTaps];
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t delta_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag = product_tag_i;
  assign adapt = tag.valid && tag.update && tag.adapting;
  assign shift = ShiftW'(tag.step) + ShiftW'(ScaleShift);
  assign error_scaled = EqMulPW'(error_i) <<< EqPulseFracW;
  assign on_up = round_shift(error_scaled, shift);
  assign on_down = round_shift(-error_scaled, shift);
  assign read_update = taps_q[index_t'(tag.channel)];

  always_comb begin
    for (int unsigned t = 0; t < EqPairs; t++) begin
      delta_mid[t] = round_shift(product_i[t], shift);
      if (!on_list_i[t].valid) delta_on[t] = '0;
      else if (on_list_i[t].negative) delta_on[t] = on_down;
      else delta_on[t] = on_up;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_tag_q <= '0;
      for (int unsigned n = 0; n < EqTaps; n++) begin
        delta_q[n]   <= '0;
        current_q[n] <= '0;
      end
    end else begin
      delta_tag_q <= tag;
      delta_tag_q.valid <= adapt;
      for (int unsigned t = 0; t < EqPairs; t++) begin
        delta_q[2*t]   <= tag.on_time ? delta_mid[t] : delta_on[t];
        delta_q[2*t+1] <= tag.on_time ? delta_on[t] : delta_mid[t];
      end
      for (int unsigned n = 0; n < EqTaps; n++) begin
        current_q[n] <= tag.im ? read_update[n].im : read_update[n].re;
      end
    end
  end

  // new taps, saturated at their range
  eq_tap_t updated[EqTaps];
  logic [EqTaps-1:0] saturated;

  always_comb begin
    for (int unsigned n = 0; n < EqTaps; n++) begin
      logic signed [NewW-1:0] sum;
      sum = NewW'(current_q[n]) + NewW'(delta_q[n]);
      saturated[n] = (sum > TapMax) || (sum < TapMin);
      if (sum > TapMax) updated[n] = TapMax[EqTapW-1:0];
      else if (sum < TapMin) updated[n] = TapMin[EqTapW-1:0];
      else updated[n] = sum[EqTapW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) taps_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (ctl_i.active && ctl_i.clear_taps && index_t'(ctl_i.channel) == index_t'(c)) begin
          taps_q[c] <= '0;
        end
        if (tap_write_i.valid && index_t'(tap_write_i.channel) == index_t'(c)) begin
          if (tap_write_i.im) taps_q[c][tap_write_i.tap].im <= tap_write_i.data;
          else taps_q[c][tap_write_i.tap].re <= tap_write_i.data;
        end
        if (delta_tag_q.valid && index_t'(delta_tag_q.channel) == index_t'(c)) begin
          for (int unsigned n = 0; n < EqTaps; n++) begin
            if (delta_tag_q.im) taps_q[c][n].im <= updated[n];
            else taps_q[c][n].re <= updated[n];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) taps_o[c] = taps_q[c];
  end

  // tap window read
  eq_coef_t read_coef;
  eq_coef_t [EqTaps-1:0] read_taps;

  // the word decode refuses taps past EqTaps, and this keeps their reads defined
  assign read_taps = taps_q[index_t'(tap_read_channel_i)];
  assign read_coef = (32'(tap_read_tap_i) < EqTaps) ? read_taps[tap_read_tap_i] : '0;
  assign tap_read_data_o = tap_read_im_i ? read_coef.im : read_coef.re;

  // one saturation pulse per update
  logic [NumChannels-1:0] saturation_q;
  logic saturated_re_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_re_q <= 1'b0;
      saturation_q   <= '0;
    end else begin
      saturated_re_q <= delta_tag_q.valid && !delta_tag_q.im && (|saturated);
      for (int unsigned c = 0; c < NumChannels; c++) begin
        saturation_q[c] <= delta_tag_q.valid && delta_tag_q.im
            && index_t'(delta_tag_q.channel) == index_t'(c) && ((|saturated) || saturated_re_q);
      end
    end
  end

  assign saturation_o = saturation_q;

  // assertions
  `CBM_ASSERT(a_update_range, !delta_tag_q.valid || 32'(delta_tag_q.channel) < NumChannels, clk_i,
              rst_ni)
  logic write_in_range;

  assign write_in_range = 32'(tap_write_i.channel) < NumChannels && 32'(tap_write_i.tap) < EqTaps;

  `CBM_ASSERT(a_write_range, !tap_write_i.valid || write_in_range, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(
      a_write_during_update,
      tap_write_i.valid && delta_tag_q.valid && tap_write_i.channel == delta_tag_q.channel, clk_i,
      rst_ni)
  `CBM_ASSERT(a_step_range, !adapt || 32'(tag.step) >= EqStepMin, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_saturation_known, saturation_o, clk_i, rst_ni)
  `CBM_COVER(c_tap_update, delta_tag_q.valid, clk_i, rst_ni)
  `CBM_COVER(c_tap_saturated, |saturation_q, clk_i, rst_ni)
  `CBM_COVER(c_tap_cleared, ctl_i.active && ctl_i.clear_taps && !ctl_i.channel_reset, clk_i, rst_ni)

endmodule
