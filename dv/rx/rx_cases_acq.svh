  localparam logic [15:0] RegCfgView = 16'h000C;
  localparam logic [15:0] NcoEpochPeriod = 16'h0A08;
  localparam logic [31:0] CommitArmBit = 32'h1;

  // reset epoch tick period in ns, a whole number of 10 MHz periods
  localparam longint TickPeriodNs = 1_000_000;

  localparam int unsigned SyncLength = 64;

  // false hit case
  localparam int unsigned HuntEpochs = 3;
  localparam int unsigned FalseLead = 100;
  localparam longint FlipLead = 50;

  // retune case, where channel 3 moves from input 1, bin 7 to a spare carrier in input 0, bin 9
  localparam int unsigned MovedChannel = 3;
  localparam int unsigned MovedBin = 9;

  // longer than the epoch unit's latency, so an old record is out before the remap
  localparam longint DrainCycles = 5000;

  // edge count and the first pps strobe, to place a write on a given cycle
  longint edge_count = 0;
  longint pps_edge = -1;

  always @(posedge clk) edge_count <= edge_count + 1;

  always @(negedge clk) begin
    if (rst_n && pps_strobe[0] === 1'b1 && pps_edge < 0) pps_edge = edge_count;
  end

  // cycle in which local time passes epoch tick k; the commit lands at the edge ending it
  function automatic longint tick_cycle(longint k);
    return pps_edge + k * TickPeriodNs / 3;
  endfunction

  // returns just after the rising edge that starts the given cycle
  task automatic wait_edge(input longint cycle);
    if (edge_count >= cycle) $fatal(1, "cycle %0d has already begun (now %0d)", cycle, edge_count);
    while (edge_count < cycle - 1) @(negedge clk);
    @(posedge clk);
  endtask

  // the 10 MHz strobe shares every whole-millisecond edge with the epoch tick, so it confirms
  // that the setup phase sits in the tick cycle
  task automatic write_on_commit(input longint cycle, input logic [15:0] addr,
                                 input logic [31:0] data);
    wait_edge(cycle);
    fork
      reg_write(0, addr, data);
      begin
        @(negedge clk);
        check(psel[0] && !penable[0] && paddr[0] == addr && ref10m_strobe[0] === 1'b1,
              $sformatf("cycle %0d: psel %0d penable %0d paddr 0x%04h, 10 MHz strobe %b", cycle,
                        psel[0], penable[0], paddr[0], ref10m_strobe[0]));
      end
    join
  endtask

  task automatic report_flags(input int unsigned dut);
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] flags;
      reg_read(dut, chan_base(c) + ChanFlags, flags);
      $display("dut %0d channel %0d: mixer saturation %0d, matched filter saturation %0d", dut, c,
               flags[0], flags[1]);
    end
  endtask

  // a channel that missed the limit is still compared from its first locked record on
  task automatic compare_late(input int unsigned channel);
    longint rtl_locked;
    longint model_locked;
    rtl_locked = first_locked(0, channel, first_epoch(channel) - 1, last_done(channel));
    model_locked = first_model_locked(channel, first_epoch(channel) - 1, last_done(channel));
    $display("channel %0d: late lock at epoch %0d, model at %0d", channel, rtl_locked,
             model_locked);
    compare_channel(channel, rtl_locked, model_locked, last_done(channel));
  endtask

  task automatic acquire_all(input bit inverted);
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    plan_channels(0.0);
    if (inverted) begin
      for (int c = 0; c < NumChannels; c++) scenario.carrier_of[c].flip_symbol = -(64'sd1 <<< 60);
    end
    $display("noise RMS %.5f of full scale, carrier amplitude %.5f", scenario.noise_sigma,
             scenario.carrier_of[0].amplitude);
    start_case();
    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
    report_flags(0);
    for (int c = 0; c < NumChannels; c++) begin
      check_acquired(c, rtl_locked[c], model_locked[c]);
      if (rtl_locked[c] == NoEpoch) compare_late(c);
      else compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      if (rtl_locked[c] != NoEpoch)
        $display("channel %0d: detected with polarity %0d, sync word sent %s", c,
                 rtl_records[0][c][rtl_locked[c]].polarity, inverted ? "inverted" : "normal");
    end
  endtask

  // signal and noise scaled together in quarter octaves, every loop and sync register at reset
  task automatic case_level();
    int steps;
    if (!$value$plusargs("level=%d", steps)) $fatal(1, "the level case needs +level");
    scenario.noise_sigma = scenario.noise_sigma * 2.0 ** (real'(steps) / 4.0);
    keep_reset_gains = 1'b1;
    keep_reset_sync = 1'b1;
    acquire_all(1'b0);
  endtask

  task automatic case_sync_level();
    real level_db;
    if (!$value$plusargs("level_db=%f", level_db)) $fatal(1, "the sync_level case needs +level_db");
    scenario.noise_sigma = scenario.noise_sigma * 10.0 ** (level_db / 20.0);
    keep_reset_sync = 1'b1;
    acquire_all($test$plusargs("inverted"));
  endtask

  // channel 0 hunts with its loops locked until a sync word with six symbols inverted (0.81
  // of a full match) arrives +false_lead symbols (100 by default) ahead of the sync word of the
  // target epoch. With +spoil_target the CRCs of the target and the next epoch are inverted,
  // so the channel can lock only on the next epoch's confirming hit, and with +flip_confirm
  // the signal is inverted in the target's fill, so that hit has the other polarity.
  task automatic case_false_hit();
    longint rtl_locked;
    longint model_locked;
    longint target;
    longint length;
    int unsigned lead;
    bit spoil;
    bit flip;
    cbm_tx_carrier carrier;
    rx_symbol_edit edit;
    logic [31:0] status;

    keep_reset_sync = 1'b1;
    lead = FalseLead;
    void'($value$plusargs("false_lead=%d", lead));
    spoil = $test$plusargs("spoil_target");
    flip = $test$plusargs("flip_confirm");
    plan_channels(0.0);
    carrier = scenario.carrier_of[0];
    length = longint'(scenario.epoch_len);
    target = first_epoch(0) + HuntEpochs;
    if (flip) carrier.flip_symbol = (target + 1) * length - FlipLead;
    edit = new(carrier, scenario.input_of[0]);

    // earlier sync words with every other symbol inverted, which leaves them no correlation
    for (longint e = carrier.floor_div(carrier.first_symbol, length); e < target; e++) begin
      for (int j = 1; j < SyncLength; j += 2)
        edit.set(e * length + j, -carrier.symbol_value(e * length + j));
    end

    // the false word
    for (int j = 0; j < SyncLength; j++) begin
      int value;
      value = carrier.symbol_value(target * length + j);
      if (j % 10 == 5) value = -value;
      edit.set(target * length - lead + j, value);
    end
    if (spoil) spoil_crc(edit, target, target + 1);
    symbol_edits.push_back(edit);

    start_case();
    run_until_ns(carrier.on_time_tb_ns(target) - real'(lead + 20) * scenario.symbol_ns());
    reg_read(0, chan_base(0) + ChanStatus, status);
    check(status[1:0] == 2'b11 && status[2] == 1'b0,
          $sformatf("channel 0: status %b before the false word, hunting with both loops locked wanted",
                    status[2:0]));
    run_until_ns(carrier.on_time_tb_ns(target) - 10.0 * scenario.symbol_ns());
    reg_read(0, chan_base(0) + ChanStatus, status);
    $display("channel 0: status %b ten symbols before the sync word of epoch %0d", status[2:0],
             target);
    if (spoil) begin
      // a candidate until the next epoch's sync word, locked once it is found
      run_until_ns(carrier.on_time_tb_ns(target + 1) - 10.0 * scenario.symbol_ns());
      reg_read(0, chan_base(0) + ChanStatus, status);
      check(status[2] == 1'b0,
            $sformatf("channel 0: frame lock ten symbols before the sync word of epoch %0d",
                      target + 1));
      run_until_ns(carrier.on_time_tb_ns(target + 1) + real'(SyncLength + 10) * scenario.symbol_ns());
      reg_read(0, chan_base(0) + ChanStatus, status);
      check(status[2:0] == 3'b111,
            $sformatf("channel 0: status %b after the confirming sync word of epoch %0d", status[2:0],
                      target + 1));
    end
    run_past_epoch(0, target + 3);
    report_status(0);

    if (spoil) begin
      check_confirmation(target, lead);
      if (flip && rtl_records[0][0].exists(target) && rtl_records[0][0].exists(target + 1))
        check(rtl_records[0][0][target+1].polarity != rtl_records[0][0][target].polarity &&
                  !rtl_records[0][0][target+1].slip,
              $sformatf("channel 0: polarity %0d and slip %0d at the confirming hit, candidate polarity %0d",
                        rtl_records[0][0][target+1].polarity, rtl_records[0][0][target+1].slip,
                        rtl_records[0][0][target].polarity));
      check_block(0, target + 1, last_done(0));
      compare_model(0, target - 1, last_done(0));
    end else begin
      check(rtl_records[0][0].exists(target) && good(rtl_records[0][0][target]),
            $sformatf("channel 0: no locked frame with a valid CRC in epoch %0d after the false word",
                      target));
      check(!rtl_records[0][0].exists(target - 1),
            $sformatf("channel 0: a record for epoch %0d, where only the false word was sent",
                      target - 1));
      check(!model_records[0].exists(target - 1),
            $sformatf("channel 0: a model record for epoch %0d, where only the false word was sent",
                      target - 1));
      check_block(0, target, last_done(0));
      compare_model(0, target, last_done(0));
    end
    check_acquired(1, rtl_locked, model_locked);
    compare_channel(1, rtl_locked, model_locked, last_done(1));
  endtask

  // the second dut runs without the retune and reset, so the other seven channels' records
  // must match it bit for bit
  task automatic compare_twin(input int unsigned channel, input longint from_epoch,
                              input longint to_epoch);
    int unsigned compared;
    compared = 0;
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      bit in_first;
      bit in_twin;
      in_first = rtl_records[0][channel].exists(e);
      in_twin = rtl_records[1][channel].exists(e);
      check(in_first == in_twin,
            $sformatf("channel %0d epoch %0d: record with the retune %0d, without %0d", channel, e,
                      in_first, in_twin));
      if (in_first && in_twin) begin
        compared++;
        check(rtl_records[0][channel][e].raw == rtl_records[1][channel][e].raw,
              $sformatf("channel %0d epoch %0d: records differ\n  %h\n  %h", channel, e,
                        rtl_records[0][channel][e].raw, rtl_records[1][channel][e].raw));
      end
    end
    $display("channel %0d: %0d records compared bit for bit with the run without the retune",
             channel, compared);
    check(compared > 0, $sformatf("channel %0d: no record to compare with the twin", channel));
  endtask

  task automatic expect_quiet(input int unsigned channel);
    logic [15:0] counters[5] = '{ChanLockLosses, ChanFrameLockLosses, ChanCrcErrors,
                                 ChanCycleSlips, ChanSyncMisses};
    string names[5] = '{"lock losses", "frame lock losses", "CRC errors", "cycle slips",
                        "sync misses"};
    for (int k = 0; k < 5; k++) begin
      logic [31:0] value;
      reg_read(0, chan_base(channel) + counters[k], value);
      check(value[15:0] == 0, $sformatf("channel %0d: %0d %s since the retune", channel, value[15:0],
                                        names[k]));
    end
  endtask

  // channel 3 is retuned by an armed commit and later soft-reset in the first dut; with
  // +commit_cycle the route write lands in the commit cycle of the first tick, which must
  // leave the route alone until the second tick
  task automatic case_large_retune();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint retune_tick;
    longint commit_cycle;
    real commit_ns;
    longint from;
    longint found;
    longint reset_epoch;
    longint recovered;
    logic [31:0] value;
    logic [31:0] old_route;
    logic [31:0] new_route;
    cbm_tx_carrier old_carrier;
    cbm_tx_carrier spare;
    bit collide;

    if (!Twin || NumInputs != 2 || NumChannels != 8)
      $fatal(1, "the large_retune case needs the large twin build");
    collide = $test$plusargs("commit_cycle");
    plan_channels(0.0);
    spare = spare_carrier(MovedBin, 16'h0D0D);
    old_carrier = scenario.carrier_of[MovedChannel];
    old_route = 32'(scenario.input_of[MovedChannel]) | 32'(scenario.bin_of[MovedChannel]) << 8 |
        32'h1 << 16;
    new_route = 32'(MovedBin) << 8 | 32'h1 << 16;
    start_case();
    expect_word(0, NcoEpochPeriod, 32'(TickPeriodNs));
    if (pps_edge < 0) $fatal(1, "no pps strobe to place the epoch ticks on");

    // counters cleared and channel 3 checked on its old carrier shortly before the first tick
    wait_edge(tick_cycle(1) - 3000);
    for (int c = 0; c < NumChannels; c++) begin
      reg_write(0, chan_base(c) + ChanLockLosses, 32'h0);
      reg_write(0, chan_base(c) + ChanFrameLockLosses, 32'h0);
      reg_write(0, chan_base(c) + ChanCrcErrors, 32'h0);
      reg_write(0, chan_base(c) + ChanCycleSlips, 32'h0);
      reg_write(0, chan_base(c) + ChanSyncMisses, 32'h0);
    end
    check_acquired(MovedChannel, rtl_locked[MovedChannel], model_locked[MovedChannel]);
    compare_channel(MovedChannel, rtl_locked[MovedChannel], model_locked[MovedChannel],
                    last_done(MovedChannel));

    if (!collide) begin
      reg_write(0, chan_base(MovedChannel) + ChanRoute, new_route);
      reg_write(0, RegCommit, CommitArmBit);
      retune_tick = 1;
    end else begin
      longint next;
      reg_write(0, RegCommit, CommitArmBit);
      write_on_commit(tick_cycle(1), chan_base(MovedChannel) + ChanRoute, new_route);
      reg_read(0, RegCommit, value);
      check(value[0] == 1'b0, "the commit armed for the first tick is still pending after it");
      reg_write(0, RegCfgView, 32'h1);
      reg_read(0, chan_base(MovedChannel) + ChanRoute, value);
      check(value == old_route,
            $sformatf("active route 0x%08h after a write in the commit cycle, 0x%08h wanted", value,
                      old_route));
      reg_write(0, RegCfgView, 32'h0);
      reg_read(0, chan_base(MovedChannel) + ChanRoute, value);
      check(value == new_route,
            $sformatf("shadow route 0x%08h after a write in the commit cycle, 0x%08h wanted", value,
                      new_route));

      // still on the old carrier, with the same generation
      next = old_carrier.epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
      run_past_epoch(MovedChannel, next);
      check(rtl_records[0][MovedChannel].exists(next) &&
                good(rtl_records[0][MovedChannel][next]) && rtl_locked[MovedChannel] != NoEpoch &&
                rtl_records[0][MovedChannel][next].gen ==
                rtl_records[0][MovedChannel][rtl_locked[MovedChannel]].gen,
            $sformatf("channel %0d: no good record of the old carrier in epoch %0d after the first tick",
                      MovedChannel, next));
      reg_write(0, RegCommit, CommitArmBit);
      retune_tick = 2;
    end

    // the model follows at the commit edge
    commit_cycle = tick_cycle(retune_tick);
    wait_edge(commit_cycle + 1);
    commit_ns = real'(sample_count) * ClockNs;
    model.channels[MovedChannel].cfg.input_sel = 0;
    model.channels[MovedChannel].cfg.bin = MovedBin;
    model.channels[MovedChannel].channel_reset();
    reg_read(0, RegCommit, value);
    check(value[0] == 1'b0, $sformatf("the commit armed for tick %0d is still pending", retune_tick));

    // spare epochs are numbered apart from the old carrier's, so the old records are dropped
    wait_edge(commit_cycle + DrainCycles);
    twin_carrier_of[MovedChannel] = old_carrier;
    scenario.map_channel(MovedChannel, spare, 0, MovedBin);
    rtl_records[0][MovedChannel].delete();
    model_records[MovedChannel].delete();
    from = spare.epoch_at_tb_ns(commit_ns) + 1;
    reset_epoch = from + 5;

    // the reset lands 30 symbols into a sync word
    run_until_ns(spare.on_time_tb_ns(reset_epoch) + 30.0 * scenario.symbol_ns());
    reg_write(0, RegSoftReset, 32'h1 << (SoftResetChanShift + MovedChannel));
    model.channels[MovedChannel].channel_reset();
    run_past_epoch(MovedChannel, reset_epoch + 5);
    report_status(0);

    found = first_locked(0, MovedChannel, from, from + 3);
    check(found != NoEpoch,
          $sformatf("channel %0d: no locked frame on bin %0d within four epochs of the retune",
                    MovedChannel, MovedBin));
    if (found != NoEpoch) check_block(MovedChannel, found, reset_epoch - 1);
    check(!rtl_records[0][MovedChannel].exists(reset_epoch),
          $sformatf("channel %0d: a record from the sync word it was reset in (epoch %0d)",
                    MovedChannel, reset_epoch));
    recovered = first_locked(0, MovedChannel, reset_epoch + 1, reset_epoch + 4);
    check(recovered != NoEpoch,
          $sformatf("channel %0d: no locked frame within four epochs of its reset", MovedChannel));
    if (recovered != NoEpoch) check_block(MovedChannel, recovered, last_done(MovedChannel));

    for (int c = 0; c < NumChannels; c++) begin
      if (c == MovedChannel) continue;
      check_acquired(c, rtl_locked[c], model_locked[c]);
      compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      compare_twin(c, first_epoch(c) - 1, last_done(c));
      expect_quiet(c);
    end
  endtask
