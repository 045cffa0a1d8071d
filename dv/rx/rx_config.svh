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
  localparam logic [15:0] ChanEqSearch = 16'h64;
  localparam logic [15:0] ChanEqStatus = 16'h70;
  localparam logic [15:0] ChanEqClear = 16'h74;
  localparam logic [31:0] EqCtrlReset = 32'h0007_DC00;
  localparam logic [31:0] EqSearchReset = 32'h100A_0C30;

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

  // equalizer control and search words of each channel, written where they differ from reset
  logic [31:0] eq_ctrl_word[NumChannels] = '{default: EqCtrlReset};
  logic [31:0] eq_search_word[NumChannels] = '{default: EqSearchReset};

  // equalizer cases load the recommended pulse table of their rate on every channel
  bit eq_recommended = 1'b0;
  localparam int unsigned EqTablePoints = 256;
  logic [31:0] eq_table_words[2*EqTablePoints];
  bit eq_table_ready = 1'b0;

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
    if (eq_recommended) begin
      prepare_eq_table();
      model_eq_table(channel);
    end
    model_eq_control(channel, eq_ctrl_word[channel], eq_search_word[channel]);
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
    if (eq_recommended) write_eq_table(dut, channel);
    if (eq_search_word[channel] != EqSearchReset)
      reg_write(dut, base + ChanEqSearch, eq_search_word[channel]);
    if (eq_ctrl_word[channel] != EqCtrlReset) reg_write(dut, base + ChanEqCtrl, eq_ctrl_word[channel]);
  endtask

  // equalizer windows, fields and states
  localparam logic [15:0] EqEstimateBase = 16'h2800;
  localparam logic [15:0] EqTableBase = 16'h8000;
  localparam int unsigned EqEstimateWords = 5;
  localparam int unsigned EstStateWord = 4;
  localparam int unsigned EqSatFlag = 2;
  localparam int unsigned EqLimitFlag = 3;
  localparam int unsigned EchoSearching = 0;
  localparam int unsigned EchoNone = 1;
  localparam int unsigned EchoTracking = 2;
  localparam int unsigned EchoLimit = 3;
  localparam real EqGainScale = 1024.0;
  localparam real EqDelayScale = 65536.0;
  localparam logic [31:0] EqRunWord = EqCtrlReset | 32'h3;
  localparam int unsigned EqSettleReset = 5000;

  // an estimate access waits at most two of its channel's tokens, and PREADY follows the ack
  localparam int unsigned EstimateAccessCycles = 33;

  typedef struct {
    logic [31:0] word[EqEstimateWords];
    real gain_re;
    real gain_im;
    real delay;
    real amp;
    int unsigned echo;
  } rx_eq_estimate_t;

  typedef struct {
    longint sample;
    logic [31:0] word[EqEstimateWords];
  } rx_eq_snapshot_t;

  function automatic logic [15:0] eq_estimate_addr(int unsigned channel, int unsigned word);
    return EqEstimateBase + 16'(channel) * 16'h100 + 16'(word) * 16'h4;
  endfunction

  function automatic logic [15:0] eq_table_addr(int unsigned channel, int unsigned word);
    return EqTableBase + 16'(channel) * 16'h800 + 16'(word) * 16'h4;
  endfunction

  // a step left out keeps the reset value's
  function automatic logic [31:0] eq_ctrl(bit on, bit adapt, int gain_step = -1,
                                          int delay_step = -1, int ref_step = -1);
    logic [31:0] word;
    word = EqCtrlReset & ~32'h3 | 32'(on) | 32'(adapt) << 1;
    if (gain_step >= 0) word[11:8] = 4'(gain_step);
    if (delay_step >= 0) word[15:12] = 4'(delay_step);
    if (ref_step >= 0) word[19:16] = 4'(ref_step);
    return word;
  endfunction

  function automatic rx_eq_estimate_t decode_estimate(logic [31:0] word[EqEstimateWords]);
    rx_eq_estimate_t est;
    est.word = word;
    est.gain_re = real'($signed(word[0])) / EqGainScale;
    est.gain_im = real'($signed(word[1])) / EqGainScale;
    est.delay = real'(word[2]) / EqDelayScale;
    est.amp = real'($signed(word[3])) / EqGainScale;
    est.echo = word[EstStateWord][1:0];
    return est;
  endfunction

  function automatic string estimate_text(rx_eq_estimate_t est);
    return $sformatf("gain %.3f %.3fj delay %.4f amp %.2f echo %0d", est.gain_re, est.gain_im,
                     est.delay, est.amp, est.echo);
  endfunction

  // the recommended table of the rate from the model's function, checked against the table
  // that dv/eq/eq_taps.py prints where the run names it
  task automatic prepare_eq_table();
    string path;
    if (eq_table_ready) return;
    cbm_eq_model_pkg::recommended_table(scenario.symbol_rate, scenario.alpha, eq_table_words);
    check(eq_table_words[0] == 32'h0004_0000, $sformatf(
          "table point 0 is 0x%08h, the pulse's centre scaled to 1 is 0x00040000", eq_table_words[0]));
    if ($value$plusargs("eq_table=%s", path)) compare_eq_table(path);
    eq_table_ready = 1'b1;
  endtask

  task automatic compare_eq_table(input string path);
    int handle;
    int points;
    int differ;
    string text;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot read %s", path);
    points = 0;
    differ = 0;
    while ($fgets(text, handle) > 0) begin
      int index;
      real t;
      real g;
      real s;
      logic [31:0] value;
      logic [31:0] slope;
      if (text.len() == 0 || text.getc(0) == "#") continue;
      if ($sscanf(text, "%d %f %f %f 0x%h 0x%h", index, t, g, s, value, slope) != 6 ||
          index < 0 || index >= EqTablePoints) begin
        check(1'b0, $sformatf("%s: unparsed line: %s", path, text));
        continue;
      end
      points++;
      if (eq_table_words[2*index] != 32'($signed(value[19:0])) ||
          eq_table_words[2*index+1] != 32'($signed(slope[18:0])))
        differ++;
    end
    $fclose(handle);
    $display("pulse table: %0d points read from %s, %0d differ from the model's", points, path,
             differ);
    check(points == EqTablePoints && differ == 0, $sformatf(
          "pulse table: %0d of %0d points read, %0d differ from the model's", points,
          EqTablePoints, differ));
  endtask

  function automatic void model_eq_table(int unsigned channel);
    model.channels[channel].cfg.eq_table = eq_table_words;
    model.channels[channel].load_eq_table();
  endfunction

  // the model follows a committed control and search word
  function automatic void model_eq_control(int unsigned channel, logic [31:0] ctrl,
                                           logic [31:0] search);
    cbm_refmodel_pkg::cbm_refmodel_cfg cfg;
    cfg = model.channels[channel].cfg;
    cfg.eq_enable = ctrl[0];
    cfg.eq_adapt = ctrl[1];
    cfg.eq_step_gain = ctrl[11:8];
    cfg.eq_step_delay = ctrl[15:12];
    cfg.eq_step_ref = ctrl[19:16];
    cfg.eq_threshold = search[15:0];
    cfg.eq_floor = search[20:16];
    cfg.eq_lost = search[31:24];
  endfunction

  function automatic void model_eq_clear(int unsigned channel);
    model.channels[channel].eq.clear_pending = 1;
  endfunction

  function automatic void model_eq_write(int unsigned channel, int unsigned word,
                                         logic [31:0] data);
    model.channels[channel].eq.request_access(word, 1'b1, data);
  endfunction

  function automatic rx_eq_estimate_t model_estimate(int unsigned channel);
    logic [31:0] word[EqEstimateWords];
    for (int w = 0; w < EqEstimateWords; w++)
      word[w] = model.channels[channel].eq.estimate_word(w);
    return decode_estimate(word);
  endfunction

  task automatic write_eq_table(input int unsigned dut, input int unsigned channel);
    for (int w = 0; w < 2 * EqTablePoints; w++)
      reg_write(dut, eq_table_addr(channel, w), eq_table_words[w]);
  endtask

  int unsigned worst_estimate_wait = 0;

  task automatic read_estimate(input int unsigned dut, input int unsigned channel,
                               output rx_eq_estimate_t est);
    logic [31:0] word[EqEstimateWords];
    for (int w = 0; w < EqEstimateWords; w++) begin
      reg_read(dut, eq_estimate_addr(channel, w), word[w]);
      if (dut == 0 && g_agent[0].u_apb.last_wait_cycles > worst_estimate_wait)
        worst_estimate_wait = g_agent[0].u_apb.last_wait_cycles;
    end
    est = decode_estimate(word);
  endtask

  // The block and the model need not change their estimates in the same cycle: the model
  // runs ahead by the path from the pins to the equalizer, and the two can end their blocks
  // some tokens apart. The model's estimate is therefore kept with the cycle at which it
  // changed, and a read of the block is compared with the model's estimate eq_lag cycles
  // before the read, which may lie after it.
  rx_eq_snapshot_t model_history[NumChannels][$];
  longint model_boundaries[NumChannels][$];
  int unsigned seen_takes[NumChannels];
  int unsigned seen_gen[NumChannels];
  int unsigned seen_blocks[NumChannels];
  bit eq_watch = 1'b0;
  longint eq_lag = 0;
  longint eq_lag_of[NumChannels] = '{default: 0};
  bit eq_lag_known[NumChannels] = '{default: 1'b0};

  function automatic longint lag_of(int unsigned channel);
    return eq_lag_known[channel] ? eq_lag_of[channel] : eq_lag;
  endfunction

  always @(negedge clk) begin
    if (eq_watch && model_start >= 0) begin
      for (int c = 0; c < NumChannels; c++) begin
        cbm_eq_model_pkg::cbm_eq_model eq;
        eq = model.channels[c].eq;
        if (eq.blocks != seen_blocks[c]) begin
          seen_blocks[c] = eq.blocks;
          model_boundaries[c].push_back(sample_count);
          if (model_boundaries[c].size() > 64) void'(model_boundaries[c].pop_front());
        end
        if (eq.takes != seen_takes[c] || eq.gen != seen_gen[c] || model_history[c].size() == 0)
        begin
          rx_eq_snapshot_t snapshot;
          seen_takes[c] = eq.takes;
          seen_gen[c] = eq.gen;
          snapshot.sample = sample_count;
          for (int w = 0; w < EqEstimateWords; w++) snapshot.word[w] = eq.estimate_word(w);
          model_history[c].push_back(snapshot);
          if (model_history[c].size() > 64) void'(model_history[c].pop_front());
        end
      end
    end
  end

  function automatic rx_eq_estimate_t model_estimate_at(int unsigned channel, longint sample);
    logic [31:0] word[EqEstimateWords];
    if (model_history[channel].size() == 0) return model_estimate(channel);
    word = model_history[channel][0].word;
    for (int i = 0; i < model_history[channel].size(); i++)
      if (model_history[channel][i].sample <= sample) word = model_history[channel][i].word;
    return decode_estimate(word);
  endfunction

  // the block's estimate is allowed the model's rounding of the same sums
  localparam real GainTolerance = 0.02;
  localparam real GainFloor = 2.0;
  localparam real DelayTolerance = 0.02;
  localparam real AmpTolerance = 0.01;

  function automatic bit estimates_agree(rx_eq_estimate_t block, rx_eq_estimate_t ref_est);
    real gain_off;
    real gain_size;
    gain_off = $sqrt((block.gain_re - ref_est.gain_re) ** 2 + (block.gain_im - ref_est.gain_im) ** 2);
    gain_size = $sqrt(ref_est.gain_re ** 2 + ref_est.gain_im ** 2);
    return block.echo == ref_est.echo && gain_off <= GainTolerance * gain_size + GainFloor &&
        (block.echo < EchoTracking || (block.delay - ref_est.delay <= DelayTolerance &&
                                       ref_est.delay - block.delay <= DelayTolerance)) &&
        (block.amp - ref_est.amp <= AmpTolerance * ref_est.amp + GainFloor) &&
        (ref_est.amp - block.amp <= AmpTolerance * ref_est.amp + GainFloor);
  endfunction

  // the block's estimate now against the model's in use at the same data
  task automatic compare_estimate(input int unsigned channel, input string when);
    rx_eq_estimate_t block;
    rx_eq_estimate_t ref_est;
    longint read_end;
    read_estimate(0, channel, block);
    read_end = sample_count;
    if (lag_of(channel) < 0) repeat (-lag_of(channel) + 4) @(posedge clk);
    ref_est = model_estimate_at(channel, read_end - lag_of(channel));
    check(estimates_agree(block, ref_est), $sformatf(
          "channel %0d %s: estimate %s, model %s", channel, when, estimate_text(block),
          estimate_text(ref_est)));
  endtask

  // Cycles from the model's change of its estimate to the block's, from the amplitude word read
  // back to back while the channel adapts, each change against the nearest change of the
  // model's before or after it.
  task automatic measure_eq_lag(input int unsigned channel, input int unsigned blocks);
    longint changed[$];
    longint lags[$];
    logic [31:0] previous;
    logic [31:0] value;
    longint limit;
    reg_read(0, eq_estimate_addr(channel, 3), previous);
    limit = sample_count + longint'(blocks + 2) * longint'($rtoi(block_cycles()));
    while (changed.size() < blocks && sample_count < limit) begin
      reg_read(0, eq_estimate_addr(channel, 3), value);
      if (value != previous) begin
        changed.push_back(sample_count);
        previous = value;
      end
    end
    repeat ($rtoi(block_cycles())) @(posedge clk);
    foreach (changed[k]) begin
      longint nearest;
      longint best;
      best = -1;
      nearest = 0;
      for (int i = 0; i < model_history[channel].size(); i++) begin
        longint offset;
        offset = changed[k] - model_history[channel][i].sample;
        if (best < 0 || (offset < 0 ? -offset : offset) < best) begin
          best = offset < 0 ? -offset : offset;
          nearest = offset;
        end
      end
      if (best >= 0) lags.push_back(nearest);
    end
    check(lags.size() >= 3, $sformatf("channel %0d: %0d estimate changes seen to time the block against the model",
                                      channel, lags.size()));
    if (lags.size() == 0) return;
    lags.sort();
    eq_lag = lags[lags.size()/2];
    eq_lag_of[channel] = eq_lag;
    eq_lag_known[channel] = 1'b1;
    $display("channel %0d: the block's estimate changes %0d cycles after the model's (%0d to %0d)",
             channel, eq_lag, lags[0], lags[lags.size()-1]);
  endtask

  // an event given to the model and the block at the same data, whichever goes first
  task automatic model_lead(input longint lag);
    if (lag > 2) repeat (lag - 2) @(posedge clk);
  endtask

  task automatic block_lead(input longint lag);
    if (lag < -2) repeat (-lag - 2) @(posedge clk);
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
