module cbm_eq_history
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    input eq_ctl_t ctl_i,
    input interp_token_t interp_next_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic mid_write_i,
    input channel_t mid_write_channel_i,
    input eq_mid_t mid_write_value_i,

    output eq_point_t emit_o,

    output eq_tag_t tag_o,
    output demod_sample_t x_o,
    output eq_decision_t [EqPairs-1:0] on_list_o,
    output eq_mid_t [EqPairs-1:0] mid_list_o,
    output eq_decision_t [EqPulseTerms-1:0] decisions_o,
    output eq_decision_t regressor_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned DecisionDepth = 3 * EqLookahead;
  localparam int unsigned AheadW = $clog2(EqDelay + 1);

  typedef logic [IndexW-1:0] index_t;

  // per-channel state
  eq_point_t [EqDelay-1:0] delay_q[NumChannels];
  eq_point_t hold_q[NumChannels];
  eq_decision_t [DecisionDepth-1:0] decisions_q[NumChannels];
  eq_decision_t [EqHistDepth-1:0] on_hist_q[NumChannels];
  eq_mid_t [EqHistDepth-1:0] mid_hist_q[NumChannels];
  eq_point_t out_q[NumChannels];
  eq_decision_t out_regressor_q[NumChannels];
  eq_mid_t out_mid_q[NumChannels];

  index_t index;
  logic compute;
  logic update;
  eq_point_t arriving;
  eq_point_t point_in;
  eq_point_t oldest;
  eq_decision_t decision_in;
  eq_point_t [EqDelay-1:0] delay;
  eq_decision_t [DecisionDepth-1:0] decisions;
  eq_decision_t [DecisionDepth-1:0] decisions_next;
  logic [AheadW-1:0] ahead;
  eq_decision_t [EqPulseTerms-1:0] window;
  eq_decision_t own_decision;
  eq_decision_t [EqHistDepth-1:0] on_hist;
  eq_mid_t [EqHistDepth-1:0] mid_hist;
  logic out_on_time;

  assign index = index_t'(ctl_i.channel);
  assign compute = ctl_i.active && ctl_i.kind == EqCompute;
  assign update = ctl_i.active && ctl_i.kind == EqUpdate;

  assign arriving = '{
          sample : interp_next_i.sample,
          position: interp_next_i.position,
          on_time: interp_next_i.on_time
      };
  assign point_in = ctl_i.use_hold ? hold_q[index] : arriving;

  // a reset token starts from empty histories before its own interpolant
  assign delay = ctl_i.channel_reset ? '0 : delay_q[index];
  assign decisions = ctl_i.channel_reset ? '0 : decisions_q[index];
  assign on_hist = ctl_i.channel_reset ? '0 : on_hist_q[index];
  assign mid_hist = ctl_i.channel_reset ? '0 : mid_hist_q[index];
  assign oldest = delay[EqDelay-1];

  assign decision_in = '{valid: 1'b1, negative: point_in.sample.re[DemodW-1]};

  always_comb begin
    decisions_next = decisions;
    if (compute && point_in.on_time) begin
      decisions_next = {decisions[DecisionDepth-2:0], decision_in};
    end
  end

  // decision window of the output, d(n+L) first
  // a dropped interpolant breaks the on-time and mid alternation in the delay, so the output's
  // own decision is found by counting the on-time points that entered after it. Decisions
  // newer than the last one taken count as zero.
  always_comb begin
    ahead = AheadW'(point_in.on_time);
    for (int unsigned e = 0; e < EqDelay - 1; e++) ahead += AheadW'(delay[e].on_time);
  end

  always_comb begin
    own_decision = '0;
    for (int unsigned q = 0; q < DecisionDepth; q++) begin
      if (q == 32'(ahead)) own_decision = decisions_next[q];
    end
    for (int unsigned p = 0; p < EqPulseTerms; p++) begin
      window[p] = '0;
      for (int unsigned q = 0; q < DecisionDepth; q++) begin
        if (q + EqLookahead == 32'(ahead) + p) window[p] = decisions_next[q];
      end
    end
  end

  assign out_on_time = compute ? oldest.on_time : out_q[index].on_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        delay_q[c] <= '0;
        hold_q[c] <= '0;
        decisions_q[c] <= '0;
        on_hist_q[c] <= '0;
        mid_hist_q[c] <= '0;
        out_q[c] <= '0;
        out_regressor_q[c] <= '0;
      end
    end else if (ctl_i.active) begin
      if (ctl_i.channel_reset) begin
        delay_q[index] <= '0;
        decisions_q[index] <= '0;
        on_hist_q[index] <= '0;
        mid_hist_q[index] <= '0;
        out_q[index] <= '0;
        out_regressor_q[index] <= '0;
      end
      if (ctl_i.store_hold) hold_q[index] <= arriving;
      if (compute) begin
        delay_q[index] <= {delay[EqDelay-2:0], point_in};
        decisions_q[index] <= decisions_next;
      end
      if (compute && ctl_i.output_valid) begin
        out_q[index] <= oldest;
        out_regressor_q[index] <= own_decision;
      end
      if (update && ctl_i.output_valid && out_q[index].on_time) begin
        on_hist_q[index] <= {on_hist[EqHistDepth-2:0], out_regressor_q[index]};
      end
      if (update && ctl_i.output_valid && !out_q[index].on_time) begin
        mid_hist_q[index] <= {mid_hist[EqHistDepth-2:0], out_mid_q[index]};
      end
    end
  end

  // mid regressor of the output, written back by the filter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) out_mid_q[c] <= '0;
    end else if (mid_write_i) begin
      out_mid_q[index_t'(mid_write_channel_i)] <= mid_write_value_i;
    end
  end

  assign emit_o = out_q[index];

  // snapshot for the token's pipeline
  eq_tag_t tag;
  eq_decision_t [EqPairs-1:0] on_list;
  eq_mid_t [EqPairs-1:0] mid_list;

  always_comb begin
    for (int unsigned t = 0; t < EqPairs; t++) begin
      on_list[t]  = on_hist[EqHistBase+t];
      mid_list[t] = mid_hist[EqHistBase+t];
    end
    tag = '0;
    tag.valid = (compute || update) && ctl_i.output_valid;
    tag.update = update;
    tag.channel = ctl_i.channel;
    tag.on_time = out_on_time;
    tag.on = ctl_i.on;
    tag.adapting = ctl_i.adapting;
    tag.step = ctl_i.step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_o <= '0;
      x_o <= '0;
      on_list_o <= '0;
      mid_list_o <= '0;
      decisions_o <= '0;
      regressor_o <= '0;
    end else if (interp_next_i.slot) begin
      tag_o <= ctl_i.active ? tag : '0;
      x_o <= oldest.sample;
      on_list_o <= on_list;
      mid_list_o <= mid_list;
      decisions_o <= window;
      regressor_o <= compute ? own_decision : out_regressor_q[index];
    end
  end

  // assertions
  `CBM_ASSERT(a_index_range, !ctl_i.active || 32'(ctl_i.channel) < NumChannels, clk_i, rst_ni)
  `CBM_ASSERT(a_mid_write_range, !mid_write_i || 32'(mid_write_channel_i) < NumChannels, clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_hold_twice, ctl_i.use_hold && ctl_i.kind != EqCompute, clk_i, rst_ni)
  `CBM_COVER(c_output_on_time, compute && ctl_i.output_valid && oldest.on_time, clk_i, rst_ni)
  `CBM_COVER(c_output_mid, compute && ctl_i.output_valid && !oldest.on_time, clk_i, rst_ni)
  `CBM_COVER(c_reset_with_data, compute && ctl_i.channel_reset, clk_i, rst_ni)

  // lane t takes s(k-f-2t) and s(k-f-2t-1) for the first tap f, which are one on-time and one mid
  // regressor at the same history depth only for an odd f
  if (EqFirstTap % 2 != 1 || EqTaps % 2 != 0) begin : g_lanes_check
    $error("cbm_eq_history needs an odd first tap and an even tap count");
  end

endmodule
