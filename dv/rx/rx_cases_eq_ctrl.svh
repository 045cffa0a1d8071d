  localparam logic [15:0] SelEqSettleAddr = 16'h082C;
  localparam logic [15:0] IntStatusAddr = 16'h0014;
  localparam logic [15:0] IntEnableAddr = 16'h0018;
  localparam int unsigned ChannelErrorBit = 24;

  // a block update waits at most one block of its channel, so events are timed in blocks
  localparam int unsigned BlockSymbols = 32;

  // A per-epoch ToA of the block against the model's on the same samples. Their loops part by
  // a few ns per epoch at 15 dB with the equalizer off, while a strobe of the 64-strobe fit
  // placed a symbol off moves the fit by several ns at 5 MBd, or by far more near its ends.
  localparam real ToaModelTolerance = 10.0;
  localparam real ToaTruthTolerance = 30.0;

  // equalizer words of every channel of each dut, as committed
  logic [31:0] eq_control[2][NumChannels];
  longint eq_on_sample = 0;

  function automatic real block_cycles();
    return real'(BlockSymbols) * scenario.symbol_ns() / ClockNs;
  endfunction

  // the model takes a committed word at the same data as the block, eq_lag cycles earlier
  task automatic commit_eq(input int unsigned dut, input int unsigned channel,
                           input logic [31:0] word);
    reg_write(dut, chan_base(channel) + ChanEqCtrl, word);
    eq_control[dut][channel] = word;
    if (dut != 0) begin
      commit_now(dut);
      return;
    end
    if (lag_of(channel) >= 0) begin
      model_eq_control(channel, word, eq_search_word[channel]);
      model_lead(lag_of(channel));
      commit_now(dut);
    end else begin
      commit_now(dut);
      block_lead(lag_of(channel));
      model_eq_control(channel, word, eq_search_word[channel]);
    end
  endtask

  // every channel's staged control word to the model, then one commit
  task automatic commit_all();
    if (eq_lag >= 0) begin
      for (int c = 0; c < NumChannels; c++)
        model_eq_control(c, eq_control[0][c], eq_search_word[c]);
      model_lead(eq_lag);
      commit_now(0);
    end else begin
      commit_now(0);
      block_lead(eq_lag);
      for (int c = 0; c < NumChannels; c++)
        model_eq_control(c, eq_control[0][c], eq_search_word[c]);
    end
  endtask

  task automatic clear_eq(input int unsigned channel);
    if (lag_of(channel) >= 0) begin
      model_eq_clear(channel);
      model_lead(lag_of(channel));
      reg_write(0, chan_base(channel) + ChanEqClear, 32'h1);
    end else begin
      reg_write(0, chan_base(channel) + ChanEqClear, 32'h1);
      block_lead(lag_of(channel));
      model_eq_clear(channel);
    end
  endtask

  // an estimate write that the block must take, and the model with it
  task automatic write_estimate(input int unsigned channel, input int unsigned word,
                                input logic [31:0] data);
    logic err;
    if (lag_of(channel) >= 0) begin
      model_eq_write(channel, word, data);
      model_lead(lag_of(channel));
    end
    g_agent[0].u_apb.write_err(eq_estimate_addr(channel, word), data, 4'hF, err);
    check(!err, $sformatf("channel %0d: estimate word %0d write ended with PSLVERR", channel, word));
    if (lag_of(channel) < 0) begin
      block_lead(lag_of(channel));
      model_eq_write(channel, word, data);
    end
  endtask

  // start-up with the equalizer words committed with the rest, before the channels are enabled
  task automatic start_eq_case();
    eq_recommended = 1'b1;
    eq_watch = 1'b1;
    for (int i = 0; i < NumInputs; i++) tx[i].noise_sigma = scenario.noise_sigma;
    load_prototype();
    for (int c = 0; c < NumChannels; c++) begin
      eq_ctrl_word[c] = eq_control[0][c];
      if (scenario.carrier_of[c] != null) plan_channel_cfg(c);
    end
    running = 1'b1;
    repeat (20) @(posedge clk);
    release_request = 1'b1;
    while (release_sample < 0) @(posedge clk);
    model_start = release_sample + SampleZeroDelay;
    model.set_first_sample(model_start);
    repeat (SampleZeroDelay + 2) @(posedge clk);
    eq_on_sample = sample_count;
    fork
      configure_eq_dut(0);
      configure_eq_dut(1);
    join
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) model.channels[c].cfg.enable = 1;
    end
    calibrate_local_time(0);
    if (Twin) calibrate_local_time(1);
  endtask

  task automatic configure_eq_dut(input int unsigned dut);
    if (dut >= Duts) return;
    for (int i = 0; i < NumInputs; i++) begin
      for (int n = 0; n < WindowTaps; n++)
        reg_write(dut, 16'h4000 + 16'(i) * 16'h800 + 16'(n) * 16'h4, 32'($signed(prototype_words[n])));
      reg_write(dut, chz_base(i) + ChzCtrl, ChzRun);
    end
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned bin;
      bin = (dut == 1 && twin_bin[c] >= 0) ? twin_bin[c] : scenario.bin_of[c];
      eq_ctrl_word[c] = EqCtrlReset;
      if (scenario.carrier_of[c] != null) begin
        configure_channel(dut, c, bin);
        if (eq_control[dut][c] != EqCtrlReset)
          reg_write(dut, chan_base(c) + ChanEqCtrl, eq_control[dut][c]);
      end
    end
    commit_now(dut);
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) enable_channel(dut, c);
    end
  endtask

  // echo of every carrier from +echo and +echo_delay, 0.1 at 1 us unless given
  function automatic void plan_echo();
    if (!$test$plusargs("echo=")) scenario.echo_gain = 0.1;
    scenario.echo_delay_ns = 1000.0;
    void'($value$plusargs("echo_delay=%f", scenario.echo_delay_ns));
  endfunction

  function automatic void note_echoes();
    for (int c = 0; c < NumChannels; c++) begin
      eq_true_gain[c] = scenario.carrier_of[c].echo_gain;
      eq_true_delay[c] = scenario.carrier_of[c].echo_delay_ns / scenario.symbol_ns();
    end
  endfunction

  // every locked record shows the equalizer on and adapting, and none is settled before the
  // threshold's symbols have passed since the equalizer was switched on
  task automatic check_record_eq(input int unsigned channel, input longint on_sample);
    int unsigned locked_records;
    int unsigned wrong;
    real earliest_ns;
    locked_records = 0;
    wrong = 0;
    earliest_ns = real'(on_sample) * ClockNs + real'(EqSettleReset) * scenario.symbol_ns();
    for (int i = 0; i < whole_records[0][channel].size(); i++) begin
      logic [3*128-1:0] beats;
      logic [4:0] state;
      beats = whole_records[0][channel][i];
      state = record_eq(beats);
      if (state[2] && real'(whole_arrival[0][channel][i]) * ClockNs < earliest_ns) wrong++;
      else if (beats[10] && beats[11] && state[1:0] != 2'b11) wrong++;
      else if (!state[0]) wrong++;
      if (beats[10] && beats[11]) locked_records++;
    end
    $display("channel %0d: %0d locked records, %0d with the wrong equalizer state", channel,
             locked_records, wrong);
    check(locked_records > 0 && wrong == 0,
          $sformatf("channel %0d: %0d of %0d records with the wrong equalizer state", channel, wrong,
                    whole_records[0][channel].size()));
  endtask

  // after the block reset the channels' first tokens come only after the front end's latency
  localparam int unsigned BlockResetAccessCycles = 41;

  task automatic timed_estimate_read(input int unsigned channel, input string when,
                                     input int unsigned limit = EstimateAccessCycles);
    logic [31:0] value;
    logic err;
    g_agent[0].u_apb.read(eq_estimate_addr(channel, EstStateWord), value, err);
    $display("estimate read %s: %0d wait cycles", when, g_agent[0].u_apb.last_wait_cycles);
    check(!err && g_agent[0].u_apb.last_wait_cycles <= limit,
          $sformatf("estimate read %s: PSLVERR %0d after %0d wait cycles, at most %0d", when, err,
                    g_agent[0].u_apb.last_wait_cycles, limit));
  endtask

  task automatic expect_cleared(input int unsigned channel, input string when);
    rx_eq_estimate_t est;
    read_estimate(0, channel, est);
    check(est.word[0] == 0 && est.word[1] == 0 && est.echo == EchoSearching, $sformatf(
          "channel %0d %s: %s, a cleared estimate has zero gain and is searching", channel, when,
          estimate_text(est)));
  endtask

  // wait for the model's next block boundary of a channel, then a share of a block
  task automatic wait_block_phase(input int unsigned channel, input real share);
    int unsigned blocks;
    blocks = model.channels[channel].eq.blocks;
    while (model.channels[channel].eq.blocks == blocks) @(posedge clk);
    repeat ($rtoi(share * block_cycles())) @(posedge clk);
  endtask

  task automatic wait_echo(input int unsigned channel, input int unsigned state,
                           input real limit_symbols, output bit reached);
    eq_status_t status;
    real limit_ns;
    limit_ns = real'(sample_count) * ClockNs + limit_symbols * scenario.symbol_ns();
    do begin
      run_until_ns(real'(sample_count) * ClockNs + 16.0 * scenario.symbol_ns());
      read_eq_status(0, channel, status);
    end while (status.echo != state && real'(sample_count) * ClockNs < limit_ns);
    reached = status.echo == state;
  endtask

  // every channel of a set tracking, within a limit for all together
  task automatic wait_tracking(input bit watched[NumChannels], input real limit_symbols,
                               input string when);
    real limit_ns;
    bit pending;
    bit tracking[NumChannels];
    limit_ns = real'(sample_count) * ClockNs + limit_symbols * scenario.symbol_ns();
    foreach (tracking[c]) tracking[c] = !watched[c];
    do begin
      run_until_ns(real'(sample_count) * ClockNs + 32.0 * scenario.symbol_ns());
      pending = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        eq_status_t status;
        if (tracking[c]) continue;
        read_eq_status(0, c, status);
        tracking[c] = status.echo == EchoTracking;
        if (!tracking[c]) pending = 1'b1;
      end
    end while (pending && real'(sample_count) * ClockNs < limit_ns);
    for (int c = 0; c < NumChannels; c++)
      check(tracking[c], $sformatf("channel %0d not tracking %.0f symbols %s", c, limit_symbols, when));
  endtask

  // the block's estimate against the model's at a third of each of the next blocks
  task automatic follow_model(input int unsigned channel, input int unsigned blocks,
                              input string when);
    for (int k = 0; k < blocks; k++) begin
      wait_block_phase(channel, 0.33);
      compare_estimate(channel, $sformatf("%s, block %0d", when, k + 1));
    end
  endtask

  // ToA of every epoch of a channel against the model's and the truth
  task automatic compare_toa(input int unsigned channel, input longint from_epoch,
                             input longint to_epoch);
    int unsigned compared;
    real worst;
    compared = 0;
    worst = 0.0;
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      real block_error;
      real model_error;
      if (!toa_pair(channel, e, block_error, model_error)) continue;
      compared++;
      if ($sqrt((block_error - model_error) ** 2) > worst) worst = $sqrt((block_error - model_error) ** 2);
      check($sqrt((block_error - model_error) ** 2) <= ToaModelTolerance &&
                $sqrt(block_error ** 2) <= ToaTruthTolerance,
            $sformatf("channel %0d epoch %0d: ToA error %.3f ns, model %.3f ns", channel, e,
                      block_error, model_error));
    end
    $display("channel %0d: %0d ToAs from epoch %0d, at most %.3f ns from the model's", channel,
             compared, from_epoch, worst);
    check(compared > 0, $sformatf("channel %0d: no ToA compared from epoch %0d", channel, from_epoch));
  endtask

  // equalizer on and adapting from reset on every channel; with steps_low the steps below 4
  // of the first block must act as 4, which the second block of the twin build runs
  task automatic case_eq_acquisition();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    bit low;
    low = $test$plusargs("steps_low");
    if (low && !Twin) $fatal(1, "the low-step case needs the twin build");
    plan_echo();
    plan_channels(0.0);
    note_echoes();
    for (int c = 0; c < NumChannels; c++) begin
      eq_control[0][c] = low ? eq_ctrl(1, 1, 1, 2, 3) : eq_ctrl(1, 1);
      eq_control[1][c] = low ? eq_ctrl(1, 1, 4, 4, 4) : eq_control[0][c];
    end
    start_eq_case();
    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
    if (!low) for (int c = 0; c < NumChannels; c++) measure_eq_lag(c, 3);
    for (int c = 0; c < NumChannels; c++) begin
      eq_status_t status;
      logic [31:0] flags;
      check_acquired(c, rtl_locked[c], model_locked[c]);
      if (rtl_locked[c] == NoEpoch) compare_late(c);
      else compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      read_eq_status(0, c, status);
      $display("channel %0d equalizer: %s", c, eq_text(status));
      check(status.on && status.adapting && status.equalized && status.count > 0,
            $sformatf("channel %0d equalizer status: %s", c, eq_text(status)));
      check(status.settled == (status.count >= EqSettleReset),
            $sformatf("channel %0d settled flag against the count: %s", c, eq_text(status)));
      reg_read(0, chan_base(c) + ChanFlags, flags);
      if (!low)
        check(!flags[EqSatFlag] && !flags[EqLimitFlag],
              $sformatf("channel %0d: equalizer flags 0x%08h", c, flags));
      check_record_eq(c, eq_on_sample);
      if (!low) begin
        wait_block_phase(c, 0.33);
        compare_estimate(c, "after acquisition");
      end
    end

    // adaptation stopped on every channel with one commit, then the estimate held still
    for (int c = 0; c < NumChannels; c++) begin
      eq_control[0][c][1] = 1'b0;
      reg_write(0, chan_base(c) + ChanEqCtrl, eq_control[0][c]);
    end
    commit_all();
    repeat ($rtoi(2.5 * block_cycles())) @(posedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      rx_eq_estimate_t first_read;
      rx_eq_estimate_t second_read;
      read_estimate(0, c, first_read);
      repeat ($rtoi(3.0 * block_cycles())) @(posedge clk);
      read_estimate(0, c, second_read);
      check(first_read.word == second_read.word, $sformatf(
            "channel %0d: estimate moved with adaptation off: %s, then %s", c,
            estimate_text(first_read), estimate_text(second_read)));
      if (!low) compare_estimate(c, "with adaptation off");
    end
    $display("longest estimate read: %0d wait cycles", worst_estimate_wait);
    check(worst_estimate_wait <= EstimateAccessCycles, $sformatf(
          "estimate read waited %0d cycles, at most %0d", worst_estimate_wait, EstimateAccessCycles));

    if (low) begin
      for (int c = 0; c < NumChannels; c++) begin
        int unsigned differ;
        differ = 0;
        for (int i = 0; i < whole_records[0][c].size() && i < whole_records[1][c].size(); i++)
          if (whole_records[0][c][i] != whole_records[1][c][i]) differ++;
        check(whole_records[0][c].size() == whole_records[1][c].size() && differ == 0,
              $sformatf("channel %0d: %0d of %0d records differ between steps 1, 2, 3 and steps 4, %0d in the second block",
                        c, differ, whole_records[0][c].size(), whole_records[1][c].size()));
        begin
          rx_eq_estimate_t est[2];
          fork
            read_estimate(0, c, est[0]);
            read_estimate(1, c, est[1]);
          join
          check(est[0].word == est[1].word, $sformatf(
                "channel %0d: estimate %s with steps 1, 2, 3 and %s with steps 4", c,
                estimate_text(est[0]), estimate_text(est[1])));
        end
      end
    end
  endtask

  // Channel 0 alike in both duts; the other channels carry other carriers and echoes, adapt
  // with other steps, and are cleared, reset, retuned and written in the twin only.
  task automatic case_eq_isolation();
    longint rtl_locked;
    longint model_locked;
    int unsigned compared;
    cbm_tx_carrier spare;
    if (!Twin) $fatal(1, "the isolation case needs the twin build");
    plan_echo();
    plan_channels(0.0);
    for (int c = 1; c < NumChannels; c++) begin
      scenario.carrier_of[c].echo_gain = 0.06 + 0.02 * real'(c % 4);
      scenario.carrier_of[c].echo_delay_ns = 300.0 + 170.0 * real'(c);
    end
    note_echoes();
    spare = spare_carrier(NumChannels > 2 ? 9 : 11, 16'h0C0D);
    spare.echo_gain = 0.15;
    spare.echo_delay_ns = 700.0;
    for (int c = 0; c < NumChannels; c++) begin
      eq_control[0][c] = eq_ctrl(1, 1);
      eq_control[1][c] = (c == 0) ? eq_control[0][c] : eq_ctrl(1, 1, 9 + c % 3, 8 + c % 2, 6);
    end

    // the other channels of the twin move to other carriers of their own input
    for (int c = 1; c < NumChannels; c++) begin
      int unsigned moved;
      if (c % NumInputs == 0 && c / NumInputs == 1) begin
        twin_bin[c] = NumChannels > 2 ? 9 : 11;
        twin_carrier_of[c] = spare;
      end else begin
        moved = c;
        for (int k = (c + NumInputs) % NumChannels; k != c; k = (k + NumInputs) % NumChannels) begin
          if (k != 0 && k % NumInputs == c % NumInputs) begin
            moved = k;
            break;
          end
        end
        twin_bin[c] = scenario.bin_of[moved];
        twin_carrier_of[c] = scenario.carrier_of[moved];
      end
    end
    start_eq_case();

    for (int k = 0; k < scenario.epochs; k++) begin
      int unsigned other;
      run_until_ns(real'(sample_count) * ClockNs + 1.37 * scenario.period_ns());
      other = 1 + k % (NumChannels - 1);
      case (k % 4)
        0: reg_write(1, chan_base(other) + ChanEqClear, 32'h1);
        1: reg_write(1, RegSoftReset, 32'h1 << (SoftResetChanShift + other));
        2: begin
          reg_write(1, chan_base(other) + ChanEqCtrl, eq_ctrl(1, 0));
          commit_now(1);
          repeat ($rtoi(2.0 * block_cycles())) @(posedge clk);
          reg_write(1, eq_estimate_addr(other, 0), 32'h0000_8000);
          reg_write(1, eq_estimate_addr(other, 2), 32'h0006_0000);
          reg_write(1, eq_estimate_addr(other, EstStateWord), 32'h2);
          reg_write(1, chan_base(other) + ChanEqCtrl, eq_control[1][other]);
          commit_now(1);
        end
        default: begin
          reg_write(1, chan_base(other) + ChanTune, 32'(k));
          commit_now(1);
        end
      endcase
    end
    run_until_ns(real'(sample_count) * ClockNs + 2.0 * scenario.period_ns());
    report_status(0);
    report_status(1);
    check_acquired(0, rtl_locked, model_locked);
    compare_channel(0, rtl_locked, model_locked, last_done(0));
    compared = 0;
    for (longint e = first_epoch(0) - 1; e <= last_done(0); e++) begin
      bit in_first;
      bit in_twin;
      in_first = rtl_records[0][0].exists(e);
      in_twin = rtl_records[1][0].exists(e);
      check(in_first == in_twin, $sformatf("epoch %0d: channel 0 record in one build only", e));
      if (in_first && in_twin) compared++;
    end
    $display("channel 0: %0d records in both builds", compared);
    check(compared >= scenario.epochs - 4, $sformatf("only %0d channel 0 records compared", compared));
    check(whole_records[0][0].size() == whole_records[1][0].size(),
          $sformatf("channel 0: %0d whole records, %0d in the twin", whole_records[0][0].size(),
                    whole_records[1][0].size()));
    for (int i = 0; i < whole_records[0][0].size() && i < whole_records[1][0].size(); i++)
      check(whole_records[0][0][i] == whole_records[1][0][i],
            $sformatf("channel 0 record %0d differs\n  %h\n  %h", i, whole_records[0][0][i],
                      whole_records[1][0][i]));
    begin
      rx_eq_estimate_t est[2];
      eq_status_t status[2];
      int unsigned tracking;

      // the same cycles on both buses, because the estimate moves while it is read
      fork
        read_estimate(0, 0, est[0]);
        read_estimate(1, 0, est[1]);
      join
      check(est[0].word == est[1].word, $sformatf(
            "channel 0 estimate differs between the two builds: %s, twin %s",
            estimate_text(est[0]), estimate_text(est[1])));
      fork
        read_eq_status(0, 0, status[0]);
        read_eq_status(1, 0, status[1]);
      join
      check(eq_text(status[0]) == eq_text(status[1]), $sformatf(
            "channel 0 equalizer state differs: %s, twin %s", eq_text(status[0]),
            eq_text(status[1])));
      tracking = 0;
      for (int c = 1; c < NumChannels; c++) begin
        eq_status_t other;
        read_eq_status(1, c, other);
        if (other.echo >= EchoTracking) tracking++;
      end
      $display("twin: %0d of %0d other channels tracking at the end", tracking, NumChannels - 1);
    end
  endtask

  // a fresh model from a block reset at the new release, configured as the block is
  task automatic restart_model();
    model = new(NumInputs, NumChannels);
    prototype_loaded = 1'b0;
    load_prototype();
    for (int c = 0; c < NumChannels; c++) begin
      eq_ctrl_word[c] = eq_control[0][c];
      if (scenario.carrier_of[c] != null) plan_channel_cfg(c);
      model_history[c].delete();
      seen_takes[c] = 0;
      seen_gen[c] = 0;
      seen_blocks[c] = 0;
    end
    model_start = release_sample + SampleZeroDelay;
    model.set_first_sample(model_start);
  endtask

  // Block reset of a few cycles. The first estimate read starts in the first cycle after the
  // synchronized release, and a commit follows at once, then the reset values are checked and
  // the configuration is written again.
  task automatic block_reset_with_access();
    logic [31:0] value;
    logic err;
    eq_status_t status;
    @(posedge clk);
    #0.7 rst_n = 1'b0;
    release_sample = -1;
    release_request = 1'b0;
    local_zero_sample[0] = -1;
    repeat (8) @(posedge clk);
    release_request = 1'b1;
    do @(negedge clk); while (release_sample < 0 || sample_count < release_sample + SampleZeroDelay + 1);
    timed_estimate_read(0, "in the first cycle after the block reset", BlockResetAccessCycles);
    g_agent[0].u_apb.write_err(RegCommit, CommitNowBit, 4'hF, err);
    check(!err, "commit after the block reset ended with PSLVERR");
    restart_model();
    for (int c = 0; c < NumChannels; c++) begin
      expect_word(0, chan_base(c) + ChanEqCtrl, EqCtrlReset);
      expect_word(0, chan_base(c) + ChanEqSearch, EqSearchReset);
      read_eq_status(0, c, status);
      check(!status.on && !status.adapting && !status.settled && !status.equalized &&
                status.count == 0 && status.echo == EchoSearching,
            $sformatf("channel %0d equalizer status after the block reset: %s", c, eq_text(status)));
      reg_read(0, chan_base(c) + ChanFlags, value);
      check(value == 0, $sformatf("channel %0d flags 0x%08h after the block reset", c, value));
      expect_cleared(c, "after the block reset");
      for (int w = 0; w < EqEstimateWords; w++) begin
        reg_read(0, eq_estimate_addr(c, w), value);
        check(value == 0, $sformatf("channel %0d estimate word %0d 0x%08h after the block reset",
                                    c, w, value));
      end
      for (int w = 0; w < 8; w++) begin
        reg_read(0, eq_table_addr(c, w), value);
        check(value == eq_table_words[w], $sformatf(
              "channel %0d table word %0d 0x%08h after the block reset, written 0x%08h", c, w,
              value, eq_table_words[w]));
      end
    end
    expect_word(0, SelEqSettleAddr, EqSettleReset);
    eq_recommended = 1'b0;
    configure_eq_dut(0);
    eq_recommended = 1'b1;
    for (int c = 0; c < NumChannels; c++)
      if (scenario.carrier_of[c] != null) model.channels[c].cfg.enable = 1;
    calibrate_local_time(0);
  endtask

  // Channel 0 reset, retuned, its carrier removed, or the block reset, while it searches or
  // while it tracks; an estimate access and a commit follow at once where the reset ends.
  task automatic case_eq_reset();
    string kind;
    string phase;
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint event_epoch;
    longint event_done;
    longint from;
    longint found;
    eq_status_t earlier;
    eq_status_t later;
    eq_status_t other_earlier;
    eq_status_t other_later;
    logic [31:0] value;
    real saved_amplitude;
    bit reached;
    if (!$value$plusargs("reset=%s", kind)) kind = "channel";
    if (!$value$plusargs("when=%s", phase)) phase = "track";
    plan_echo();
    plan_channels(0.0);
    note_echoes();
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_ctrl(1, 1);
    eq_control[1] = eq_control[0];
    start_eq_case();
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(first_epoch(0) + 3));
    measure_eq_lag(1, 3);
    measure_eq_lag(0, 6);
    if (phase == "track") begin
      wait_echo(0, EchoTracking, 4.0 * real'(WindowSymbols), reached);
      check(reached, "channel 0 not tracking four windows after lock");
      follow_model(0, 2, "tracking");
    end else begin
      eq_status_t status;
      read_eq_status(0, 0, status);
      check(status.echo == EchoSearching && status.adapting, $sformatf(
            "channel 0 searches before the %s: %s", kind, eq_text(status)));
    end
    event_epoch = next_epoch(0);
    event_done = last_done(0);
    read_eq_status(0, 0, earlier);
    read_eq_status(0, 1, other_earlier);
    $display("before the %s: channel 0 %s, channel 1 %s", kind, eq_text(earlier),
             eq_text(other_earlier));
    check(earlier.adapting && earlier.count > 0,
          $sformatf("channel 0 adapting before the %s: %s", kind, eq_text(earlier)));
    check_acquired(0, rtl_locked[0], model_locked[0]);
    check_acquired(1, rtl_locked[1], model_locked[1]);

    case (kind)
      "channel": begin
        reg_write(0, RegSoftReset, 32'h1 << SoftResetChanShift);
        model.channels[0].channel_reset();
        timed_estimate_read(0, "after the channel reset");
        commit_now(0);
      end
      "retune": begin
        reg_write(0, ChanTune + chan_base(0), 32'h1);
        commit_now(0);
        model.channels[0].cfg.tune = 1;
        model.channels[0].channel_reset();
        timed_estimate_read(0, "after the retune");
        commit_now(0);
      end
      "lockloss": begin
        saved_amplitude = scenario.carrier_of[0].amplitude;
        scenario.carrier_of[0].amplitude = 0.0;
      end
      "block": begin
        block_reset_with_access();
      end
      default: $fatal(1, "unknown reset kind %s", kind);
    endcase

    if (kind == "lockloss") begin
      // lock falls within two epochs of the carrier's removal; the clear follows at a boundary
      int unsigned waited;
      waited = 0;
      do begin
        run_until_ns(real'(sample_count) * ClockNs + 0.05 * scenario.period_ns());
        reg_read(0, chan_base(0) + ChanStatus, value);
        waited++;
      end while (value[1:0] == 2'b11 && waited < 40);
      check(value[1:0] != 2'b11, "channel 0 kept carrier and symbol lock two epochs without its carrier");
      repeat (200) @(posedge clk);
      read_eq_status(0, 0, later);
      expect_cleared(0, "after the lock loss");
      $display("after the lock loss: channel 0 %s", eq_text(later));
      check(!later.adapting && later.count < earlier.count,
            $sformatf("lock loss restarts the settle count: before %s, after %s", eq_text(earlier),
                      eq_text(later)));
      compare_estimate(0, "after the lock loss");
      scenario.carrier_of[0].amplitude = saved_amplitude;
      from = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
      run_until_ns(scenario.carrier_of[0].on_time_tb_ns(from + 6));
      found = first_locked(0, 0, from, from + 3);
      check(found != NoEpoch, "channel 0 did not lock again within four epochs of its carrier's return");
      if (found != NoEpoch) compare_channel(0, found, first_model_locked(0, from, from + 6), last_done(0));
      compare_channel(0, rtl_locked[0], model_locked[0], event_done);
      read_eq_status(0, 0, later);
      check(later.adapting, $sformatf("channel 0 adapts again after relock: %s", eq_text(later)));
      follow_model(0, 2, "after relock");
      follow_model(1, 2, "beside the lock loss");
      compare_channel(1, rtl_locked[1], model_locked[1], last_done(1));
      return;
    end

    if (kind == "block") begin
      from = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
      run_until_ns(scenario.carrier_of[0].on_time_tb_ns(from + 6));
      report_status(0);
      check(!rtl_records[0][0].exists(event_epoch),
            $sformatf("channel 0 issued a record from the epoch of the block reset (%0d)", event_epoch));
      for (int c = 0; c < NumChannels; c++) begin
        longint model_found;
        found = first_locked(0, c, from, from + 3);
        model_found = first_model_locked(c, from, from + 6);
        check(found != NoEpoch, $sformatf("channel %0d did not lock within four epochs of the block reset", c));
        if (found != NoEpoch) compare_channel(c, found, model_found, last_done(c));
        read_eq_status(0, c, later);
        check(later.on && later.adapting && later.equalized,
              $sformatf("channel %0d after the block reset: %s", c, eq_text(later)));
        follow_model(c, 2, "after the block reset");
      end
      return;
    end

    // the settle count restarts with the data, about as many symbols ago as the reset
    repeat (1000) @(posedge clk);
    read_eq_status(0, 0, later);
    read_eq_status(0, 1, other_later);
    $display("after the %s: channel 0 %s, channel 1 %s", kind, eq_text(later), eq_text(other_later));
    check(later.on && later.equalized && !later.adapting && !later.settled &&
              real'(later.count) <= 1000.0 * ClockNs / scenario.symbol_ns() + 40.0,
          $sformatf("channel 0 settle count restarted by the %s: %s", kind, eq_text(later)));
    check(other_later.count > other_earlier.count && other_later.adapting,
          $sformatf("channel 1 untouched by the %s: before %s, after %s", kind,
                    eq_text(other_earlier), eq_text(other_later)));
    expect_cleared(0, {"after the ", kind});
    follow_model(1, 2, {"beside the ", kind});

    from = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(from + 6));
    report_status(0);
    if (kind == "channel")
      check(!rtl_records[0][0].exists(event_epoch),
            $sformatf("channel 0 issued a record from the epoch of its reset (%0d)", event_epoch));
    found = first_locked(0, 0, from, from + 3);
    check(found != NoEpoch, $sformatf("channel 0 did not lock within four epochs of its %s", kind));
    if (found != NoEpoch) compare_channel(0, found, first_model_locked(0, from, from + 6), last_done(0));
    compare_channel(0, rtl_locked[0], model_locked[0], event_done);
    read_eq_status(0, 0, later);
    check(later.adapting, $sformatf("channel 0 adapts again after the %s: %s", kind, eq_text(later)));
    follow_model(0, 2, {"after the ", kind});
    compare_channel(1, rtl_locked[1], model_locked[1], last_done(1));
  endtask

  // Every channel tracks its echo, then meets the event at its own share of a block after
  // the model's boundary, while its update is pending in the engine. The estimate follows the
  // model's over the next blocks, and a cleared channel shows no late result.
  task automatic case_eq_race();
    string kind;
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    real saved_amplitude[NumChannels];
    longint event_epoch[NumChannels];
    longint event_done[NumChannels];
    if (!$value$plusargs("race=%s", kind)) kind = "clear";
    plan_echo();
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++)
      scenario.carrier_of[c].echo_delay_ns = phased_delay_ns(scenario.carrier_of[c],
                                                             1000.0 / scenario.symbol_ns(), c % 4);
    note_echoes();
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_ctrl(1, 1);
    eq_control[1] = eq_control[0];
    start_eq_case();
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(first_epoch(0) + 3));
    measure_eq_lag(0, 6);
    begin
      bit watched[NumChannels];
      foreach (watched[c]) watched[c] = 1'b1;
      wait_tracking(watched, 4.0 * real'(WindowSymbols), {"after lock, before the ", kind});
    end
    for (int c = 0; c < NumChannels; c++) measure_eq_lag(c, 6);
    for (int c = 0; c < NumChannels; c++) follow_model(c, 1, "before the events");
    if (kind == "write") begin
      for (int c = 0; c < NumChannels; c++) begin
        eq_control[0][c] = eq_ctrl(1, 0);
        reg_write(0, chan_base(c) + ChanEqCtrl, eq_control[0][c]);
      end
      commit_all();
    end

    for (int c = 0; c < NumChannels; c++) begin
      real share;
      share = real'(c) / real'(NumChannels);
      wait_block_phase(c, share);
      $display("channel %0d: %s at %.2f of a block after the model's boundary", c, kind, share);
      event_epoch[c] = next_epoch(c);
      event_done[c] = last_done(c);
      case (kind)
        "reset": begin
          reg_write(0, RegSoftReset, 32'h1 << (SoftResetChanShift + c));
          model.channels[c].channel_reset();
        end
        "retune": begin
          reg_write(0, ChanTune + chan_base(c), 32'h1);
          commit_now(0);
          model.channels[c].cfg.tune = 1;
          model.channels[c].channel_reset();
        end
        "lockloss": begin
          saved_amplitude[c] = scenario.carrier_of[c].amplitude;
          scenario.carrier_of[c].amplitude = 0.0;
        end
        "clear": clear_eq(c);
        "write": begin
          rx_eq_estimate_t est;
          est = model_estimate(c);
          write_estimate(c, 0, 32'($rtoi(est.gain_re * EqGainScale * 0.5)));
          write_estimate(c, 1, 32'($rtoi(est.gain_im * EqGainScale * 0.5)));
          write_estimate(c, 2, 32'($rtoi((est.delay + 0.25) * EqDelayScale)));
        end
        default: $fatal(1, "unknown race %s", kind);
      endcase

      // the next blocks, against the model and the truth of the event
      if (kind == "reset" || kind == "retune" || kind == "clear") begin
        wait_block_phase(c, 0.33);
        expect_cleared(c, {"a block after the ", kind});
        wait_block_phase(c, 0.33);
        expect_cleared(c, {"two blocks after the ", kind});
      end
      if (kind != "lockloss") follow_model(c, 3, {"after the ", kind});
    end
    if (kind == "write") begin
      for (int c = 0; c < NumChannels; c++) begin
        eq_control[0][c] = eq_ctrl(1, 1);
        reg_write(0, chan_base(c) + ChanEqCtrl, eq_control[0][c]);
      end
      commit_all();
      for (int c = 0; c < NumChannels; c++) follow_model(c, 3, "adapting after the write");
    end
    if (kind == "lockloss") begin
      run_until_ns(real'(sample_count) * ClockNs + 2.0 * scenario.period_ns());
      for (int c = 0; c < NumChannels; c++) begin
        expect_cleared(c, "after the lock loss");
        follow_model(c, 2, "without the carrier");
        scenario.carrier_of[c].amplitude = saved_amplitude[c];
      end
    end
    run_until_ns(real'(sample_count) * ClockNs + 6.0 * scenario.period_ns());
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      longint found;
      longint model_found;
      bit relocks;
      relocks = kind == "reset" || kind == "retune" || kind == "lockloss";
      check_acquired(c, found, model_found);
      compare_channel(c, found, model_found, relocks ? event_done[c] : last_done(c));
      if (relocks) begin
        found = first_locked(0, c, event_epoch[c], last_done(c));
        model_found = first_model_locked(c, event_epoch[c], last_done(c));
        check(found != NoEpoch, $sformatf("channel %0d did not lock again after the %s", c, kind));
        compare_channel(c, found, model_found, last_done(c));
      end
      follow_model(c, 1, "at the end");
    end
  endtask

  // Row of frame phases: the equalizer of channel c is switched on and later off by commits
  // at its own symbol of an epoch, across the sync word, the ToA window and the rest of the
  // frame. The last channel runs on from reset, so the block is timed against the model.
  task automatic case_eq_commit();
    int offsets[8] = '{-3, 0, 2, 31, 63, 64, 120, 200};
    int unsigned probe;
    longint on_epoch;
    longint off_epoch;
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    probe = NumChannels - 1;
    plan_echo();
    plan_channels(0.0);
    note_echoes();
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = (c == probe) ? eq_ctrl(1, 1) : eq_ctrl(0, 1);
    eq_control[1] = eq_control[0];
    start_eq_case();
    on_epoch = first_epoch(0) + 4;
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(on_epoch - 1));
    measure_eq_lag(probe, 6);

    for (int k = 0; k < probe; k++) begin
      int unsigned c;
      c = k;
      run_until_ns(scenario.carrier_of[c].on_time_tb_ns(on_epoch) +
                   real'(offsets[k % 8]) * scenario.symbol_ns());
      commit_eq(0, c, eq_ctrl(1, 1));
      $display("channel %0d: on at symbol %0d of epoch %0d", c, offsets[k % 8], on_epoch);
    end
    begin
      bit watched[NumChannels];
      foreach (watched[c]) watched[c] = c < probe;
      wait_tracking(watched, 4.0 * real'(WindowSymbols), "after the equalizer was switched on");
    end
    off_epoch = next_epoch(0) + 1;
    for (int k = 0; k < NumChannels; k++) begin
      int unsigned c;
      c = (k + 3) % NumChannels;
      run_until_ns(scenario.carrier_of[c].on_time_tb_ns(off_epoch) +
                   real'(offsets[k % 8]) * scenario.symbol_ns());
      commit_eq(0, c, eq_ctrl(0, 1));
      $display("channel %0d: off at symbol %0d of epoch %0d", c, offsets[k % 8], off_epoch);
    end
    run_until_ns(real'(sample_count) * ClockNs + 4.0 * scenario.period_ns());
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      eq_status_t status;
      check_acquired(c, rtl_locked[c], model_locked[c]);
      if (rtl_locked[c] == NoEpoch) compare_late(c);
      else compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      compare_toa(c, on_epoch - 1, last_done(c));
      read_eq_status(0, c, status);
      check(!status.on && !status.adapting && status.equalized && status.echo == EchoSearching,
            $sformatf("channel %0d after the equalizer was switched off: %s", c, eq_text(status)));
      expect_cleared(c, "after the equalizer was switched off");
    end
  endtask

  // A false start forced by an estimate written on a clean channel decays back to no echo,
  // as in the model, and the other channel never tracks.
  task automatic case_eq_false_start();
    bit reached;
    real written_ns;
    real block_back_ns;
    real model_back_ns;
    real limit_ns;
    int unsigned ends;
    rx_eq_estimate_t est;
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++) scenario.carrier_of[c].echo_gain = 0.0;
    note_echoes();
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_ctrl(1, 1);
    eq_control[1] = eq_control[0];
    start_eq_case();
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(first_epoch(0) + 3));
    measure_eq_lag(0, 6);
    wait_echo(0, EchoNone, 3.0 * real'(WindowSymbols), reached);
    check(reached, "channel 0 never reported no echo");

    // adaptation off, a track written from the model's amplitude, adaptation on again
    commit_eq(0, 0, eq_ctrl(1, 0));
    repeat ($rtoi(2.0 * block_cycles())) @(posedge clk);
    est = model_estimate(0);
    write_estimate(0, 0, 32'($rtoi(0.1 * est.amp * EqGainScale)));
    write_estimate(0, 1, 32'h0);
    write_estimate(0, 2, 32'h0006_0000);
    write_estimate(0, EstStateWord, 32'(EchoTracking));
    follow_model(0, 2, "after the written track");
    commit_eq(0, 0, eq_ctrl(1, 1));
    written_ns = real'(sample_count) * ClockNs;
    ends = model.channels[0].eq.track_ends;

    block_back_ns = -1.0;
    model_back_ns = -1.0;
    limit_ns = written_ns + 20.0 * scenario.period_ns();
    while ((block_back_ns < 0.0 || model_back_ns < 0.0) && real'(sample_count) * ClockNs < limit_ns) begin
      eq_status_t status;
      wait_block_phase(0, 0.33);
      compare_estimate(0, "while the false track decays");
      read_eq_status(0, 0, status);
      if (block_back_ns < 0.0 && status.echo == EchoNone) block_back_ns = real'(sample_count) * ClockNs;
      if (model_back_ns < 0.0 && model.channels[0].eq.track_ends != ends)
        model_back_ns = real'(sample_count) * ClockNs;
    end
    $display("channel 0: no echo again %.0f symbols after the written track, the model %.0f",
             (block_back_ns - written_ns) / scenario.symbol_ns(),
             (model_back_ns - written_ns) / scenario.symbol_ns());
    check(block_back_ns > 0.0 && model_back_ns > 0.0, $sformatf(
          "channel 0: the written track did not end within 20 epochs (block %.0f ns, model %.0f ns)",
          block_back_ns, model_back_ns));
    check(block_back_ns - model_back_ns <= 2.0 * block_cycles() * ClockNs &&
              model_back_ns - block_back_ns <= 2.0 * block_cycles() * ClockNs,
          $sformatf("channel 0 ends the track at %.0f ns, the model at %.0f ns", block_back_ns,
                    model_back_ns));
    expect_cleared_gain(0, "after the false track");
    follow_model(0, 2, "searching again");
    begin
      eq_status_t other;
      read_eq_status(0, 1, other);
      check(other.echo < EchoTracking && model.channels[1].eq.track_starts == 0,
            $sformatf("channel 1 tracks without an echo: %s", eq_text(other)));
    end
    run_until_ns(real'(sample_count) * ClockNs + scenario.period_ns());
    report_status(0);
    for (int c = 0; c < NumChannels; c++) compare_eq_channel(c, last_done(c));
  endtask

  task automatic expect_cleared_gain(input int unsigned channel, input string when);
    rx_eq_estimate_t est;
    read_estimate(0, channel, est);
    check(est.word[0] == 0 && est.word[1] == 0 && est.echo <= EchoNone, $sformatf(
          "channel %0d %s: %s, no echo has zero gain", channel, when, estimate_text(est)));
  endtask

  task automatic clear_interrupts();
    reg_write(0, chan_base(0) + ChanFlags, 32'hFFFF_FFFF);
    reg_write(0, chan_base(1) + ChanFlags, 32'hFFFF_FFFF);
    reg_write(0, IntStatusAddr, 32'hFFFF_FFFF);
  endtask

  // A flag of a channel with its error interrupt and irq_o, both cleared before the commit
  // that starts adaptation. The same interrupt bit also counts CRC errors, which a diverging
  // gain causes, so the interrupt is judged only where none was counted meanwhile.
  task automatic arm_flag(input int unsigned channel, input int unsigned flag,
                          output logic [31:0] crc_before);
    logic [31:0] flags;
    reg_write(0, chan_base(channel) + ChanFlags, 32'hFFFF_FFFF);
    reg_write(0, IntStatusAddr, 32'h1 << (ChannelErrorBit + channel));
    reg_read(0, chan_base(channel) + ChanCrcErrors, crc_before);
    reg_read(0, chan_base(channel) + ChanFlags, flags);
    check(!flags[flag], $sformatf("channel %0d: flag %0d set before adaptation (0x%08h)", channel,
                                  flag, flags));
  endtask

  task automatic wait_flag(input int unsigned channel, input int unsigned flag,
                           input logic [31:0] crc_before, input int unsigned limit_blocks,
                           input string what, output int unsigned blocks);
    logic [31:0] flags;
    logic [31:0] crc_after;
    logic [31:0] status;
    longint start;
    longint limit;
    bit irq_seen;
    start = sample_count;
    limit = sample_count + longint'(limit_blocks) * longint'($rtoi(block_cycles()));
    do reg_read(0, chan_base(channel) + ChanFlags, flags);
    while (!flags[flag] && sample_count < limit);
    blocks = $rtoi(real'(sample_count - start) / block_cycles());
    check(flags[flag], $sformatf("channel %0d: %s not flagged within %0d blocks (0x%08h)",
                                 channel, what, limit_blocks, flags));
    if (!flags[flag]) return;
    repeat (3) @(posedge clk);
    irq_seen = irq[0] === 1'b1;
    reg_read(0, IntStatusAddr, status);
    reg_read(0, chan_base(channel) + ChanCrcErrors, crc_after);
    if (crc_after != crc_before) begin
      $display("channel %0d: %0d CRC errors came before the %s flag, interrupt not judged",
               channel, crc_after - crc_before, what);
      return;
    end
    check(status[ChannelErrorBit+channel] && irq_seen, $sformatf(
          "channel %0d: %s flagged without its error interrupt (0x%08h) or irq_o (%b)", channel,
          what, status, irq_seen));
  endtask

  // Refused accesses, then the gain driven to its range by the shortest step and the delay
  // held at its upper limit by an echo beyond it, each with its flag and the interrupt.
  task automatic case_eq_saturation();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    logic [31:0] value;
    logic err;
    rx_eq_estimate_t est;
    eq_status_t status;
    int unsigned waited;
    real beyond_ns;
    logic [31:0] crc_before;
    plan_echo();
    plan_channels(0.0);
    beyond_ns = phased_delay_ns(scenario.carrier_of[1], 13.0, 0);
    scenario.carrier_of[1].echo_gain = 0.0;
    note_echoes();
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_ctrl(1, 0);
    eq_control[1] = eq_control[0];
    start_eq_case();
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(first_epoch(0) + 4));
    check_acquired(0, rtl_locked[0], model_locked[0]);
    check_acquired(1, rtl_locked[1], model_locked[1]);

    // the table refuses every access while the equalizer is on
    g_agent[0].u_apb.read(eq_table_addr(0, 3), value, err);
    check(err, "table read with the equalizer on completed without PSLVERR");
    g_agent[0].u_apb.write_err(eq_table_addr(0, 2), 32'h0001_2345, 4'hF, err);
    check(err, "table write with the equalizer on completed without PSLVERR");
    g_agent[0].u_apb.write_err(eq_table_addr(0, 3), 32'h0000_0123, 4'hF, err);
    check(err, "table write with the equalizer on completed without PSLVERR");

    // on without adaptation: an estimate write is taken, reads back and restarts the count
    run_until_ns(real'(sample_count) * ClockNs + 200.0 * scenario.symbol_ns());
    read_eq_status(0, 0, status);
    check(status.count > 100, $sformatf("settle count before the estimate write: %s", eq_text(status)));
    reg_read(0, eq_estimate_addr(0, 3), value);
    value = value + 32'h400;
    g_agent[0].u_apb.write_err(eq_estimate_addr(0, 3), value, 4'hF, err);
    model_eq_write(0, 3, value);
    check(!err, "estimate write with adapt clear ended with PSLVERR");
    begin
      logic [31:0] read_back;
      reg_read(0, eq_estimate_addr(0, 3), read_back);
      check(read_back == value, $sformatf("estimate word 3 reads 0x%08h after writing 0x%08h",
                                          read_back, value));
    end
    g_agent[0].u_apb.read(eq_estimate_addr(0, EqEstimateWords), value, err);
    check(err && value == 0, $sformatf("unmapped estimate word %0d read 0x%08h with PSLVERR %0d",
                                       EqEstimateWords, value, err));
    read_eq_status(0, 0, status);
    check(status.on && !status.adapting && status.equalized && status.count < 20,
          $sformatf("estimate write restarts the settle count: %s", eq_text(status)));

    // adapting: the write is refused and its value never lands
    commit_eq(0, 0, eq_ctrl(1, 1));
    commit_eq(0, 1, eq_ctrl(1, 1));
    run_until_ns(real'(sample_count) * ClockNs + 20.0 * scenario.symbol_ns());
    g_agent[0].u_apb.write_err(eq_estimate_addr(0, 2), 32'h000C_8000, 4'hF, err);
    check(err, "estimate write while adapting completed without PSLVERR");
    reg_read(0, eq_estimate_addr(0, 2), value);
    check(value != 32'h000C_8000, "refused estimate write reached the estimate");
    measure_eq_lag(0, 6);
    follow_model(0, 2, "after the refused write");
    follow_model(1, 2, "adapting without an echo");

    // Gain at its range: a track written on channel 0's echo with a gain far on the other
    // side of its range, adapting at the shortest steps, whose loop gain of about four takes
    // the first update past the range. The commit follows a record at once, so that the flag
    // comes before the next frame's CRC, which the wrong taps spoil.
    reg_write(0, IntEnableAddr, 32'h3 << ChannelErrorBit);
    commit_eq(0, 0, eq_ctrl(1, 0));
    commit_eq(0, 1, eq_ctrl(1, 0));
    repeat ($rtoi(2.0 * block_cycles())) @(posedge clk);
    write_estimate(0, 0, 32'(-120000 * 1024));
    write_estimate(0, 1, 32'h0);
    write_estimate(0, 2, 32'($rtoi(eq_true_delay[0] * EqDelayScale)));
    write_estimate(0, EstStateWord, 32'(EchoTracking));
    begin
      int unsigned records;
      records = whole_records[0][0].size();
      while (whole_records[0][0].size() == records) @(posedge clk);
    end
    arm_flag(0, EqSatFlag, crc_before);
    commit_eq(0, 0, eq_ctrl(1, 1, 4, 4, 4));
    wait_flag(0, EqSatFlag, crc_before, 64, "gain saturation", waited);
    while (model.channels[0].eq.saturations == 0 && waited < 64) begin
      repeat ($rtoi(block_cycles())) @(posedge clk);
      waited++;
    end
    $display("gain saturation flagged in the block, %0d saturations in the model within %0d blocks",
             model.channels[0].eq.saturations, waited);
    check(model.channels[0].eq.saturations > 0, "the model's gain never reached its range");

    // sticky until written with one, once the equalizer is off
    commit_eq(0, 0, eq_ctrl(0, 0));
    repeat (64) @(posedge clk);
    reg_read(0, chan_base(0) + ChanFlags, value);
    check(value[EqSatFlag], $sformatf("saturation flag not sticky (0x%08h)", value));
    reg_write(0, chan_base(0) + ChanFlags, 32'h1 << EqSatFlag);
    reg_read(0, chan_base(0) + ChanFlags, value);
    check(!value[EqSatFlag], $sformatf("saturation flag not cleared (0x%08h)", value));

    // off: the table takes a write, a point written again with its own words, and reads back
    g_agent[0].u_apb.write_err(eq_table_addr(0, 10), eq_table_words[10], 4'hF, err);
    check(!err, "table write with the equalizer off ended with PSLVERR");
    g_agent[0].u_apb.write_err(eq_table_addr(0, 11), eq_table_words[11], 4'hF, err);
    check(!err, "table write with the equalizer off ended with PSLVERR");
    for (int w = 0; w < 16; w++) begin
      g_agent[0].u_apb.read(eq_table_addr(0, w), value, err);
      check(!err && value == eq_table_words[w], $sformatf(
            "table word %0d reads 0x%08h (PSLVERR %0d), written 0x%08h", w, value, err,
            eq_table_words[w]));
    end
    read_eq_status(0, 0, status);
    check(!status.on && !status.adapting && status.equalized,
          $sformatf("off after on stays on the equalized path: %s", eq_text(status)));

    // delay at its upper limit: channel 1's echo appears half a symbol beyond it, under a
    // track written at 12.5 symbols
    scenario.carrier_of[1].echo_gain = scenario.echo_gain;
    scenario.carrier_of[1].echo_delay_ns = beyond_ns;
    note_echoes();
    est = model_estimate(1);
    write_estimate(1, 0, 32'($rtoi(0.1 * est.amp * EqGainScale)));
    write_estimate(1, 1, 32'h0);
    write_estimate(1, 2, 32'h000C_8000);
    write_estimate(1, EstStateWord, 32'(EchoTracking));
    arm_flag(1, EqLimitFlag, crc_before);
    commit_eq(0, 1, eq_ctrl(1, 1));
    wait_flag(1, EqLimitFlag, crc_before, 64, "the delay limit", waited);
    while (model.channels[1].eq.limits == 0 && waited < 64) begin
      repeat ($rtoi(block_cycles())) @(posedge clk);
      waited++;
    end
    $display("delay limit flagged in the block, %0d limits in the model within %0d blocks",
             model.channels[1].eq.limits, waited);
    check(model.channels[1].eq.limits > 0, "the model's delay never reached its limit");
    wait_block_phase(1, 0.33);
    read_estimate(0, 1, est);
    read_eq_status(0, 1, status);
    check(est.echo == EchoLimit && status.echo == EchoLimit && est.word[2] == 32'h000C_8000,
          $sformatf("channel 1 at the delay limit: %s, status %s", estimate_text(est), eq_text(status)));
    follow_model(1, 2, "at the delay limit");
  endtask

  task automatic run_eq_ctrl_case(input string name, output bit known);
    known = 1'b1;
    case (name)
      "eq_acquisition": case_eq_acquisition();
      "eq_isolation": case_eq_isolation();
      "eq_reset": case_eq_reset();
      "eq_race": case_eq_race();
      "eq_commit": case_eq_commit();
      "eq_false_start": case_eq_false_start();
      "eq_saturation": case_eq_saturation();
      default: known = 1'b0;
    endcase
  endtask
