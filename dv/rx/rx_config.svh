  // register offsets, as in the register header
  localparam logic [15:0] RegCommit = 16'h0008;
  localparam logic [15:0] RegSoftReset = 16'h0010;
  localparam logic [15:0] RegFrame = 16'h0020;
  localparam logic [31:0] CommitNowBit = 32'h2;
  localparam int unsigned SoftResetChanShift = 8;

  localparam logic [15:0] ChzCtrl = 16'h00;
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
  localparam logic [15:0] ChanCrcErrors = 16'h40;
  localparam logic [15:0] ChanCycleSlips = 16'h44;
  localparam logic [15:0] ChanLockLosses = 16'h48;
  localparam logic [15:0] ChanSyncMisses = 16'h4C;
  localparam logic [15:0] NcoTimeNs = 16'h0A20;

  localparam int unsigned MfUnique = 17;
  localparam int unsigned FlyWindow = 4;
  localparam int unsigned MissLimit = 3;

  // soft-symbol amplitude per unit of carrier amplitude at the adc, measured on the block at
  // 2.5 MBd, and the hit level as a share of a full match
  real soft_per_amplitude = 270.0;
  real sync_fraction = 0.6;
  localparam int unsigned WindowTaps = 512;
  localparam int unsigned CoefW = 18;

  // reset release to the first sample of frame 0: two synchronizer stages and the input register
  localparam int unsigned SampleZeroDelay = 2;

  int twin_bin[NumChannels];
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
    void'($value$plusargs("soft=%f", soft_per_amplitude));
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

  // matched filter taps, 17 unique words with the centre tap last
  function automatic logic [CoefW-1:0] mf_word(int unsigned index, real samples_per_symbol, real roll_off);
    real scale;
    real value;
    scale = 0.0;
    for (int k = 0; k < 2 * MfUnique - 1; k++) begin
      real tap;
      tap = cbm_refmodel_pkg::rrc((real'(k) - (MfUnique - 1)) / samples_per_symbol, roll_off);
      scale += (tap < 0.0) ? -tap : tap;
    end
    value = cbm_refmodel_pkg::rrc((real'(index) - (MfUnique - 1)) / samples_per_symbol, roll_off);
    return CoefW'($rtoi(value / scale * 131071.0 + ((value >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // the threshold register holds half the correlation level, in soft-symbol LSBs
  function automatic logic [15:0] sync_word(real carrier_amplitude);
    return 16'($rtoi(sync_fraction * 64.0 * soft_per_amplitude * carrier_amplitude / 2.0 + 0.5));
  endfunction

  // loop gain word: shift in 15:11, mantissa in 10:0
  function automatic logic [15:0] gain_word(int shift, int mantissa);
    return 16'((shift << 11) | mantissa);
  endfunction

  // one step per octave of symbol rate
  function automatic int rate_step(real symbol_rate);
    return (symbol_rate < 2.0e6) ? 1 : (symbol_rate < 4.0e6) ? 0 : -1;
  endfunction

  task automatic configure_channel(input int unsigned dut, input int unsigned channel,
                                   input int unsigned input_index, input int unsigned bin,
                                   input real samples_per_symbol, input int unsigned epoch_len,
                                   input real period_ns);
    logic [15:0] base;
    logic [31:0] interval;
    int step;
    base = chan_base(channel);
    interval = 32'($rtoi(samples_per_symbol / 2.0 * 1048576.0 + 0.5));

    reg_write(dut, base + ChanCtrl, 32'h0);
    for (int k = 0; k < MfUnique; k++)
      reg_write(dut, 16'h2000 + 16'(channel) * 16'h80 + 16'(k) * 16'h4,
                32'($signed(mf_word(k, samples_per_symbol, scenario.alpha))));
    reg_write(dut, base + ChanRoute, (32'(input_index) & 32'h1) | (32'(bin) << 8) | (32'h1 << 16));
    reg_write(dut, base + ChanTune, 32'h0);
    reg_write(dut, base + ChanInterval, interval);
    reg_write(dut, base + ChanEpochLen, 32'(epoch_len));
    reg_write(dut, base + ChanEpochPeriod, 32'($rtoi(period_ns + 0.5)));
    step = rate_step(scenario.symbol_rate);
    reg_write(dut, base + ChanTrGain, {gain_word(4 + step, 1571), gain_word(12 + step, 1819)});
    reg_write(dut, base + ChanCrGain, {gain_word(12 - step, 1517), gain_word(11, 1853)});
    reg_write(dut, base + ChanCrAid, {16'd0, gain_word(14 - step, 1335)});
    reg_write(dut, base + ChanCarLock, {16'd1229, 16'd2048});
    reg_write(dut, base + ChanSymLock, {16'd1024, 16'd2048});
    reg_write(dut, base + ChanSync, {4'd0, 4'(MissLimit), 8'(FlyWindow),
                                     sync_word(scenario.carrier_of[channel].amplitude)});
    reg_write(dut, base + ChanGroupDelay, 32'($rtoi(cbm_refmodel_pkg::NominalDelayNs * 65536.0)));
  endtask

  task automatic enable_channel(input int unsigned dut, input int unsigned channel);
    reg_write(dut, chan_base(channel) + ChanCtrl, 32'h1);
  endtask

  task automatic commit_now(input int unsigned dut);
    reg_write(dut, RegCommit, CommitNowBit);
  endtask

  task automatic configure_model_channel(input int unsigned channel, input int unsigned input_index,
                                         input int unsigned bin, input real samples_per_symbol,
                                         input int unsigned epoch_len);
    cbm_refmodel_pkg::cbm_refmodel_cfg cfg;
    cfg = model.channels[channel].cfg;
    cfg.enable = 1;
    cfg.input_sel = input_index;
    cfg.bin = bin;
    cfg.tune = 0;
    cfg.epoch_len = epoch_len;
    cfg.interval = real'($rtoi(samples_per_symbol / 2.0 * 1048576.0 + 0.5)) / 1048576.0;
    for (int k = 0; k < 2 * MfUnique - 1; k++) begin
      int unsigned unique_index;
      unique_index = (k < MfUnique) ? k : 2 * (MfUnique - 1) - k;
      cfg.mf_coef[k] = real'($signed(mf_word(unique_index, samples_per_symbol, scenario.alpha))) /
                       65536.0;
    end
  endtask

  // reset, then the whole configuration on every dut
  task automatic start_duts();
    load_prototype();
    running = 1'b1;
    rst_n = 1'b0;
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
      if (scenario.carrier_of[c] != null)
        configure_model_channel(c, scenario.input_of[c], scenario.bin_of[c],
                                scenario.samples_per_symbol(), scenario.epoch_len);
    end
  endtask

  task automatic configure_dut(input int unsigned dut);
    for (int i = 0; i < NumInputs; i++) begin
      for (int n = 0; n < WindowTaps; n++)
        reg_write(dut, 16'h4000 + 16'(i) * 16'h800 + 16'(n) * 16'h4, 32'($signed(prototype_words[n])));
      reg_write(dut, chz_base(i) + ChzCtrl, 32'h0000_1003);
    end
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned bin;
      bin = (dut == 1 && twin_bin[c] >= 0) ? twin_bin[c] : scenario.bin_of[c];
      if (scenario.carrier_of[c] != null)
        configure_channel(dut, c, scenario.input_of[c], bin, scenario.samples_per_symbol(),
                          scenario.epoch_len, scenario.period_ns());
    end
    commit_now(dut);
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) enable_channel(dut, c);
    end
  endtask
