module cbm_regs
  import cbm_pkg::*;
  import cbm_regs_map_pkg::*;
  import cbm_nco_pkg::PhaseErrW;
#(
    parameter int unsigned NumInputs   = 2,
    parameter int unsigned NumChannels = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [ApbDataW/8-1:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output chz_cfg_t chz_cfg_o[NumInputs],
    output chan_cfg_t chan_cfg_o[NumChannels],
    output sel_cfg_t sel_cfg_o,
    output dpll_cfg_t dpll_cfg_o,
    output nco_cfg_t nco_cfg_o,
    input logic epoch_tick_i,

    output logic [NumInputs-1:0] chz_reset_o,
    output logic [NumChannels-1:0] chan_reset_o,
    output logic [NumChannels-1:0] chan_retune_o,
    output logic dpll_reset_o,
    output logic time_load_o,
    output local_time_t time_load_value_o,
    output logic integ_preload_o,
    output logic [LoopIntegW-1:0] integ_preload_value_o,

    output ram_req_t chz_ram_req_o[NumInputs],
    input  ram_rsp_t chz_ram_rsp_i[NumInputs],
    output ram_req_t mf_ram_req_o,
    input  ram_rsp_t mf_ram_rsp_i,

    input chz_events_t chz_events_i[NumInputs],
    input chan_events_t chan_events_i[NumChannels],
    input demod_events_t demod_events_i[NumChannels],
    input time_events_t time_events_i,
    input logic record_drop_i,

    input loop_state_e loop_state_i,
    input logic ref_valid_i,
    input channel_t ref_channel_i,
    input logic time_valid_i,
    input logic [NumChannels-1:0] car_lock_i,
    input logic [NumChannels-1:0] sym_lock_i,
    input logic [NumChannels-1:0] frame_lock_i,
    input local_time_t local_time_i,
    input frame_t frame_i,
    input logic [FreqW-1:0] freq_word_i,
    input logic [LoopIntegW-1:0] integ_i,
    input logic [NumChannels-1:0] polarity_i,
    input logic signed [PhaseErrW-1:0] buildout_i,
    input logic [NumChannels-1:0] eligible_i,
    input logic [$clog2(AcqSteps)-1:0] acq_index_i,
    input logic integ_sat_i,
    input logic [IncW-1:0] increment_i,
    input logic [EpochCountW-1:0] epoch_count_i,
    input logic [JamCountW-1:0] jam_count_i,
    input logic time_loaded_i,

    output logic irq_o
);

  `include "cbm_assert.svh"

  localparam int unsigned MfTarget = NumInputs;
  localparam int unsigned TargetW = $clog2(NumInputs + 1);
  localparam int unsigned ChzCountW = 32;

  // address fields
  logic [7:0] offset;
  logic [6:0] window_offset;
  logic [InputW-1:0] chz_index;
  channel_t chan_index;
  logic [4:0] mf_tap;
  logic [InputW-1:0] coef_input;
  logic [ProtoTapW-1:0] coef_tap;

  assign offset = {paddr_i[7:2], 2'b00};
  assign window_offset = {paddr_i[6:2], 2'b00};
  assign chz_index = paddr_i[7];
  assign chan_index = paddr_i[9:7];
  assign mf_tap = paddr_i[6:2];
  assign coef_input = paddr_i[11];
  assign coef_tap = paddr_i[10:2];

  logic win_global;
  logic win_chz;
  logic win_chan;
  logic win_sel;
  logic win_dpll;
  logic win_nco;
  logic win_rec;
  logic win_mf;
  logic win_coef;
  logic win_ram;

  assign win_global = (paddr_i[15:8] == 8'h00);
  assign win_chz = (paddr_i[15:8] == 8'h01);
  assign win_chan = (paddr_i[15:10] == 6'b0000_01);
  assign win_sel = (paddr_i[15:8] == 8'h08);
  assign win_dpll = (paddr_i[15:8] == 8'h09);
  assign win_nco = (paddr_i[15:8] == 8'h0A);
  assign win_rec = (paddr_i[15:8] == 8'h0B);
  assign win_mf = (paddr_i[15:10] == 6'b0010_00);
  assign win_coef = (paddr_i[15:12] == 4'b0100);
  assign win_ram = win_mf || win_coef;

  // register state
  chz_cfg_t chz_cfg_q[NumInputs];
  chz_cfg_t chz_cfg_d[NumInputs];
  logic chz_overrange_q[NumInputs];
  logic chz_overrange_d[NumInputs];
  logic [ChzStages-1:0] chz_saturation_q[NumInputs];
  logic [ChzStages-1:0] chz_saturation_d[NumInputs];
  logic [ChzStages-1:0] chz_overflow_q[NumInputs];
  logic [ChzStages-1:0] chz_overflow_d[NumInputs];
  logic [ChzCountW-1:0] chz_invalid_count[NumInputs];
  logic [ChzCountW-1:0] chz_overrange_count[NumInputs];
  logic [NumInputs-1:0] chz_invalid_clear;
  logic [NumInputs-1:0] chz_overrange_clear;

  logic [NumChannels-1:0] chan_enable_q;
  logic [NumChannels-1:0] chan_enable_d;
  chan_cfg_t chan_shadow_q[NumChannels];
  chan_cfg_t chan_shadow_d[NumChannels];
  chan_cfg_t chan_active_q[NumChannels];
  chan_cfg_t chan_active_d[NumChannels];
  logic [CounterW-1:0] chan_count[NumChannels][ChanCounters];
  logic [ChanCounters-1:0] chan_count_clear[NumChannels];
  logic [ChanCounters-1:0] chan_count_inc[NumChannels];
  demod_events_t chan_flags_q[NumChannels];
  demod_events_t chan_flags_d[NumChannels];

  sel_cfg_t sel_shadow_q;
  sel_cfg_t sel_shadow_d;
  sel_cfg_t sel_active_q;
  sel_cfg_t sel_active_d;
  dpll_cfg_t dpll_shadow_q;
  dpll_cfg_t dpll_shadow_d;
  dpll_cfg_t dpll_active_q;
  dpll_cfg_t dpll_active_d;
  nco_cfg_t nco_shadow_q;
  nco_cfg_t nco_shadow_d;
  nco_cfg_t nco_active_q;
  nco_cfg_t nco_active_d;

  logic commit_armed_q;
  logic commit_armed_d;
  logic commit_now_q;
  logic commit_now_d;
  logic commit;
  logic cfg_view_q;
  logic cfg_view_d;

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
  logic [NumChannels-1:0] chan_retune_q;
  logic [NumChannels-1:0] chan_retune_d;
  logic dpll_reset_q;
  logic dpll_reset_d;

  local_time_t time_snap_q;
  local_time_t time_snap_d;
  logic [31:0] freq_hi_q;
  logic [31:0] freq_hi_d;
  logic [31:0] integ_hi_q;
  logic [31:0] integ_hi_d;
  logic [31:0] buildout_hi_q;
  logic [31:0] buildout_hi_d;
  logic [31:0] increment_hi_q;
  logic [31:0] increment_hi_d;
  local_time_t load_value_q;
  local_time_t load_value_d;
  logic time_load_q;
  logic time_load_d;
  logic [LoopIntegW-1:0] preload_value_q;
  logic [LoopIntegW-1:0] preload_value_d;
  logic integ_preload_q;
  logic integ_preload_d;

  logic [CounterW-1:0] drop_count;
  logic drop_clear;

  // apb and ram access state
  logic ready_q;
  logic ready_d;
  logic error_q;
  logic error_d;
  logic [31:0] rdata_q;
  logic [31:0] rdata_d;
  logic ram_busy_q;
  logic ram_busy_d;
  logic ram_we_q;
  logic ram_we_d;
  logic [RamAddrW-1:0] ram_addr_q;
  logic [RamAddrW-1:0] ram_addr_d;
  logic [31:0] ram_wdata_q;
  logic [31:0] ram_wdata_d;
  logic [TargetW-1:0] ram_target_q;
  logic [TargetW-1:0] ram_target_d;
  ram_rsp_t ram_rsp;

  // decode
  access_e access;
  logic present;
  logic [31:0] read_value;
  logic [TargetW-1:0] ram_target;
  logic [RamAddrW-1:0] ram_addr;
  logic decode_error;
  logic setup;
  logic reg_write;
  logic reg_read;
  logic [31:0] set_bits;

  // an access phase with no decode behind it began while the block was in reset, so it is
  // decoded late instead of hanging the bus
  assign setup = psel_i && (!penable_i || (!ready_q && !ram_busy_q));
  assign set_bits = pwdata_i & strobe_mask(pstrb_i);

  always_comb begin
    access = AccNone;
    present = 1'b1;
    read_value = '0;
    ram_target = '0;
    ram_addr = '0;

    if (win_global) begin
      unique case (offset)
        RegId: begin
          access = AccRo;
          read_value = BlockId;
        end
        RegBuild: begin
          access = AccRo;
          read_value[3:0] = 4'(NumInputs);
          read_value[11:8] = 4'(NumChannels);
        end
        RegCommit: begin
          access = AccW1p;
          read_value[0] = commit_armed_q;
        end
        RegCfgView: begin
          access = AccRw;
          read_value[0] = cfg_view_q;
        end
        RegSoftReset: access = AccW1p;
        RegIntStatus: begin
          access = AccW1c;
          read_value = int_status_q;
        end
        RegIntEnable: begin
          access = AccRw;
          read_value = int_enable_q;
        end
        RegStatus: begin
          access = AccRo;
          read_value[0] = time_valid_i;
          read_value[5:4] = loop_state_i;
          read_value[8] = ref_valid_i;
          read_value[14:12] = ref_channel_i;
        end
        RegFrame: begin
          access = AccRo;
          read_value = frame_i;
        end
        default: access = AccNone;
      endcase
    end else if (win_chz) begin
      unique case (window_offset)
        ChzCtrl: access = AccRw;
        ChzFlags: access = AccW1c;
        ChzInvalid, ChzOverrange: access = AccWc;
        default: access = AccNone;
      endcase
      present = (32'(chz_index) < NumInputs);
      for (int n = 0; n < NumInputs; n++) begin
        if (32'(chz_index) == n) begin
          unique case (window_offset)
            ChzCtrl: begin
              read_value[0] = chz_cfg_q[n].enable;
              read_value[1] = chz_cfg_q[n].dc_enable;
              read_value[12:8] = chz_cfg_q[n].dc_shift;
            end
            ChzFlags: begin
              read_value[0] = chz_overrange_q[n];
              read_value[8+:ChzStages] = chz_saturation_q[n];
              read_value[16+:ChzStages] = chz_overflow_q[n];
            end
            ChzInvalid: read_value = chz_invalid_count[n];
            ChzOverrange: read_value = chz_overrange_count[n];
            default: read_value = '0;
          endcase
        end
      end
    end else if (win_chan) begin
      access  = chan_access(window_offset);
      present = (32'(chan_index) < NumChannels);
      for (int c = 0; c < NumChannels; c++) begin
        if (32'(chan_index) == c) begin
          chan_cfg_t view;

          view = cfg_view_q ? chan_active_q[c] : chan_shadow_q[c];
          view.enable = chan_enable_q[c];
          if (window_offset == ChanStatus) begin
            read_value[0] = car_lock_i[c];
            read_value[1] = sym_lock_i[c];
            read_value[2] = frame_lock_i[c];
            read_value[3] = polarity_i[c];
          end else if (window_offset == ChanFlags) begin
            read_value[0] = chan_flags_q[c].mixer_saturation;
            read_value[1] = chan_flags_q[c].mf_saturation;
          end else if (access == AccWc) begin
            read_value[CounterW-1:0] = chan_count[c][window_offset[4:2]];
          end else begin
            read_value = chan_image(view, window_offset);
          end
        end
      end
    end else if (win_sel) begin
      access = sel_access(offset);
      unique case (offset)
        SelEligible: read_value[NumChannels-1:0] = eligible_i;
        SelBuildoutLo: read_value = buildout_i[31:0];
        SelBuildoutHi: read_value = buildout_hi_q;
        default: read_value = sel_image(cfg_view_q ? sel_active_q : sel_shadow_q, offset);
      endcase
    end else if (win_dpll) begin
      access = dpll_access(offset);
      unique case (offset)
        DpllFreqLo: read_value = freq_word_i[31:0];
        DpllFreqHi: read_value = freq_hi_q;
        DpllIntegLo: read_value = integ_i[31:0];
        DpllIntegHi: read_value = integ_hi_q;
        DpllPreloadLo: read_value = preload_value_q[31:0];
        DpllPreloadHi: read_value = preload_value_q[63:32];
        DpllPreload: read_value = '0;
        DpllStatus: begin
          read_value[1:0] = acq_index_i;
          read_value[8]   = integ_sat_i;
        end
        default: read_value = dpll_image(cfg_view_q ? dpll_active_q : dpll_shadow_q, offset);
      endcase
    end else if (win_nco) begin
      access = nco_access(offset);
      unique case (offset)
        NcoTimeNs: read_value[NsW-1:0] = local_time_i.ns;
        NcoIncrementLo: read_value = increment_i[31:0];
        NcoIncrementHi: read_value = increment_hi_q;
        NcoEpochCount: read_value = epoch_count_i;
        NcoJamCount: read_value[JamCountW-1:0] = jam_count_i;
        default: begin
          if (access == AccRo) begin
            read_value = time_image(time_snap_q, offset, NcoTimeNs);
          end else if (access == AccRw) begin
            read_value = time_image(load_value_q, offset, NcoLoadNs);
          end else if (access == AccSh) begin
            read_value = nco_image(cfg_view_q ? nco_active_q : nco_shadow_q, offset);
          end
        end
      endcase
    end else if (win_rec) begin
      if (offset == RecDrop) begin
        access = AccWc;
        read_value[CounterW-1:0] = drop_count;
      end
    end else if (win_mf) begin
      access = (32'(mf_tap) < MfUnique) ? AccRw : AccNone;
      present = (32'(chan_index) < NumChannels);
      ram_target = TargetW'(MfTarget);
      ram_addr = RamAddrW'({chan_index, mf_tap});
    end else if (win_coef) begin
      access = AccRw;
      present = (32'(coef_input) < NumInputs);
      ram_target = TargetW'(coef_input);
      ram_addr = RamAddrW'(coef_tap);
    end
  end

  // a coefficient RAM has no write mask, so only whole-word writes reach it
  assign decode_error = (access == AccNone) || (pwrite_i && (access == AccRo)) ||
      (pwrite_i && win_ram && (pstrb_i != '1));
  assign reg_write = setup && pwrite_i && !decode_error && present && !win_ram;
  assign reg_read = setup && !pwrite_i && !decode_error && present && !win_ram;

  // commit at the tick after arming, or the cycle after a commit-now write
  assign commit = commit_now_q || (commit_armed_q && epoch_tick_i);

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
    int_event[IntCommit] = commit;
    int_event[IntTimeLoad] = time_loaded_i;
    for (int n = 0; n < NumInputs; n++) begin
      int_event[IntChzBase+n] = |chz_events_i[n].saturation || |chz_events_i[n].overflow;
    end
    for (int c = 0; c < NumChannels; c++) begin
      int_event[IntLockBase+c] = chan_events_i[c].lock_loss || chan_events_i[c].frame_lock_loss;
      int_event[IntErrorBase+c] = chan_events_i[c].crc_error || chan_events_i[c].cycle_slip ||
          chan_events_i[c].request_overrun || chan_events_i[c].index_mismatch ||
          chan_events_i[c].outlier || demod_events_i[c].mixer_saturation ||
          demod_events_i[c].mf_saturation;
    end
  end

  // global registers
  always_comb begin
    commit_armed_d = commit_armed_q && !commit;
    commit_now_d = 1'b0;
    cfg_view_d = cfg_view_q;
    int_enable_d = int_enable_q;
    int_status_d = int_status_q;
    chz_reset_d = '0;
    chan_reset_d = '0;
    dpll_reset_d = 1'b0;

    if (reg_write && win_global) begin
      unique case (offset)
        RegCommit: begin
          commit_armed_d = commit_armed_d || set_bits[0];
          commit_now_d   = set_bits[1];
        end
        RegCfgView: cfg_view_d = pstrb_i[0] ? pwdata_i[0] : cfg_view_q;
        RegSoftReset: begin
          chz_reset_d  = set_bits[ResetChzBase+:NumInputs];
          chan_reset_d = set_bits[ResetChanBase+:NumChannels];
          dpll_reset_d = set_bits[ResetDpll];
        end
        RegIntStatus: int_status_d = int_status_q & ~set_bits;
        RegIntEnable: int_enable_d = merge(int_enable_q, pwdata_i, pstrb_i);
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
      image = merge(image, pwdata_i, pstrb_i);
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

  // channel registers
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      logic selected;

      selected = reg_write && win_chan && (32'(chan_index) == c);
      chan_enable_d[c] = chan_enable_q[c];
      chan_shadow_d[c] = chan_shadow_q[c];
      chan_active_d[c] = commit ? chan_shadow_q[c] : chan_active_q[c];
      chan_retune_d[c] = commit && ((chan_shadow_q[c].input_sel != chan_active_q[c].input_sel) ||
                                    (chan_shadow_q[c].bin != chan_active_q[c].bin) ||
                                    (chan_shadow_q[c].tune != chan_active_q[c].tune));

      if (selected && window_offset == ChanCtrl && pstrb_i[0]) begin
        chan_enable_d[c] = pwdata_i[0];
      end
      if (selected && chan_access(window_offset) == AccSh) begin
        chan_shadow_d[c] = chan_update(
          chan_shadow_q[c],
          window_offset,
          merge(
            chan_image(chan_shadow_q[c], window_offset), pwdata_i, pstrb_i)
        );
      end

      // sticky saturation flags
      chan_flags_d[c] = chan_flags_q[c];
      if (selected && window_offset == ChanFlags) begin
        chan_flags_d[c].mixer_saturation = chan_flags_q[c].mixer_saturation && !set_bits[0];
        chan_flags_d[c].mf_saturation = chan_flags_q[c].mf_saturation && !set_bits[1];
      end
      chan_flags_d[c].mixer_saturation = chan_flags_d[c].mixer_saturation ||
          demod_events_i[c].mixer_saturation;
      chan_flags_d[c].mf_saturation = chan_flags_d[c].mf_saturation ||
          demod_events_i[c].mf_saturation;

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

  // selector, loop and time registers
  always_comb begin
    sel_shadow_d = sel_shadow_q;
    dpll_shadow_d = dpll_shadow_q;
    nco_shadow_d = nco_shadow_q;
    sel_active_d = commit ? sel_shadow_q : sel_active_q;
    dpll_active_d = commit ? dpll_shadow_q : dpll_active_q;
    nco_active_d = commit ? nco_shadow_q : nco_active_q;
    preload_value_d = preload_value_q;
    load_value_d = load_value_q;
    integ_preload_d = 1'b0;
    time_load_d = 1'b0;
    time_snap_d = time_snap_q;
    freq_hi_d = freq_hi_q;
    integ_hi_d = integ_hi_q;
    buildout_hi_d = buildout_hi_q;
    increment_hi_d = increment_hi_q;
    drop_clear = reg_write && win_rec && (offset == RecDrop);

    if (reg_write && win_sel) begin
      sel_shadow_d = sel_update(sel_shadow_q, offset,
                                merge(sel_image(sel_shadow_q, offset), pwdata_i, pstrb_i));
    end

    if (reg_write && win_dpll) begin
      unique case (offset)
        DpllPreloadLo: preload_value_d[31:0] = merge(preload_value_q[31:0], pwdata_i, pstrb_i);
        DpllPreloadHi: preload_value_d[63:32] = merge(preload_value_q[63:32], pwdata_i, pstrb_i);
        DpllPreload:   integ_preload_d = set_bits[0];
        default: begin
          dpll_shadow_d = dpll_update(dpll_shadow_q, offset,
                                      merge(dpll_image(dpll_shadow_q, offset), pwdata_i, pstrb_i));
        end
      endcase
    end

    if (reg_write && win_nco) begin
      if (offset == NcoLoad) begin
        time_load_d = set_bits[0];
      end else if (nco_access(offset) == AccRw) begin
        load_value_d = time_update(
          load_value_q,
          offset,
          NcoLoadNs,
          merge(
            time_image(load_value_q, offset, NcoLoadNs), pwdata_i, pstrb_i)
        );
      end else begin
        nco_shadow_d = nco_update(nco_shadow_q, offset,
                                  merge(nco_image(nco_shadow_q, offset), pwdata_i, pstrb_i));
      end
    end

    // reading the low word latches the rest of a wide value
    if (reg_read && win_nco && offset == NcoTimeNs) begin
      time_snap_d = local_time_i;
    end
    if (reg_read && win_dpll && offset == DpllFreqLo) begin
      freq_hi_d = 32'(signed'(freq_word_i[FreqW-1:32]));
    end
    if (reg_read && win_dpll && offset == DpllIntegLo) begin
      integ_hi_d = integ_i[63:32];
    end
    if (reg_read && win_sel && offset == SelBuildoutLo) begin
      buildout_hi_d = 32'(signed'(buildout_i[PhaseErrW-1:32]));
    end
    if (reg_read && win_nco && offset == NcoIncrementLo) begin
      increment_hi_d = 32'(increment_i[IncW-1:32]);
    end
  end

  // apb response and ram request
  always_comb begin
    ram_rsp = '0;
    for (int n = 0; n < NumInputs; n++) begin
      if (32'(ram_target_q) == n) begin
        ram_rsp = chz_ram_rsp_i[n];
      end
    end
    if (32'(ram_target_q) == MfTarget) begin
      ram_rsp = mf_ram_rsp_i;
    end
  end

  always_comb begin
    ready_d = ready_q;
    error_d = error_q;
    rdata_d = rdata_q;
    ram_busy_d = ram_busy_q;
    ram_we_d = ram_we_q;
    ram_addr_d = ram_addr_q;
    ram_wdata_d = ram_wdata_q;
    ram_target_d = ram_target_q;

    if (setup) begin
      if (win_ram && present && !decode_error) begin
        ram_busy_d = 1'b1;
        ram_we_d = pwrite_i;
        ram_addr_d = ram_addr;
        ram_wdata_d = pwdata_i;
        ram_target_d = ram_target;
      end else begin
        ready_d = 1'b1;
        error_d = decode_error;
        rdata_d = (!pwrite_i && !decode_error && present) ? read_value : '0;
      end
    end

    if (ram_busy_q && ram_rsp.ack) begin
      ram_busy_d = 1'b0;
      ready_d = 1'b1;
      error_d = ram_rsp.err;
      rdata_d = (ram_we_q || ram_rsp.err) ? '0 : ram_rsp.rdata;
    end

    if (psel_i && penable_i && ready_q) begin
      ready_d = 1'b0;
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      ram_busy_q <= 1'b0;
      ram_we_q <= 1'b0;
      ram_addr_q <= '0;
      ram_wdata_q <= '0;
      ram_target_q <= '0;
      commit_armed_q <= 1'b0;
      commit_now_q <= 1'b0;
      cfg_view_q <= 1'b0;
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q <= 1'b0;
      chz_reset_q <= '0;
      chan_reset_q <= '0;
      chan_retune_q <= '0;
      dpll_reset_q <= 1'b0;
      chan_enable_q <= '0;
      for (int n = 0; n < NumInputs; n++) begin
        chz_cfg_q[n] <= ChzCfgReset;
        chz_overrange_q[n] <= 1'b0;
        chz_saturation_q[n] <= '0;
        chz_overflow_q[n] <= '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        chan_shadow_q[c] <= ChanCfgReset;
        chan_active_q[c] <= ChanCfgReset;
        chan_flags_q[c] <= '0;
      end
      sel_shadow_q <= SelCfgReset;
      sel_active_q <= SelCfgReset;
      dpll_shadow_q <= DpllCfgReset;
      dpll_active_q <= DpllCfgReset;
      nco_shadow_q <= NcoCfgReset;
      nco_active_q <= NcoCfgReset;
      time_snap_q <= '0;
      freq_hi_q <= '0;
      integ_hi_q <= '0;
      buildout_hi_q <= '0;
      increment_hi_q <= '0;
      load_value_q <= '0;
      time_load_q <= 1'b0;
      preload_value_q <= '0;
      integ_preload_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
      error_q <= error_d;
      rdata_q <= rdata_d;
      ram_busy_q <= ram_busy_d;
      ram_we_q <= ram_we_d;
      ram_addr_q <= ram_addr_d;
      ram_wdata_q <= ram_wdata_d;
      ram_target_q <= ram_target_d;
      commit_armed_q <= commit_armed_d;
      commit_now_q <= commit_now_d;
      cfg_view_q <= cfg_view_d;
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      irq_q <= |(int_status_q & int_enable_q);
      chz_reset_q <= chz_reset_d;
      chan_reset_q <= chan_reset_d;
      chan_retune_q <= chan_retune_d;
      dpll_reset_q <= dpll_reset_d;
      chan_enable_q <= chan_enable_d;
      chz_cfg_q <= chz_cfg_d;
      chz_overrange_q <= chz_overrange_d;
      chz_saturation_q <= chz_saturation_d;
      chz_overflow_q <= chz_overflow_d;
      chan_shadow_q <= chan_shadow_d;
      chan_active_q <= chan_active_d;
      chan_flags_q <= chan_flags_d;
      sel_shadow_q <= sel_shadow_d;
      sel_active_q <= sel_active_d;
      dpll_shadow_q <= dpll_shadow_d;
      dpll_active_q <= dpll_active_d;
      nco_shadow_q <= nco_shadow_d;
      nco_active_q <= nco_active_d;
      time_snap_q <= time_snap_d;
      freq_hi_q <= freq_hi_d;
      integ_hi_q <= integ_hi_d;
      buildout_hi_q <= buildout_hi_d;
      increment_hi_q <= increment_hi_d;
      load_value_q <= load_value_d;
      time_load_q <= time_load_d;
      preload_value_q <= preload_value_d;
      integ_preload_q <= integ_preload_d;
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
        .count_o(chz_invalid_count[n])
    );

    cbm_regs_counter #(
        .Width(ChzCountW)
    ) u_overrange (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (chz_events_i[n].overrange),
        .clear_i(chz_overrange_clear[n]),
        .count_o(chz_overrange_count[n])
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
          .count_o(chan_count[c][k])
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
      .count_o(drop_count)
  );

  // outputs
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg_o[c] = chan_active_q[c];
      chan_cfg_o[c].enable = chan_enable_q[c];
    end
    for (int n = 0; n < NumInputs; n++) begin
      chz_ram_req_o[n].req = ram_busy_q && (32'(ram_target_q) == n);
      chz_ram_req_o[n].we = ram_we_q;
      chz_ram_req_o[n].addr = ram_addr_q;
      chz_ram_req_o[n].wdata = ram_wdata_q;
    end
    mf_ram_req_o.req = ram_busy_q && (32'(ram_target_q) == MfTarget);
    mf_ram_req_o.we = ram_we_q;
    mf_ram_req_o.addr = ram_addr_q;
    mf_ram_req_o.wdata = ram_wdata_q;
  end

  assign chz_cfg_o = chz_cfg_q;
  assign sel_cfg_o = sel_active_q;
  assign dpll_cfg_o = dpll_active_q;
  assign nco_cfg_o = nco_active_q;
  assign chz_reset_o = chz_reset_q;
  assign chan_reset_o = chan_reset_q;
  assign chan_retune_o = chan_retune_q;
  assign dpll_reset_o = dpll_reset_q;
  assign time_load_o = time_load_q;
  assign time_load_value_o = load_value_q;
  assign integ_preload_o = integ_preload_q;
  assign integ_preload_value_o = preload_value_q;
  assign irq_o = irq_q;
  assign prdata_o = rdata_q;
  assign pready_o = ready_q;
  assign pslverr_o = error_q;

  // protection is ignored and accesses are word aligned
  logic unused_bus;
  assign unused_bus = ^{pprot_i, paddr_i[1:0]};

  // assertions
  `CBM_ASSERT_NEVER(a_ready_outside_access, pready_o && !(psel_i && penable_i), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_setup_while_busy, setup && (ready_q || ram_busy_q), clk_i, rst_ni)
  `CBM_ASSERT(a_ram_hold, ram_busy_q && !ram_rsp.ack |=> ram_busy_q && $stable(ram_addr_q), clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_mf_ack_unrequested, mf_ram_rsp_i.ack && !mf_ram_req_o.req, clk_i, rst_ni)
  `CBM_ASSERT(a_retune_after_commit, |chan_retune_q |-> $past(commit), clk_i, rst_ni)
  `CBM_ASSERT(a_event_sets_status, |int_event |=> ((int_status_q & $past(int_event)) == $past
                                   (int_event)), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ready_known, pready_o, clk_i, rst_ni)
  `CBM_COVER(c_commit_tick, commit_armed_q && epoch_tick_i, clk_i, rst_ni)
  `CBM_COVER(c_shadow_write_on_commit,
             commit && reg_write && (win_chan || win_sel || win_dpll || win_nco), clk_i, rst_ni)
  `CBM_COVER(c_clear_meets_event, reg_write && win_global && offset == RegIntStatus && |int_event,
             clk_i, rst_ni)

  for (genvar n = 0; n < NumInputs; n++) begin : g_chz_ack
    `CBM_ASSERT_NEVER(a_chz_ack_unrequested, chz_ram_rsp_i[n].ack && !chz_ram_req_o[n].req, clk_i,
                      rst_ni)
  end

endmodule
