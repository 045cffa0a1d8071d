module cbm_timing_filter
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
  import cbm_timing_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input timing_header_t step_header_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_header_t s15_header_i,
    input timing_header_t s16_header_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [NormW-1:0] s16_error_i,
    input logic s17_update_i,
    input logic signed [NormW-1:0] s17_error_i,
    input timing_header_t s18_header_i,
    input logic s18_sym_lock_i,

    output logic signed [CorrW-1:0] corr_o[NumChannels]
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam logic signed [63:0] CorrLimit = 64'sd1 <<< CorrFracW;
  localparam logic signed [63:0] IntegLimit = 64'sd1 <<< (CorrFracW - 12);
  localparam int unsigned IntegSumW = CorrW + 1;
  localparam int unsigned MantW = 11;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GainProductW = NormW + MantW + 1;
  // Every gain product is halved after its shift, so acquisition runs at 8 and 16 times the
  // gain words, the first SettleStrobes strobes under symbol lock at the words' gains, and
  // tracking after them at half the words' gains.
  localparam int unsigned AcqPropBoost = 4;
  localparam int unsigned AcqIntegBoost = 5;
  localparam int unsigned SettleStrobes = 1024;
  localparam int unsigned SettleW = $clog2(SettleStrobes + 1);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [GainW-1:0] kp;
    logic [GainW-1:0] ki;
  } gain_cfg_t;

  function automatic logic signed [CorrW-1:0] sat_corr(input logic signed [63:0] v);
    if (v > 64'sd2199023255551) return {1'b0, {(CorrW - 1) {1'b1}}};
    if (v < -64'sd2199023255552) return {1'b1, {(CorrW - 1) {1'b0}}};
    return v[CorrW-1:0];
  endfunction

  function automatic logic signed [CorrW-1:0] apply_gain(input logic signed [GainProductW-1:0] v,
                                                         input logic [ShiftW-1:0] shift);
    return sat_corr((64'(v) <<< shift) >>> 1);
  endfunction

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // per-channel state
  logic signed [CorrW-1:0] corr_q[NumChannels];
  logic signed [CorrW-1:0] integ_q[NumChannels];
  gen_t gen_q[NumChannels];
  logic [SettleW-1:0] settle_q[NumChannels];

  timing_header_t header_q[19:23];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 19; g <= 23; g++) header_q[g] <= '0;
    end else begin
      header_q[19] <= s18_header_i;
      for (int g = 20; g <= 23; g++) header_q[g] <= header_q[g-1];
    end
  end

  // loop gains of the channel, the proportional one read a stage ahead of the integral one
  index_t s15_index;
  index_t s16_index;
  logic [MantW-1:0] s16_kp_q;
  gain_cfg_t s17_cfg_q;
  gain_cfg_t s18_cfg_q;
  logic s17_settled_q;
  logic s18_settled_q;

  assign s15_index = index_t'(s15_header_i.channel);
  assign s16_index = index_t'(s16_header_i.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s16_kp_q  <= '0;
      s17_cfg_q <= '0;
      s18_cfg_q <= '0;
      s17_settled_q <= 1'b0;
      s18_settled_q <= 1'b0;
    end else begin
      s16_kp_q  <= cfg_i[s15_index].tr_kp[MantW-1:0];
      s17_cfg_q <= '{kp: cfg_i[s16_index].tr_kp, ki: cfg_i[s16_index].tr_ki};
      s18_cfg_q <= s17_cfg_q;
      s17_settled_q <= settle_q[s16_index] == SettleW'(SettleStrobes);
      s18_settled_q <= s17_settled_q;
    end
  end

  // gain products
  // The proportional product takes the multiplier a cycle ahead of the integral one.
  logic s18_update_q;
  logic signed [GainProductW-1:0] s17_gain_q;
  logic signed [GainProductW-1:0] s18_prop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_update_q <= 1'b0;
      s17_gain_q <= '0;
      s18_prop_q <= '0;
    end else begin
      s18_update_q <= s17_update_i;
      s17_gain_q <= s16_header_i.slot
          ? GainProductW'(s16_error_i) * GainProductW'($signed({1'b0, s16_kp_q}))
          : GainProductW'(s17_error_i) * GainProductW'($signed({1'b0, s17_cfg_q.ki[MantW-1:0]}));
      s18_prop_q <= s17_gain_q;
    end
  end

  // wider loop until symbol lock
  logic s18_sym_lock;
  logic s18_settling;
  logic [  ShiftW:0] s18_prop_boost;
  logic [  ShiftW:0] s18_integ_boost;
  logic [ShiftW-1:0] s18_prop_shift;
  logic [ShiftW-1:0] s18_integ_shift;
  logic s19_update_q;
  logic signed [CorrW-1:0] s19_prop_q;
  logic signed [CorrW-1:0] s19_integ_q;

  assign s18_sym_lock = s18_sym_lock_i;
  assign s18_prop_boost = (ShiftW + 1)'(s18_cfg_q.kp[GainW-1-:ShiftW])
      + (ShiftW + 1)'(s18_settling)
      + (s18_sym_lock ? '0 : (ShiftW + 1)'(AcqPropBoost));
  assign s18_integ_boost = (ShiftW + 1)'(s18_cfg_q.ki[GainW-1-:ShiftW])
      + (ShiftW + 1)'(s18_settling)
      + (s18_sym_lock ? '0 : (ShiftW + 1)'(AcqIntegBoost));
  assign s18_prop_shift = s18_prop_boost[ShiftW] ? '1 : s18_prop_boost[ShiftW-1:0];
  assign s18_integ_shift = s18_integ_boost[ShiftW] ? '1 : s18_integ_boost[ShiftW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_update_q <= 1'b0;
      s19_prop_q   <= '0;
      s19_integ_q  <= '0;
    end else begin
      s19_update_q <= s18_update_q;
      s19_prop_q   <= apply_gain(s18_prop_q, s18_prop_shift);
      s19_integ_q  <= apply_gain(s17_gain_q, s18_integ_shift);
    end
  end

  // integrator, read a cycle early
  logic s18_active;
  logic s18_reset;
  index_t s18_index;
  logic signed [CorrW-1:0] s19_integ_read_q;

  assign s18_active = active(s18_header_i.slot, s18_header_i.channel);
  assign s18_reset = s18_active && s18_header_i.channel_reset;
  assign s18_index = index_t'(s18_header_i.channel);
  assign s18_settling = s18_sym_lock && !s18_settled_q;

  // ready on-time strobes since symbol lock, read at s16 with the gains and written at s18
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) settle_q[c] <= '0;
    end else if (s18_reset) begin
      settle_q[s18_index] <= '0;
    end else if (s18_active && s18_update_q) begin
      if (!s18_sym_lock) settle_q[s18_index] <= '0;
      else if (s18_settling) settle_q[s18_index] <= settle_q[s18_index] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s19_integ_read_q <= '0;
    else s19_integ_read_q <= s18_reset ? '0 : integ_q[s18_index];
  end

  // The integrator sum takes two cycles and the correction sum one, each registered
  // before its clamp. The channel's next read 16 cycles later leaves time for both.
  logic s21_integ_valid;
  logic [IntegSumW-1:0] s21_integ_sum;

  cbm_add_pipe #(
      .Width(IntegSumW),
      .Stages(2)
  ) u_integ_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s19_update_q),
      .a_i(IntegSumW'(s19_integ_read_q)),
      .b_i(IntegSumW'(s19_integ_q)),
      .valid_o(s21_integ_valid),
      .sum_o(s21_integ_sum),
      /* verilator lint_off PINCONNECTEMPTY */
      .carry_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic s20_update_q;
  logic signed [CorrW-1:0] s20_prop_q;
  logic signed [CorrW-1:0] s20_integ_read_q;
  logic s21_update_q;
  logic signed [CorrW-1:0] s21_prop_q;
  logic signed [CorrW-1:0] s21_integ_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_update_q <= 1'b0;
      s20_prop_q <= '0;
      s20_integ_read_q <= '0;
      s21_update_q <= 1'b0;
      s21_prop_q <= '0;
      s21_integ_read_q <= '0;
    end else begin
      s20_update_q <= s19_update_q;
      s20_prop_q <= s19_prop_q;
      s20_integ_read_q <= s19_integ_read_q;
      s21_update_q <= s20_update_q;
      s21_prop_q <= s20_prop_q;
      s21_integ_read_q <= s20_integ_read_q;
    end
  end

  logic s21_active;
  index_t s21_index;
  logic signed [IntegSumW-1:0] s21_integ_signed;
  logic signed [CorrW-1:0] s21_integ_next;

  assign s21_active = active(header_q[21].slot, header_q[21].channel);
  assign s21_index = index_t'(header_q[21].channel);
  assign s21_integ_signed = $signed(s21_integ_sum);

  // the integrator only has to carry the symbol-rate offset, so it is held
  // to a small range to keep acquisition transients from winding it up
  always_comb begin
    s21_integ_next = s21_integ_read_q;
    if (s21_update_q) begin
      if (64'(s21_integ_signed) > IntegLimit) s21_integ_next = CorrW'(IntegLimit);
      else if (64'(s21_integ_signed) < -IntegLimit) s21_integ_next = CorrW'(-IntegLimit);
      else s21_integ_next = s21_integ_signed[CorrW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) integ_q[c] <= '0;
    end else if (s21_active) begin
      integ_q[s21_index] <= s21_integ_next;
    end
  end

  logic s22_update_q;
  logic signed [CorrW-1:0] s22_prop_q;
  logic signed [CorrW-1:0] s22_integ_q;
  logic s23_update_q;
  logic signed [IntegSumW-1:0] s23_corr_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s22_update_q <= 1'b0;
      s22_prop_q <= '0;
      s22_integ_q <= '0;
      s23_update_q <= 1'b0;
      s23_corr_sum_q <= '0;
    end else begin
      s22_update_q <= s21_update_q;
      s22_prop_q <= s21_prop_q;
      s22_integ_q <= s21_integ_next;
      s23_update_q <= s22_update_q;
      s23_corr_sum_q <= IntegSumW'(s22_prop_q) + IntegSumW'(s22_integ_q);
    end
  end

  // correction, read back by the step stage
  logic s1_active;
  logic s1_reset;
  index_t s1_index;
  logic s23_active;
  index_t s23_index;
  logic signed [CorrW-1:0] s23_corr;
  logic s23_current;

  assign s1_active = active(step_header_i.slot, step_header_i.channel);
  assign s1_reset = s1_active && step_header_i.channel_reset;
  assign s1_index = index_t'(step_header_i.channel);
  assign s23_active = active(header_q[23].slot, header_q[23].channel);
  assign s23_index = index_t'(header_q[23].channel);
  assign s23_corr = (64'(s23_corr_sum_q) > CorrLimit - 1) ? CorrW'(CorrLimit - 1)
      : (64'(s23_corr_sum_q) < -CorrLimit) ? CorrW'(-CorrLimit) : s23_corr_sum_q[CorrW-1:0];

  // a write from the generation before a reset would land after the reset
  // cleared the correction, so it is dropped
  assign s23_current = s23_active && (header_q[23].gen == gen_q[s23_index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        corr_q[c] <= '0;
        gen_q[c]  <= '0;
      end
    end else begin
      if (s23_current && s23_update_q) corr_q[s23_index] <= s23_corr;
      if (s1_active) gen_q[s1_index] <= step_header_i.gen;
      if (s1_reset) corr_q[s1_index] <= '0;
    end
  end

  assign corr_o = corr_q;

  // assertions
  `CBM_ASSERT(a_integ_sum_aligned, s21_integ_valid == s21_update_q, clk_i, rst_ni)
  `CBM_ASSERT(a_integ_range, 64'(s19_integ_read_q) <= IntegLimit && 64'(s19_integ_read_q) >= -IntegLimit,
              clk_i, rst_ni)
  `CBM_COVER(c_integ_clamped, s21_update_q && s21_integ_next == CorrW'(IntegLimit), clk_i, rst_ni)
  `CBM_COVER(c_settled, s18_update_q && s18_sym_lock && !s18_settling, clk_i, rst_ni)

endmodule
