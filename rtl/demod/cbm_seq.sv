module cbm_seq
  import cbm_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 8,
    // cycles from a step of the shared frame counter to the pair it names at bins_i, which
    // is the channelizer's pipeline delay, so that a unit synthesized alone gets it too
    parameter int unsigned BinsDelay   = cbm_chz_pkg::ChzOffsetCycles
) (
    input logic clk_i,
    input logic rst_ni,

    input bin_pair_t bins_i[NumInputs],

    input seq_cfg_t cfg_i[NumChannels],
    input logic [NumChannels-1:0] chan_reset_i,

    output token_t token_o,
    output gen_t   gen_o  [NumChannels]
);

  `include "cbm_assert.svh"

  localparam int unsigned PhaseCountW = $clog2(FrameCycles);
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned PositionW = FrameW + PhaseCountW;
  localparam logic [PhaseCountW-1:0] LastPhase = PhaseCountW'(FrameCycles - 1);
  localparam logic [PositionW-1:0] StartPosition = PositionW'(0) - PositionW'(BinsDelay + 1);

  // input register
  bin_pair_t bins_q[NumInputs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumInputs; i++) begin
        bins_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        bins_q[i] <= bins_i[i];
      end
    end
  end

  // frame grid at bins_q, a delayed copy of the shared frame counter
  logic [PositionW-1:0] position_q;
  frame_t grid_frame;
  logic [PhaseCountW-1:0] grid_phase;
  logic out_wrap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= StartPosition;
    end else begin
      position_q <= position_q + 1'b1;
    end
  end

  assign grid_frame = position_q[PositionW-1:PhaseCountW];
  assign grid_phase = position_q[PhaseCountW-1:0];
  assign out_wrap = (grid_phase == LastPhase);

  // whole frames per input
  logic [NumInputs-1:0] on_grid;
  logic [NumInputs-1:0] whole_d;
  logic [NumInputs-1:0] whole_q;
  logic [NumInputs-1:0] frame_done;

  for (genvar i = 0; i < NumInputs; i++) begin : g_whole
    assign on_grid[i] = bins_q[i].valid && (bins_q[i].frame == grid_frame);
    assign whole_d[i] = on_grid[i] && ((grid_phase == '0) || whole_q[i]);
    assign frame_done[i] = out_wrap && whole_d[i];

    `CBM_COVER(c_off_grid, bins_q[i].valid && !on_grid[i], clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= '0;
    end else begin
      whole_q <= whole_d;
    end
  end

  // set by the first whole frame, used by the checks only
  logic grid_locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_locked_q <= 1'b0;
    end else if (|frame_done) begin
      grid_locked_q <= 1'b1;
    end
  end

  // frame number of the tokens, counting on whether or not the frame arrived
  frame_t issue_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_frame_q <= StartPosition[PositionW-1:PhaseCountW] - 1'b1;
    end else if (out_wrap) begin
      issue_frame_q <= grid_frame;
    end
  end

  // per-slot view for the output multiplexer
  logic [NumSlots-1:0] slot_valid;
  logic [NumSlots-1:0] slot_pending;
  bin_sample_t slot_sample[NumSlots];
  gen_t slot_gen[NumSlots];

  logic [SlotW-1:0] out_slot;
  logic out_first;

  assign out_slot  = grid_phase[PhaseCountW-1:1];
  assign out_first = !grid_phase[0];

  // channel context
  for (genvar c = 0; c < NumSlots; c++) begin : g_chan
    if (c < NumChannels) begin : g_used
      logic input_ok;
      logic pair_valid;
      logic [BinW-1:1] pair_bin;
      bin_sample_t pair_even;
      bin_sample_t pair_odd;
      logic hit;
      bin_sample_t picked;
      logic issue_now;
      logic pair_done;

      bin_sample_t capture_q;
      logic capture_valid_q;
      bin_sample_t issue_q;
      logic issue_valid_q;
      logic pending_q;
      gen_t gen_q;

      // routing and reset are registered beside the bins, so both apply
      // to the pairs presented in the same cycle
      logic enable_q;
      logic [InputW-1:0] input_sel_q;
      logic [BinW-1:0] bin_q;
      logic reset_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          enable_q <= 1'b0;
          input_sel_q <= '0;
          bin_q <= '0;
          reset_q <= 1'b0;
        end else begin
          enable_q <= cfg_i[c].enable;
          input_sel_q <= cfg_i[c].input_sel;
          bin_q <= cfg_i[c].bin;
          reset_q <= chan_reset_i[c];
        end
      end

      if (NumInputs > 1) begin : g_sel
        logic [InputW-1:0] sel;

        assign sel = input_sel_q;
        assign input_ok = (int'(sel) < NumInputs);
        assign pair_valid = bins_q[sel].valid;
        assign pair_bin = bins_q[sel].bin_even[BinW-1:1];
        assign pair_even = bins_q[sel].sample_even;
        assign pair_odd = bins_q[sel].sample_odd;
        assign pair_done = frame_done[sel];
      end else begin : g_single
        assign input_ok   = (input_sel_q == '0);
        assign pair_valid = bins_q[0].valid;
        assign pair_bin   = bins_q[0].bin_even[BinW-1:1];
        assign pair_even  = bins_q[0].sample_even;
        assign pair_odd   = bins_q[0].sample_odd;
        assign pair_done  = frame_done[0];
      end

      assign hit = enable_q && input_ok && pair_valid && (pair_bin == bin_q[BinW-1:1]);
      assign picked = bin_q[0] ? pair_odd : pair_even;
      assign issue_now = out_first && (out_slot == SlotW'(c));

      // A reset drops whatever was captured or waits to issue, so every sample after the
      // flagged token comes from the new configuration. A sample is issued as data only
      // when the input it came from delivered the whole frame. That input is the one
      // selected now, because input_sel changes only in the cycle of a reset.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          capture_q <= '0;
          capture_valid_q <= 1'b0;
          issue_q <= '0;
          issue_valid_q <= 1'b0;
        end else if (reset_q) begin
          capture_valid_q <= 1'b0;
          issue_valid_q   <= 1'b0;
        end else if (out_wrap) begin
          issue_q <= hit ? picked : capture_q;
          issue_valid_q <= pair_done && (hit || capture_valid_q);
          capture_valid_q <= 1'b0;
        end else if (hit) begin
          capture_q <= picked;
          capture_valid_q <= 1'b1;
        end
      end

      // reset flag and generation
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q <= 1'b0;
          gen_q <= '0;
        end else if (reset_q) begin
          pending_q <= 1'b1;
          gen_q <= gen_q + 1'b1;
        end else if (issue_now) begin
          pending_q <= 1'b0;
        end
      end

      assign slot_valid[c] = issue_valid_q;
      assign slot_pending[c] = pending_q;
      assign slot_sample[c] = issue_q;
      assign slot_gen[c] = gen_q;
      assign gen_o[c] = gen_q;

      `CBM_ASSERT(a_route_with_reset, input_sel_q != $past(input_sel_q) |-> reset_q
                  || !capture_valid_q, clk_i, rst_ni)
      `CBM_COVER(c_reset_issued, issue_now && pending_q && !reset_q, clk_i, rst_ni)
    end else begin : g_idle
      assign slot_valid[c] = 1'b0;
      assign slot_pending[c] = 1'b0;
      assign slot_sample[c] = '0;
      assign slot_gen[c] = '0;
    end
  end

  // token output
  token_t token_d;
  token_t token_q;

  always_comb begin
    token_d = '0;
    token_d.slot = out_first;
    token_d.channel = channel_t'(out_slot);
    token_d.frame = issue_frame_q;
    token_d.gen = slot_gen[out_slot];
    if (slot_valid[out_slot]) begin
      token_d.sample = slot_sample[out_slot];
      token_d.data_valid = out_first;
    end
    token_d.channel_reset = out_first && slot_pending[out_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= token_d;
    end
  end

  assign token_o = token_q;

  // running inputs are in lockstep
  for (genvar i = 1; i < NumInputs; i++) begin : g_lockstep
    `CBM_ASSERT(a_lockstep,
                bins_i[i].valid && bins_i[0].valid |-> (bins_i[i].frame == bins_i[0].frame)
                && (bins_i[i].bin_even == bins_i[0].bin_even),
                clk_i, rst_ni)
  end

  `CBM_ASSERT(a_slot_alternates, token_o.slot |=> !token_o.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_slot_returns, token_o.slot |-> ##2 token_o.slot, clk_i, rst_ni)
  `CBM_ASSERT(a_flags_on_slot, !token_o.slot |-> !token_o.data_valid && !token_o.channel_reset,
              clk_i, rst_ni)
  `CBM_ASSERT(a_idle_slots, (int'(token_o.channel) >= NumChannels) |-> !token_o.data_valid, clk_i,
              rst_ni)
  `CBM_ASSERT(a_data_after_frame, token_o.data_valid |-> grid_locked_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_token_known, token_o, clk_i, rst_ni)
  `CBM_COVER(c_frame_done, |frame_done, clk_i, rst_ni)

endmodule
