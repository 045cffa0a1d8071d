module cbm_dpll
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic soft_rst_i,
    // third_enable is reserved and the update's channel is for the selector only
    /* verilator lint_off UNUSEDSIGNAL */
    input dpll_cfg_t cfg_i,
    input ref_update_t update_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ref_live_i,
    input logic ref_switch_i,
    input logic ref_lost_i,
    input logic epoch_tick_i,
    input logic time_load_i,
    input logic time_valid_i,
    input logic preload_i,
    input logic signed [LoopIntegW-1:0] preload_value_i,

    output logic signed [FreqW-1:0] freq_o,
    output logic jam_o,
    output time_step_t jam_step_o,
    output logic jammed_o,
    output logic valid_clear_o,
    output loop_state_e state_o,
    output logic [1:0] acq_index_o,
    output logic signed [LoopIntegW-1:0] integ_o,
    output logic integ_sat_o,
    output time_events_t events_o
);

  `include "cbm_assert.svh"

  localparam int unsigned DpllLatency = 63;
  localparam int unsigned LatencyW = 7;
  localparam int unsigned ProductW = PhaseErrW + GainMantW;
  localparam int unsigned LiftedW = ProductW + GainLift;
  localparam int unsigned TermW = LoopIntegW + 2;
  localparam int unsigned MantCountW = 5;
  localparam int unsigned AcqIndexW = 2;
  localparam logic signed [LoopIntegW-1:0] IntegMax = {1'b0, {(LoopIntegW - 1) {1'b1}}};
  localparam logic signed [LoopIntegW-1:0] IntegMin = {1'b1, {(LoopIntegW - 1) {1'b0}}};
  localparam logic signed [FreqW-1:0] FreqMax = {1'b0, {(FreqW - 1) {1'b1}}};
  localparam logic signed [FreqW-1:0] FreqMin = {1'b1, {(FreqW - 1) {1'b0}}};
  localparam logic [NsW-1:0] NsLast = NsW'(NsPerSecond - 1);

  typedef enum logic [3:0] {
    CalcIdle,
    CalcProp,
    CalcPropShift,
    CalcInteg,
    CalcIntegShift,
    CalcCombine,
    CalcFreq,
    CalcDrift,
    CalcDriftDiff,
    CalcScale,
    CalcAverage,
    CalcWait
  } calc_e;

  loop_state_e state_q;
  logic jammed_q;
  logic [AcqIndexW-1:0] acq_index_q;
  logic [15:0] dwell_q;

  calc_e calc_q;
  logic [LatencyW-1:0] latency_q;
  logic signed [PhaseErrW-1:0] error_q;
  logic [31:0] kp_q;
  logic [31:0] ki_q;
  logic [MantCountW-1:0] bit_q;
  logic [GainMantW-1:0] mantissa_q;
  logic signed [PhaseErrW:0] product_high_q;
  logic [GainMantW-1:0] product_low_q;
  logic signed [TermW-1:0] prop_term_q;
  logic signed [TermW-1:0] integ_term_q;
  logic signed [LoopIntegW-1:0] integ_next_q;
  logic integ_clip_q;
  logic signed [FreqW-1:0] freq_next_q;
  logic signed [TermW-1:0] drift_q;
  logic signed [TermW-1:0] freq_diff_q;
  logic signed [TermW-1:0] drift_diff_q;
  logic signed [LoopIntegW-1:0] avg_freq_step_q;
  logic signed [LoopIntegW-1:0] avg_drift_step_q;
  logic signed [LoopIntegW-1:0] avg_freq_next_q;
  logic signed [LoopIntegW-1:0] avg_drift_next_q;

  logic signed [LoopIntegW-1:0] integ_q;
  logic integ_sat_q;
  logic signed [FreqW-1:0] freq_q;
  logic signed [LoopIntegW-1:0] avg_freq_q;
  logic signed [LoopIntegW-1:0] avg_drift_q;
  logic signed [LoopIntegW-1:0] hold_q;
  logic averages_valid_q;
  logic apply_q;

  logic jam_q;
  time_step_t jam_step_q;
  time_events_t events_q;
  logic time_valid_q;

  logic wanted;
  logic accept;
  logic hold_exit;
  logic apply;
  logic [31:0] step_kp;
  logic [31:0] step_ki;
  // gain bits 31:30 are reserved, and the fraction below the word is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] gain;
  logic signed [TermW-1:0] freq_sum;
  logic signed [LoopIntegW-1:0] hold_freq_source;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GainShiftW-1:0] shift;
  logic signed [PhaseErrW:0] addend;
  logic signed [PhaseErrW:0] product_step;
  logic signed [ProductW-1:0] product;
  logic signed [LiftedW-1:0] lifted;
  logic signed [LiftedW-1:0] shifted;
  logic signed [TermW-1:0] term;
  logic signed [TermW-1:0] integ_sum;
  logic signed [TermW-IntegFracW-1:0] freq_whole;
  logic signed [TermW-1:0] hold_sum;
  logic signed [FreqW-1:0] hold_whole;
  logic acquiring;
  logic resuming;
  logic tracking;
  logic [AcqIndexW-1:0] step_index;

  assign acquiring = (state_q == LoopAcquire) && jammed_q;
  assign tracking = (state_q == LoopTrack);
  assign hold_exit = (state_q == LoopHoldover) && ref_live_i;

  // a jammed loop takes an update in the cycle of its enable, at acquisition step 0
  assign resuming = (state_q == LoopIdle) && jammed_q;

  assign wanted = cfg_i.enable && (acquiring || resuming || tracking || hold_exit);
  assign accept = update_i.valid && (calc_q == CalcIdle) && wanted;
  assign apply = apply_q;

  // gains of the current acquisition step or of tracking
  assign step_index = resuming ? '0 : acq_index_q;
  assign step_kp = (acquiring || resuming) ? cfg_i.acq[step_index].kp : cfg_i.kp;
  assign step_ki = (acquiring || resuming) ? cfg_i.acq[step_index].ki : cfg_i.ki;

  // serial multiply, one mantissa bit per cycle from the bottom, so the add is only as wide as the error
  assign gain = (calc_q == CalcProp || calc_q == CalcPropShift) ? kp_q : ki_q;
  assign shift = gain[GainMantW+:GainShiftW];
  assign addend = mantissa_q[0] ? (PhaseErrW + 1)'(error_q) : '0;
  assign product_step = product_high_q + addend;
  assign product = {product_high_q[PhaseErrW-1:0], product_low_q};
  assign lifted = LiftedW'(product) <<< GainLift;
  assign shifted = lifted >>> shift;

  always_comb begin
    if (shifted > LiftedW'(IntegMax) + 1) begin
      term = TermW'(LiftedW'(IntegMax) + 1);
    end else if (shifted < LiftedW'(IntegMin) - 1) begin
      term = TermW'(LiftedW'(IntegMin) - 1);
    end else begin
      term = TermW'(shifted);
    end
  end

  // integrator and frequency word
  assign integ_sum  = TermW'(integ_q) - integ_term_q;
  assign freq_sum   = TermW'(integ_next_q) - prop_term_q;
  assign freq_whole = freq_sum[TermW-1:IntegFracW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_q <= CalcIdle;
      latency_q <= '0;
      error_q <= '0;
      kp_q <= '0;
      ki_q <= '0;
      bit_q <= '0;
      mantissa_q <= '0;
      product_high_q <= '0;
      product_low_q <= '0;
      prop_term_q <= '0;
      integ_term_q <= '0;
      integ_next_q <= '0;
      integ_clip_q <= 1'b0;
      freq_next_q <= '0;
      drift_q <= '0;
      freq_diff_q <= '0;
      drift_diff_q <= '0;
      avg_freq_step_q <= '0;
      avg_drift_step_q <= '0;
      avg_freq_next_q <= '0;
      avg_drift_next_q <= '0;
      apply_q <= 1'b0;
    end else if (soft_rst_i || preload_i || time_load_i) begin
      calc_q <= CalcIdle;
      latency_q <= '0;
      apply_q <= 1'b0;
    end else begin
      // the update is applied from a register, because it loads every loop register at once
      apply_q <= (calc_q == CalcWait) && (latency_q == LatencyW'(DpllLatency - 2));
      latency_q <= (calc_q == CalcIdle) ? '0 : latency_q + 1'b1;
      case (calc_q)
        CalcIdle: begin
          if (accept) begin
            error_q <= update_i.phase_err;
            kp_q <= step_kp;
            ki_q <= step_ki;
            mantissa_q <= step_kp[GainMantW-1:0];
            bit_q <= '0;
            product_high_q <= '0;
            product_low_q <= '0;
            calc_q <= CalcProp;
          end
        end
        CalcProp, CalcInteg: begin
          product_high_q <= product_step >>> 1;
          product_low_q <= {product_step[0], product_low_q[GainMantW-1:1]};
          mantissa_q <= mantissa_q >> 1;
          bit_q <= bit_q + 1'b1;
          if (bit_q == MantCountW'(GainMantW - 1)) begin
            calc_q <= (calc_q == CalcProp) ? CalcPropShift : CalcIntegShift;
          end
        end
        CalcPropShift: begin
          prop_term_q <= term;
          mantissa_q <= ki_q[GainMantW-1:0];
          product_high_q <= '0;
          product_low_q <= '0;
          bit_q <= '0;
          calc_q <= CalcInteg;
        end
        CalcIntegShift: begin
          integ_term_q <= term;
          calc_q <= CalcCombine;
        end
        CalcCombine: begin
          if (integ_sum > TermW'(IntegMax)) begin
            integ_next_q <= IntegMax;
            integ_clip_q <= 1'b1;
          end else if (integ_sum < TermW'(IntegMin)) begin
            integ_next_q <= IntegMin;
            integ_clip_q <= 1'b1;
          end else begin
            integ_next_q <= LoopIntegW'(integ_sum);
            integ_clip_q <= 1'b0;
          end
          calc_q <= CalcFreq;
        end
        CalcFreq: begin
          if (freq_whole > (TermW - IntegFracW)'(FreqMax)) begin
            freq_next_q <= FreqMax;
          end else if (freq_whole < (TermW - IntegFracW)'(FreqMin)) begin
            freq_next_q <= FreqMin;
          end else begin
            freq_next_q <= FreqW'(freq_whole);
          end
          calc_q <= CalcDrift;
        end

        // holdover averages, ready before the update is applied
        CalcDrift: begin
          drift_q <= TermW'(integ_next_q) - TermW'(integ_q);
          freq_diff_q <= TermW'(integ_next_q) - TermW'(avg_freq_q);
          calc_q <= CalcDriftDiff;
        end
        CalcDriftDiff: begin
          drift_diff_q <= drift_q - TermW'(avg_drift_q);
          calc_q <= CalcScale;
        end
        CalcScale: begin
          avg_freq_step_q <= LoopIntegW'(freq_diff_q >>> cfg_i.hold_avg_shift);
          avg_drift_step_q <= LoopIntegW'(drift_diff_q >>> cfg_i.hold_avg_shift);
          calc_q <= CalcAverage;
        end
        CalcAverage: begin
          avg_freq_next_q <= avg_freq_q + avg_freq_step_q;
          avg_drift_next_q <= avg_drift_q + avg_drift_step_q;
          calc_q <= CalcWait;
        end
        default: begin
          if (apply) begin
            calc_q <= CalcIdle;
          end
        end
      endcase
    end
  end

  assign hold_sum = TermW'(hold_q) + TermW'(avg_drift_q);

  always_comb begin
    if (state_q == LoopHoldover) begin
      hold_freq_source = hold_q;
    end else begin
      hold_freq_source = integ_q;
    end
  end

  assign hold_whole = hold_freq_source[LoopIntegW-1:IntegFracW];

  // loop state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LoopIdle;
      jammed_q <= 1'b0;
      acq_index_q <= '0;
      dwell_q <= '0;
      integ_q <= '0;
      integ_sat_q <= 1'b0;
      freq_q <= '0;
      avg_freq_q <= '0;
      avg_drift_q <= '0;
      hold_q <= '0;
      averages_valid_q <= 1'b0;
      jam_q <= 1'b0;
      jam_step_q <= '0;
      events_q <= '0;
      time_valid_q <= 1'b0;
    end else begin
      jam_q <= 1'b0;
      events_q <= '0;
      events_q.ref_switch <= ref_switch_i;
      events_q.ref_lost <= ref_lost_i;
      events_q.time_valid_set <= time_valid_i && !time_valid_q;
      time_valid_q <= time_valid_i;

      if (soft_rst_i) begin
        state_q <= cfg_i.enable ? LoopAcquire : LoopIdle;
        jammed_q <= 1'b0;
        acq_index_q <= '0;
        dwell_q <= '0;
        integ_q <= '0;
        integ_sat_q <= 1'b0;
        freq_q <= '0;
        avg_freq_q <= '0;
        avg_drift_q <= '0;
        hold_q <= '0;
        averages_valid_q <= 1'b0;
      end else if (preload_i) begin
        integ_q <= preload_value_i;
        freq_q <= FreqW'(preload_value_i >>> IntegFracW);
        integ_sat_q <= 1'b0;
        hold_q <= preload_value_i;
        avg_freq_q <= preload_value_i;
        avg_drift_q <= '0;
      end else if (!cfg_i.enable) begin
        state_q <= LoopIdle;
        freq_q  <= hold_whole;
      end else begin
        if (state_q == LoopIdle) begin
          state_q <= LoopAcquire;
          acq_index_q <= '0;
          dwell_q <= '0;
        end

        // jam on an agreeing pair
        if ((state_q == LoopAcquire || state_q == LoopIdle) && !jammed_q && !time_load_i && update_i.valid
            && update_i.jam_ok) begin
          jam_q <= 1'b1;
          jammed_q <= 1'b1;
          acq_index_q <= '0;
          dwell_q <= '0;
          events_q.jam <= 1'b1;
          if (update_i.offset.ns == '0 && update_i.offset.frac == '0) begin
            jam_step_q.sec  <= -update_i.offset.sec;
            jam_step_q.ns   <= '0;
            jam_step_q.frac <= '0;
          end else if (update_i.offset.frac == '0) begin
            jam_step_q.sec  <= ~update_i.offset.sec;
            jam_step_q.ns   <= NsW'(NsPerSecond) - update_i.offset.ns;
            jam_step_q.frac <= '0;
          end else begin
            jam_step_q.sec  <= ~update_i.offset.sec;
            jam_step_q.ns   <= NsLast - update_i.offset.ns;
            jam_step_q.frac <= -update_i.offset.frac;
          end
        end

        // a lost reference holds the averaged frequency at once
        if ((tracking || acquiring) && !ref_live_i && !time_load_i) begin
          state_q <= LoopHoldover;
          events_q.holdover_enter <= 1'b1;
          hold_q <= averages_valid_q ? avg_freq_q : integ_q;
        end else if (state_q == LoopHoldover) begin
          if (accept) begin
            state_q <= LoopTrack;
            integ_q <= hold_q;
          end else if (epoch_tick_i) begin
            // two 64-bit terms overflow only when the top two bits of their sum differ
            if (hold_sum[LoopIntegW] != hold_sum[LoopIntegW-1]) begin
              hold_q <= hold_sum[TermW-1] ? IntegMin : IntegMax;
            end else begin
              hold_q <= LoopIntegW'(hold_sum);
            end
          end
          freq_q <= hold_whole;
        end

        // apply a finished update at its fixed latency
        if (apply && state_q != LoopHoldover) begin
          integ_q <= integ_next_q;
          freq_q  <= freq_next_q;
          if (integ_clip_q) begin
            integ_sat_q <= 1'b1;
            events_q.integ_saturation <= 1'b1;
          end
          if (averages_valid_q) begin
            avg_freq_q  <= avg_freq_next_q;
            avg_drift_q <= avg_drift_next_q;
          end else begin
            avg_freq_q <= integ_next_q;
            avg_drift_q <= '0;
            averages_valid_q <= 1'b1;
          end
          if (state_q == LoopAcquire) begin
            if (dwell_q + 1'b1 >= cfg_i.acq[acq_index_q].dwell) begin
              dwell_q <= '0;
              if (acq_index_q == AcqIndexW'(AcqSteps - 1)) begin
                state_q <= LoopTrack;
              end else begin
                acq_index_q <= acq_index_q + 1'b1;
              end
            end else begin
              dwell_q <= dwell_q + 1'b1;
            end
          end
        end else if (acquiring && cfg_i.acq[acq_index_q].dwell == '0) begin
          // empty steps are passed over
          if (acq_index_q == AcqIndexW'(AcqSteps - 1)) begin
            state_q <= LoopTrack;
          end else begin
            acq_index_q <= acq_index_q + 1'b1;
          end
        end
      end

      // a software load waits for a new jam, whatever else its cycle brings
      if (time_load_i) begin
        state_q <= cfg_i.enable ? LoopAcquire : LoopIdle;
        jammed_q <= 1'b0;
        acq_index_q <= '0;
        dwell_q <= '0;
      end
    end
  end

  assign freq_o = freq_q;
  assign jam_o = jam_q;
  assign jam_step_o = jam_step_q;
  assign jammed_o = jammed_q;
  assign valid_clear_o = soft_rst_i;
  assign state_o = state_q;
  assign acq_index_o = acq_index_q;
  assign integ_o = integ_q;
  assign integ_sat_o = integ_sat_q;
  assign events_o = events_q;

  // an update that arrives while the previous one is still calculated is lost
  `CBM_ASSERT_NEVER(
      update_spacing,
      update_i.valid && wanted && (calc_q != CalcIdle) && !soft_rst_i && !preload_i && !time_load_i,
      clk_i, rst_ni)
  `CBM_ASSERT(latency_bound, calc_q != CalcIdle |-> latency_q < LatencyW'(DpllLatency), clk_i,
              rst_ni)
  `CBM_ASSERT(jam_once, jam_q |=> !jam_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(freq_known, freq_q, clk_i, rst_ni)
  `CBM_COVER(integ_clipped, apply && integ_clip_q, clk_i, rst_ni)
  `CBM_COVER(holdover_entered, events_q.holdover_enter, clk_i, rst_ni)

endmodule
