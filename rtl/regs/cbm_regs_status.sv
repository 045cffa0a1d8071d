module cbm_regs_status
  import cbm_pkg::*;
  import cbm_regs_map_pkg::*;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 8,
    parameter int unsigned ChzCountW   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input reg_access_t access_i,
    input logic commit_i,

    input chz_events_t chz_events_i[NumInputs],
    input chan_events_t chan_events_i[NumChannels],
    input demod_events_t demod_events_i[NumChannels],
    input time_events_t time_events_i,
    input logic record_drop_i,
    input logic time_loaded_i,
    input logic tx_saturation_i,

    output chz_cfg_t chz_cfg_o[NumInputs],
    output logic [NumInputs-1:0] chz_reset_o,
    output logic [NumChannels-1:0] chan_reset_o,
    output logic [NumChannels-1:0] eq_clear_o,
    output logic dpll_reset_o,
    output logic tx_reset_o,
    output logic irq_o,

    output logic [31:0] int_status_o,
    output logic [31:0] int_enable_o,
    output logic chz_overrange_o[NumInputs],
    output logic [ChzStages-1:0] chz_saturation_o[NumInputs],
    output logic [ChzStages-1:0] chz_overflow_o[NumInputs],
    output logic [ChzCountW-1:0] chz_invalid_count_o[NumInputs],
    output logic [ChzCountW-1:0] chz_overrange_count_o[NumInputs],
    output demod_events_t chan_flags_o[NumChannels],
    output logic [CounterW-1:0] chan_count_o[NumChannels][ChanCounters],
    output logic [CounterW-1:0] drop_count_o,
    output logic tx_saturation_o
);

  `include "cbm_assert.svh"

  // decoded access
  logic reg_write;
  logic win_global;
  logic win_chz;
  logic win_chan;
  logic win_rec;
  logic win_tx;
  logic [7:0] offset;
  logic [6:0] window_offset;
  logic [InputW-1:0] chz_index;
  channel_t chan_index;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [31:0] set_bits;

  assign reg_write = access_i.write;
  assign win_global = access_i.win_global;
  assign win_chz = access_i.win_chz;
  assign win_chan = access_i.win_chan;
  assign win_rec = access_i.win_rec;
  assign win_tx = access_i.win_tx;
  assign offset = access_i.offset;
  assign window_offset = access_i.window_offset;
  assign chz_index = access_i.chz_index;
  assign chan_index = access_i.chan_index;
  assign wdata = access_i.wdata;
  assign strb = access_i.strb;
  assign set_bits = access_i.set_bits;

  // register state
  chz_cfg_t chz_cfg_q[NumInputs];
  chz_cfg_t chz_cfg_d[NumInputs];
  logic chz_overrange_q[NumInputs];
  logic chz_overrange_d[NumInputs];
  logic [ChzStages-1:0] chz_saturation_q[NumInputs];
  logic [ChzStages-1:0] chz_saturation_d[NumInputs];
  logic [ChzStages-1:0] chz_overflow_q[NumInputs];
  logic [ChzStages-1:0] chz_overflow_d[NumInputs];
  logic [NumInputs-1:0] chz_invalid_clear;
  logic [NumInputs-1:0] chz_overrange_clear;

  logic [ChanCounters-1:0] chan_count_clear[NumChannels];
  logic [ChanCounters-1:0] chan_count_inc[NumChannels];
  demod_events_t chan_flags_q[NumChannels];
  demod_events_t chan_flags_d[NumChannels];

  logic [31:0] int_status_q;
  logic [31:0] int_status_d;
  logic [31:0] int_enable_q;
  logic [31:0] int_enable_d;
  logic [31:0] int_event;
  logic irq_q;

  logic [NumInputs-1:0] chz_reset_q;
  logic [NumInputs-1:0] chz_reset_d;
  logic [NumChannels-1:0] chan_reset_q;
  logic [NumChannels-1:0] chan_reset_d;
  logic [NumChannels-1:0] eq_clear_q;
  logic [NumChannels-1:0] eq_clear_d;
  logic dpll_reset_q;
  logic dpll_reset_d;
  logic tx_reset_q;
  logic tx_reset_d;
  logic tx_saturation_q;
  logic tx_saturation_d;

  logic drop_clear;

  // interrupt sources
  always_comb begin
    int_event = '0;
    int_event[IntRefSwitch] = time_events_i.ref_switch;
    int_event[IntRefLost] = time_events_i.ref_lost;
    int_event[IntHoldover] = time_events_i.holdover_enter;
    int_event[IntJam] = time_events_i.jam;
    int_event[IntIntegSat] = time_events_i.integ_saturation;
    int_event[IntTimeValid] = time_events_i.time_valid_set;
    int_event[IntRecordDrop] = record_drop_i;
    int_event[IntCommit] = commit_i;
    int_event[IntTimeLoad] = time_loaded_i;
    int_event[IntTxSaturation] = tx_saturation_i;
    for (int n = 0; n < NumInputs; n++) begin
      int_event[IntChzBase+n] = |chz_events_i[n].saturation || |chz_events_i[n].overflow;
    end
    for (int c = 0; c < NumChannels; c++) begin
      int_event[IntLockBase+c] = chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss;
      int_event[IntErrorBase+c] = chan_events_i[c].crc_error || chan_events_i[c].cycle_slip ||
          chan_events_i[c].request_overrun || chan_events_i[c].index_mismatch ||
          chan_events_i[c].outlier || demod_events_i[c].mixer_saturation ||
          demod_events_i[c].mf_saturation || demod_events_i[c].eq_saturation ||
          demod_events_i[c].eq_limit;
    end
  end

  // interrupt and soft reset registers
  always_comb begin
    int_enable_d = int_enable_q;
    int_status_d = int_status_q;
    chz_reset_d  = '0;
    chan_reset_d = '0;
    dpll_reset_d = 1'b0;
    tx_reset_d   = 1'b0;

    if (reg_write && win_global) begin
      unique case (offset)
        RegSoftReset: begin
          chz_reset_d  = set_bits[ResetChzBase+:NumInputs];
          chan_reset_d = set_bits[ResetChanBase+:NumChannels];
          dpll_reset_d = set_bits[ResetDpll];
          tx_reset_d   = set_bits[ResetTx];
        end
        RegIntStatus: int_status_d = int_status_q & ~set_bits;
        RegIntEnable: int_enable_d = merge(int_enable_q, wdata, strb);
        default: ;
      endcase
    end

    // an event in the cycle of its clear keeps the bit set
    int_status_d = int_status_d | int_event;
  end

  // channelizer registers
  always_comb begin
    for (int n = 0; n < NumInputs; n++) begin
      logic [31:0] image;
      logic selected;

      selected = reg_write && win_chz && (32'(chz_index) == n);
      image = '0;
      image[0] = chz_cfg_q[n].enable;
      image[1] = chz_cfg_q[n].dc_enable;
      image[12:8] = chz_cfg_q[n].dc_shift;
      image = merge(image, wdata, strb);
      chz_cfg_d[n] = chz_cfg_q[n];
      chz_overrange_d[n] = chz_overrange_q[n];
      chz_saturation_d[n] = chz_saturation_q[n];
      chz_overflow_d[n] = chz_overflow_q[n];
      chz_invalid_clear[n] = selected && (window_offset == ChzInvalid);
      chz_overrange_clear[n] = selected && (window_offset == ChzOverrange);

      if (selected && window_offset == ChzCtrl) begin
        chz_cfg_d[n].enable = image[0];
        chz_cfg_d[n].dc_enable = image[1];
        chz_cfg_d[n].dc_shift = image[12:8];
      end

      if (selected && window_offset == ChzFlags) begin
        chz_overrange_d[n]  = chz_overrange_q[n] && !set_bits[0];
        chz_saturation_d[n] = chz_saturation_q[n] & ~set_bits[8+:ChzStages];
        chz_overflow_d[n]   = chz_overflow_q[n] & ~set_bits[16+:ChzStages];
      end

      chz_overrange_d[n]  = chz_overrange_d[n] || chz_events_i[n].overrange;
      chz_saturation_d[n] = chz_saturation_d[n] | chz_events_i[n].saturation;
      chz_overflow_d[n]   = chz_overflow_d[n] | chz_events_i[n].overflow;
    end
  end

  // channel flags and counter strobes
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic selected;

      selected = reg_write && win_chan && (32'(chan_index) == c);

      // sticky saturation flags
      chan_flags_d[c] = chan_flags_q[c];
      if (selected && window_offset == ChanFlags) begin
        chan_flags_d[c].mixer_saturation = chan_flags_q[c].mixer_saturation &&
            !set_bits[FlagMixerSat];
        chan_flags_d[c].mf_saturation = chan_flags_q[c].mf_saturation && !set_bits[FlagMfSat];
        chan_flags_d[c].eq_saturation = chan_flags_q[c].eq_saturation && !set_bits[FlagEqSat];
        chan_flags_d[c].eq_limit = chan_flags_q[c].eq_limit && !set_bits[FlagEqLimit];
      end
      chan_flags_d[c].mixer_saturation = chan_flags_d[c].mixer_saturation ||
          demod_events_i[c].mixer_saturation;
      chan_flags_d[c].mf_saturation = chan_flags_d[c].mf_saturation ||
          demod_events_i[c].mf_saturation;
      chan_flags_d[c].eq_saturation = chan_flags_d[c].eq_saturation ||
          demod_events_i[c].eq_saturation;
      chan_flags_d[c].eq_limit = chan_flags_d[c].eq_limit || demod_events_i[c].eq_limit;

      eq_clear_d[c] = selected && (window_offset == ChanEqClear) && set_bits[0];

      for (int k = 0; k < ChanCounters; k++) begin
        chan_count_clear[c][k] = selected && (window_offset == ChanCountBase + 7'(4 * k));
      end
      chan_count_inc[c][CntCrcError] = chan_events_i[c].crc_error;
      chan_count_inc[c][CntCycleSlip] = chan_events_i[c].cycle_slip;
      chan_count_inc[c][CntLockLoss] = chan_events_i[c].lock_loss;
      chan_count_inc[c][CntSyncMiss] = chan_events_i[c].sync_miss;
      chan_count_inc[c][CntFrameLockLoss] = chan_events_i[c].frame_lock_loss;
      chan_count_inc[c][CntRequestOverrun] = chan_events_i[c].request_overrun;
      chan_count_inc[c][CntIndexMismatch] = chan_events_i[c].index_mismatch;
      chan_count_inc[c][CntOutlier] = chan_events_i[c].outlier;
    end
  end

  assign drop_clear = reg_write && win_rec && (offset == RecDrop);

  // sticky transmit saturation
  always_comb begin
    tx_saturation_d = tx_saturation_q;
    if (reg_write && win_tx && offset == TxFlags) begin
      tx_saturation_d = tx_saturation_q && !set_bits[0];
    end
    tx_saturation_d = tx_saturation_d || tx_saturation_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q <= 1'b0;
      chz_reset_q <= '0;
      chan_reset_q <= '0;
      eq_clear_q <= '0;
      dpll_reset_q <= 1'b0;
      tx_reset_q <= 1'b0;
      tx_saturation_q <= 1'b0;
      for (int n = 0; n < NumInputs; n++) begin
        chz_cfg_q[n] <= ChzCfgReset;
        chz_overrange_q[n] <= 1'b0;
        chz_saturation_q[n] <= '0;
        chz_overflow_q[n] <= '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        chan_flags_q[c] <= '0;
      end
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q <= |(int_status_q & int_enable_q);
      chz_reset_q <= chz_reset_d;
      chan_reset_q <= chan_reset_d;
      eq_clear_q <= eq_clear_d;
      dpll_reset_q <= dpll_reset_d;
      tx_reset_q <= tx_reset_d;
      tx_saturation_q <= tx_saturation_d;
      chz_cfg_q <= chz_cfg_d;
      chz_overrange_q <= chz_overrange_d;
      chz_saturation_q <= chz_saturation_d;
      chz_overflow_q <= chz_overflow_d;
      chan_flags_q <= chan_flags_d;
    end
  end

  // counters
  for (genvar n = 0; n < NumInputs; n++) begin : g_chz_count
    cbm_regs_counter #(
        .Width(ChzCountW)
    ) u_invalid (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (chz_events_i[n].sample_invalid),
        .clear_i(chz_invalid_clear[n]),
        .count_o(chz_invalid_count_o[n])
    );

    cbm_regs_counter #(
        .Width(ChzCountW)
    ) u_overrange (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (chz_events_i[n].overrange),
        .clear_i(chz_overrange_clear[n]),
        .count_o(chz_overrange_count_o[n])
    );
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan_count
    for (genvar k = 0; k < ChanCounters; k++) begin : g_event
      cbm_regs_counter #(
          .Width(CounterW)
      ) u_count (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .inc_i  (chan_count_inc[c][k]),
          .clear_i(chan_count_clear[c][k]),
          .count_o(chan_count_o[c][k])
      );
    end
  end

  cbm_regs_counter #(
      .Width(CounterW)
  ) u_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (record_drop_i),
      .clear_i(drop_clear),
      .count_o(drop_count_o)
  );

  // outputs
  assign chz_cfg_o = chz_cfg_q;
  assign chz_reset_o = chz_reset_q;
  assign chan_reset_o = chan_reset_q;
  assign eq_clear_o = eq_clear_q;
  assign dpll_reset_o = dpll_reset_q;
  assign tx_reset_o = tx_reset_q;
  assign tx_saturation_o = tx_saturation_q;
  assign irq_o = irq_q;
  assign int_status_o = int_status_q;
  assign int_enable_o = int_enable_q;
  assign chz_overrange_o = chz_overrange_q;
  assign chz_saturation_o = chz_saturation_q;
  assign chz_overflow_o = chz_overflow_q;
  assign chan_flags_o = chan_flags_q;

  // the other groups own the rest of the access
  logic unused_access;
  assign unused_access = ^{access_i.read, access_i.win_sel, access_i.win_dpll, access_i.win_nco};

  // assertions
  `CBM_ASSERT(a_event_sets_status, |int_event |=> ((int_status_q & $past(int_event)) == $past
                                   (int_event)), clk_i, rst_ni)
  `CBM_ASSERT(a_irq_follows_status, irq_q |-> $past(|(int_status_q & int_enable_q)), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `CBM_ASSERT(a_tx_saturation_sticky, tx_saturation_i |=> tx_saturation_q, clk_i, rst_ni)
  `CBM_ASSERT(a_eq_clear_pulse, |eq_clear_q |-> $past(reg_write && win_chan), clk_i, rst_ni)
  `CBM_COVER(c_clear_meets_event, reg_write && win_global && offset == RegIntStatus && |int_event,
             clk_i, rst_ni)

endmodule
