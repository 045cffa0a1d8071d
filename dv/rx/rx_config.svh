  // register offsets, as in the register header
  localparam logic [15:0] RegCommit = 16'h0008;
  localparam logic [15:0] RegSoftReset = 16'h0010;
  localparam logic [15:0] RegFrame = 16'h0020;
  localparam logic [31:0] CommitNowBit = 32'h2;
  localparam int unsigned SoftResetChanShift = 8;

  localparam logic [15:0] ChzCtrl = 16'h00;
  localparam logic [15:0] ChzInvalidCount = 16'h08;
  localparam logic [15:0] ChanCtrl = 16'h00;
  localparam logic [15:0] ChanRoute = 16'h04;
  localparam logic [15:0] ChanTune = 16'h08;
  localparam logic [15:0] ChanInterval = 16'h0C;
  localparam logic [15:0] ChanEpochLen = 16'h10;
  localparam logic [15:0] ChanEpochPeriod = 16'h14;
  localparam logic [15:0] ChanTrGain = 16'h18;
  localparam logic [15:0] ChanCrGain = 16'h1C;
  localparam logic [15:0] ChanCrAid = 16'h20;
  localparam logic [15:0] ChanCarLock = 16'h24;
  localparam logic [15:0] ChanSymLock = 16'h28;
  localparam logic [15:0] ChanSync = 16'h2C;
  localparam logic [15:0] ChanGroupDelay = 16'h30;
  localparam logic [15:0] ChanStatus = 16'h34;
  localparam logic [15:0] ChanFlags = 16'h38;
  localparam logic [15:0] ChanCrcErrors = 16'h40;
  localparam logic [15:0] ChanCycleSlips = 16'h44;
  localparam logic [15:0] ChanLockLosses = 16'h48;
  localparam logic [15:0] ChanSyncMisses = 16'h4C;
  localparam logic [15:0] ChanFrameLockLosses = 16'h50;
  localparam logic [15:0] NcoTimeNs = 16'h0A20;
  localparam logic [15:0] ChanEqCtrl = 16'h60;
  localparam logic [15:0] ChanEqPulse0 = 16'h64;
  localparam logic [15:0] ChanEqStatus = 16'h70;
  localparam logic [15:0] ChanEqIsi0 = 16'h78;
  localparam logic [31:0] EqCtrlReset = 32'h0000_0A00;

  localparam int unsigned MfUnique = 17;
  localparam int unsigned FlyWindow = 4;
  localparam int unsigned MissLimit = 3;

  // hit level as a share of a full match at the channel's measured level
  real sync_fraction = 0.5;

  // reset values of the loop and sync registers
  localparam logic [31:0] ResetTrGain = 32'h27AC_6C71;
  localparam logic [31:0] ResetCrGain = 32'h6768_6486;
  localparam logic [31:0] ResetCrAid = 32'h0000_7685;
  localparam logic [31:0] ResetCarLock = 32'h0400_0800;
  localparam logic [31:0] ResetSymLock = 32'h0400_0800;
  localparam logic [31:0] ResetSync = 32'h0304_999A;

  // cases that leave these registers at reset, where the model copies the reset values
  bit keep_reset_gains = 1'b0;
  bit keep_reset_sync = 1'b0;

  // channelizer run with dc removal at shift 16
  localparam logic [31:0] ChzRun = 32'h0000_1003;
  localparam int unsigned WindowTaps = 512;
  localparam int unsigned CoefW = 18;

  // reset release to the first sample of frame 0: two synchronizer stages and the input register
  localparam int unsigned SampleZeroDelay = 2;

  int twin_bin[NumChannels];

  // equalizer control of each channel, written only where it differs from the reset value
  logic [31:0] eq_ctrl_word[NumChannels] = '{default: EqCtrlReset};

  // equalizer cases load the recommended pulse constants of their rate on every channel
  bit eq_recommended = 1'b0;

  logic [CoefW-1:0] prototype_words[WindowTaps];
  bit prototype_loaded = 1'b0;

  function automatic logic [15:0] chz_base(int unsigned index);
    return 16'h0100 + 16'(index) * 16'h80;
  endfunction

  function automatic logic [15:0] chan_base(int unsigned channel);
    return 16'h0400 + 16'(channel) * 16'h80;
  endfunction

  task automatic reg_write(input int unsigned dut, input logic [15:0] addr, input logic [31:0] data);
    logic err;
    if (dut == 0) g_agent[0].u_apb.write_err(addr, data, 4'hF, err);
    else g_agent[1].u_apb.write_err(addr, data, 4'hF, err);
    if (err) begin
      failed++;
      $error("dut %0d: write 0x%04h = 0x%08h ended with PSLVERR", dut, addr, data);
    end
  endtask

  task automatic reg_read(input int unsigned dut, input logic [15:0] addr, output logic [31:0] data);
    logic err;
    if (dut == 0) g_agent[0].u_apb.read(addr, data, err);
    else g_agent[1].u_apb.read(addr, data, err);
    if (err) begin
      failed++;
      $error("dut %0d: read 0x%04h ended with PSLVERR", dut, addr);
    end
  endtask

  // product prototype from the channelizer's case folder
  task automatic load_prototype();
    real coef[];
    void'($value$plusargs("sync_fraction=%f", sync_fraction));
    if (prototype_loaded) return;
    $readmemh("dv/chz/cases/prototype.hex", prototype_words);
    coef = new[WindowTaps];
    for (int n = 0; n < WindowTaps; n++) begin
      if ($isunknown(prototype_words[n])) $fatal(1, "prototype tap %0d missing", n);
      coef[n] = real'($signed(prototype_words[n]));
    end
    for (int i = 0; i < NumInputs; i++) model.chz[i].load_prototype(coef);
    prototype_loaded = 1'b1;
  endtask

  // unsigned Q0.16
  function automatic logic [15:0] sync_word();
    real word;
    word = sync_fraction * 65536.0 + 0.5;
    return (word >= 65535.0) ? 16'hFFFF : 16'($rtoi(word));
  endfunction

  // the model's settings for a channel, which the registers then copy
  task automatic plan_channel_cfg(input int unsigned channel);
    cbm_refmodel_pkg::cbm_refmodel_cfg cfg;
    cfg = model.channels[channel].cfg;
    cfg.recommended(scenario.symbol_rate, scenario.alpha);
    cfg.input_sel = scenario.input_of[channel];
    cfg.bin = scenario.bin_of[channel];
    cfg.tune = 0;
    cfg.epoch_len = scenario.epoch_len;
    cfg.fly_window = FlyWindow;
    cfg.miss_limit = MissLimit;
    cfg.sync_thresh = keep_reset_sync ? ResetSync[15:0] : sync_word();
    if (keep_reset_gains) begin
      cfg.tr_kp = ResetTrGain[15:0];
      cfg.tr_ki = ResetTrGain[31:16];
      cfg.cr_kp = ResetCrGain[15:0];
      cfg.cr_ki = ResetCrGain[31:16];
      cfg.cr_kf = ResetCrAid[15:0];
      cfg.cr_k3 = ResetCrAid[31:16];
      cfg.car_lock_on = ResetCarLock[15:0];
      cfg.car_lock_off = ResetCarLock[31:16];
      cfg.sym_lock_on = ResetSymLock[15:0];
      cfg.sym_lock_off = ResetSymLock[31:16];
    end
    cfg.group_delay_ns = real'(group_delay_word()) / 65536.0;
    cfg.eq_enable = eq_ctrl_word[channel][0];
    cfg.eq_adapt = eq_ctrl_word[channel][1];
    cfg.eq_step = eq_ctrl_word[channel][11:8];
    if (eq_recommended) begin
      cfg.recommended_eq(scenario.symbol_rate, scenario.alpha);
      check_eq_table(cfg);
    end
  endtask

  // the constants of the specification's table for roll-off 0.25
  task automatic check_eq_table(input cbm_refmodel_pkg::cbm_refmodel_cfg cfg);
    logic [15:0] isi[3];
    logic [15:0] pulse[6];
    if (scenario.alpha != 0.25) return;
    case ($rtoi(scenario.symbol_rate))
      1250000: begin
        isi = '{16'h078F, 16'hFFBD, 16'hFFA2};
        pulse = '{16'h028F, 16'hFA0B, 16'h2B47, 16'h2B47, 16'hFA0B, 16'h028F};
      end
      2500000: begin
        isi = '{16'h00D5, 16'hFCF3, 16'h005A};
        pulse = '{16'h0341, 16'hF320, 16'h28BE, 16'h28BE, 16'hF320, 16'h0341};
      end
      5000000: begin
        isi = '{16'h0009, 16'hFFF9, 16'h0004};
        pulse = '{16'h05A6, 16'hF411, 16'h2831, 16'h2831, 16'hF411, 16'h05A6};
      end
      default: return;
    endcase
    foreach (isi[m])
      check(cfg.eq_isi[m] == isi[m], $sformatf("model p_%0d 0x%04h, table 0x%04h", m + 1,
                                               cfg.eq_isi[m], isi[m]));
    foreach (pulse[m])
      check(cfg.eq_pulse[m] == pulse[m], $sformatf("model q_%0d 0x%04h, table 0x%04h", m - 2,
                                                   cfg.eq_pulse[m], pulse[m]));
  endtask

  function automatic logic [31:0] group_delay_word();
    return 32'($rtoi(cbm_refmodel_pkg::NominalDelayNs * 65536.0 + 0.5));
  endfunction

  task automatic configure_channel(input int unsigned dut, input int unsigned channel,
                                   input int unsigned bin);
    logic [15:0] base;
    cbm_refmodel_pkg::cbm_refmodel_cfg cfg;
    base = chan_base(channel);
    cfg = model.channels[channel].cfg;

    reg_write(dut, base + ChanCtrl, 32'h0);
    for (int k = 0; k < MfUnique; k++)
      reg_write(dut, 16'h2000 + 16'(channel) * 16'h80 + 16'(k) * 16'h4, 32'($signed(cfg.mf_words[k])));
    reg_write(dut, base + ChanRoute, 32'(cfg.input_sel) | 32'(bin) << 8 | 32'(cfg.fll_enable) << 16 |
                                         32'(cfg.third_enable) << 17);
    reg_write(dut, base + ChanTune, 32'(cfg.tune));
    reg_write(dut, base + ChanInterval, 32'(cfg.interval));
    reg_write(dut, base + ChanEpochLen, 32'(cfg.epoch_len));
    reg_write(dut, base + ChanEpochPeriod, 32'($rtoi(scenario.period_ns() + 0.5)));
    if (keep_reset_gains) begin
      expect_word(dut, base + ChanTrGain, ResetTrGain);
      expect_word(dut, base + ChanCrGain, ResetCrGain);
      expect_word(dut, base + ChanCrAid, ResetCrAid);
      expect_word(dut, base + ChanCarLock, ResetCarLock);
      expect_word(dut, base + ChanSymLock, ResetSymLock);
    end else begin
      reg_write(dut, base + ChanTrGain, {cfg.tr_ki, cfg.tr_kp});
      reg_write(dut, base + ChanCrGain, {cfg.cr_ki, cfg.cr_kp});
      reg_write(dut, base + ChanCrAid, {cfg.cr_k3, cfg.cr_kf});
      reg_write(dut, base + ChanCarLock, {cfg.car_lock_off, cfg.car_lock_on});
      reg_write(dut, base + ChanSymLock, {cfg.sym_lock_off, cfg.sym_lock_on});
    end
    if (keep_reset_sync) expect_word(dut, base + ChanSync, ResetSync);
    else reg_write(dut, base + ChanSync, {4'd0, 4'(cfg.miss_limit), 8'(cfg.fly_window), cfg.sync_thresh});
    reg_write(dut, base + ChanGroupDelay, group_delay_word());
    if (eq_recommended) write_eq_constants(dut, channel);
    if (eq_ctrl_word[channel] != EqCtrlReset) reg_write(dut, base + ChanEqCtrl, eq_ctrl_word[channel]);
  endtask

  // q_-2 to q_3 in three words, then p_1 to p_3 in two, from the model's configuration
  task automatic write_eq_constants(input int unsigned dut, input int unsigned channel);
    cbm_refmodel_pkg::cbm_refmodel_cfg cfg;
    cfg = model.channels[channel].cfg;
    for (int w = 0; w < cbm_pkg::EqPulseTerms / 2; w++)
      reg_write(dut, chan_base(channel) + ChanEqPulse0 + 16'(4 * w),
                {cfg.eq_pulse[2*w+1], cfg.eq_pulse[2*w]});
    reg_write(dut, chan_base(channel) + ChanEqIsi0, {cfg.eq_isi[1], cfg.eq_isi[0]});
    reg_write(dut, chan_base(channel) + ChanEqIsi0 + 16'h4, {16'h0, cfg.eq_isi[2]});
  endtask

  task automatic expect_word(input int unsigned dut, input logic [15:0] addr,
                             input logic [31:0] expected);
    logic [31:0] value;
    if (dut >= Duts) return;
    reg_read(dut, addr, value);
    check(value == expected, $sformatf("dut %0d: 0x%04h reads 0x%08h, reset value 0x%08h", dut,
                                       addr, value, expected));
  endtask

  task automatic enable_channel(input int unsigned dut, input int unsigned channel);
    reg_write(dut, chan_base(channel) + ChanCtrl, 32'h1);
  endtask

  task automatic commit_now(input int unsigned dut);
    reg_write(dut, RegCommit, CommitNowBit);
  endtask

  // reset, then the whole configuration on every dut
  task automatic start_duts();
    load_prototype();
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) plan_channel_cfg(c);
    end
    running = 1'b1;
    repeat (20) @(posedge clk);
    release_request = 1'b1;
    while (release_sample < 0) @(posedge clk);
    model_start = release_sample + SampleZeroDelay;
    model.set_first_sample(model_start);
    repeat (SampleZeroDelay + 2) @(posedge clk);

    fork
      configure_dut(0);
      configure_dut(1);
    join

    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) model.channels[c].cfg.enable = 1;
    end
  endtask

  task automatic configure_dut(input int unsigned dut);
    for (int i = 0; i < NumInputs; i++) begin
      for (int n = 0; n < WindowTaps; n++)
        reg_write(dut, 16'h4000 + 16'(i) * 16'h800 + 16'(n) * 16'h4, 32'($signed(prototype_words[n])));
      reg_write(dut, chz_base(i) + ChzCtrl, ChzRun);
    end
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned bin;
      bin = (dut == 1 && twin_bin[c] >= 0) ? twin_bin[c] : scenario.bin_of[c];
      if (scenario.carrier_of[c] != null) configure_channel(dut, c, bin);
    end
    commit_now(dut);
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) enable_channel(dut, c);
    end
  endtask
