module cbm_refsel_rank
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
  import cbm_refsel_pkg::*;
#(
    parameter int unsigned NumChannels = 8,
    parameter int unsigned SlotW = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input sel_cfg_t cfg_i,
    input chan_cfg_t chan_cfg_i[NumChannels],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PeriodW-1:0] local_period_i,
    input logic jammed_i,
    input logic jam_i,
    input logic time_load_i,
    input logic [SelCycleW-1:0] now_i,

    // record in service
    input sel_state_e state_i,
    input logic [SlotW-1:0] chan_i,
    input logic [SelCycleW-1:0] due_i,
    input logic [EsN0W-1:0] work_esn0_i,
    input logic work_lock_i,
    input logic work_marker_i,
    input logic work_settled_i,
    input logic [PeriodW-1:0] period_i,

    // the marker's offset and checks
    input logic known_i,
    input logic mismatch_i,
    input logic pair_i,
    input logic used_i,
    input time_step_t offset_i,
    input logic signed [PhaseErrW-1:0] phase_i,

    // channel quality
    input logic [NumChannels-1:0] lost_i,
    input logic [NumChannels-1:0] takeable_i,
    input logic [NumChannels-1:0] eligible_i,
    input logic [NumChannels-1:0] settled_i,
    input logic [NumChannels-1:0] change_i,
    input logic [EsN0W-1:0] esn0_i[NumChannels],
    input logic [NumChannels-1:0] average_valid_i,

    output logic scan_done_o,
    output ref_update_t update_o,
    output logic ref_live_o,
    output logic [SlotW-1:0] ref_o,
    output logic ref_switch_o,
    output logic ref_lost_o,
    output logic signed [PhaseErrW-1:0] buildout_o
);

  `include "cbm_assert.svh"

  localparam int unsigned ScanW = $clog2(NumChannels + 1);

  typedef logic [SlotW-1:0] slot_t;

  // reference
  logic ref_live_q;
  slot_t ref_q;
  logic buildout_pending_q;
  logic signed [PhaseErrW-1:0] buildout_q;
  logic signed [PhaseErrW-1:0] last_error_q;
  logic signed [PhaseErrW:0] ramped_q;
  logic resume_q;

  // scan
  logic [ScanW-1:0] scan_q;
  logic best_valid_q;
  slot_t best_q;

  // updates waiting for their fixed latency, one per channel
  ref_update_t held_q[NumChannels];
  logic [SelCycleW-1:0] held_due_q[NumChannels];
  ref_update_t update_q;
  logic [SelCycleW-1:0] next_free_q;
  logic next_free_live_q;

  logic ref_switch_q;
  logic ref_lost_q;

  logic [NumChannels-1:0] held;
  logic [NumChannels-1:0] due;
  logic release_valid;
  slot_t release_slot;
  logic jam_hold;
  logic update_hold;
  logic signed [SelCycleW-1:0] free_lead;
  logic [SelCycleW-1:0] release_at;
  logic ref_lost;
  logic resumable;
  logic signed [PhaseErrW:0] step_limit;
  logic signed [PhaseErrW:0] ramped;

  assign step_limit = (PhaseErrW + 1)'(cfg_i.buildout_step);
  assign ref_lost   = ref_live_q && (lost_i[ref_q] || change_i[ref_q]);
  assign resumable  = jammed_i && !lost_i[ref_q];

  // a software load or soft reset drops an update even in its release cycle, because the loop
  // and the NCO act on the pulse before they would see the update
  always_comb begin
    release_valid = 1'b0;
    release_slot  = '0;
    for (int c = 0; c < NumChannels; c++) begin
      held[c] = held_q[c].valid;
      due[c]  = held_q[c].valid && (now_i == held_due_q[c]);
      if (due[c]) begin
        release_valid = !soft_rst_i && !time_load_i;
        release_slot  = slot_t'(c);
      end
    end
  end

  // jam request before the jam, loop update of the reference after it
  assign jam_hold = (state_i == SelReference) && !jammed_i && pair_i && known_i && !mismatch_i
                 && work_lock_i && takeable_i[chan_i] && settled_i[chan_i] && work_settled_i
                 && !ref_lost && (work_esn0_i >= cfg_i.min_esn0) && (period_i == local_period_i)
                 && (held == '0);
  assign update_hold = (state_i == SelReference) && jammed_i && ref_live_q && (chan_i == ref_q)
                    && used_i && work_settled_i && !ref_lost;

  // release cycle of a new held update, at least the loop's spacing after the one before
  assign free_lead  = $signed(due_i - next_free_q);
  assign release_at = (next_free_live_q && free_lead < 0) ? next_free_q : due_i;

  // build-out ramps toward zero by a bounded step per reference epoch
  always_comb begin
    if ((PhaseErrW + 1)'(buildout_q) > step_limit) begin
      ramped = (PhaseErrW + 1)'(buildout_q) - step_limit;
    end else if (-((PhaseErrW + 1)'(buildout_q)) > step_limit) begin
      ramped = (PhaseErrW + 1)'(buildout_q) + step_limit;
    end else begin
      ramped = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      best_valid_q <= 1'b0;
      best_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        held_q[c] <= '0;
        held_due_q[c] <= '0;
      end
      update_q <= '0;
      next_free_q <= '0;
      next_free_live_q <= 1'b0;
      ref_live_q <= 1'b0;
      ref_q <= '0;
      buildout_pending_q <= 1'b0;
      buildout_q <= '0;
      last_error_q <= '0;
      ramped_q <= '0;
      resume_q <= 1'b0;
      ref_switch_q <= 1'b0;
      ref_lost_q <= 1'b0;
    end else begin
      ref_switch_q <= 1'b0;
      ref_lost_q <= 1'b0;
      ramped_q <= ramped;

      // fixed-latency release of the loop update
      update_q <= '0;
      if (release_valid) begin
        update_q <= held_q[release_slot];
        held_q[release_slot].valid <= 1'b0;
      end
      if (now_i == next_free_q) begin
        next_free_live_q <= 1'b0;
      end
      if (jam_hold || update_hold) begin
        next_free_q <= release_at + SelCycleW'(LoopUpdateSpacing);
        next_free_live_q <= 1'b1;
      end

      // a lost reference is dropped at once, mid-epoch included
      if (ref_lost) begin
        ref_live_q <= 1'b0;
        ref_lost_q <= 1'b1;
        resume_q   <= resumable;
      end

      // the wait after an equalizer change ends at any loss of its channel
      if (resume_q && lost_i[ref_q]) begin
        resume_q <= 1'b0;
      end

      case (state_i)
        SelQuality: begin
          if (ref_live_q && chan_i == ref_q && !work_lock_i) begin
            ref_live_q <= 1'b0;
            ref_lost_q <= 1'b1;
          end
          if (chan_i == ref_q && !work_lock_i) begin
            resume_q <= 1'b0;
          end
          if (!work_marker_i) begin
            scan_q <= '0;
            best_valid_q <= 1'b0;
          end
        end

        // jam request or loop update
        SelReference: begin
          if (jam_hold) begin
            held_q[chan_i].valid <= 1'b1;
            held_q[chan_i].channel <= channel_t'(chan_i);
            held_q[chan_i].phase_err <= '0;
            held_q[chan_i].jam_ok <= 1'b1;
            held_q[chan_i].offset <= offset_i;
            held_due_q[chan_i] <= release_at;
            ref_q <= chan_i;
            ref_live_q <= 1'b1;
            ref_switch_q <= !ref_live_q || (ref_q != chan_i);
            buildout_q <= '0;
            buildout_pending_q <= 1'b0;
            last_error_q <= '0;
            resume_q <= 1'b0;
          end else if (update_hold) begin
            held_q[chan_i].valid <= 1'b1;
            held_q[chan_i].channel <= channel_t'(chan_i);
            held_q[chan_i].jam_ok <= 1'b0;
            held_q[chan_i].offset <= offset_i;
            held_due_q[chan_i] <= release_at;
            if (buildout_pending_q) begin
              buildout_q <= PhaseErrW'((PhaseErrW + 1)'(phase_i) - (PhaseErrW + 1)'(last_error_q));
              buildout_pending_q <= 1'b0;
              held_q[chan_i].phase_err <= last_error_q;
            end else begin
              buildout_q <= PhaseErrW'(ramped_q);
              held_q[chan_i].phase_err <= PhaseErrW'((PhaseErrW + 1)'(phase_i) - ramped_q);
              last_error_q <= PhaseErrW'((PhaseErrW + 1)'(phase_i) - ramped_q);
            end
          end
          scan_q <= '0;
          best_valid_q <= 1'b0;
        end

        // best eligible channel by priority, then Es/N0
        SelScan: begin
          if (scan_q != ScanW'(NumChannels)) begin
            if (eligible_i[scan_q[SlotW-1:0]]
                && (!best_valid_q
                    || (chan_cfg_i[scan_q[SlotW-1:0]].priority_level
                        > chan_cfg_i[best_q].priority_level)
                    || ((chan_cfg_i[scan_q[SlotW-1:0]].priority_level
                         == chan_cfg_i[best_q].priority_level)
                        && (esn0_i[scan_q[SlotW-1:0]] > esn0_i[best_q])))) begin
              best_valid_q <= 1'b1;
              best_q <= scan_q[SlotW-1:0];
            end
            scan_q <= scan_q + 1'b1;
          end
        end

        // switch with hysteresis, or leave holdover
        SelDecide: begin
          if (jammed_i && best_valid_q && eligible_i[best_q] && !lost_i[best_q] && !ref_lost) begin
            if (!ref_live_q) begin
              ref_q <= best_q;
              ref_live_q <= 1'b1;
              ref_switch_q <= 1'b1;
              resume_q <= 1'b0;
              if (!resume_q || best_q != ref_q) begin
                buildout_pending_q <= 1'b1;
              end
            end else if (best_q != ref_q
                         && ((!eligible_i[ref_q] && average_valid_i[ref_q])
                             || (chan_cfg_i[best_q].priority_level
                                 > chan_cfg_i[ref_q].priority_level)
                             || ((chan_cfg_i[best_q].priority_level
                                  == chan_cfg_i[ref_q].priority_level)
                                 && ((EsN0W + 1)'(esn0_i[best_q])
                                     > (EsN0W + 1)'(esn0_i[ref_q])
                                       + (EsN0W + 1)'(cfg_i.switch_margin[EsN0W-1:0]))))) begin
              ref_q <= best_q;
              ref_switch_q <= 1'b1;
              buildout_pending_q <= 1'b1;
            end
          end
        end

        default: ;
      endcase

      if (jam_i) begin
        resume_q <= 1'b0;
      end

      if (soft_rst_i || time_load_i) begin
        ref_live_q <= 1'b0;
        resume_q   <= 1'b0;
        for (int c = 0; c < NumChannels; c++) begin
          held_q[c].valid <= 1'b0;
        end
        next_free_live_q <= 1'b0;
        buildout_q <= '0;
        buildout_pending_q <= 1'b0;
        last_error_q <= '0;
      end
    end
  end

  assign scan_done_o = scan_q == ScanW'(NumChannels);
  assign update_o = update_q;
  assign ref_live_o = ref_live_q;
  assign ref_o = ref_q;
  assign ref_switch_o = ref_switch_q;
  assign ref_lost_o = ref_lost_q;
  assign buildout_o = buildout_q;

  // a channel has one record in flight, so its slot is free when its next update is held
  `CBM_ASSERT(held_slot_free, (jam_hold || update_hold) |-> !held[chan_i], clk_i, rst_ni)
  `CBM_ASSERT(release_one_due, $onehot0(due), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(update_known, update_q.valid, clk_i, rst_ni)
  `CBM_ASSERT(untakeable_reference_dropped,
              ref_live_q && !takeable_i[ref_q] && !soft_rst_i |=> !ref_live_q || $past
              (state_i == SelReference), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(resume_while_live, resume_q && ref_live_q, clk_i, rst_ni)
  `CBM_ASSERT(unsettled_marker_unused, |(held & ~$past(held)) |-> $past(work_settled_i), clk_i,
              rst_ni)
  `CBM_ASSERT(change_drops_reference, ref_live_q && change_i[ref_q] |=> !ref_live_q, clk_i, rst_ni)
  `CBM_COVER(resume_ended_live, $fell(resume_q) && ref_live_q, clk_i, rst_ni)
  `CBM_COVER(switch_seen, ref_switch_q, clk_i, rst_ni)
  `CBM_COVER(lost_seen, ref_lost_q, clk_i, rst_ni)
  `CBM_COVER(two_updates_held, !$onehot0(held), clk_i, rst_ni)

  // every held update is released at its own cycle, at most the spacing of the others later
  for (genvar c = 0; c < NumChannels; c++) begin : g_held
    `CBM_ASSERT(release_in_time,
                held[c] |-> (held_due_q[c] - now_i) < SelCycleW'(RefLatency + NumChannels * LoopUpdateSpacing),
                clk_i, rst_ni)
  end
  `CBM_COVER(release_delayed, (jam_hold || update_hold) && release_at != due_i, clk_i, rst_ni)

endmodule
