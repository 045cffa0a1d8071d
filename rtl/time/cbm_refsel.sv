module cbm_refsel
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
  import cbm_refsel_pkg::*;
#(
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic soft_rst_i,
    input sel_cfg_t cfg_i,
    input chan_cfg_t chan_cfg_i[NumChannels],
    input gen_t gen_i[NumChannels],
    input chan_events_t chan_events_i[NumChannels],
    input logic [PeriodW-1:0] local_period_i,
    input logic tx_enable_i,
    input logic [RefIdW-1:0] tx_ref_id_i,

    input epoch_record_t record_i,
    input logic record_valid_i,

    input logic epoch_tick_i,
    input logic jammed_i,
    input logic jam_i,
    input logic time_load_i,

    input eq_state_t eq_state_i[NumChannels],
    input logic [NumChannels-1:0] eq_change_i,

    output ref_update_t update_o,
    output logic ref_live_o,
    output channel_t ref_channel_o,
    output logic ref_switch_o,
    output logic ref_lost_o,
    output logic signed [PhaseErrW-1:0] buildout_o,
    output logic [NumChannels-1:0] eligible_o,
    output logic [NumChannels-1:0] index_mismatch_o,
    output logic [NumChannels-1:0] outlier_o
);

  `include "cbm_assert.svh"

  localparam int unsigned SlotW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  typedef logic [SlotW-1:0] slot_t;

  // records waiting, one per channel
  logic [NumChannels-1:0] pending_q;
  epoch_record_t waiting_q[NumChannels];
  logic [SelCycleW-1:0] arrival_q[NumChannels];
  logic [SelCycleW-1:0] now_q;

  // record in service
  sel_state_e state_q;
  slot_t chan_q;
  epoch_record_t work_q;
  logic [SelCycleW-1:0] due_q;

  logic [NumChannels-1:0] accept_record;
  logic pick_valid;
  slot_t pick;
  logic [PeriodW-1:0] period_work;
  logic work_lock;
  logic work_marker;
  logic work_settled;

  // between the quality tracker, the marker checks and the ranking
  logic [NumChannels-1:0] renew;
  logic [NumChannels-1:0] lost;
  logic [NumChannels-1:0] takeable;
  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] settled;
  logic [NumChannels-1:0] change;
  logic [EsN0W-1:0] esn0[NumChannels];
  logic [NumChannels-1:0] average_valid;
  logic signed [PhaseErrW-1:0] average[NumChannels];
  logic index_done;
  logic out_of_reach;
  logic search;
  logic known;
  logic mismatch;
  logic pair;
  logic used;
  time_step_t offset;
  logic signed [PhaseErrW-1:0] phase;
  logic scan_done;
  logic ref_live;
  slot_t ref_slot;

  assign period_work = chan_cfg_i[chan_q].epoch_period;
  assign work_lock   = work_q.car_lock && work_q.sym_lock && work_q.frame_lock;
  assign work_marker = work_q.crc_ok && work_q.toa_valid;

  // a marker detected before its channel's equalizer settled never steers the loop, even when
  // the channel has settled and been taken again by the time the record is served; one detected
  // with the equalizer off counts as unsettled once the equalizer is on
  assign work_settled = work_q.eq.settled || !(work_q.eq.on || eq_state_i[chan_q].on);

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      accept_record[c] = record_valid_i && (record_i.channel == channel_t'(c))
                      && chan_cfg_i[c].enable && (record_i.gen == gen_i[c]);
    end
  end

  // lowest pending channel
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (pending_q[c]) begin
        pick_valid = 1'b1;
        pick = SlotW'(c);
      end
    end
  end

  // record intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      pending_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        waiting_q[c] <= '0;
        arrival_q[c] <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        if (soft_rst_i) begin
          pending_q[c] <= 1'b0;
        end else if (accept_record[c]) begin
          pending_q[c] <= 1'b1;
          waiting_q[c] <= record_i;
          arrival_q[c] <= now_q;
        end else if (state_q == SelIdle && pick_valid && pick == SlotW'(c)) begin
          pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // service steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SelIdle;
      chan_q  <= '0;
      work_q  <= '0;
      due_q   <= '0;
    end else begin
      case (state_q)
        SelIdle: begin
          if (pick_valid && !soft_rst_i) begin
            chan_q  <= pick;
            work_q  <= waiting_q[pick];
            due_q   <= arrival_q[pick] + SelCycleW'(RefLatency - 1);
            state_q <= SelQuality;
          end
        end

        SelQuality: begin
          state_q <= work_marker ? SelProduct : SelSettle;
        end

        SelProduct: begin
          if (index_done) begin
            state_q <= SelAlign;
          end
        end

        SelAlign: begin
          state_q <= (jammed_i && out_of_reach) ? SelOffset : SelChoose;
        end

        SelChoose: begin
          if (!jammed_i || !search) begin
            state_q <= SelOffset;
          end
        end

        SelOffset: state_q <= SelPair;
        SelPair: state_q <= SelStep;
        SelStep: state_q <= SelOutlier;
        SelOutlier: state_q <= SelReference;
        SelReference: state_q <= SelSettle;

        // eligibility is registered, so the scan waits one cycle for the record's own changes
        SelSettle: state_q <= SelScan;

        SelScan: begin
          if (scan_done) begin
            state_q <= SelDecide;
          end
        end

        default: state_q <= SelIdle;
      endcase

      if (soft_rst_i) begin
        state_q <= SelIdle;
      end
    end
  end

  // lock, Es/N0, CRC history and eligibility
  cbm_refsel_quality #(
      .NumChannels(NumChannels),
      .SlotW(SlotW)
  ) u_quality (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .soft_rst_i(soft_rst_i),
      .cfg_i(cfg_i),
      .chan_cfg_i(chan_cfg_i),
      .gen_i(gen_i),
      .chan_events_i(chan_events_i),
      .local_period_i(local_period_i),
      .tx_enable_i(tx_enable_i),
      .tx_ref_id_i(tx_ref_id_i),
      .epoch_tick_i(epoch_tick_i),
      .eq_state_i(eq_state_i),
      .eq_change_i(eq_change_i),
      .record_i(record_i),
      .accept_i(accept_record),
      .state_i(state_q),
      .chan_i(chan_q),
      .work_i(work_q),
      .work_lock_i(work_lock),
      .work_marker_i(work_marker),
      .ref_live_i(ref_live),
      .ref_i(ref_slot),
      .average_valid_i(average_valid),
      .average_i(average),
      .renew_o(renew),
      .lost_o(lost),
      .takeable_o(takeable),
      .eligible_o(eligible),
      .settled_o(settled),
      .change_o(change),
      .esn0_o(esn0)
  );

  // epoch number, offset, pairs and outliers of a marker
  cbm_refsel_marker #(
      .NumChannels(NumChannels),
      .SlotW(SlotW)
  ) u_marker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .soft_rst_i(soft_rst_i),
      .cfg_i(cfg_i),
      .jammed_i(jammed_i),
      .jam_i(jam_i),
      .time_load_i(time_load_i),
      .renew_i(renew),
      .state_i(state_q),
      .chan_i(chan_q),
      .work_i(work_q),
      .period_i(period_work),
      .index_done_o(index_done),
      .out_of_reach_o(out_of_reach),
      .search_o(search),
      .known_o(known),
      .mismatch_o(mismatch),
      .pair_o(pair),
      .used_o(used),
      .offset_o(offset),
      .phase_o(phase),
      .average_valid_o(average_valid),
      .average_o(average),
      .index_mismatch_o(index_mismatch_o),
      .outlier_o(outlier_o)
  );

  // ranking, switch and build-out
  cbm_refsel_rank #(
      .NumChannels(NumChannels),
      .SlotW(SlotW)
  ) u_rank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .soft_rst_i(soft_rst_i),
      .cfg_i(cfg_i),
      .chan_cfg_i(chan_cfg_i),
      .local_period_i(local_period_i),
      .jammed_i(jammed_i),
      .jam_i(jam_i),
      .time_load_i(time_load_i),
      .now_i(now_q),
      .state_i(state_q),
      .chan_i(chan_q),
      .due_i(due_q),
      .work_esn0_i(work_q.esn0),
      .work_lock_i(work_lock),
      .work_marker_i(work_marker),
      .work_settled_i(work_settled),
      .period_i(period_work),
      .known_i(known),
      .mismatch_i(mismatch),
      .pair_i(pair),
      .used_i(used),
      .offset_i(offset),
      .phase_i(phase),
      .lost_i(lost),
      .takeable_i(takeable),
      .eligible_i(eligible),
      .settled_i(settled),
      .change_i(change),
      .esn0_i(esn0),
      .average_valid_i(average_valid),
      .scan_done_o(scan_done),
      .update_o(update_o),
      .ref_live_o(ref_live),
      .ref_o(ref_slot),
      .ref_switch_o(ref_switch_o),
      .ref_lost_o(ref_lost_o),
      .buildout_o(buildout_o)
  );

  assign ref_live_o = ref_live;
  assign ref_channel_o = channel_t'(ref_slot);
  assign eligible_o = eligible;

  // service must end before the update is due
  `CBM_ASSERT(
      update_in_time,
      (state_q == SelReference) |-> ((due_q - now_q) <= SelCycleW'(RefLatency)) && (due_q != now_q),
      clk_i, rst_ni)
  `CBM_ASSERT_NEVER(record_overrun, |(accept_record & pending_q), clk_i, rst_ni)

endmodule
