module cbm_eq_history
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // the history reads the token's slot and interpolant, and the control but its path
    /* verilator lint_off UNUSEDSIGNAL */
    input eq_ctl_t ctl_i,
    input interp_token_t interp_next_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output eq_point_t emit_o,

    output eq_tag_t tag_o,
    output demod_sample_t x_o,
    output eq_window_t window_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned DecisionDepth = EqDelay + EqLagMax + 1;
  localparam int unsigned AheadW = $clog2(EqDelay + 1);

  typedef logic [IndexW-1:0] index_t;

  // per-channel state
  eq_point_t [EqDelay-1:0] delay_q[NumChannels];
  eq_point_t hold_q[NumChannels];
  eq_decision_t [DecisionDepth-1:0] decisions_q[NumChannels];
  eq_point_t out_q[NumChannels];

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
  logic shift;
  logic [AheadW-1:0] ahead;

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
  assign oldest = delay[EqDelay-1];

  assign decision_in = '{valid: 1'b1, negative: point_in.sample.re[DemodW-1]};
  assign shift = compute && point_in.on_time;

  // on-time points that entered after the output, its own decision sitting that deep
  always_comb begin
    ahead = AheadW'(point_in.on_time);
    for (int unsigned e = 0; e < EqDelay - 1; e++) ahead += AheadW'(delay[e].on_time);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        delay_q[c] <= '0;
        hold_q[c] <= '0;
        out_q[c] <= '0;
      end
    end else if (ctl_i.active) begin
      if (ctl_i.channel_reset) begin
        delay_q[index] <= '0;
        out_q[index]   <= '0;
      end
      if (ctl_i.store_hold) hold_q[index] <= arriving;
      if (compute) delay_q[index] <= {delay[EqDelay-2:0], point_in};
      if (compute && ctl_i.output_valid) out_q[index] <= oldest;
    end
  end

  assign emit_o = out_q[index];

  // snapshot for the sums, held for both cycles of the slot
  eq_tag_t tag;

  always_comb begin
    tag = '0;
    tag.compute = compute && ctl_i.output_valid;
    tag.accumulate = update && ctl_i.output_valid && ctl_i.adapting;
    tag.channel = ctl_i.channel;
    tag.phase = compute ? !oldest.on_time : !out_q[index].on_time;
  end

  // the decisions move in the cycle after the token, off the path from the token's header,
  // which is safe because the channel's next token comes 16 cycles later
  logic first_q;
  logic snap_write_q;
  index_t snap_index_q;
  eq_decision_t [DecisionDepth-1:0] snap_decisions_q;
  eq_decision_t snap_in_q;
  logic snap_shift_q;
  logic [AheadW-1:0] snap_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      tag_o <= '0;
      x_o <= '0;
      snap_write_q <= 1'b0;
      snap_index_q <= '0;
      snap_decisions_q <= '0;
      snap_in_q <= '0;
      snap_shift_q <= 1'b0;
      snap_ahead_q <= '0;
    end else begin
      first_q <= interp_next_i.slot;
      if (interp_next_i.slot) begin
        tag_o <= ctl_i.active ? tag : '0;
        x_o <= oldest.sample;
        snap_write_q <= ctl_i.active && (compute || ctl_i.channel_reset);
        snap_index_q <= index;
        snap_decisions_q <= decisions;
        snap_in_q <= decision_in;
        snap_shift_q <= shift;
        snap_ahead_q <= ahead;
      end
    end
  end

  always_comb begin
    decisions_next = snap_decisions_q;
    if (snap_shift_q) decisions_next = {snap_decisions_q[DecisionDepth-2:0], snap_in_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) decisions_q[c] <= '0;
    end else if (first_q && snap_write_q) begin
      decisions_q[snap_index_q] <= decisions_next;
    end
  end

  // decision window of the output, d(n+L) first
  // a dropped interpolant breaks the on-time and mid alternation in the delay, so the window
  // is placed by the count of on-time points after the output. Lags past the newest decision
  // count as zero.
  always_comb begin
    for (int unsigned lag = 0; lag < EqLags; lag++) begin
      window_o[lag] = '0;
      for (int unsigned q = 0; q < DecisionDepth; q++) begin
        if (q + EqLookahead == 32'(snap_ahead_q) + lag) window_o[lag] = decisions_next[q];
      end
    end
  end

  // assertions
  `CBM_ASSERT(a_index_range, !ctl_i.active || 32'(ctl_i.channel) < NumChannels, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_hold_twice, ctl_i.use_hold && ctl_i.kind != EqCompute, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_tag_both, tag_o.compute && tag_o.accumulate, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_tag_known, tag_o, clk_i, rst_ni)
  `CBM_COVER(c_output_on_time, compute && ctl_i.output_valid && oldest.on_time, clk_i, rst_ni)
  `CBM_COVER(c_output_mid, compute && ctl_i.output_valid && !oldest.on_time, clk_i, rst_ni)
  `CBM_COVER(c_reset_with_data, compute && ctl_i.channel_reset, clk_i, rst_ni)
  `CBM_COVER(c_window_shifted, compute && ctl_i.output_valid && 32'(ahead) != EqLookahead, clk_i,
             rst_ni)

endmodule
