package cbm_regs_map_pkg;

  import cbm_pkg::*;

  typedef enum logic [2:0] {
    AccNone = 3'd0,
    AccRw   = 3'd1,
    AccSh   = 3'd2,
    AccRo   = 3'd3,
    AccW1c  = 3'd4,
    AccWc   = 3'd5,
    AccW1p  = 3'd6
  } access_e;

  localparam logic [31:0] BlockId = 32'h4342_4D01;

  // a decoded register access, as the register groups see it
  typedef struct packed {
    logic write;
    logic read;
    logic win_global;
    logic win_chz;
    logic win_chan;
    logic win_sel;
    logic win_dpll;
    logic win_nco;
    logic win_rec;
    logic win_tx;
    logic [7:0] offset;
    logic [6:0] window_offset;
    logic [InputW-1:0] chz_index;
    channel_t chan_index;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [31:0] set_bits;
  } reg_access_t;

  // global window
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegBuild = 8'h04;
  localparam logic [7:0] RegCommit = 8'h08;
  localparam logic [7:0] RegCfgView = 8'h0C;
  localparam logic [7:0] RegSoftReset = 8'h10;
  localparam logic [7:0] RegIntStatus = 8'h14;
  localparam logic [7:0] RegIntEnable = 8'h18;
  localparam logic [7:0] RegStatus = 8'h1C;
  localparam logic [7:0] RegFrame = 8'h20;

  // channelizer window
  localparam logic [6:0] ChzCtrl = 7'h00;
  localparam logic [6:0] ChzFlags = 7'h04;
  localparam logic [6:0] ChzInvalid = 7'h08;
  localparam logic [6:0] ChzOverrange = 7'h0C;

  // channel window
  localparam logic [6:0] ChanCtrl = 7'h00;
  localparam logic [6:0] ChanRoute = 7'h04;
  localparam logic [6:0] ChanTune = 7'h08;
  localparam logic [6:0] ChanInterval = 7'h0C;
  localparam logic [6:0] ChanEpochLen = 7'h10;
  localparam logic [6:0] ChanEpochPeriod = 7'h14;
  localparam logic [6:0] ChanTrGain = 7'h18;
  localparam logic [6:0] ChanCrGain = 7'h1C;
  localparam logic [6:0] ChanCrAid = 7'h20;
  localparam logic [6:0] ChanCarLock = 7'h24;
  localparam logic [6:0] ChanSymLock = 7'h28;
  localparam logic [6:0] ChanSync = 7'h2C;
  localparam logic [6:0] ChanGroupDelay = 7'h30;
  localparam logic [6:0] ChanStatus = 7'h34;
  localparam logic [6:0] ChanFlags = 7'h38;
  localparam logic [6:0] ChanCountBase = 7'h40;
  localparam int unsigned ChanCounters = 8;
  localparam logic [6:0] ChanEqCtrl = 7'h60;
  localparam logic [6:0] ChanEqSearch = 7'h64;
  localparam logic [6:0] ChanEqStatus = 7'h70;
  localparam logic [6:0] ChanEqClear = 7'h74;

  // equalizer control and status fields
  localparam int unsigned EqCtrlOn = 0;
  localparam int unsigned EqCtrlAdapt = 1;
  localparam int unsigned EqCtrlStepGain = 8;
  localparam int unsigned EqCtrlStepDelay = 12;
  localparam int unsigned EqCtrlStepRef = 16;
  localparam int unsigned EqSearchThreshold = 0;
  localparam int unsigned EqSearchFloor = 16;
  localparam int unsigned EqSearchLost = 24;
  localparam int unsigned EqStatusOn = 0;
  localparam int unsigned EqStatusAdapt = 1;
  localparam int unsigned EqStatusSettled = 2;
  localparam int unsigned EqStatusPath = 3;
  localparam int unsigned EqStatusEcho = 4;
  localparam int unsigned EqStatusSettleCount = 16;

  // channel flag bits
  localparam int unsigned FlagMixerSat = 0;
  localparam int unsigned FlagMfSat = 1;
  localparam int unsigned FlagEqSat = 2;
  localparam int unsigned FlagEqLimit = 3;

  // equalizer estimate window, 64 words a channel of which the first EqEstWords are mapped
  localparam int unsigned EqEstWindowWords = 64;

  // equalizer pulse table window, value g_i in word 2i and slope s_i in word 2i + 1
  localparam int unsigned EqTableWords = 2 * EqTablePoints;

  // channel counter order
  localparam int unsigned CntCrcError = 0;
  localparam int unsigned CntCycleSlip = 1;
  localparam int unsigned CntLockLoss = 2;
  localparam int unsigned CntSyncMiss = 3;
  localparam int unsigned CntFrameLockLoss = 4;
  localparam int unsigned CntRequestOverrun = 5;
  localparam int unsigned CntIndexMismatch = 6;
  localparam int unsigned CntOutlier = 7;

  // reference selector window
  localparam logic [7:0] SelOutlier = 8'h00;
  localparam logic [7:0] SelSwitch = 8'h04;
  localparam logic [7:0] SelBuildout = 8'h08;
  localparam logic [7:0] SelQuality = 8'h0C;
  localparam logic [7:0] SelRefEnable = 8'h10;
  localparam logic [7:0] SelEligible = 8'h20;
  localparam logic [7:0] SelBuildoutLo = 8'h24;
  localparam logic [7:0] SelBuildoutHi = 8'h28;
  localparam logic [7:0] SelEqSettle = 8'h2C;

  // discipline loop window
  localparam logic [7:0] DpllCtrl = 8'h00;
  localparam logic [7:0] DpllKp = 8'h04;
  localparam logic [7:0] DpllKi = 8'h08;
  localparam logic [7:0] DpllAcqBase = 8'h10;
  localparam logic [7:0] DpllFreqLo = 8'h50;
  localparam logic [7:0] DpllFreqHi = 8'h54;
  localparam logic [7:0] DpllIntegLo = 8'h58;
  localparam logic [7:0] DpllIntegHi = 8'h5C;
  localparam logic [7:0] DpllPreloadLo = 8'h60;
  localparam logic [7:0] DpllPreloadHi = 8'h64;
  localparam logic [7:0] DpllPreload = 8'h68;
  localparam logic [7:0] DpllStatus = 8'h70;

  // time NCO window
  localparam logic [7:0] NcoIncLo = 8'h00;
  localparam logic [7:0] NcoIncHi = 8'h04;
  localparam logic [7:0] NcoEpochPeriod = 8'h08;
  localparam logic [7:0] NcoProgPeriod = 8'h0C;
  localparam logic [7:0] NcoCodeScale = 8'h10;
  localparam logic [7:0] NcoTimeNs = 8'h20;
  localparam logic [7:0] NcoTimeSecLo = 8'h24;
  localparam logic [7:0] NcoTimeSecHi = 8'h28;
  localparam logic [7:0] NcoTimeFracLo = 8'h2C;
  localparam logic [7:0] NcoTimeFracHi = 8'h30;
  localparam logic [7:0] NcoLoadNs = 8'h40;
  localparam logic [7:0] NcoLoadSecLo = 8'h44;
  localparam logic [7:0] NcoLoadSecHi = 8'h48;
  localparam logic [7:0] NcoLoadFracLo = 8'h4C;
  localparam logic [7:0] NcoLoadFracHi = 8'h50;
  localparam logic [7:0] NcoLoad = 8'h54;
  localparam logic [7:0] NcoIncrementLo = 8'h60;
  localparam logic [7:0] NcoIncrementHi = 8'h64;
  localparam logic [7:0] NcoEpochCount = 8'h68;
  localparam logic [7:0] NcoJamCount = 8'h6C;

  // record stream window
  localparam logic [7:0] RecDrop = 8'h00;

  // transmitter window
  localparam logic [7:0] TxCtrl = 8'h00;
  localparam logic [7:0] TxPeriodLo = 8'h04;
  localparam logic [7:0] TxPeriodHi = 8'h08;
  localparam logic [7:0] TxRecip = 8'h0C;
  localparam logic [7:0] TxOffsetLo = 8'h10;
  localparam logic [7:0] TxOffsetHi = 8'h14;
  localparam logic [7:0] TxEpochLen = 8'h18;
  localparam logic [7:0] TxTune = 8'h1C;
  localparam logic [7:0] TxGain = 8'h20;
  localparam logic [7:0] TxTimecode = 8'h24;
  localparam logic [7:0] TxTcStatus = 8'h28;
  localparam logic [7:0] TxState = 8'h30;
  localparam logic [7:0] TxFlags = 8'h34;

  // interrupt status bits
  localparam int unsigned IntRefSwitch = 0;
  localparam int unsigned IntRefLost = 1;
  localparam int unsigned IntHoldover = 2;
  localparam int unsigned IntJam = 3;
  localparam int unsigned IntIntegSat = 4;
  localparam int unsigned IntTimeValid = 5;
  localparam int unsigned IntRecordDrop = 6;
  localparam int unsigned IntCommit = 7;
  localparam int unsigned IntChzBase = 8;
  localparam int unsigned IntTimeLoad = 10;
  localparam int unsigned IntTxSaturation = 11;
  localparam int unsigned IntLockBase = 16;
  localparam int unsigned IntErrorBase = 24;

  // soft reset bits
  localparam int unsigned ResetChzBase = 0;
  localparam int unsigned ResetChanBase = 8;
  localparam int unsigned ResetDpll = 16;
  localparam int unsigned ResetTx = 17;

  // transmitter state bits
  localparam int unsigned TxStateW = 3;
  localparam int unsigned TxPulseWords = 512;

  // reset values
  localparam logic [DcShiftW-1:0] DcShiftReset = 5'd16;
  // half-symbol interval at 2.5 MBd, 20.8333 / 5 bin samples in Q4.20
  localparam logic [IntervalW-1:0] IntervalReset = 24'h42_AAAB;
  localparam logic [EpochLenW-1:0] EpochLenReset = 14'd2500;
  localparam logic [PeriodW-1:0] EpochPeriodReset = 30'd1_000_000;
  localparam logic [PeriodW-1:0] ProgPeriodReset = 30'd1_000;
  localparam logic [IncW-1:0] NominalIncReset = 52'h3_0000_0000_0000;
  // 2^16 / 3.0 ns in Q16.16
  localparam logic [31:0] CodeScaleReset = 32'h5555_5555;
  // 0.6 of a full match in Q0.16
  localparam logic [15:0] SyncThreshReset = 16'h999A;
  // es/n0 margin of 2.0 in Q8.8
  localparam logic [31:0] SwitchMarginReset = 32'h0000_0200;
  // 2^-10 ns per epoch, about 1e-9 in frequency at 1 ms epochs
  localparam logic [31:0] BuildoutStepReset = 32'h0000_0040;

  // loop gain words for 1 ms epochs, 3.0 ns cycles and damping 0.707: tracking at 1 Hz and
  // acquisition at 8, 4 and 2 Hz, each step held for about four loop time constants
  localparam logic [31:0] DpllKpReset = 32'h0689_705F;
  localparam logic [31:0] DpllKiReset = 32'h10BB_A665;
  localparam acq_step_t [AcqSteps-1:0] AcqReset = '{
      0: '{kp: 32'h0389_705F, ki: 32'h0ABB_A665, dwell: 16'd250},
      1: '{kp: 32'h0489_705F, ki: 32'h0CBB_A665, dwell: 16'd500},
      2: '{kp: 32'h0589_705F, ki: 32'h0EBB_A665, dwell: 16'd1000},
      3: '{kp: 32'h0, ki: 32'h0, dwell: 16'd0}
  };

  localparam chz_cfg_t ChzCfgReset = '{enable: 1'b0, dc_enable: 1'b1, dc_shift: DcShiftReset};

  // equalizer steps and search, CHAN_EQ_CTRL 0x0007DC00 and CHAN_EQ_SEARCH 0x100A0C30
  localparam logic [EqStepW-1:0] EqStepGainReset = 4'd12;
  localparam logic [EqStepW-1:0] EqStepDelayReset = 4'd13;
  localparam logic [EqStepW-1:0] EqStepRefReset = 4'd7;
  localparam logic [EqThreshW-1:0] EqThresholdReset = 16'h0C30;
  localparam logic [EqFloorW-1:0] EqFloorReset = 5'd10;
  localparam logic [EqLostW-1:0] EqLostReset = 8'd16;

  localparam chan_cfg_t ChanCfgReset = '{
      enable: 1'b0,
      input_sel: '0,
      bin: 5'd1,
      tune: '0,
      interval: IntervalReset,
      epoch_len: EpochLenReset,
      tr_kp: 16'h6C71,
      tr_ki: 16'h27AC,
      cr_kp: 16'h6486,
      cr_ki: 16'h6768,
      cr_kf: 16'h7685,
      cr_k3: '0,
      fll_enable: 1'b1,
      third_enable: 1'b0,
      car_lock_on: 16'h0800,
      car_lock_off: 16'h0400,
      sym_lock_on: 16'h0800,
      sym_lock_off: 16'h0400,
      sync_thresh: SyncThreshReset,
      fly_window: 8'd4,
      miss_limit: 4'd3,
      group_delay: '0,
      priority_level: '0,
      epoch_period: EpochPeriodReset,
      eq_enable: 1'b0,
      eq_adapt: 1'b0,
      eq_step_gain: EqStepGainReset,
      eq_step_delay: EqStepDelayReset,
      eq_step_ref: EqStepRefReset,
      eq_threshold: EqThresholdReset,
      eq_floor: EqFloorReset,
      eq_lost: EqLostReset
  };

  localparam sel_cfg_t SelCfgReset = '{
      outlier_thresh: 32'h000A_0000,
      switch_margin: SwitchMarginReset,
      lost_epochs: 8'd4,
      min_esn0: 16'h03FB,
      crc_window: 4'd8,
      buildout_step: BuildoutStepReset,
      offset_avg_shift: 4'd4,
      ref_enable: '1,
      eq_settle: EqSettleW'(EqSettleDefault)
  };

  localparam dpll_cfg_t DpllCfgReset = '{
      enable: 1'b0,
      kp: DpllKpReset,
      ki: DpllKiReset,
      acq: AcqReset,
      hold_avg_shift: 4'd4,
      third_enable: 1'b0
  };

  localparam nco_cfg_t NcoCfgReset = '{
      nominal_inc: NominalIncReset,
      epoch_period: EpochPeriodReset,
      prog_period: ProgPeriodReset,
      code_scale: CodeScaleReset
  };

  // 400 ns symbols (2.5 MBd) in Q10.32 ns and their reciprocal in 2^-39 symbols per ns
  localparam logic [TxPeriodW-1:0] TxPeriodReset = 42'h190_0000_0000;
  localparam logic [TxRecipW-1:0] TxRecipReset = 32'h51EB_851F;

  localparam tx_cfg_t TxCfgReset = '{
      enable: 1'b0,
      period: TxPeriodReset,
      recip: TxRecipReset,
      offset: '0,
      epoch_len: EpochLenReset,
      tune: '0,
      gain: 16'h4000,
      ref_id: '0,
      leap: '0,
      status: '0
  };

  // byte lanes of a write
  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = strobe_mask(strb);
    return (old & ~mask) | (data & mask);
  endfunction

  // channel window
  function automatic access_e chan_access(logic [6:0] offset);
    access_e access;
    unique case (offset)
      ChanCtrl: access = AccRw;
      ChanRoute, ChanTune, ChanInterval, ChanEpochLen, ChanEpochPeriod, ChanTrGain, ChanCrGain,
      ChanCrAid, ChanCarLock, ChanSymLock, ChanSync, ChanGroupDelay, ChanEqCtrl, ChanEqSearch:
      access = AccSh;
      ChanStatus, ChanEqStatus: access = AccRo;
      ChanEqClear: access = AccW1p;
      ChanFlags: access = AccW1c;
      default: begin
        if (offset >= ChanCountBase && offset < ChanCountBase + 7'(4 * ChanCounters)) begin
          access = AccWc;
        end else begin
          access = AccNone;
        end
      end
    endcase
    return access;
  endfunction

  function automatic logic [31:0] chan_image(chan_cfg_t cfg, logic [6:0] offset);
    logic [31:0] value;
    value = '0;
    unique case (offset)
      ChanCtrl: value[0] = cfg.enable;
      ChanRoute: begin
        value[0] = cfg.input_sel;
        value[12:8] = cfg.bin;
        value[16] = cfg.fll_enable;
        value[17] = cfg.third_enable;
        value[27:24] = cfg.priority_level;
      end
      ChanTune: value = cfg.tune;
      ChanInterval: value[IntervalW-1:0] = cfg.interval;
      ChanEpochLen: value[EpochLenW-1:0] = cfg.epoch_len;
      ChanEpochPeriod: value[PeriodW-1:0] = cfg.epoch_period;
      ChanTrGain: value = {cfg.tr_ki, cfg.tr_kp};
      ChanCrGain: value = {cfg.cr_ki, cfg.cr_kp};
      ChanCrAid: value = {cfg.cr_k3, cfg.cr_kf};
      ChanCarLock: value = {cfg.car_lock_off, cfg.car_lock_on};
      ChanSymLock: value = {cfg.sym_lock_off, cfg.sym_lock_on};
      ChanSync: begin
        value[15:0]  = cfg.sync_thresh;
        value[23:16] = cfg.fly_window;
        value[27:24] = cfg.miss_limit;
      end
      ChanGroupDelay: value = cfg.group_delay;
      ChanEqCtrl: begin
        value[EqCtrlOn] = cfg.eq_enable;
        value[EqCtrlAdapt] = cfg.eq_adapt;
        value[EqCtrlStepGain+:EqStepW] = cfg.eq_step_gain;
        value[EqCtrlStepDelay+:EqStepW] = cfg.eq_step_delay;
        value[EqCtrlStepRef+:EqStepW] = cfg.eq_step_ref;
      end
      ChanEqSearch: begin
        value[EqSearchThreshold+:EqThreshW] = cfg.eq_threshold;
        value[EqSearchFloor+:EqFloorW] = cfg.eq_floor;
        value[EqSearchLost+:EqLostW] = cfg.eq_lost;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic chan_cfg_t chan_update(chan_cfg_t cfg, logic [6:0] offset, logic [31:0] value);
    chan_cfg_t next;
    next = cfg;
    unique case (offset)
      ChanRoute: begin
        next.input_sel = value[0];
        next.bin = value[12:8];
        next.fll_enable = value[16];
        next.third_enable = value[17];
        next.priority_level = value[27:24];
      end
      ChanTune: next.tune = value;
      ChanInterval: next.interval = value[IntervalW-1:0];
      ChanEpochLen: next.epoch_len = value[EpochLenW-1:0];
      ChanEpochPeriod: next.epoch_period = value[PeriodW-1:0];
      ChanTrGain: {next.tr_ki, next.tr_kp} = value;
      ChanCrGain: {next.cr_ki, next.cr_kp} = value;
      ChanCrAid: {next.cr_k3, next.cr_kf} = value;
      ChanCarLock: {next.car_lock_off, next.car_lock_on} = value;
      ChanSymLock: {next.sym_lock_off, next.sym_lock_on} = value;
      ChanSync: begin
        next.sync_thresh = value[15:0];
        next.fly_window  = value[23:16];
        next.miss_limit  = value[27:24];
      end
      ChanGroupDelay: next.group_delay = value;
      ChanEqCtrl: begin
        next.eq_enable = value[EqCtrlOn];
        next.eq_adapt = value[EqCtrlAdapt];
        next.eq_step_gain = value[EqCtrlStepGain+:EqStepW];
        next.eq_step_delay = value[EqCtrlStepDelay+:EqStepW];
        next.eq_step_ref = value[EqCtrlStepRef+:EqStepW];
      end
      ChanEqSearch: begin
        next.eq_threshold = value[EqSearchThreshold+:EqThreshW];
        next.eq_floor = value[EqSearchFloor+:EqFloorW];
        next.eq_lost = value[EqSearchLost+:EqLostW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // reference selector window
  function automatic access_e sel_access(logic [7:0] offset);
    access_e access;
    unique case (offset)
      SelOutlier, SelSwitch, SelBuildout, SelQuality, SelRefEnable, SelEqSettle: access = AccSh;
      SelEligible, SelBuildoutLo, SelBuildoutHi: access = AccRo;
      default: access = AccNone;
    endcase
    return access;
  endfunction

  function automatic logic [31:0] sel_image(sel_cfg_t cfg, logic [7:0] offset);
    logic [31:0] value;
    value = '0;
    unique case (offset)
      SelOutlier: value = cfg.outlier_thresh;
      SelSwitch: value = cfg.switch_margin;
      SelBuildout: value = cfg.buildout_step;
      SelQuality: begin
        value[15:0]  = cfg.min_esn0;
        value[19:16] = cfg.crc_window;
        value[23:20] = cfg.offset_avg_shift;
        value[31:24] = cfg.lost_epochs;
      end
      SelRefEnable: value[MaxChannels-1:0] = cfg.ref_enable;
      SelEqSettle: value[EqSettleW-1:0] = cfg.eq_settle;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic sel_cfg_t sel_update(sel_cfg_t cfg, logic [7:0] offset, logic [31:0] value);
    sel_cfg_t next;
    next = cfg;
    unique case (offset)
      SelOutlier: next.outlier_thresh = value;
      SelSwitch: next.switch_margin = value;
      SelBuildout: next.buildout_step = value;
      SelQuality: begin
        next.min_esn0 = value[15:0];
        next.crc_window = value[19:16];
        next.offset_avg_shift = value[23:20];
        next.lost_epochs = value[31:24];
      end
      SelRefEnable: next.ref_enable = value[MaxChannels-1:0];
      SelEqSettle: next.eq_settle = value[EqSettleW-1:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  // discipline loop window, acquisition step i at 0x10 + 16 i
  function automatic access_e dpll_access(logic [7:0] offset);
    access_e access;
    unique case (offset)
      DpllCtrl, DpllKp, DpllKi: access = AccSh;
      DpllFreqLo, DpllFreqHi, DpllIntegLo, DpllIntegHi, DpllStatus: access = AccRo;
      DpllPreloadLo, DpllPreloadHi: access = AccRw;
      DpllPreload: access = AccW1p;
      default: begin
        if (offset >= DpllAcqBase && offset < DpllAcqBase + 8'(16 * AcqSteps) &&
            offset[3:2] != 2'd3) begin
          access = AccSh;
        end else begin
          access = AccNone;
        end
      end
    endcase
    return access;
  endfunction

  function automatic logic [31:0] dpll_image(dpll_cfg_t cfg, logic [7:0] offset);
    logic [31:0] value;
    logic [ 1:0] step;
    value = '0;
    step  = 2'(offset[6:4] - 3'd1);
    unique case (offset)
      DpllCtrl: begin
        value[0] = cfg.enable;
        value[1] = cfg.third_enable;
        value[11:8] = cfg.hold_avg_shift;
      end
      DpllKp: value = cfg.kp;
      DpllKi: value = cfg.ki;
      default: begin
        if (offset >= DpllAcqBase && offset < DpllAcqBase + 8'(16 * AcqSteps)) begin
          unique case (offset[3:2])
            2'd0: value = cfg.acq[step].kp;
            2'd1: value = cfg.acq[step].ki;
            2'd2: value[15:0] = cfg.acq[step].dwell;
            default: value = '0;
          endcase
        end
      end
    endcase
    return value;
  endfunction

  function automatic dpll_cfg_t dpll_update(dpll_cfg_t cfg, logic [7:0] offset, logic [31:0] value);
    dpll_cfg_t next;
    logic [1:0] step;
    next = cfg;
    step = 2'(offset[6:4] - 3'd1);
    unique case (offset)
      DpllCtrl: begin
        next.enable = value[0];
        next.third_enable = value[1];
        next.hold_avg_shift = value[11:8];
      end
      DpllKp: next.kp = value;
      DpllKi: next.ki = value;
      default: begin
        if (offset >= DpllAcqBase && offset < DpllAcqBase + 8'(16 * AcqSteps)) begin
          unique case (offset[3:2])
            2'd0: next.acq[step].kp = value;
            2'd1: next.acq[step].ki = value;
            2'd2: next.acq[step].dwell = value[15:0];
            default: next = cfg;
          endcase
        end
      end
    endcase
    return next;
  endfunction

  // time NCO window
  function automatic access_e nco_access(logic [7:0] offset);
    access_e access;
    unique case (offset)
      NcoIncLo, NcoIncHi, NcoEpochPeriod, NcoProgPeriod, NcoCodeScale: access = AccSh;
      NcoTimeNs, NcoTimeSecLo, NcoTimeSecHi, NcoTimeFracLo, NcoTimeFracHi: access = AccRo;
      NcoIncrementLo, NcoIncrementHi, NcoEpochCount, NcoJamCount: access = AccRo;
      NcoLoadNs, NcoLoadSecLo, NcoLoadSecHi, NcoLoadFracLo, NcoLoadFracHi: access = AccRw;
      NcoLoad: access = AccW1p;
      default: access = AccNone;
    endcase
    return access;
  endfunction

  function automatic logic [31:0] nco_image(nco_cfg_t cfg, logic [7:0] offset);
    logic [31:0] value;
    value = '0;
    unique case (offset)
      NcoIncLo: value = cfg.nominal_inc[31:0];
      NcoIncHi: value[IncW-33:0] = cfg.nominal_inc[IncW-1:32];
      NcoEpochPeriod: value[PeriodW-1:0] = cfg.epoch_period;
      NcoProgPeriod: value[PeriodW-1:0] = cfg.prog_period;
      NcoCodeScale: value = cfg.code_scale;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic nco_cfg_t nco_update(nco_cfg_t cfg, logic [7:0] offset, logic [31:0] value);
    nco_cfg_t next;
    next = cfg;
    unique case (offset)
      NcoIncLo: next.nominal_inc[31:0] = value;
      NcoIncHi: next.nominal_inc[IncW-1:32] = value[IncW-33:0];
      NcoEpochPeriod: next.epoch_period = value[PeriodW-1:0];
      NcoProgPeriod: next.prog_period = value[PeriodW-1:0];
      NcoCodeScale: next.code_scale = value;
      default: next = cfg;
    endcase
    return next;
  endfunction

  // transmitter window
  function automatic access_e tx_access(logic [7:0] offset);
    access_e access;
    // configuration words are contiguous from TX_CTRL to TX_TC_STATUS
    if (offset <= TxTcStatus) begin
      access = AccSh;
    end else if (offset == TxState) begin
      access = AccRo;
    end else if (offset == TxFlags) begin
      access = AccW1c;
    end else begin
      access = AccNone;
    end
    return access;
  endfunction

  function automatic logic [31:0] tx_image(tx_cfg_t cfg, logic [7:0] offset);
    logic [31:0] value;
    value = '0;
    unique case (offset)
      TxCtrl: value[0] = cfg.enable;
      TxPeriodLo: value = cfg.period[31:0];
      TxPeriodHi: value[TxPeriodW-33:0] = cfg.period[TxPeriodW-1:32];
      TxRecip: value = cfg.recip;
      TxOffsetLo: value = cfg.offset[31:0];
      TxOffsetHi: value[TxOffsetW-33:0] = cfg.offset[TxOffsetW-1:32];
      TxEpochLen: value[EpochLenW-1:0] = cfg.epoch_len;
      TxTune: value = cfg.tune;
      TxGain: value[TxGainW-1:0] = cfg.gain;
      TxTimecode: begin
        value[RefIdW-1:0] = cfg.ref_id;
        value[RefIdW+:LeapW] = cfg.leap;
      end
      TxTcStatus: value[TcStatusW-1:0] = cfg.status;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic tx_cfg_t tx_update(tx_cfg_t cfg, logic [7:0] offset, logic [31:0] value);
    tx_cfg_t next;
    next = cfg;
    unique case (offset)
      TxCtrl: next.enable = value[0];
      TxPeriodLo: next.period[31:0] = value;
      TxPeriodHi: next.period[TxPeriodW-1:32] = value[TxPeriodW-33:0];
      TxRecip: next.recip = value;
      TxOffsetLo: next.offset[31:0] = value;
      TxOffsetHi: next.offset[TxOffsetW-1:32] = value[TxOffsetW-33:0];
      TxEpochLen: next.epoch_len = value[EpochLenW-1:0];
      TxTune: next.tune = value;
      TxGain: next.gain = value[TxGainW-1:0];
      TxTimecode: begin
        next.ref_id = value[RefIdW-1:0];
        next.leap   = value[RefIdW+:LeapW];
      end
      TxTcStatus: next.status = value[TcStatusW-1:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

  // local time over five words
  function automatic logic [31:0] time_image(local_time_t value, logic [7:0] offset,
                                             logic [7:0] base);
    logic [31:0] word;
    word = '0;
    unique case (offset - base)
      8'h00:   word[NsW-1:0] = value.ns;
      8'h04:   word = value.sec[31:0];
      8'h08:   word[SecW-33:0] = value.sec[SecW-1:32];
      8'h0C:   word = value.frac[31:0];
      8'h10:   word[NsFracW-33:0] = value.frac[NsFracW-1:32];
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic local_time_t time_update(local_time_t value, logic [7:0] offset,
                                              logic [7:0] base, logic [31:0] word);
    local_time_t next;
    next = value;
    unique case (offset - base)
      8'h00:   next.ns = word[NsW-1:0];
      8'h04:   next.sec[31:0] = word;
      8'h08:   next.sec[SecW-1:32] = word[SecW-33:0];
      8'h0C:   next.frac[31:0] = word;
      8'h10:   next.frac[NsFracW-1:32] = word[NsFracW-33:0];
      default: next = value;
    endcase
    return next;
  endfunction

endpackage
