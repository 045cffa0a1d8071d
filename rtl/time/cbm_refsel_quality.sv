module cbm_refsel_quality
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
    /* verilator lint_on UNUSEDSIGNAL */
    input chan_cfg_t chan_cfg_i[NumChannels],
    input gen_t gen_i[NumChannels],
    input chan_events_t chan_events_i[NumChannels],
    input logic [PeriodW-1:0] local_period_i,
    input logic tx_enable_i,
    input logic [RefIdW-1:0] tx_ref_id_i,
    input logic epoch_tick_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input eq_state_t eq_state_i[NumChannels],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumChannels-1:0] eq_change_i,

    // records accepted this cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input epoch_record_t record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumChannels-1:0] accept_i,

    // record in service
    input sel_state_e state_i,
    input logic [SlotW-1:0] chan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input epoch_record_t work_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic work_lock_i,
    input logic work_marker_i,

    // reference and the channels' averages
    input logic ref_live_i,
    input logic [SlotW-1:0] ref_i,
    input logic [NumChannels-1:0] average_valid_i,
    input logic signed [PhaseErrW-1:0] average_i[NumChannels],

    output logic [NumChannels-1:0] renew_o,
    output logic [NumChannels-1:0] lost_o,
    output logic [NumChannels-1:0] takeable_o,
    output logic [NumChannels-1:0] eligible_o,
    output logic [NumChannels-1:0] settled_o,
    output logic [NumChannels-1:0] change_o,
    output logic [EsN0W-1:0] esn0_o[NumChannels]
);

  `include "cbm_assert.svh"

  localparam int unsigned HistoryW = 15;
  localparam int unsigned SinceW = 8;

  logic [NumChannels-1:0] lock_q;
  logic [EsN0W-1:0] esn0_q[NumChannels];
  logic [HistoryW-1:0] crc_fail_q[NumChannels];
  logic [SinceW-1:0] since_q[NumChannels];
  gen_t gen_seen_q[NumChannels];
  logic [NumChannels-1:0] ref_id_valid_q;
  logic [RefIdW-1:0] ref_id_q[NumChannels];
  logic [NumChannels-1:0] eligible_q;
  logic [NumChannels-1:0] eq_on_q;

  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] own_carrier;
  logic [NumChannels-1:0] takeable;
  logic [NumChannels-1:0] crc_clean;
  logic [HistoryW-1:0] crc_mask;
  logic [NumChannels-1:0] agrees;
  logic [NumChannels-1:0] renew;
  logic [NumChannels-1:0] lost_now;
  logic [NumChannels-1:0] settled;
  logic [NumChannels-1:0] change;
  logic signed [PhaseErrW:0] spread_limit;

  assign crc_mask = HistoryW'((1 << cfg_i.crc_window) - 1);
  assign spread_limit = (PhaseErrW + 1)'(cfg_i.outlier_thresh);

  // eligibility of every channel
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic signed [PhaseErrW:0] spread;
      spread = (PhaseErrW + 1)'(average_i[c]) - (PhaseErrW + 1)'(average_i[ref_i]);
      agrees[c] = !ref_live_i || (SlotW'(c) == ref_i) ||
          ((spread <= spread_limit) &&
           (-spread <= spread_limit));
      crc_clean[c] = (crc_fail_q[c] & crc_mask) == '0;
      renew[c] = gen_i[c] != gen_seen_q[c];

      // the block's own carrier, or one it steers, never disciplines it
      own_carrier[c] = tx_enable_i && ref_id_valid_q[c] && (ref_id_q[c] == tx_ref_id_i);
      takeable[c] = cfg_i.ref_enable[c] && !own_carrier[c];

      settled[c] = !eq_state_i[c].on || eq_state_i[c].settled;

      // a change to an equalizer that stays off leaves the ToA as it was, so it is ignored
      change[c] = eq_change_i[c] && (eq_state_i[c].on || eq_on_q[c]);

      eligible[c] = chan_cfg_i[c].enable && lock_q[c] && (esn0_q[c] >= cfg_i.min_esn0)
                 && crc_clean[c] && (chan_cfg_i[c].epoch_period == local_period_i)
                 && average_valid_i[c] && (since_q[c] < cfg_i.lost_epochs) && agrees[c]
                 && takeable[c] && settled[c];
      lost_now[c] = chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss
                 || !chan_cfg_i[c].enable || renew[c]
                 || (since_q[c] >= cfg_i.lost_epochs) || !takeable[c];
    end
  end

  // reference ID of the latest record with a valid CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_id_valid_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        ref_id_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (soft_rst_i) begin
          ref_id_valid_q[c] <= 1'b0;
        end else if (accept_i[c] && record_i.crc_ok) begin
          ref_id_valid_q[c] <= 1'b1;
          ref_id_q[c] <= record_i.timecode.ref_id;
        end
      end
    end
  end

  // lock, Es/N0, CRC history and epochs since the last marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
      eligible_q <= '0;
      eq_on_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        esn0_q[c] <= '0;
        crc_fail_q[c] <= '0;
        since_q[c] <= '1;
        gen_seen_q[c] <= '0;
      end
    end else begin
      eligible_q <= eligible;

      for (int c = 0; c < NumChannels; c++) begin
        eq_on_q[c] <= eq_state_i[c].on;
      end

      for (int c = 0; c < NumChannels; c++) begin
        gen_seen_q[c] <= gen_i[c];

        // lock lost between records, or the channel reset
        if (chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss || renew[c]) begin
          lock_q[c] <= 1'b0;
        end
        if (renew[c]) begin
          since_q[c] <= '1;
        end
        if (epoch_tick_i && since_q[c] != '1) begin
          since_q[c] <= since_q[c] + 1'b1;
        end
      end

      if (state_i == SelQuality) begin
        lock_q[chan_i] <= work_lock_i;
        esn0_q[chan_i] <= work_i.esn0;
        crc_fail_q[chan_i] <= {crc_fail_q[chan_i][HistoryW-2:0], !work_i.crc_ok};
        if (work_marker_i) begin
          since_q[chan_i] <= '0;
        end
      end

      if (soft_rst_i) begin
        lock_q <= '0;
        for (int c = 0; c < NumChannels; c++) begin
          crc_fail_q[c] <= '0;
          since_q[c] <= '1;
        end
      end
    end
  end

  assign renew_o = renew;
  assign lost_o = lost_now;
  assign takeable_o = takeable;
  assign eligible_o = eligible_q;
  assign settled_o = settled;
  assign change_o = change;
  assign esn0_o = esn0_q;

  `CBM_ASSERT_KNOWN(eligible_known, eligible_q, clk_i, rst_ni)
  `CBM_COVER(own_carrier_seen, |own_carrier, clk_i, rst_ni)

endmodule
