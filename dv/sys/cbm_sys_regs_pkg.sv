// register addresses and fields used by the system tests
package cbm_sys_regs_pkg;

  // global
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegCommit = 16'h0008;
  localparam logic [15:0] RegCfgView = 16'h000C;
  localparam logic [15:0] RegSoftReset = 16'h0010;
  localparam logic [15:0] RegIntStatus = 16'h0014;
  localparam logic [15:0] RegIntEnable = 16'h0018;
  localparam logic [15:0] RegStatus = 16'h001C;
  localparam logic [15:0] RegFrame = 16'h0020;

  localparam logic [31:0] IdValue = 32'h4342_4D01;
  localparam logic [31:0] BuildSmall = 32'h0000_0201;
  localparam logic [31:0] CommitArm = 32'h1;
  localparam logic [31:0] CommitNow = 32'h2;
  localparam int unsigned SoftResetChanShift = 8;
  localparam logic [31:0] SoftResetDpll = 32'h0001_0000;
  localparam logic [31:0] StatusTimeValid = 32'h1;
  localparam int unsigned StatusLoopShift = 4;
  localparam logic [31:0] StatusRefValid = 32'h100;
  localparam int unsigned StatusRefChannelShift = 12;

  // interrupt bits
  localparam int unsigned IntRefSwitch = 0;
  localparam int unsigned IntRefLost = 1;
  localparam int unsigned IntHoldover = 2;
  localparam int unsigned IntJam = 3;
  localparam int unsigned IntIntegSat = 4;
  localparam int unsigned IntTimeValid = 5;
  localparam int unsigned IntRecordDrop = 6;
  localparam int unsigned IntCommit = 7;

  // channelizer n
  function automatic logic [15:0] chz_reg(int unsigned n, int unsigned offset);
    return 16'(16'h0100 + n * 16'h80 + offset);
  endfunction
  localparam int unsigned ChzCtrl = 'h00;
  localparam int unsigned ChzFlags = 'h04;
  localparam logic [31:0] ChzCtrlReset = 32'h0000_1002;

  // channel c
  function automatic logic [15:0] chan_reg(int unsigned c, int unsigned offset);
    return 16'(16'h0400 + c * 16'h80 + offset);
  endfunction
  localparam int unsigned ChanCtrl = 'h00;
  localparam int unsigned ChanRoute = 'h04;
  localparam int unsigned ChanTune = 'h08;
  localparam int unsigned ChanInterval = 'h0C;
  localparam int unsigned ChanEpochLen = 'h10;
  localparam int unsigned ChanEpochPeriod = 'h14;
  localparam int unsigned ChanTrGain = 'h18;
  localparam int unsigned ChanCrGain = 'h1C;
  localparam int unsigned ChanCrAid = 'h20;
  localparam int unsigned ChanCarLock = 'h24;
  localparam int unsigned ChanSymLock = 'h28;
  localparam int unsigned ChanSync = 'h2C;
  localparam int unsigned ChanGroupDelay = 'h30;
  localparam int unsigned ChanStatus = 'h34;
  localparam int unsigned ChanCrcErrors = 'h40;
  localparam int unsigned ChanCycleSlips = 'h44;
  localparam int unsigned ChanLockLosses = 'h48;
  localparam int unsigned ChanSyncMisses = 'h4C;
  localparam int unsigned ChanFrameLockLosses = 'h50;
  localparam int unsigned ChanRequestOverruns = 'h54;
  localparam int unsigned ChanIndexMismatches = 'h58;
  localparam int unsigned ChanOutliers = 'h5C;

  // reference selector
  localparam logic [15:0] RegSelOutlierThresh = 16'h0800;
  localparam logic [15:0] RegSelSwitchMargin = 16'h0804;
  localparam logic [15:0] RegSelBuildoutStep = 16'h0808;
  localparam logic [15:0] RegSelQuality = 16'h080C;
  localparam logic [15:0] RegSelRefEnable = 16'h0810;
  localparam logic [15:0] RegSelEligible = 16'h0820;
  localparam logic [15:0] RegSelBuildoutLo = 16'h0824;
  localparam logic [15:0] RegSelBuildoutHi = 16'h0828;
  localparam logic [31:0] SelQualityReset = 32'h0448_03FB;

  // discipline loop
  localparam logic [15:0] RegDpllCtrl = 16'h0900;
  localparam logic [15:0] RegDpllKp = 16'h0904;
  localparam logic [15:0] RegDpllKi = 16'h0908;
  function automatic logic [15:0] dpll_acq_reg(int unsigned step, int unsigned offset);
    return 16'(16'h0910 + step * 16'h10 + offset);
  endfunction
  localparam logic [15:0] RegDpllFreqLo = 16'h0950;
  localparam logic [15:0] RegDpllFreqHi = 16'h0954;
  localparam logic [15:0] RegDpllIntegLo = 16'h0958;
  localparam logic [15:0] RegDpllIntegHi = 16'h095C;
  localparam logic [15:0] RegDpllPreloadLo = 16'h0960;
  localparam logic [15:0] RegDpllPreloadHi = 16'h0964;
  localparam logic [15:0] RegDpllPreload = 16'h0968;

  // time NCO
  localparam logic [15:0] RegNcoIncLo = 16'h0A00;
  localparam logic [15:0] RegNcoIncHi = 16'h0A04;
  localparam logic [15:0] RegNcoEpochPeriod = 16'h0A08;
  localparam logic [15:0] RegNcoProgPeriod = 16'h0A0C;
  localparam logic [15:0] RegNcoCodeScale = 16'h0A10;
  localparam logic [15:0] RegNcoTimeNs = 16'h0A20;
  localparam logic [15:0] RegNcoTimeSecLo = 16'h0A24;
  localparam logic [15:0] RegNcoTimeSecHi = 16'h0A28;
  localparam logic [15:0] RegNcoTimeFracLo = 16'h0A2C;
  localparam logic [15:0] RegNcoTimeFracHi = 16'h0A30;
  localparam logic [15:0] RegNcoLoadNs = 16'h0A40;
  localparam logic [15:0] RegNcoLoadSecLo = 16'h0A44;
  localparam logic [15:0] RegNcoLoadSecHi = 16'h0A48;
  localparam logic [15:0] RegNcoLoadFracLo = 16'h0A4C;
  localparam logic [15:0] RegNcoLoadFracHi = 16'h0A50;
  localparam logic [15:0] RegNcoLoad = 16'h0A54;
  localparam logic [31:0] NcoProgPeriodReset = 32'd1000;
  localparam logic [31:0] NcoEpochPeriodReset = 32'd1_000_000;
  localparam logic [31:0] NcoCodeScaleReset = 32'h5555_5555;

  // record stream
  localparam logic [15:0] RegRecDropCount = 16'h0B00;

  // coefficient windows
  function automatic logic [15:0] mf_coef_reg(int unsigned c, int unsigned tap);
    return 16'(16'h2000 + c * 16'h80 + tap * 4);
  endfunction
  function automatic logic [15:0] win_coef_reg(int unsigned n, int unsigned tap);
    return 16'(16'h4000 + n * 16'h800 + tap * 4);
  endfunction

  // transmitter
  localparam logic [15:0] RegTxCtrl = 16'h0C00;
  localparam logic [15:0] RegTxPeriodLo = 16'h0C04;
  localparam logic [15:0] RegTxPeriodHi = 16'h0C08;
  localparam logic [15:0] RegTxRecip = 16'h0C0C;
  localparam logic [15:0] RegTxEpochLen = 16'h0C18;
  localparam logic [15:0] RegTxTimecode = 16'h0C24;
  localparam logic [15:0] RegTxState = 16'h0C30;
  localparam logic [15:0] RegTxPulseBase = 16'h3000;
  localparam int unsigned TxPulseWords = 512;

endpackage
