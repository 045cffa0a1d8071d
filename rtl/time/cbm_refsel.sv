module cbm_refsel
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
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
  localparam int unsigned WideW = 44;
  localparam int unsigned CycleW = 16;
  localparam int unsigned HistoryW = 15;
  localparam int unsigned SinceW = 8;
  localparam int unsigned RunW = 2;
  localparam int unsigned IndexCountW = 4;
  localparam int unsigned ScanW = $clog2(NumChannels + 1);
  localparam int unsigned DiffW = NsW + 3 + ToaFracW;
  localparam logic signed [WideW-1:0] SecondNs = WideW'(NsPerSecond);
  localparam logic signed [PhaseErrW-1:0] PhaseMax = {1'b0, {(PhaseErrW - 1) {1'b1}}};
  localparam logic signed [PhaseErrW-1:0] PhaseMin = {1'b1, {(PhaseErrW - 1) {1'b0}}};
  localparam logic signed [WideW-1:0] PhaseNsLimit = WideW'(1) <<< (PhaseErrW - ToaFracW - 1);

  typedef logic [SlotW-1:0] slot_t;

  typedef enum logic [3:0] {
    SelIdle,
    SelQuality,
    SelProduct,
    SelAlign,
    SelChoose,
    SelOffset,
    SelPair,
    SelStep,
    SelOutlier,
    SelReference,
    SelSettle,
    SelScan,
    SelDecide
  } sel_state_e;

  // records waiting, one per channel
  logic [NumChannels-1:0] pending_q;
  epoch_record_t waiting_q[NumChannels];
  logic [CycleW-1:0] arrival_q[NumChannels];
  logic [CycleW-1:0] now_q;

  // per-channel quality and marker history
  logic [NumChannels-1:0] lock_q;
  logic [EsN0W-1:0] esn0_q[NumChannels];
  logic [HistoryW-1:0] crc_fail_q[NumChannels];
  logic [SinceW-1:0] since_q[NumChannels];
  logic [NumChannels-1:0] last_valid_q;
  toa_time_t last_toa_q[NumChannels];
  logic [EpochIndexW-1:0] last_index_q[NumChannels];
  logic [SecW-1:0] last_sec_q[NumChannels];
  logic [NumChannels-1:0] average_valid_q;
  logic signed [PhaseErrW-1:0] average_q[NumChannels];
  logic [RunW-1:0] outlier_run_q[NumChannels];
  gen_t gen_seen_q[NumChannels];
  logic [NumChannels-1:0] ref_id_valid_q;
  logic [RefIdW-1:0] ref_id_q[NumChannels];

  // reference
  logic ref_live_q;
  slot_t ref_q;
  logic buildout_pending_q;
  logic signed [PhaseErrW-1:0] buildout_q;
  logic signed [PhaseErrW-1:0] last_error_q;

  // record in service
  sel_state_e state_q;
  slot_t chan_q;
  // the stream carries the record fields that selection does not read
  /* verilator lint_off UNUSEDSIGNAL */
  epoch_record_t work_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CycleW-1:0] due_q;
  logic [IndexCountW-1:0] count_q;
  logic [WideW-1:0] base_q;
  logic [WideW-1:0] span_q;
  logic signed [WideW-1:0] rest_q;
  logic signed [WideW-1:0] excess_q;
  logic signed [WideW-1:0] rel_half_q;
  logic signed [WideW-1:0] toa_rel_q;
  logic signed [PhaseErrW-1:0] average_read_q;
  logic signed [PhaseErrW:0] deviation_q;
  logic signed [PhaseErrW:0] average_step_q;
  logic signed [PhaseErrW:0] ramped_q;
  logic signed [WideW-1:0] toa_ns_wrap_q;
  logic signed [WideW-1:0] pair_ns_q;
  logic signed [DiffW-1:0] pair_diff_q;
  logic known_q;
  logic mismatch_q;
  logic far_q;
  time_step_t offset_q;
  logic signed [PhaseErrW-1:0] phase_q;
  logic pair_q;
  logic used_q;

  // scan
  logic [ScanW-1:0] scan_q;
  logic best_valid_q;
  slot_t best_q;

  // update waiting for its fixed latency
  ref_update_t held_q;
  logic [CycleW-1:0] held_due_q;
  ref_update_t update_q;

  logic ref_switch_q;
  logic ref_lost_q;
  logic [NumChannels-1:0] mismatch_event_q;
  logic [NumChannels-1:0] outlier_event_q;

  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] own_carrier;
  logic [NumChannels-1:0] takeable;
  logic [NumChannels-1:0] eligible_q;
  logic [NumChannels-1:0] crc_clean;
  logic [HistoryW-1:0] crc_mask;
  logic [NumChannels-1:0] agrees;
  logic [NumChannels-1:0] lost_now;
  logic [NumChannels-1:0] accept_record;
  logic pick_valid;
  slot_t pick;
  logic ref_lost;
  logic clear_history;

  logic [PeriodW-1:0] period_work;
  logic [WideW-1:0] half_period;
  logic signed [PhaseErrW:0] threshold;
  logic signed [PhaseErrW:0] step_limit;
  logic signed [DiffW-1:0] pair_threshold;
  logic signed [WideW-1:0] pair_ns;
  logic work_lock;
  logic signed [SecW:0] sec_diff_q;
  logic [SecW-1:0] sec_before_q;
  logic signed [WideW-1:0] sec_term;
  logic signed [WideW-1:0] toa_rel;
  logic sec_near;
  logic pair_next_second;
  logic signed [WideW-1:0] offset_ns;
  logic [NsW-1:0] offset_wrap;
  logic signed [WideW-1:0] phase_ns;
  logic signed [WideW-1:0] phase_ns_q;
  logic signed [WideW-1:0] limit_q;
  logic below_q;
  logic base_cleared_q;
  logic signed [DiffW-1:0] pair_diff;
  logic signed [DiffW-1:0] pair_dev;
  logic signed [PhaseErrW:0] ramped;
  logic [EpochIndexW-1:0] index_next;
  logic index_follows;
  logic [EpochIndexW-1:0] index_shift_q;

  assign period_work = chan_cfg_i[chan_q].epoch_period;
  assign half_period = WideW'(period_work >> 1);
  assign threshold = (PhaseErrW + 1)'(cfg_i.outlier_thresh);
  assign step_limit = (PhaseErrW + 1)'(cfg_i.buildout_step);
  assign pair_threshold = DiffW'(cfg_i.outlier_thresh);
  assign work_lock = work_q.car_lock && work_q.sym_lock && work_q.frame_lock;
  assign crc_mask = HistoryW'((1 << cfg_i.crc_window) - 1);
  assign clear_history = soft_rst_i || jam_i || time_load_i;

  // eligibility of every channel
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic signed [PhaseErrW:0] spread;
      spread = (PhaseErrW + 1)'(average_q[c]) - (PhaseErrW + 1)'(average_q[ref_q]);
      agrees[c] = !ref_live_q || (SlotW'(c) == ref_q) ||
          ((spread <= threshold) &&
           (-spread <= threshold));
      crc_clean[c] = (crc_fail_q[c] & crc_mask) == '0;

      // the block's own carrier, or one it steers, never disciplines it
      own_carrier[c] = tx_enable_i && ref_id_valid_q[c] && (ref_id_q[c] == tx_ref_id_i);
      takeable[c] = cfg_i.ref_enable[c] && !own_carrier[c];

      eligible[c] = chan_cfg_i[c].enable && lock_q[c] && (esn0_q[c] >= cfg_i.min_esn0)
                 && crc_clean[c] && (chan_cfg_i[c].epoch_period == local_period_i)
                 && average_valid_q[c] && (since_q[c] < cfg_i.lost_epochs) && agrees[c]
                 && takeable[c];
      lost_now[c] = chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss
                 || !chan_cfg_i[c].enable || (gen_i[c] != gen_seen_q[c])
                 || (since_q[c] >= cfg_i.lost_epochs) || !takeable[c];
      accept_record[c] = record_valid_i && (record_i.channel == channel_t'(c))
                      && chan_cfg_i[c].enable && (record_i.gen == gen_i[c]);
    end
  end

  assign ref_lost = ref_live_q && lost_now[ref_q];

  // master time of the marker and its offset
  assign sec_near = (sec_diff_q >= -1) && (sec_diff_q <= 1);
  assign sec_term = (sec_diff_q == 1) ? SecondNs : ((sec_diff_q == -1) ? -SecondNs : '0);
  assign toa_rel = sec_term + WideW'(work_q.toa.ns);
  assign offset_ns = WideW'(work_q.toa.ns) - base_q;
  assign offset_wrap = NsW'(toa_ns_wrap_q - base_q);
  assign phase_ns = base_cleared_q ? toa_rel_q : phase_ns_q;
  assign index_next = last_index_q[chan_q] + 1'b1;

  // the first epoch of a second follows the last of the one before, whatever its index
  assign index_follows = ((work_q.timecode.sec == last_sec_q[chan_q])
                          && (work_q.timecode.index == index_next))
                      || ((work_q.timecode.sec == last_sec_q[chan_q] + 1'b1)
                          && work_q.timecode.status[TcStatusSos] && (work_q.timecode.index == '0));
  assign pair_next_second = (work_q.toa.sec == last_toa_q[chan_q].sec + 1'b1);
  assign pair_ns = (pair_next_second ? SecondNs : '0) + WideW'(work_q.toa.ns)
                 - WideW'(last_toa_q[chan_q].ns);
  assign pair_diff = (DiffW'(pair_ns_q) <<< ToaFracW) + DiffW'(work_q.toa.frac)
                   - DiffW'(last_toa_q[chan_q].frac);
  assign pair_dev = pair_diff_q - (DiffW'(period_work) <<< ToaFracW);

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
      ref_id_valid_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        waiting_q[c] <= '0;
        arrival_q[c] <= '0;
        ref_id_q[c]  <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        // reference ID of the latest record with a valid CRC
        if (soft_rst_i) begin
          ref_id_valid_q[c] <= 1'b0;
        end else if (accept_record[c] && record_i.crc_ok) begin
          ref_id_valid_q[c] <= 1'b1;
          ref_id_q[c] <= record_i.timecode.ref_id;
        end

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

  // record service
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SelIdle;
      chan_q <= '0;
      work_q <= '0;
      due_q <= '0;
      count_q <= '0;
      index_shift_q <= '0;
      base_q <= '0;
      span_q <= '0;
      rest_q <= '0;
      excess_q <= '0;
      rel_half_q <= '0;
      toa_rel_q <= '0;
      limit_q <= '0;
      phase_ns_q <= '0;
      below_q <= 1'b0;
      base_cleared_q <= 1'b0;
      sec_diff_q <= '0;
      sec_before_q <= '0;
      average_read_q <= '0;
      deviation_q <= '0;
      average_step_q <= '0;
      ramped_q <= '0;
      toa_ns_wrap_q <= '0;
      pair_ns_q <= '0;
      pair_diff_q <= '0;
      known_q <= 1'b0;
      mismatch_q <= 1'b0;
      far_q <= 1'b0;
      offset_q <= '0;
      phase_q <= '0;
      pair_q <= 1'b0;
      used_q <= 1'b0;
      scan_q <= '0;
      best_valid_q <= 1'b0;
      best_q <= '0;
      eligible_q <= '0;
      held_q <= '0;
      held_due_q <= '0;
      update_q <= '0;
      ref_live_q <= 1'b0;
      ref_q <= '0;
      buildout_pending_q <= 1'b0;
      buildout_q <= '0;
      last_error_q <= '0;
      ref_switch_q <= 1'b0;
      ref_lost_q <= 1'b0;
      mismatch_event_q <= '0;
      outlier_event_q <= '0;
      lock_q <= '0;
      last_valid_q <= '0;
      average_valid_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        esn0_q[c] <= '0;
        crc_fail_q[c] <= '0;
        since_q[c] <= '1;
        last_toa_q[c] <= '0;
        last_index_q[c] <= '0;
        last_sec_q[c] <= '0;
        average_q[c] <= '0;
        outlier_run_q[c] <= '0;
        gen_seen_q[c] <= '0;
      end
    end else begin
      ref_switch_q <= 1'b0;
      ref_lost_q <= 1'b0;
      mismatch_event_q <= '0;
      outlier_event_q <= '0;

      eligible_q <= eligible;

      // operands that hold still during service, registered a cycle ahead of use
      sec_diff_q <= (SecW + 1)'(work_q.toa.sec) - (SecW + 1)'(work_q.timecode.sec);
      sec_before_q <= SecW'(sec_diff_q - 1'b1);
      toa_rel_q <= toa_rel;
      limit_q <= WideW'(NsPerSecond) - span_q;
      phase_ns_q <= toa_rel_q - base_q;
      rel_half_q <= toa_rel_q - $signed(span_q >> 1);
      ramped_q <= ramped;
      toa_ns_wrap_q <= WideW'(work_q.toa.ns) + SecondNs;
      pair_ns_q <= pair_ns;
      pair_diff_q <= pair_diff;

      // fixed-latency release of the loop update
      update_q <= '0;
      if (held_q.valid && now_q == held_due_q) begin
        update_q <= held_q;
        held_q.valid <= 1'b0;
      end

      for (int c = 0; c < NumChannels; c++) begin
        gen_seen_q[c] <= gen_i[c];

        // lock lost between records, or the channel reset
        if (chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss
            || gen_i[c] != gen_seen_q[c]) begin
          lock_q[c] <= 1'b0;
        end
        if (gen_i[c] != gen_seen_q[c]) begin
          last_valid_q[c] <= 1'b0;
          average_valid_q[c] <= 1'b0;
          since_q[c] <= '1;
        end
        if (epoch_tick_i && since_q[c] != '1) begin
          since_q[c] <= since_q[c] + 1'b1;
        end
      end

      // a lost reference is dropped at once, mid-epoch included
      if (ref_lost) begin
        ref_live_q <= 1'b0;
        ref_lost_q <= 1'b1;
      end

      case (state_q)
        SelIdle: begin
          if (pick_valid && !soft_rst_i) begin
            chan_q  <= pick;
            work_q  <= waiting_q[pick];
            due_q   <= arrival_q[pick] + CycleW'(RefLatency - 1);
            state_q <= SelQuality;
          end
        end

        SelQuality: begin
          lock_q[chan_q] <= work_lock;
          esn0_q[chan_q] <= work_q.esn0;
          crc_fail_q[chan_q] <= {crc_fail_q[chan_q][HistoryW-2:0], !work_q.crc_ok};
          if (ref_live_q && chan_q == ref_q && !work_lock) begin
            ref_live_q <= 1'b0;
            ref_lost_q <= 1'b1;
          end
          count_q <= IndexCountW'(EpochIndexW - 1);
          index_shift_q <= work_q.timecode.index;
          base_q <= '0;
          span_q <= WideW'(period_work) << EpochIndexW;
          known_q <= 1'b0;
          mismatch_q <= 1'b0;
          far_q <= 1'b0;
          used_q <= 1'b0;
          pair_q <= 1'b0;
          if (work_q.crc_ok && work_q.toa_valid) begin
            since_q[chan_q] <= '0;
            state_q <= SelProduct;
          end else begin
            state_q <= SelSettle;
            scan_q <= '0;
            best_valid_q <= 1'b0;
          end
        end

        // index times period, one index bit per cycle
        SelProduct: begin
          base_q <= (base_q << 1) + (index_shift_q[EpochIndexW-1] ? WideW'(period_work) : '0);
          index_shift_q <= index_shift_q << 1;
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= SelAlign;
          end
        end

        SelAlign: begin
          below_q <= base_q < WideW'(NsPerSecond);
          base_cleared_q <= 1'b0;
          rest_q <= toa_rel_q - base_q;
          excess_q <= rel_half_q - base_q;
          if (!jammed_i) begin
            state_q <= SelChoose;
          end else if (!sec_near || span_q == '0) begin
            mismatch_q <= 1'b1;
            state_q <= SelOffset;
          end else begin
            state_q <= SelChoose;
          end
        end

        // epoch number: nearest to the arrival once time is traced
        SelChoose: begin
          if (jammed_i) begin
            // the bound for the next base is checked beside the add, against 10^9 less the span
            if (excess_q > 0 && below_q) begin
              below_q  <= $signed(base_q) < limit_q;
              base_q   <= base_q + span_q;
              rest_q   <= rest_q - span_q;
              excess_q <= excess_q - span_q;
            end else begin
              // a marker more than half a period from its epoch is counted but still goes to the
              // outlier test, so local time that drifted in holdover can be taken back
              mismatch_q <= (base_q >= WideW'(NsPerSecond)) || (rest_q < -$signed(span_q >> 1));
              far_q <= (rest_q > $signed(half_period)) || (rest_q < -$signed(half_period));
              known_q <= 1'b1;
              state_q <= SelOffset;
            end
          end else if (span_q >= WideW'(NsPerSecond)) begin
            mismatch_q <= (base_q >= WideW'(NsPerSecond));
            known_q <= 1'b1;
            state_q <= SelOffset;
          end else begin
            known_q <= work_q.timecode.status[TcStatusSos];
            mismatch_q <= work_q.timecode.status[TcStatusSos] && (work_q.timecode.index != '0);
            base_q <= '0;
            base_cleared_q <= 1'b1;
            state_q <= SelOffset;
          end
        end

        // offset from the master time, normalized and as a phase
        SelOffset: begin
          if (offset_ns < 0) begin
            offset_q.sec <= SecW'(sec_before_q);
            offset_q.ns  <= NsW'(offset_wrap);
          end else begin
            offset_q.sec <= SecW'(sec_diff_q);
            offset_q.ns  <= NsW'(offset_ns);
          end
          offset_q.frac <= {work_q.toa.frac, {(NsFracW - ToaFracW) {1'b0}}};
          if (sec_diff_q > 1 || (sec_near && phase_ns >= PhaseNsLimit)) begin
            phase_q <= PhaseMax;
          end else if (sec_diff_q < -1 || phase_ns < -PhaseNsLimit) begin
            phase_q <= PhaseMin;
          end else begin
            phase_q <= {phase_ns[PhaseErrW-ToaFracW-1:0], work_q.toa.frac};
          end
          if (mismatch_q || far_q) begin
            mismatch_event_q[chan_q] <= 1'b1;
          end
          average_read_q <= average_q[chan_q];
          state_q <= SelPair;
        end

        // two markers one epoch apart whose spacing agrees
        SelPair: begin
          deviation_q <= (PhaseErrW + 1)'(phase_q) - (PhaseErrW + 1)'(average_read_q);
          pair_q <= last_valid_q[chan_q] && index_follows && (pair_dev <= pair_threshold)
                 && (-pair_dev <= pair_threshold)
                 && (pair_next_second || (work_q.toa.sec == last_toa_q[chan_q].sec));
          last_valid_q[chan_q] <= 1'b1;
          last_toa_q[chan_q] <= work_q.toa;
          last_index_q[chan_q] <= work_q.timecode.index;
          last_sec_q[chan_q] <= work_q.timecode.sec;
          state_q <= SelStep;
        end

        SelStep: begin
          average_step_q <= deviation_q >>> cfg_i.offset_avg_shift;
          state_q <= SelOutlier;
        end

        // each channel against its own recent offsets
        SelOutlier: begin
          used_q <= known_q && !mismatch_q;
          if (jammed_i && known_q && !mismatch_q) begin
            if (!average_valid_q[chan_q]) begin
              average_q[chan_q] <= phase_q;
              average_valid_q[chan_q] <= 1'b1;
            end else if (deviation_q > threshold || -deviation_q > threshold) begin
              used_q <= 1'b0;
              outlier_event_q[chan_q] <= 1'b1;
              outlier_run_q[chan_q] <= outlier_run_q[chan_q] + 1'b1;
              if (outlier_run_q[chan_q] == '1) begin
                average_q[chan_q] <= phase_q;
              end
            end else begin
              average_q[chan_q] <= PhaseErrW'((PhaseErrW + 1)'(average_read_q) + average_step_q);
              outlier_run_q[chan_q] <= '0;
            end
          end
          state_q <= SelReference;
        end

        // jam request or loop update
        SelReference: begin
          if (!jammed_i) begin
            if (pair_q && known_q && !mismatch_q && work_lock && takeable[chan_q]
                && (work_q.esn0 >= cfg_i.min_esn0)
                && (period_work == local_period_i) && !held_q.valid) begin
              held_q.valid <= 1'b1;
              held_q.channel <= channel_t'(chan_q);
              held_q.phase_err <= '0;
              held_q.jam_ok <= 1'b1;
              held_q.offset <= offset_q;
              held_due_q <= due_q;
              ref_q <= chan_q;
              ref_live_q <= 1'b1;
              ref_switch_q <= !ref_live_q || (ref_q != chan_q);
              buildout_q <= '0;
              buildout_pending_q <= 1'b0;
              last_error_q <= '0;
            end
          end else if (ref_live_q && chan_q == ref_q && used_q && !ref_lost) begin
            held_q.valid <= 1'b1;
            held_q.channel <= channel_t'(chan_q);
            held_q.jam_ok <= 1'b0;
            held_q.offset <= offset_q;
            held_due_q <= due_q;
            if (buildout_pending_q) begin
              buildout_q <= PhaseErrW'((PhaseErrW + 1)'(phase_q) - (PhaseErrW + 1)'(last_error_q));
              buildout_pending_q <= 1'b0;
              held_q.phase_err <= last_error_q;
            end else begin
              buildout_q <= PhaseErrW'(ramped_q);
              held_q.phase_err <= PhaseErrW'((PhaseErrW + 1)'(phase_q) - ramped_q);
              last_error_q <= PhaseErrW'((PhaseErrW + 1)'(phase_q) - ramped_q);
            end
          end
          scan_q <= '0;
          best_valid_q <= 1'b0;
          state_q <= SelSettle;
        end

        // eligibility is registered, so the scan waits one cycle for the record's own changes
        SelSettle: begin
          state_q <= SelScan;
        end

        // best eligible channel by priority, then Es/N0
        SelScan: begin
          if (scan_q == ScanW'(NumChannels)) begin
            state_q <= SelDecide;
          end else begin
            if (eligible_q[scan_q[SlotW-1:0]]
                && (!best_valid_q
                    || (chan_cfg_i[scan_q[SlotW-1:0]].priority_level
                        > chan_cfg_i[best_q].priority_level)
                    || ((chan_cfg_i[scan_q[SlotW-1:0]].priority_level
                         == chan_cfg_i[best_q].priority_level)
                        && (esn0_q[scan_q[SlotW-1:0]] > esn0_q[best_q])))) begin
              best_valid_q <= 1'b1;
              best_q <= scan_q[SlotW-1:0];
            end
            scan_q <= scan_q + 1'b1;
          end
        end

        // switch with hysteresis, or leave holdover
        default: begin
          if (jammed_i && best_valid_q && !ref_lost) begin
            if (!ref_live_q) begin
              ref_q <= best_q;
              ref_live_q <= 1'b1;
              ref_switch_q <= 1'b1;
              buildout_pending_q <= 1'b1;
            end else if (best_q != ref_q
                         && ((!eligible_q[ref_q] && average_valid_q[ref_q])
                             || (chan_cfg_i[best_q].priority_level
                                 > chan_cfg_i[ref_q].priority_level)
                             || ((chan_cfg_i[best_q].priority_level
                                  == chan_cfg_i[ref_q].priority_level)
                                 && ((EsN0W + 1)'(esn0_q[best_q])
                                     > (EsN0W + 1)'(esn0_q[ref_q])
                                       + (EsN0W + 1)'(cfg_i.switch_margin[EsN0W-1:0]))))) begin
              ref_q <= best_q;
              ref_switch_q <= 1'b1;
              buildout_pending_q <= 1'b1;
            end
          end
          state_q <= SelIdle;
        end
      endcase

      // a jam, a software load or a soft reset restarts the marker history
      if (clear_history) begin
        last_valid_q <= '0;
        average_valid_q <= '0;
        for (int c = 0; c < NumChannels; c++) begin
          outlier_run_q[c] <= '0;
        end
      end
      if (soft_rst_i || time_load_i) begin
        ref_live_q <= 1'b0;
        held_q.valid <= 1'b0;
        buildout_q <= '0;
        buildout_pending_q <= 1'b0;
        last_error_q <= '0;
      end
      if (soft_rst_i) begin
        state_q <= SelIdle;
        lock_q  <= '0;
        for (int c = 0; c < NumChannels; c++) begin
          crc_fail_q[c] <= '0;
          since_q[c] <= '1;
        end
      end
    end
  end

  assign update_o = update_q;
  assign ref_live_o = ref_live_q;
  assign ref_channel_o = channel_t'(ref_q);
  assign ref_switch_o = ref_switch_q;
  assign ref_lost_o = ref_lost_q;
  assign buildout_o = buildout_q;
  assign eligible_o = eligible_q;
  assign index_mismatch_o = mismatch_event_q;
  assign outlier_o = outlier_event_q;


  // service must end before the update is due
  `CBM_ASSERT(
      update_in_time,
      (state_q == SelReference) |-> ((due_q - now_q) <= CycleW'(RefLatency)) && (due_q != now_q),
      clk_i, rst_ni)
  // the operands registered ahead of use have settled by the time they are read
  `CBM_ASSERT(operands_settled, (state_q == SelAlign) |-> (toa_rel_q == $past(toa_rel_q)
                                ) && (rel_half_q == $past(rel_half_q)) && (pair_diff_q == $past
                                (pair_diff_q)) && (sec_before_q == $past(sec_before_q)
                                ) && (sec_diff_q == $past(sec_diff_q)), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(record_overrun, |(accept_record & pending_q), clk_i, rst_ni)
  `CBM_ASSERT(
      one_update_held,
      (state_q == SelReference && jammed_i && ref_live_q && chan_q == ref_q && used_q) |-> !held_q.valid,
      clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(update_known, update_q.valid, clk_i, rst_ni)
  `CBM_ASSERT(untakeable_reference_dropped,
              ref_live_q && !takeable[ref_q] && !soft_rst_i |=> !ref_live_q || $past
              (state_q == SelReference), clk_i, rst_ni)
  `CBM_COVER(own_carrier_seen, |own_carrier, clk_i, rst_ni)
  `CBM_COVER(switch_seen, ref_switch_q, clk_i, rst_ni)
  `CBM_COVER(lost_seen, ref_lost_q, clk_i, rst_ni)

endmodule
