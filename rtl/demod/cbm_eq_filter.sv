module cbm_eq_filter
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input logic slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input eq_ctl_t ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input eq_tag_t tag_i,
    input demod_sample_t x_i,
    input eq_decision_t [EqPairs-1:0] on_list_i,
    input eq_mid_t [EqPairs-1:0] mid_list_i,
    input eq_decision_t [EqPulseTerms-1:0] decisions_i,
    input eq_decision_t regressor_i,

    input eq_coef_t [EqTaps-1:0] taps_i[NumChannels],
    input logic [EqPulseTerms-1:0][EqPulseW-1:0] pulse_i[NumChannels],
    input logic [EqIsiTerms-1:0][EqPulseW-1:0] isi_i[NumChannels],

    output logic mid_write_o,
    output channel_t mid_write_channel_o,
    output eq_mid_t mid_write_value_o,

    output demod_sample_t sample_o[NumChannels],

    output eq_tag_t product_tag_o,
    output logic signed [EqMulPW-1:0] product_o[EqPairs],
    output eq_err_t error_o,
    output eq_decision_t [EqPairs-1:0] on_list_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned Levels = $clog2(EqTaps);
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned MidLevels = $clog2(EqPulseTerms);
  localparam int unsigned MidLeaves = 2 ** MidLevels;
  localparam int unsigned AmpOpW = DemodW + 2 + EqErrFracW;
  localparam int unsigned AmpProductW = AmpOpW + EqMidW;
  localparam int unsigned AmpProductShift = EqPulseFracW;
  localparam int unsigned YW = EqSumW + 1;
  localparam int unsigned UpdateShift = EqAmpShift;
  localparam int unsigned DiffW = EqAmpW + 1;
  localparam int unsigned SumStage = 4 + Levels;
  localparam logic signed [YW-1:0] SampleMax = YW'((2 ** (DemodW - 1)) - 1);
  localparam logic signed [YW-1:0] SampleMin = -YW'(2 ** (DemodW - 1));

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [EqSumW-1:0] sum_t;
  typedef logic signed [DemodW-1:0] sample_t;
  typedef logic signed [AmpOpW-1:0] amp_op_t;

  // per-channel state
  demod_sample_t y_q[NumChannels];
  eq_error_t e_q[NumChannels];
  eq_amp_t amp_q[NumChannels];

  // stage tags, tag_q[n] valid n cycles after the token
  eq_tag_t tag1;
  eq_tag_t tag_q[2:SumStage+1];
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_q <= 1'b0;
    else first_q <= slot_i;
  end

  always_comb begin
    tag1 = tag_i;
    tag1.im = !first_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 2; s <= SumStage + 1; s++) tag_q[s] <= '0;
    end else begin
      tag_q[2] <= tag1;
      for (int s = 3; s <= SumStage + 1; s++) tag_q[s] <= tag_q[s-1];
    end
  end

  // operand select, real parts first
  // with the equalizer off the taps enter as zeros, so that y_k is exactly x_k
  eq_coef_t [EqTaps-1:0] taps;
  eq_tap_t on_tap[EqPairs];
  eq_tap_t mid_tap[EqPairs];
  eq_err_t error_part;
  logic signed [EqMulAW-1:0] a_q[EqPairs];
  logic signed [EqMulBW-1:0] b_q[EqPairs];
  eq_tap_t on_tap_q[EqPairs];
  eq_decision_t [EqPairs-1:0] on_list_q[2:4];
  eq_err_t error_q[2:4];
  logic signed [DemodW-1:0] x_part_q[2:SumStage];

  assign taps = taps_i[index_t'(tag1.channel)];
  assign error_part = tag1.im ? e_q[index_t'(tag1.channel)].im : e_q[index_t'(tag1.channel)].re;

  always_comb begin
    for (int unsigned t = 0; t < EqPairs; t++) begin
      eq_coef_t on_coef;
      eq_coef_t mid_coef;
      on_coef = tag1.on_time ? taps[2*t+1] : taps[2*t];
      mid_coef = tag1.on_time ? taps[2*t] : taps[2*t+1];
      on_tap[t] = tag1.im ? on_coef.im : on_coef.re;
      mid_tap[t] = tag1.im ? mid_coef.im : mid_coef.re;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < EqPairs; t++) begin
        a_q[t] <= '0;
        b_q[t] <= '0;
        on_tap_q[t] <= '0;
      end
      for (int s = 2; s <= 4; s++) begin
        on_list_q[s] <= '0;
        error_q[s]   <= '0;
      end
      for (int s = 2; s <= SumStage; s++) x_part_q[s] <= '0;
    end else begin
      for (int unsigned t = 0; t < EqPairs; t++) begin
        if (tag1.update) a_q[t] <= EqMulAW'(error_part);
        else if (tag1.on) a_q[t] <= EqMulAW'(mid_tap[t]);
        else a_q[t] <= '0;
        b_q[t] <= mid_list_i[t];
        on_tap_q[t] <= tag1.on ? on_tap[t] : '0;
      end
      on_list_q[2] <= on_list_i;
      error_q[2]   <= error_part;
      x_part_q[2]  <= tag1.im ? x_i.im : x_i.re;
      for (int s = 3; s <= 4; s++) begin
        on_list_q[s] <= on_list_q[s-1];
        error_q[s]   <= error_q[s-1];
      end
      for (int s = 3; s <= SumStage; s++) x_part_q[s] <= x_part_q[s-1];
    end
  end

  // shared multipliers
  logic signed [EqMulPW-1:0] product[EqPairs];

  for (genvar t = 0; t < EqPairs; t++) begin : g_mul
    logic product_valid;

    cbm_mul_pipe #(
        .AW(EqMulAW),
        .BW(EqMulBW),
        .Stages(EqMulStages),
        .Signed(1'b1)
    ) u_mul (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(tag_q[2].valid),
        .a_i(a_q[t]),
        .b_i(b_q[t]),
        .valid_o(product_valid),
        .product_o(product[t])
    );

    `CBM_ASSERT(a_product_aligned, product_valid == tag_q[2+EqMulStages].valid, clk_i, rst_ni)
  end

  assign product_tag_o = tag_q[2+EqMulStages];
  assign error_o = error_q[2+EqMulStages];
  assign on_list_o = on_list_q[2+EqMulStages];

  always_comb begin
    for (int unsigned t = 0; t < EqPairs; t++) product_o[t] = product[t];
  end

  // on-time terms are taps with the sign of their decision
  sum_t on_term_q[3:4][EqPairs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < EqPairs; t++) begin
        on_term_q[3][t] <= '0;
        on_term_q[4][t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < EqPairs; t++) begin
        if (!on_list_q[2][t].valid) on_term_q[3][t] <= '0;
        else if (on_list_q[2][t].negative) on_term_q[3][t] <= -EqSumW'(on_tap_q[t]);
        else on_term_q[3][t] <= EqSumW'(on_tap_q[t]);
        on_term_q[4][t] <= on_term_q[3][t];
      end
    end
  end

  // echo sum, one add per level
  sum_t sum_q[1:Levels] [Leaves];
  sum_t leaf [  Leaves];

  always_comb begin
    for (int unsigned n = 0; n < Leaves; n++) leaf[n] = '0;
    for (int unsigned t = 0; t < EqPairs; t++) begin
      leaf[2*t]   = EqSumW'(product[t] >>> EqPulseFracW);
      leaf[2*t+1] = on_term_q[4][t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 1; l <= Levels; l++) begin
        for (int unsigned n = 0; n < Leaves; n++) sum_q[l][n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < Leaves / 2; n++) sum_q[1][n] <= leaf[2*n] + leaf[2*n+1];
      for (int l = 2; l <= Levels; l++) begin
        for (int unsigned n = 0; n < (Leaves >> l); n++) begin
          sum_q[l][n] <= sum_q[l-1][2*n] + sum_q[l-1][2*n+1];
        end
      end
    end
  end

  // output, rounded to the nearest LSB and saturated
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t sum_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [YW-1:0] y_wide;
  sample_t y_part;
  sample_t y_part_q;

  assign sum_tag = tag_q[SumStage];
  assign y_wide = (((YW'(x_part_q[SumStage]) <<< EqSumFracW) | (YW'(1) <<< (EqSumFracW - 1)))
      - YW'(sum_q[Levels][0])) >>> EqSumFracW;

  always_comb begin
    if (y_wide > SampleMax) y_part = SampleMax[DemodW-1:0];
    else if (y_wide < SampleMin) y_part = SampleMin[DemodW-1:0];
    else y_part = y_wide[DemodW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_part_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) y_q[c] <= '0;
    end else begin
      y_part_q <= y_part;
      if (sum_tag.valid && !sum_tag.update) begin
        if (sum_tag.im) y_q[index_t'(sum_tag.channel)].im <= y_part;
        else y_q[index_t'(sum_tag.channel)].re <= y_part;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) sample_o[c] = y_q[c];
  end

  // mid regressor or on-time reference of the output from its decisions
  // decisions_i[p] is d(n+L-p) for both kinds of output
  localparam logic [EqPulseW-1:0] UnitPulse = EqPulseW'(2 ** EqPulseFracW);

  logic signed [EqMidW-1:0] mid_q[1:MidLevels][MidLeaves];
  logic signed [EqMidW-1:0] mid_leaf[MidLeaves];
  logic signed [EqMidW-1:0] mid_leaf_q[MidLeaves];
  logic [EqPulseTerms-1:0][EqPulseW-1:0] pulse;
  logic [EqIsiTerms-1:0][EqPulseW-1:0] isi;
  logic [EqPulseTerms-1:0][EqPulseW-1:0] weight;

  assign pulse = pulse_i[index_t'(tag1.channel)];
  assign isi   = isi_i[index_t'(tag1.channel)];

  always_comb begin
    for (int unsigned p = 0; p < EqPulseTerms; p++) begin
      int distance;
      distance = int'(p) - int'(EqLookahead);
      if (!tag1.on_time) weight[p] = pulse[EqPulseTerms-1-p];
      else if (distance == 0) weight[p] = UnitPulse;
      else if (distance < 0) weight[p] = isi[-distance-1];
      else weight[p] = isi[distance-1];
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < MidLeaves; n++) mid_leaf[n] = '0;
    for (int unsigned p = 0; p < EqPulseTerms; p++) begin
      logic signed [EqMidW-1:0] constant;
      constant = EqMidW'($signed(weight[p]));
      if (decisions_i[p].valid) mid_leaf[p] = decisions_i[p].negative ? -constant : constant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < MidLeaves; n++) mid_leaf_q[n] <= '0;
      for (int l = 1; l <= MidLevels; l++) begin
        for (int unsigned n = 0; n < MidLeaves; n++) mid_q[l][n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < MidLeaves; n++) mid_leaf_q[n] <= mid_leaf[n];
      for (int unsigned n = 0; n < MidLeaves / 2; n++) begin
        mid_q[1][n] <= mid_leaf_q[2*n] + mid_leaf_q[2*n+1];
      end
      for (int l = 2; l <= MidLevels; l++) begin
        for (int unsigned n = 0; n < (MidLeaves >> l); n++) begin
          mid_q[l][n] <= mid_q[l-1][2*n] + mid_q[l-1][2*n+1];
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t mid_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mid_tag = tag_q[2+MidLevels];
  assign mid_write_o = mid_tag.valid && !mid_tag.update && !mid_tag.on_time && !mid_tag.im;
  assign mid_write_channel_o = mid_tag.channel;
  assign mid_write_value_o = mid_q[MidLevels][0];

  // reference A r_k
  localparam int unsigned AmpStage = 2 + MidLevels;
  localparam int unsigned RefStage = AmpStage + 1 + EqMulStages + 1;

  amp_op_t amp_rounded;
  amp_op_t amp_op_q;
  eq_mid_t mid_op_q;
  logic amp_valid;
  logic signed [AmpProductW-1:0] amp_product;
  eq_err_t reference_q[RefStage:SumStage+1];
  eq_amp_t amp;

  assign amp = amp_q[index_t'(mid_tag.channel)];
  assign amp_rounded = AmpOpW'((amp + (EqAmpW'(1) <<< (EqAmpFracW - EqErrFracW - 1)))
      >>> (EqAmpFracW - EqErrFracW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_op_q <= '0;
      mid_op_q <= '0;
    end else begin
      amp_op_q <= amp_rounded;
      mid_op_q <= mid_q[MidLevels][0];
    end
  end

  cbm_mul_pipe #(
      .AW(AmpOpW),
      .BW(EqMidW),
      .Stages(EqMulStages),
      .Signed(1'b1)
  ) u_amp_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(tag_q[AmpStage+1].valid),
      .a_i(amp_op_q),
      .b_i(mid_op_q),
      .valid_o(amp_valid),
      .product_o(amp_product)
  );

  // the real part's reference waits in its stage slot beside the output sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = RefStage; s <= SumStage + 1; s++) reference_q[s] <= '0;
    end else begin
      reference_q[RefStage] <= EqErrW'((amp_product + (AmpProductW'(1) <<< (AmpProductShift - 1)))
          >>> AmpProductShift);
      for (int s = RefStage + 1; s <= SumStage + 1; s++) reference_q[s] <= reference_q[s-1];
    end
  end

  // error, e_k = y_k - A r_k
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t error_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  eq_err_t error;

  assign error_tag = tag_q[SumStage+1];
  assign error = (EqErrW'(y_part_q) <<< EqErrFracW) - (error_tag.im ? '0 : reference_q[SumStage+1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) e_q[c] <= '0;
    end else if (error_tag.valid && !error_tag.update) begin
      if (error_tag.im) e_q[index_t'(error_tag.channel)].im <= error;
      else e_q[index_t'(error_tag.channel)].re <= error;
    end
  end

  // amplitude, updated at every on-time output while on
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t amp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t y_re;
  logic signed [DemodW:0] y_signed;
  logic signed [DemodW:0] y_signed_q;
  logic signed [DiffW-1:0] amp_diff_q;
  eq_amp_t amp_step_q;
  index_t amp_channel_q[1:3];
  logic amp_update_q[1:3];

  assign amp_tag = tag1;
  assign y_re = y_q[index_t'(amp_tag.channel)].re;

  always_comb begin
    if (!regressor_i.valid) y_signed = '0;
    else if (regressor_i.negative) y_signed = -(DemodW + 1)'(y_re);
    else y_signed = (DemodW + 1)'(y_re);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_signed_q <= '0;
      amp_diff_q <= '0;
      amp_step_q <= '0;
      for (int s = 1; s <= 3; s++) begin
        amp_channel_q[s] <= '0;
        amp_update_q[s]  <= 1'b0;
      end
    end else begin
      y_signed_q <= y_signed;
      amp_channel_q[1] <= index_t'(amp_tag.channel);
      amp_update_q[1] <= amp_tag.valid && amp_tag.update && amp_tag.on && amp_tag.on_time
          && !amp_tag.im;
      amp_diff_q <= (DiffW'(y_signed_q) <<< EqAmpFracW) - DiffW'(amp_q[amp_channel_q[1]]);
      amp_step_q <= EqAmpW'(((amp_diff_q >>> (UpdateShift - 1)) + DiffW'(1)) >>> 1);
      for (int s = 2; s <= 3; s++) begin
        amp_channel_q[s] <= amp_channel_q[s-1];
        amp_update_q[s]  <= amp_update_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) amp_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (ctl_i.channel_reset && index_t'(ctl_i.channel) == index_t'(c)) begin
          amp_q[c] <= '0;
        end else if (amp_update_q[3] && amp_channel_q[3] == index_t'(c)) begin
          amp_q[c] <= amp_q[c] + amp_step_q;
        end
      end
    end
  end

  // assertions
  `CBM_ASSERT(a_tag_range, !tag1.valid || 32'(tag1.channel) < NumChannels, clk_i, rst_ni)
  `CBM_ASSERT(a_amp_product_aligned, amp_valid == tag_q[AmpStage+1+EqMulStages].valid, clk_i,
              rst_ni)
  `CBM_ASSERT_KNOWN(a_product_known, product_o[0], clk_i, rst_ni)
  `CBM_COVER(c_compute_on_time, sum_tag.valid && !sum_tag.update && sum_tag.on_time, clk_i, rst_ni)
  `CBM_COVER(c_compute_mid, sum_tag.valid && !sum_tag.update && !sum_tag.on_time, clk_i, rst_ni)
  `CBM_COVER(c_output_clipped,
             sum_tag.valid && !sum_tag.update && (y_wide > SampleMax || y_wide < SampleMin), clk_i,
             rst_ni)
  `CBM_COVER(c_amp_update, amp_update_q[3], clk_i, rst_ni)

  if (RefStage > SumStage + 1) begin : g_reference_check
    $error("cbm_eq_filter needs the reference before the error stage");
  end

endmodule
