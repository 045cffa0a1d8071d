  localparam logic [15:0] RegIntStatus = 16'h0014;
  localparam logic [15:0] RegGlobalStatus = 16'h001C;
  localparam logic [15:0] SelOutlierThresh = 16'h0800;
  localparam logic [15:0] DpllCtrl = 16'h0900;
  localparam logic [15:0] NcoJamCount = 16'h0A6C;
  localparam int unsigned IntTimeJam = 3;
  localparam int unsigned StatusTimeValid = 0;
  localparam int unsigned StatusRefValid = 8;
  localparam int unsigned CrcSymbols = 16;

  // the loop takes markers whose spacing is within 100 ns of the period, as in the system tests
  localparam logic [31:0] MarkerThresh = 32'd100 << 16;

  // noise-only case
  localparam int unsigned NoiseEpochs = 20;

  // a candidate's collection covers a hit up to this many symbols after its own
  localparam int unsigned FrameSymbols = 112;

  bit time_valid_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && time_valid[0] === 1'b1) time_valid_seen = 1'b1;
  end

  // lock flags of the model on every cycle of the noise
  bit watch_model_noise = 1'b0;
  int unsigned model_noise_flags[NumChannels];

  always @(posedge clk) begin
    if (watch_model_noise) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (model.channels[c].car_lock || model.channels[c].sym_lock ||
            model.channels[c].frame_lock)
          model_noise_flags[c]++;
      end
    end
  end

  // epochs of a channel's records, in order
  function automatic void record_epochs(input int unsigned channel, output longint epochs[$]);
    longint e;
    epochs = {};
    if (rtl_records[0][channel].first(e)) begin
      do epochs.push_back(e); while (rtl_records[0][channel].next(e));
    end
  endfunction

  function automatic void model_epochs(input int unsigned channel, output longint epochs[$]);
    longint e;
    epochs = {};
    if (model_records[channel].first(e)) begin
      do epochs.push_back(e); while (model_records[channel].next(e));
    end
  endfunction

  // the 16 CRC symbols of each epoch inverted, so that the frame fails its check
  task automatic spoil_crc(input rx_symbol_edit edit, input longint from_epoch,
                           input longint to_epoch);
    cbm_tx_carrier carrier;
    longint length;
    carrier = edit.carrier;
    length = longint'(carrier.epoch_len);
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      for (int j = 0; j < CrcSymbols; j++) begin
        longint k;
        k = e * length + cbm_tx_format_pkg::CrcStart + j;
        edit.set(k, -carrier.symbol_value(k));
      end
    end
  endtask

  function automatic int unsigned failing_records(int unsigned channel, longint before_epoch);
    int unsigned count;
    longint epochs[$];
    count = 0;
    record_epochs(channel, epochs);
    foreach (epochs[k]) begin
      if (epochs[k] < before_epoch && !rtl_records[0][channel][epochs[k]].crc_ok) count++;
    end
    return count;
  endfunction

  // local time has run at exactly 3 ns per cycle since the first pps strobe
  task automatic expect_unjammed(input string when);
    logic [31:0] value;
    logic [31:0] jams;
    logic [31:0] status;
    logic [31:0] interrupts;
    real expected;
    real difference;
    reg_read(0, NcoTimeNs, value);
    expected = real'(sample_count) * ClockNs - local_zero_tb_ns[0];
    expected = expected - 1.0e9 * $floor(expected / 1.0e9);
    difference = real'(value) - expected;
    check(difference < 100.0 && difference > -100.0,
          $sformatf("%s: local time reads %0d ns, %.1f ns from the free-running count", when,
                    value, difference));
    reg_read(0, NcoJamCount, jams);
    check(jams[7:0] == 0, $sformatf("%s: jam count %0d", when, jams[7:0]));
    reg_read(0, RegIntStatus, interrupts);
    check(!interrupts[IntTimeJam], $sformatf("%s: time jam interrupt status set", when));
    reg_read(0, RegGlobalStatus, status);
    check(!status[StatusRefValid] && !status[StatusTimeValid],
          $sformatf("%s: global status 0x%08h, no reference and no TIME_VALID wanted", when,
                    status));
    check(!time_valid_seen, $sformatf("%s: time_valid_o was high", when));
  endtask

  // a master whose CRC is wrong in every frame, with the discipline loop enabled so that two
  // agreeing markers would jam local time. With +control the CRCs are left intact and the jam
  // must come, which shows that the checks can see one.
  task automatic case_crc_bad();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint last_epoch;
    longint read_epoch[NumChannels];
    int unsigned previous[NumChannels];
    bit control;

    control = $test$plusargs("control");
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++) begin
      cbm_tx_carrier carrier;
      rx_symbol_edit edit;
      carrier = scenario.carrier_of[c];
      if (control) continue;
      edit = new(carrier, scenario.input_of[c]);
      spoil_crc(edit, carrier.floor_div(carrier.first_symbol, longint'(scenario.epoch_len)),
                carrier.epoch_at_tb_ns(0.0) + scenario.epochs + 8);
      symbol_edits.push_back(edit);
    end
    start_case();
    reg_write(0, SelOutlierThresh, MarkerThresh);
    reg_write(0, DpllCtrl, 32'h0000_0401);
    commit_now(0);

    // the counter is read just before each sync word, when no record of the channel is in
    // flight, and must equal the failing records so far
    last_epoch = first_epoch(0) + scenario.epochs;
    foreach (read_epoch[c]) begin
      read_epoch[c] = first_epoch(c);
      previous[c]   = 0;
    end
    forever begin
      int next;
      real next_ns;
      next = -1;
      next_ns = 0.0;
      for (int c = 0; c < NumChannels; c++) begin
        real at_ns;
        if (read_epoch[c] > last_epoch) continue;
        at_ns = scenario.carrier_of[c].on_time_tb_ns(read_epoch[c]);
        if (next < 0 || at_ns < next_ns) begin
          next = c;
          next_ns = at_ns;
        end
      end
      if (next < 0) break;
      run_until_ns(next_ns);
      begin
        logic [31:0] errors;
        int unsigned failing;
        reg_read(0, chan_base(next) + ChanCrcErrors, errors);
        failing = failing_records(next, read_epoch[next]);
        check(errors[15:0] == failing,
              $sformatf("channel %0d before epoch %0d: %0d CRC errors counted, %0d records failed",
                        next, read_epoch[next], errors[15:0], failing));
        if (!control && rtl_records[0][next].exists(read_epoch[next] - 1) &&
            rtl_records[0][next].exists(read_epoch[next] - 2))
          check(errors[15:0] == previous[next] + 1,
                $sformatf("channel %0d epoch %0d: CRC error count %0d after %0d", next,
                          read_epoch[next] - 1, errors[15:0], previous[next]));
        previous[next] = errors[15:0];
      end
      if (!control) expect_unjammed($sformatf("channel %0d epoch %0d", next, read_epoch[next]));
      read_epoch[next]++;
    end
    run_past_epoch(0, last_epoch + 1);
    report_status(0);

    if (control) begin
      logic [31:0] jams;
      reg_read(0, NcoJamCount, jams);
      check(jams[7:0] >= 1, "control: the intact CRCs gave no jam");
      $display("control: jam count %0d", jams[7:0]);
      for (int c = 0; c < NumChannels; c++) begin
        int unsigned markers;
        longint epochs[$];
        check_acquired(c, rtl_locked[c], model_locked[c]);
        markers = 0;
        record_epochs(c, epochs);
        foreach (epochs[k])
          markers += rtl_records[0][c][epochs[k]].crc_ok && rtl_records[0][c][epochs[k]].toa_valid;
        $display("control: channel %0d gave %0d markers", c, markers);
      end
      return;
    end

    expect_unjammed("end of run");
    for (int c = 0; c < NumChannels; c++) begin
      cbm_tx_carrier carrier;
      int unsigned records;
      longint epochs[$];
      carrier = scenario.carrier_of[c];
      check_acquired(c, rtl_locked[c], model_locked[c]);
      compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      records = 0;
      record_epochs(c, epochs);
      foreach (epochs[k]) begin
        rx_record_t r;
        tx_epoch_t info;
        longint e;
        e = epochs[k];
        r = rtl_records[0][c][e];
        info = carrier.epoch_info(e);
        records++;
        check(!r.crc_ok && !r.toa_valid,
              $sformatf("channel %0d epoch %0d: crc_ok %0d toa_valid %0d, an epoch marker", c, e,
                        r.crc_ok, r.toa_valid));
        if (decided(c, e))
          check(r.timecode == info.timecode && r.crc_rx == ~info.crc,
                $sformatf("channel %0d epoch %0d: timecode %h crc %h, sent %h with crc %h", c, e,
                          r.timecode, r.crc_rx, info.timecode, ~info.crc));
      end
      model_epochs(c, epochs);
      foreach (epochs[k])
        check(!model_records[c][epochs[k]].crc_ok,
              $sformatf("channel %0d epoch %0d: the model's CRC passed", c, epochs[k]));
      check(records >= scenario.epochs, $sformatf("channel %0d: only %0d records", c, records));
    end
  endtask

  // a false hit in hunt, then the real sync word of the target epoch with its CRC inverted,
  // and the next epoch's CRC inverted as well, so that only a confirming hit can lock there
  task automatic check_confirmation(input longint target, input int unsigned lead);
    logic [31:0] value;
    int unsigned failing;
    longint epochs[$];

    check(rtl_records[0][0].exists(target) && !rtl_records[0][0][target].crc_ok &&
              !rtl_records[0][0][target].frame_lock && rtl_records[0][0][target].car_lock &&
              rtl_records[0][0][target].sym_lock,
          $sformatf("channel 0 epoch %0d: a candidate's record with a failing CRC wanted", target));
    check(rtl_records[0][0].exists(target + 1) && locked(rtl_records[0][0][target+1]) &&
              !rtl_records[0][0][target+1].crc_ok,
          $sformatf("channel 0 epoch %0d: a locked record with a failing CRC wanted", target + 1));
    check(rtl_records[0][0].exists(target + 2) && good(rtl_records[0][0][target+2]),
          $sformatf("channel 0 epoch %0d: a locked record with a valid CRC wanted", target + 2));
    record_epochs(0, epochs);
    foreach (epochs[k]) begin
      if (epochs[k] <= target)
        check(!rtl_records[0][0][epochs[k]].frame_lock,
              $sformatf("channel 0 epoch %0d: frame lock before the confirmation", epochs[k]));
    end
    model_epochs(0, epochs);
    foreach (epochs[k]) begin
      if (epochs[k] <= target)
        check(!model_records[0][epochs[k]].frame_lock,
              $sformatf("channel 0 epoch %0d: the model's frame lock before the confirmation",
                        epochs[k]));
    end
    if (rtl_records[0][0].exists(target - 1))
      $display("channel 0: record of epoch %0d from the false word, crc %0d, frame lock %0d",
               target - 1, rtl_records[0][0][target-1].crc_ok,
               rtl_records[0][0][target-1].frame_lock);
    if (lead <= FrameSymbols)
      check(!rtl_records[0][0].exists(target - 1),
            $sformatf("channel 0: a record for epoch %0d from the replaced false word", target - 1));

    // counters: every failing frame, and none of the others for a candidate
    failing = failing_records(0, target + 64'sd1000);
    reg_read(0, chan_base(0) + ChanCrcErrors, value);
    check(value[15:0] == failing,
          $sformatf("channel 0: %0d CRC errors counted, %0d records failed", value[15:0], failing));
    reg_read(0, chan_base(0) + ChanFrameLockLosses, value);
    check(value[15:0] == 0, $sformatf("channel 0: %0d frame lock losses", value[15:0]));
    reg_read(0, chan_base(0) + ChanSyncMisses, value);
    check(value[15:0] == 0, $sformatf("channel 0: %0d sync misses", value[15:0]));
    reg_read(0, chan_base(0) + ChanCycleSlips, value);
    check(value[15:0] == 0, $sformatf("channel 0: %0d cycle slips", value[15:0]));
  endtask

  // no lock flag of the block or the model on noise alone, then a carrier on each channel
  task automatic case_noise_onset();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    real level_db;
    real onset_ns;
    real enabled_ns;
    longint last_read[NumChannels];
    longint widest[NumChannels];
    int unsigned reads[NumChannels];
    int unsigned flagged[NumChannels];
    longint symbol_cycles;

    level_db = 0.0;
    void'($value$plusargs("level_db=%f", level_db));
    scenario.noise_sigma = scenario.noise_sigma * 10.0 ** (level_db / 20.0);
    plan_channels(real'(NoiseEpochs + 1) * scenario.period_ns());
    onset_ns = scenario.onset_tb_ns(scenario.carrier_of[0]);
    for (int c = 1; c < NumChannels; c++)
      if (scenario.onset_tb_ns(scenario.carrier_of[c]) < onset_ns)
        onset_ns = scenario.onset_tb_ns(scenario.carrier_of[c]);
    $display("noise RMS %.5f of full scale, carrier amplitude %.5f, channel 0 at %.0f Hz and channel %0d at %.0f Hz from its bin",
             scenario.noise_sigma, scenario.carrier_of[0].amplitude,
             scenario.carrier_of[0].carrier_hz - real'(scenario.bin_of[0]) * BinSpacing,
             NumChannels - 1, scenario.carrier_of[NumChannels-1].carrier_hz -
                 real'(scenario.bin_of[NumChannels-1]) * BinSpacing);
    start_case();
    enabled_ns = real'(sample_count) * ClockNs;
    $display("channels enabled at %.0f ns, first onset at %.0f ns, %.2f epochs of noise alone",
             enabled_ns, onset_ns, (onset_ns - enabled_ns) / scenario.period_ns());
    check(onset_ns - enabled_ns >= real'(NoiseEpochs) * scenario.period_ns(),
          "fewer than 20 epochs of noise before onset");

    // the status of every channel is read in turn until onset; a read sees the flags of
    // the cycle it samples, so the widest gap between two reads must be below a symbol
    symbol_cycles = longint'(scenario.symbol_ns() / ClockNs);
    foreach (last_read[c]) begin
      last_read[c] = sample_count;
      widest[c] = 0;
      reads[c] = 0;
      flagged[c] = 0;
    end
    watch_model_noise = 1'b1;
    while (real'(sample_count) * ClockNs < onset_ns) begin
      for (int c = 0; c < NumChannels; c++) begin
        logic [31:0] status;
        reg_read(0, chan_base(c) + ChanStatus, status);
        if (sample_count - last_read[c] > widest[c]) widest[c] = sample_count - last_read[c];
        last_read[c] = sample_count;
        reads[c]++;
        if (status[2:0] != 0) begin
          flagged[c]++;
          if (flagged[c] <= 4)
            $error("channel %0d: status %b on noise alone at %.0f ns", c, status[2:0],
                   real'(sample_count) * ClockNs);
        end
      end
    end
    watch_model_noise = 1'b0;

    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] losses;
      logic [31:0] frame_losses;
      int unsigned flagged_records;
      longint epochs[$];
      $display("channel %0d: %0d status reads on noise, widest gap %0d cycles, a symbol is %0d",
               c, reads[c], widest[c], symbol_cycles);
      check(widest[c] < symbol_cycles, $sformatf("channel %0d: status reads %0d cycles apart", c,
                                                 widest[c]));
      check(flagged[c] == 0, $sformatf("channel %0d: %0d status reads with a lock flag on noise",
                                       c, flagged[c]));
      check(model_noise_flags[c] == 0,
            $sformatf("channel %0d: the model raised a lock flag on %0d cycles of noise", c,
                      model_noise_flags[c]));
      reg_read(0, chan_base(c) + ChanLockLosses, losses);
      reg_read(0, chan_base(c) + ChanFrameLockLosses, frame_losses);
      check(losses[15:0] == 0 && frame_losses[15:0] == 0,
            $sformatf("channel %0d: %0d lock losses and %0d frame lock losses on noise", c,
                      losses[15:0], frame_losses[15:0]));
      flagged_records = 0;
      record_epochs(c, epochs);
      foreach (epochs[k])
        if (rtl_records[0][c][epochs[k]].car_lock || rtl_records[0][c][epochs[k]].sym_lock ||
            rtl_records[0][c][epochs[k]].frame_lock)
          flagged_records++;
      $display("channel %0d: %0d records on noise", c, rtl_records[0][c].num());
      check(flagged_records == 0, $sformatf("channel %0d: %0d records with a lock flag on noise",
                                            c, flagged_records));
    end

    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      check_acquired(c, rtl_locked[c], model_locked[c]);
      if (rtl_locked[c] == NoEpoch) compare_late(c);
      else compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
    end
  endtask
