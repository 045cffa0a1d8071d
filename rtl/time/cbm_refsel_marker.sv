module cbm_refsel_marker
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
    input logic jammed_i,
    input logic jam_i,
    input logic time_load_i,
    input logic [NumChannels-1:0] renew_i,

    // record in service
    input sel_state_e state_i,
    input logic [SlotW-1:0] chan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input epoch_record_t work_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PeriodW-1:0] period_i,

    // step conditions
    output logic index_done_o,
    output logic out_of_reach_o,
    output logic search_o,

    // the marker's offset and checks
    output logic known_o,
    output logic mismatch_o,
    output logic pair_o,
    output logic used_o,
    output time_step_t offset_o,
    output logic signed [PhaseErrW-1:0] phase_o,

    output logic [NumChannels-1:0] average_valid_o,
    output logic signed [PhaseErrW-1:0] average_o[NumChannels],
    output logic [NumChannels-1:0] index_mismatch_o,
    output logic [NumChannels-1:0] outlier_o
);

  `include "cbm_assert.svh"

  localparam int unsigned WideW = 44;
  localparam int unsigned RunW = 2;
  localparam int unsigned IndexCountW = 4;
  localparam int unsigned DiffW = NsW + 3 + ToaFracW;
  localparam logic signed [WideW-1:0] SecondNs = WideW'(NsPerSecond);
  localparam logic signed [PhaseErrW-1:0] PhaseMax = {1'b0, {(PhaseErrW - 1) {1'b1}}};
  localparam logic signed [PhaseErrW-1:0] PhaseMin = {1'b1, {(PhaseErrW - 1) {1'b0}}};
  localparam logic signed [WideW-1:0] PhaseNsLimit = WideW'(1) <<< (PhaseErrW - ToaFracW - 1);

  // marker history and averages, per channel
  logic [NumChannels-1:0] last_valid_q;
  toa_time_t last_toa_q[NumChannels];
  logic [EpochIndexW-1:0] last_index_q[NumChannels];
  logic [SecW-1:0] last_sec_q[NumChannels];
  logic [NumChannels-1:0] average_valid_q;
  logic signed [PhaseErrW-1:0] average_q[NumChannels];
  logic [RunW-1:0] outlier_run_q[NumChannels];

  // marker in service
  logic [IndexCountW-1:0] count_q;
  logic [EpochIndexW-1:0] index_shift_q;
  logic [WideW-1:0] base_q;
  logic [WideW-1:0] span_q;
  logic signed [WideW-1:0] rest_q;
  logic signed [WideW-1:0] excess_q;
  logic signed [WideW-1:0] rel_half_q;
  logic signed [WideW-1:0] toa_rel_q;
  logic signed [WideW-1:0] limit_q;
  logic signed [WideW-1:0] phase_ns_q;
  logic below_q;
  logic base_cleared_q;
  logic signed [SecW:0] sec_diff_q;
  logic [SecW-1:0] sec_before_q;
  logic signed [PhaseErrW-1:0] average_read_q;
  logic signed [PhaseErrW:0] deviation_q;
  logic signed [PhaseErrW:0] average_step_q;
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
  logic [NumChannels-1:0] mismatch_event_q;
  logic [NumChannels-1:0] outlier_event_q;

  logic [PeriodW-1:0] period_work;
  logic [WideW-1:0] half_period;
  logic signed [PhaseErrW:0] threshold;
  logic signed [DiffW-1:0] pair_threshold;
  logic clear_history;
  logic out_of_reach;
  logic search;
  logic signed [WideW-1:0] sec_term;
  logic signed [WideW-1:0] toa_rel;
  logic sec_near;
  logic pair_next_second;
  logic signed [WideW-1:0] pair_ns;
  logic signed [WideW-1:0] offset_ns;
  logic [NsW-1:0] offset_wrap;
  logic signed [WideW-1:0] phase_ns;
  logic signed [DiffW-1:0] pair_diff;
  logic signed [DiffW-1:0] pair_dev;
  logic [EpochIndexW-1:0] index_next;
  logic index_follows;
  logic sos_nonzero;

  assign period_work = period_i;
  assign half_period = WideW'(period_work >> 1);
  assign threshold = (PhaseErrW + 1)'(cfg_i.outlier_thresh);
  assign pair_threshold = DiffW'(cfg_i.outlier_thresh);
  assign clear_history = soft_rst_i || jam_i || time_load_i;
  assign out_of_reach = !sec_near || span_q == '0;
  assign search = (excess_q > 0) && below_q;

  // master time of the marker and its offset
  assign sec_near = (sec_diff_q >= -1) && (sec_diff_q <= 1);
  assign sec_term = (sec_diff_q == 1) ? SecondNs : ((sec_diff_q == -1) ? -SecondNs : '0);
  assign toa_rel = sec_term + WideW'(work_i.toa.ns);
  assign offset_ns = WideW'(work_i.toa.ns) - base_q;
  assign offset_wrap = NsW'(toa_ns_wrap_q - base_q);
  assign phase_ns = base_cleared_q ? toa_rel_q : phase_ns_q;
  assign index_next = last_index_q[chan_i] + 1'b1;
  assign sos_nonzero = work_i.timecode.status[TcStatusSos] && (work_i.timecode.index != '0);

  // the first epoch of a second follows the last of the one before, whatever its index
  assign index_follows = ((work_i.timecode.sec == last_sec_q[chan_i])
                          && (work_i.timecode.index == index_next))
                      || ((work_i.timecode.sec == last_sec_q[chan_i] + 1'b1)
                          && work_i.timecode.status[TcStatusSos] && (work_i.timecode.index == '0));
  assign pair_next_second = (work_i.toa.sec == last_toa_q[chan_i].sec + 1'b1);
  assign pair_ns = (pair_next_second ? SecondNs : '0) + WideW'(work_i.toa.ns)
                 - WideW'(last_toa_q[chan_i].ns);
  assign pair_diff = (DiffW'(pair_ns_q) <<< ToaFracW) + DiffW'(work_i.toa.frac)
                   - DiffW'(last_toa_q[chan_i].frac);
  assign pair_dev = pair_diff_q - (DiffW'(period_work) <<< ToaFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
      mismatch_event_q <= '0;
      outlier_event_q <= '0;
      last_valid_q <= '0;
      average_valid_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        last_toa_q[c] <= '0;
        last_index_q[c] <= '0;
        last_sec_q[c] <= '0;
        average_q[c] <= '0;
        outlier_run_q[c] <= '0;
      end
    end else begin
      mismatch_event_q <= '0;
      outlier_event_q <= '0;

      // operands that hold still during service, registered a cycle ahead of use
      sec_diff_q <= (SecW + 1)'(work_i.toa.sec) - (SecW + 1)'(work_i.timecode.sec);
      sec_before_q <= SecW'(sec_diff_q - 1'b1);
      toa_rel_q <= toa_rel;
      limit_q <= WideW'(NsPerSecond) - span_q;
      phase_ns_q <= toa_rel_q - base_q;
      rel_half_q <= toa_rel_q - $signed(span_q >> 1);
      toa_ns_wrap_q <= WideW'(work_i.toa.ns) + SecondNs;
      pair_ns_q <= pair_ns;
      pair_diff_q <= pair_diff;

      // the channel reset
      for (int c = 0; c < NumChannels; c++) begin
        if (renew_i[c]) begin
          last_valid_q[c] <= 1'b0;
          average_valid_q[c] <= 1'b0;
        end
      end

      case (state_i)
        SelQuality: begin
          count_q <= IndexCountW'(EpochIndexW - 1);
          index_shift_q <= work_i.timecode.index;
          base_q <= '0;
          span_q <= WideW'(period_work) << EpochIndexW;
          known_q <= 1'b0;
          mismatch_q <= 1'b0;
          far_q <= 1'b0;
          used_q <= 1'b0;
          pair_q <= 1'b0;
        end

        // index times period, one index bit per cycle
        SelProduct: begin
          base_q <= (base_q << 1) + (index_shift_q[EpochIndexW-1] ? WideW'(period_work) : '0);
          index_shift_q <= index_shift_q << 1;
          count_q <= count_q - 1'b1;
        end

        SelAlign: begin
          below_q <= base_q < WideW'(NsPerSecond);
          base_cleared_q <= 1'b0;
          rest_q <= toa_rel_q - base_q;
          excess_q <= rel_half_q - base_q;
          if (jammed_i && out_of_reach) begin
            mismatch_q <= 1'b1;
          end
        end

        // epoch number: nearest to the arrival once time is traced
        SelChoose: begin
          if (jammed_i) begin
            // the bound for the next base is checked beside the add, against 10^9 less the span
            if (search) begin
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
            end
          end else if (span_q >= WideW'(NsPerSecond)) begin
            mismatch_q <= (base_q >= WideW'(NsPerSecond)) || sos_nonzero;
            known_q <= 1'b1;
          end else begin
            known_q <= work_i.timecode.status[TcStatusSos];
            mismatch_q <= sos_nonzero;
            base_q <= '0;
            base_cleared_q <= 1'b1;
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
          offset_q.frac <= {work_i.toa.frac, {(NsFracW - ToaFracW) {1'b0}}};
          if (sec_diff_q > 1 || (sec_near && phase_ns >= PhaseNsLimit)) begin
            phase_q <= PhaseMax;
          end else if (sec_diff_q < -1 || phase_ns < -PhaseNsLimit) begin
            phase_q <= PhaseMin;
          end else begin
            phase_q <= {phase_ns[PhaseErrW-ToaFracW-1:0], work_i.toa.frac};
          end
          if (mismatch_q || far_q) begin
            mismatch_event_q[chan_i] <= 1'b1;
          end
          average_read_q <= average_q[chan_i];
        end

        // two markers one epoch apart whose spacing agrees
        SelPair: begin
          deviation_q <= (PhaseErrW + 1)'(phase_q) - (PhaseErrW + 1)'(average_read_q);
          pair_q <= last_valid_q[chan_i] && index_follows && (pair_dev <= pair_threshold)
                 && (-pair_dev <= pair_threshold)
                 && (pair_next_second || (work_i.toa.sec == last_toa_q[chan_i].sec));
          // a dropped marker leaves the history as it was
          if (!mismatch_q) begin
            last_valid_q[chan_i] <= 1'b1;
            last_toa_q[chan_i] <= work_i.toa;
            last_index_q[chan_i] <= work_i.timecode.index;
            last_sec_q[chan_i] <= work_i.timecode.sec;
          end
        end

        SelStep: begin
          average_step_q <= deviation_q >>> cfg_i.offset_avg_shift;
        end

        // each channel against its own recent offsets
        SelOutlier: begin
          used_q <= known_q && !mismatch_q;
          if (jammed_i && known_q && !mismatch_q) begin
            if (!average_valid_q[chan_i]) begin
              average_q[chan_i] <= phase_q;
              average_valid_q[chan_i] <= 1'b1;
            end else if (deviation_q > threshold || -deviation_q > threshold) begin
              used_q <= 1'b0;
              outlier_event_q[chan_i] <= 1'b1;
              outlier_run_q[chan_i] <= outlier_run_q[chan_i] + 1'b1;
              if (outlier_run_q[chan_i] == '1) begin
                average_q[chan_i] <= phase_q;
              end
            end else begin
              average_q[chan_i] <= PhaseErrW'((PhaseErrW + 1)'(average_read_q) + average_step_q);
              outlier_run_q[chan_i] <= '0;
            end
          end
        end

        default: ;
      endcase

      // a jam, a software load or a soft reset restarts the marker history
      if (clear_history) begin
        last_valid_q <= '0;
        average_valid_q <= '0;
        for (int c = 0; c < NumChannels; c++) begin
          outlier_run_q[c] <= '0;
        end
      end
    end
  end

  assign index_done_o = count_q == '0;
  assign out_of_reach_o = out_of_reach;
  assign search_o = search;
  assign known_o = known_q;
  assign mismatch_o = mismatch_q;
  assign pair_o = pair_q;
  assign used_o = used_q;
  assign offset_o = offset_q;
  assign phase_o = phase_q;
  assign average_valid_o = average_valid_q;
  assign average_o = average_q;
  assign index_mismatch_o = mismatch_event_q;
  assign outlier_o = outlier_event_q;

  // the operands registered ahead of use have settled by the time they are read
  `CBM_ASSERT(operands_settled, (state_i == SelAlign) |-> (toa_rel_q == $past(toa_rel_q)
                                ) && (rel_half_q == $past(rel_half_q)) && (pair_diff_q == $past
                                (pair_diff_q)) && (sec_before_q == $past(sec_before_q)
                                ) && (sec_diff_q == $past(sec_diff_q)), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(used_mismatch, used_q && (mismatch_q || !known_q), clk_i, rst_ni)
  `CBM_COVER(outlier_seen, |outlier_event_q, clk_i, rst_ni)
  `CBM_COVER(mismatch_seen, |mismatch_event_q, clk_i, rst_ni)

endmodule
