  localparam longint NoEpoch = -(64'sd1 <<< 40);

  // ToA is measured in steady state, this many epochs after onset
  localparam int SettleEpochs = 10;

  // epochs run beyond the measured count, to stand in for epochs without a valid ToA
  localparam int SpareEpochs = 3;

  // a frame is decided with margin when no timecode or CRC symbol of the model's lies within
  // this share of the mean soft-symbol magnitude of zero
  localparam real DecisionMargin = 0.2;

  real local_zero_tb_ns[2];
  int unsigned measured[NumChannels];
  int out_handle = 0;

  function automatic bit good(rx_record_t record);
    return record.crc_ok && record.car_lock && record.sym_lock && record.frame_lock;
  endfunction

  // acquisition is judged by the three lock flags alone, whatever the frame's CRC
  function automatic bit locked(rx_record_t record);
    return record.car_lock && record.sym_lock && record.frame_lock;
  endfunction

  function automatic bit model_locked_record(ref_record_t record);
    return record.car_lock && record.sym_lock && record.frame_lock;
  endfunction

  // channel c on input c mod NumInputs in bins 3, 7, 11, 15, offsets and ppm of alternating sign
  task automatic plan_channels(input real earliest_ns);
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned input_index;
      int unsigned bin;
      real sign;
      cbm_tx_carrier carrier;
      input_index = c % NumInputs;
      bin = 3 + 4 * (c / NumInputs);
      sign = ((c % NumInputs + c / NumInputs) % 2 == 0) ? 1.0 : -1.0;
      carrier = scenario.add_carrier(input_index, bin, sign * scenario.offset_hz,
                                     sign * scenario.rate_ppm, earliest_ns, 16'h0A00 + c);
      tx[input_index].add(carrier);
      scenario.map_channel(c, carrier, input_index, bin);
      twin_bin[c] = -1;
    end
  endtask

  // an extra carrier in a free bin of input 0
  function automatic cbm_tx_carrier spare_carrier(int unsigned bin, int unsigned ref_id);
    cbm_tx_carrier carrier;
    carrier = scenario.add_carrier(0, bin, -0.5 * scenario.offset_hz, 0.5 * scenario.rate_ppm,
                                   0.0, ref_id);
    tx[0].add(carrier);
    return carrier;
  endfunction

  task automatic run_until_ns(input real tb_ns);
    while (real'(sample_count) * ClockNs < tb_ns) @(posedge clk);
  endtask

  // the record of an epoch has completed well before the next on-time point
  task automatic run_past_epoch(input int unsigned channel, input longint epoch);
    run_until_ns(scenario.carrier_of[channel].on_time_tb_ns(epoch + 1));
  endtask

  // every edge generator strobes in the first cycle of local time; the register read agrees
  // only to within the read's own latency
  task automatic calibrate_local_time(input int unsigned dut);
    logic [31:0] value;
    real read_zero;
    reg_read(dut, NcoTimeNs, value);
    read_zero = real'(sample_count) * ClockNs - real'(value);
    check(local_zero_sample[dut] >= 0, $sformatf("dut %0d: no pps strobe after reset", dut));
    $display("dut %0d: local time zero with sample %0d, frame 0 with sample %0d", dut,
             local_zero_sample[dut], model_start);
    local_zero_tb_ns[dut] = real'(local_zero_sample[dut]) * ClockNs;
    check(read_zero - local_zero_tb_ns[dut] < 100.0 && read_zero - local_zero_tb_ns[dut] > -100.0,
          $sformatf("dut %0d: local time read 0x%08h is %.1f ns off the frame grid", dut, value,
                    read_zero - local_zero_tb_ns[dut]));
  endtask

  task automatic start_case();
    for (int i = 0; i < NumInputs; i++) tx[i].noise_sigma = scenario.noise_sigma;
    start_duts();
    calibrate_local_time(0);
    if (Twin) calibrate_local_time(1);
  endtask

  // first epoch whose on-time point is at or after the carrier's onset
  function automatic longint first_epoch(int unsigned channel);
    cbm_tx_carrier carrier;
    real onset;
    carrier = scenario.carrier_of[channel];
    onset = scenario.onset_tb_ns(carrier);
    return carrier.epoch_at_tb_ns(onset - 1.0) + 1;
  endfunction

  // the last epoch whose record is due within four epochs of onset
  function automatic longint acquisition_deadline(int unsigned channel);
    cbm_tx_carrier carrier;
    real onset;
    real limit;
    longint epoch;
    carrier = scenario.carrier_of[channel];
    onset = scenario.onset_tb_ns(carrier);
    limit = onset + 4.0 * scenario.period_ns() - 176.0 * scenario.symbol_ns();
    epoch = carrier.epoch_at_tb_ns(limit);
    return epoch;
  endfunction

  function automatic longint first_locked(int unsigned dut, int unsigned channel,
                                          longint from_epoch, longint to_epoch);
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      if (rtl_records[dut][channel].exists(e) && locked(rtl_records[dut][channel][e])) return e;
    end
    return NoEpoch;
  endfunction

  function automatic longint first_model_locked(int unsigned channel, longint from_epoch,
                                                longint to_epoch);
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      if (model_records[channel].exists(e) && model_locked_record(model_records[channel][e]))
        return e;
    end
    return NoEpoch;
  endfunction

  // block records against the transmitted frames: every epoch present with all three locks, a
  // valid CRC on the right timecode, a valid ToA after the first locked epoch, and the polarity
  // steady except at a slip. A CRC failure is allowed where the model decided the frame without
  // margin or has no record, because bit errors are expected there, and where the model's CRC
  // fails as well, since a wrong decision at 6 dB can still have margin.
  task automatic check_block(input int unsigned channel, input longint from_epoch,
                             input longint to_epoch);
    cbm_tx_carrier carrier;
    int unsigned crc_failures;
    carrier = scenario.carrier_of[channel];
    crc_failures = 0;
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      rx_record_t r;
      if (!rtl_records[0][channel].exists(e)) begin
        check(1'b0, $sformatf("channel %0d epoch %0d: no record", channel, e));
        continue;
      end
      r = rtl_records[0][channel][e];
      if (!r.crc_ok) crc_failures++;
      check(r.car_lock && r.sym_lock && r.frame_lock &&
                (r.crc_ok || !decided(channel, e) || !model_records[channel][e].crc_ok),
            $sformatf("channel %0d epoch %0d: crc %0d locks %0d%0d%0d", channel, e, r.crc_ok,
                      r.car_lock, r.sym_lock, r.frame_lock));
      if (e > from_epoch && r.crc_ok)
        check(r.toa_valid, $sformatf("channel %0d epoch %0d: ToA not valid", channel, e));
      if (r.crc_ok)
        check(r.timecode == carrier.epoch_info(e).timecode,
              $sformatf("channel %0d epoch %0d: timecode %h, sent %h", channel, e, r.timecode,
                        carrier.epoch_info(e).timecode));
      if (rtl_records[0][channel].exists(e - 1) && e > from_epoch) begin
        rx_record_t previous;
        bit flipped;
        previous = rtl_records[0][channel][e-1];
        flipped = carrier.epoch_info(e).inverted != carrier.epoch_info(e - 1).inverted;
        check(r.slip == (r.polarity != previous.polarity) && r.slip == flipped,
              $sformatf("channel %0d epoch %0d: polarity %0d after %0d with slip %0d, sent flipped %0d",
                        channel, e, r.polarity, previous.polarity, r.slip, flipped));
      end
    end
    $display("channel %0d: epochs %0d to %0d, %0d CRC failures", channel, from_epoch, to_epoch,
             crc_failures);
  endtask

  // the model decided every symbol of this frame with margin
  function automatic bit decided(int unsigned channel, longint epoch);
    return model_records[channel].exists(epoch) &&
        model_records[channel][epoch].margin > DecisionMargin;
  endfunction

  // block records against the model's, from the later of the two first locked records. The
  // polarity is the carrier loop's own choice of lock point and is not compared, nor is the
  // ToA validity of the first frame, whose window can start within a strobe of symbol lock.
  // A symbol decision near zero can differ between fixed point and double precision, so the
  // frame, the slip and the ToA validity are compared only for frames that the model decided
  // with margin, and the others are counted.
  task automatic compare_model(input int unsigned channel, input longint from_epoch,
                               input longint to_epoch);
    int unsigned compared;
    int unsigned frames_differ;
    int unsigned marginal;
    compared = 0;
    frames_differ = 0;
    marginal = 0;
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      bit have_rtl;
      bit have_model;
      have_rtl = rtl_records[0][channel].exists(e);
      have_model = model_records[channel].exists(e);
      check(have_rtl == have_model,
            $sformatf("channel %0d epoch %0d: record from the block %0d, from the model %0d", channel,
                      e, have_rtl, have_model));
      if (have_rtl && have_model) begin
        rx_record_t r;
        ref_record_t m;
        bit same_frame;
        r = rtl_records[0][channel][e];
        m = model_records[channel][e];
        compared++;
        same_frame = r.crc_ok == m.crc_ok && r.crc_rx == m.crc_rx &&
            r.timecode == m.timecode;
        if (!decided(channel, e)) marginal++;
        else if (!same_frame) frames_differ++;
        if (decided(channel, e))
          check(same_frame, $sformatf("channel %0d epoch %0d: frame differs from the model (crc %0d/%0d)\n  block %h %h\n  model %h %h",
                                      channel, e, r.crc_ok, m.crc_ok, r.timecode, r.crc_rx,
                                      m.timecode, m.crc_rx));
        check({r.car_lock, r.sym_lock, r.frame_lock} == {m.car_lock, m.sym_lock, m.frame_lock} &&
                  (!decided(channel, e) || r.slip == m.slip) &&
                  (!decided(channel, e) || e == from_epoch || r.toa_valid == m.toa_valid),
              $sformatf("channel %0d epoch %0d: slip, locks and ToA valid %0d%0d%0d%0d%0d, model %0d%0d%0d%0d%0d",
                        channel, e, r.slip, r.car_lock, r.sym_lock, r.frame_lock, r.toa_valid, m.slip,
                        m.car_lock, m.sym_lock, m.frame_lock, m.toa_valid));
      end
    end
    $display("channel %0d: %0d records compared with the model from epoch %0d, %0d frames differ, %0d without margin",
             channel, compared, from_epoch, frames_differ, marginal);
  endtask

  task automatic compare_channel(input int unsigned channel, input longint rtl_locked,
                                 input longint model_locked, input longint to_epoch);
    longint from;
    if (rtl_locked == NoEpoch) return;
    check_block(channel, rtl_locked, to_epoch);
    check(model_locked != NoEpoch, $sformatf("channel %0d: the model never locked", channel));
    if (model_locked == NoEpoch) return;
    from = (rtl_locked > model_locked) ? rtl_locked : model_locked;
    compare_model(channel, from, to_epoch);
  endtask

  function automatic string epoch_text(input longint epoch);
    return (epoch == NoEpoch) ? "none" : $sformatf("%0d", epoch);
  endfunction

  // acquisition within four epochs of onset; the model's first locked record is searched further
  task automatic check_acquired(input int unsigned channel, output longint rtl_locked,
                                output longint model_locked);
    longint start;
    longint deadline;
    start = first_epoch(channel) - 1;
    deadline = acquisition_deadline(channel);
    rtl_locked = first_locked(0, channel, start, deadline);
    model_locked = first_model_locked(channel, start, deadline + 8);
    $display("channel %0d: onset before epoch %0d, block locked at epoch %s, model at %s, deadline %0d",
             channel, start + 1, epoch_text(rtl_locked), epoch_text(model_locked), deadline);
    check(rtl_locked != NoEpoch,
          $sformatf("channel %0d: no record with all three locks by epoch %0d", channel, deadline));
  endtask

  // a channel's ToA errors against the truth in one epoch, where block and model both have one
  function automatic bit toa_pair(int unsigned channel, longint epoch, output real block_error,
                                  output real model_error);
    rx_record_t r;
    ref_record_t m;
    real truth;
    if (!rtl_records[0][channel].exists(epoch) || !model_records[channel].exists(epoch)) return 0;
    r = rtl_records[0][channel][epoch];
    m = model_records[channel][epoch];
    if (!r.toa_valid || !r.crc_ok || !m.toa_valid || !m.crc_ok) return 0;
    truth = scenario.carrier_of[channel].epoch_info(epoch).tb_ns;
    block_error = toa_local_ns(r) + local_zero_tb_ns[0] - truth;
    model_error = m.toa_tb_ns - truth;
    return 1;
  endfunction

  // the first ToA pairs from an epoch on, both valid, up to the measured count; an epoch with a
  // CRC failure carries no valid ToA and is passed over
  task automatic write_toa(input int unsigned channel, input longint from_epoch,
                           input longint last_epoch);
    for (longint e = from_epoch; e <= last_epoch && measured[channel] < scenario.measure_epochs; e++) begin
      real block_error;
      real model_error;
      if (!toa_pair(channel, e, block_error, model_error)) continue;
      measured[channel]++;
      if (out_handle != 0)
        $fdisplay(out_handle, "toa %0d %0d %0d %.6f %.6f %.3f", seed, channel, e, block_error,
                  model_error, scenario.esn0_db);
    end
  endtask

  // the epoch of a channel's last measured ToA pair, once all are in
  function automatic longint toa_last(int unsigned channel, longint from_epoch,
                                      longint last_epoch, int unsigned pairs);
    int unsigned count;
    count = 0;
    for (longint e = from_epoch; e <= last_epoch; e++) begin
      real block_error;
      real model_error;
      if (!toa_pair(channel, e, block_error, model_error)) continue;
      count++;
      if (count == pairs) return e;
    end
    return NoEpoch;
  endfunction

  // the newest epoch whose record is certainly out
  function automatic longint last_done(int unsigned channel);
    return scenario.carrier_of[channel].epoch_at_tb_ns(real'(sample_count) * ClockNs) - 2;
  endfunction

  task automatic case_frames();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    plan_channels(0.0);

    // bursts of three samples with valid low, which the block and the model take as zero
    for (int k = 0; k < scenario.drop_bursts; k++) begin
      for (int i = 0; i < NumInputs; i++) adc[i].drop(60_000 + k * 37_003, 60_002 + k * 37_003);
    end
    start_case();
    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      check_acquired(c, rtl_locked[c], model_locked[c]);
      if (rtl_locked[c] == NoEpoch) compare_late(c);
      else compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
    end
    for (int i = 0; i < NumInputs; i++) begin
      logic [31:0] invalid;
      reg_read(0, chz_base(i) + ChzInvalidCount, invalid);
      check(invalid == 3 * scenario.drop_bursts,
            $sformatf("input %0d: %0d invalid samples counted, %0d dropped", i, invalid,
                      3 * scenario.drop_bursts));
    end
  endtask

  task automatic case_toa();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    if (scenario.out_file != "") begin
      out_handle = $fopen(scenario.out_file, "w");
      if (out_handle == 0) $fatal(1, "cannot write %s", scenario.out_file);
    end
    plan_channels(0.0);
    start_case();

    // until every measured pair is in, or past the spare epochs
    begin
      longint epoch;
      longint last;
      bit pending;
      epoch = first_epoch(0) + SettleEpochs + scenario.measure_epochs - 1;
      last = first_epoch(0) + SettleEpochs + scenario.measure_epochs + SpareEpochs + 1;
      do begin
        run_past_epoch(0, epoch);
        pending = 1'b0;
        for (int c = 0; c < NumChannels; c++) begin
          longint from;
          from = first_epoch(c) + SettleEpochs;
          if (toa_last(c, from, from + scenario.measure_epochs + SpareEpochs - 1,
                       scenario.measure_epochs) == NoEpoch)
            pending = 1'b1;
        end
        epoch++;
      end while (pending && epoch <= last);
    end
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      longint from;
      longint stop;
      check_acquired(c, rtl_locked[c], model_locked[c]);
      from = first_epoch(c) + SettleEpochs;
      stop = toa_last(c, from, from + scenario.measure_epochs + SpareEpochs - 1,
                      scenario.measure_epochs);
      if (stop == NoEpoch) stop = from + scenario.measure_epochs + SpareEpochs - 1;
      compare_channel(c, rtl_locked[c], model_locked[c], stop);
      write_toa(c, from, stop);
      check(measured[c] == scenario.measure_epochs,
            $sformatf("channel %0d: %0d ToA pairs, %0d wanted", c, measured[c],
                      scenario.measure_epochs));
    end
    if (out_handle != 0) $fclose(out_handle);
  endtask

  // a 180 degree jump in the transmitter's fill, so the next sync word arrives inverted
  task automatic case_slip();
    longint rtl_locked;
    longint model_locked;
    longint flip_epoch;
    logic [31:0] slips;
    plan_channels(0.0);
    flip_epoch = first_epoch(0) + 5;
    scenario.carrier_of[0].flip_symbol = flip_epoch * scenario.epoch_len + 200;
    start_case();
    run_past_epoch(0, flip_epoch + 3);
    report_status(0);
    check_acquired(0, rtl_locked, model_locked);
    compare_channel(0, rtl_locked, model_locked, flip_epoch + 3);
    check(rtl_records[0][0].exists(flip_epoch + 1) && rtl_records[0][0][flip_epoch+1].slip,
          "no slip reported on the sync word after the phase jump");
    reg_read(0, chan_base(0) + ChanCycleSlips, slips);
    check(slips == 1, $sformatf("cycle slip counter %0d, expected 1", slips));
  endtask

  // positions step over the sample grid at every fraction; no strobe may be lost or doubled
  task automatic case_wrap();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    plan_channels(0.0);
    start_case();
    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] misses;
      check_acquired(c, rtl_locked[c], model_locked[c]);
      compare_channel(c, rtl_locked[c], model_locked[c], last_done(c));
      reg_read(0, chan_base(c) + ChanSyncMisses, misses);
      check(misses == 0, $sformatf("channel %0d: %0d sync misses", c, misses));
    end
  endtask

  task automatic case_chreset();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint reset_epoch;
    longint recovered;
    plan_channels(0.0);
    start_case();
    reset_epoch = first_epoch(0) + 5;

    // the reset lands 30 symbols into the sync word
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(reset_epoch) + 30.0 * scenario.symbol_ns());
    reg_write(0, RegSoftReset, 32'h1 << SoftResetChanShift);
    model.channels[0].channel_reset();
    run_past_epoch(0, reset_epoch + 6);
    report_status(0);

    check_acquired(0, rtl_locked[0], model_locked[0]);
    check_acquired(1, rtl_locked[1], model_locked[1]);
    check(!rtl_records[0][0].exists(reset_epoch),
          $sformatf("channel 0 issued a record from the sync word it was reset in (epoch %0d)",
                    reset_epoch));
    check(!model_records[0].exists(reset_epoch), "model issued a record from the reset sync word");
    recovered = first_locked(0, 0, reset_epoch + 1, reset_epoch + 4);
    check(recovered != NoEpoch, "channel 0 did not lock again within four epochs of its reset");
    compare_channel(0, rtl_locked[0], model_locked[0], reset_epoch - 1);
    if (recovered != NoEpoch) check_block(0, recovered, last_done(0));
    compare_channel(1, rtl_locked[1], model_locked[1], last_done(1));
  endtask

  // channel 1 moves to a third carrier while channel 0 keeps its lock
  task automatic case_retune();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint retune_epoch;
    longint from;
    longint found;
    cbm_tx_carrier spare;
    plan_channels(0.0);
    spare = spare_carrier(11, 16'h0B0B);
    start_case();
    retune_epoch = first_epoch(1) + 5;
    run_until_ns(scenario.carrier_of[1].on_time_tb_ns(retune_epoch) + 100.0 * scenario.symbol_ns());
    check_acquired(1, rtl_locked[1], model_locked[1]);
    compare_channel(1, rtl_locked[1], model_locked[1], retune_epoch - 1);

    // the committed route change acts as a reset of channel 1
    reg_write(0, chan_base(1) + ChanRoute, 32'h1 << 16 | 32'd11 << 8);
    commit_now(0);
    model.channels[1].cfg.bin = 11;
    model.channels[1].channel_reset();
    scenario.map_channel(1, spare, 0, 11);
    from = spare.epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
    run_until_ns(spare.on_time_tb_ns(from + 6));
    report_status(0);

    check_acquired(0, rtl_locked[0], model_locked[0]);
    compare_channel(0, rtl_locked[0], model_locked[0], last_done(0));
    found = first_locked(0, 1, from, from + 3);
    check(found != NoEpoch, "channel 1 did not lock to the new carrier within four epochs");
    if (found != NoEpoch) check_block(1, found, last_done(1));
  endtask

  // the other channel carries different traffic in the twin; channel 0 must not notice
  task automatic case_isolation();
    longint rtl_locked;
    longint model_locked;
    int unsigned compared;
    cbm_tx_carrier spare;
    if (!Twin) $fatal(1, "the isolation case needs the twin build");
    plan_channels(0.0);
    spare = spare_carrier(11, 16'h0C0C);
    twin_bin[1] = 11;
    start_case();
    for (int k = 0; k < scenario.epochs; k++) begin
      run_until_ns(real'(sample_count) * ClockNs + 1.37 * scenario.period_ns());
      reg_write(1, RegSoftReset, 32'h2 << SoftResetChanShift);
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
      if (in_first && in_twin) begin
        compared++;
        check(rtl_records[0][0][e].raw == rtl_records[1][0][e].raw,
              $sformatf("epoch %0d: channel 0 records differ\n  %h\n  %h", e,
                        rtl_records[0][0][e].raw, rtl_records[1][0][e].raw));
      end
    end
    $display("channel 0: %0d records compared bit for bit between the two builds", compared);
    check(compared >= scenario.epochs - 4, $sformatf("only %0d channel 0 records compared", compared));
  endtask

  // a coefficient write in the first cycle after the synchronized reset release
  task automatic case_early_access();
    logic [31:0] value;
    logic err;
    bit done;
    done = 0;
    running = 1'b1;
    repeat (20) @(posedge clk);
    release_request = 1'b1;
    do @(negedge clk); while (release_sample < 0 || sample_count < release_sample + SampleZeroDelay + 1);
    fork
      begin
        g_agent[0].u_apb.write_err(16'h4000, 32'h0001_2345, 4'hF, err);
        done = 1;
        check(!err, "window write in the first cycle after reset ended with PSLVERR");
        reg_read(0, 16'h4000, value);
        check(value == 32'h0001_2345, $sformatf("window tap 0 reads 0x%08h", value));
      end
      begin
        repeat (200) @(posedge clk);
        check(done, "window write in the first cycle after reset not finished 200 cycles later");
      end
    join
  endtask

  // status and counters of every channel, for the log
  task automatic report_status(input int unsigned dut);
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] status;
      logic [31:0] crc;
      logic [31:0] slips;
      logic [31:0] losses;
      logic [31:0] misses;
      reg_read(dut, chan_base(c) + ChanStatus, status);
      reg_read(dut, chan_base(c) + ChanCrcErrors, crc);
      reg_read(dut, chan_base(c) + ChanCycleSlips, slips);
      reg_read(dut, chan_base(c) + ChanLockLosses, losses);
      reg_read(dut, chan_base(c) + ChanSyncMisses, misses);
      $display("dut %0d channel %0d: status %b, crc errors %0d, slips %0d, lock losses %0d, sync misses %0d",
               dut, c, status[2:0], crc[15:0], slips[15:0], losses[15:0], misses[15:0]);
    end
  endtask

  task automatic run_case(input string name);
    case (name)
      "early_access": case_early_access();
      "frames": case_frames();
      "toa": case_toa();
      "slip": case_slip();
      "wrap": case_wrap();
      "chreset": case_chreset();
      "retune": case_retune();
      "isolation": case_isolation();
      "level": case_level();
      "sync_level": case_sync_level();
      "false_hit": case_false_hit();
      "crc_bad": case_crc_bad();
      "noise_onset": case_noise_onset();
      "large_retune": case_large_retune();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
