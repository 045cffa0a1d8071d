  real local_zero_tb_ns[2];
  int unsigned measured[NumChannels];
  int out_handle = 0;

  function automatic bit good(rx_record_t record);
    return record.crc_ok && record.car_lock && record.sym_lock && record.frame_lock;
  endfunction

  function automatic bit model_good(ref_record_t record);
    return record.crc_ok && record.car_lock && record.sym_lock && record.frame_lock;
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
      sign = ((c + c / NumInputs) % 2 == 0) ? 1.0 : -1.0;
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

  task automatic calibrate_local_time(input int unsigned dut);
    logic [31:0] value;
    reg_read(dut, NcoTimeNs, value);
    local_zero_tb_ns[dut] = real'(sample_count) * ClockNs - real'(value);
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

  function automatic longint first_good(int unsigned dut, int unsigned channel, longint from_epoch,
                                        longint to_epoch);
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      if (rtl_records[dut][channel].exists(e) && good(rtl_records[dut][channel][e])) return e;
    end
    return -64'sd1;
  endfunction

  function automatic longint first_model_good(int unsigned channel, longint from_epoch,
                                              longint to_epoch);
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      if (model_records[channel].exists(e) && model_good(model_records[channel][e])) return e;
    end
    return -64'sd1;
  endfunction

  // block records against the model and the transmitted frames
  task automatic compare_channel(input int unsigned channel, input longint from_epoch,
                                 input longint to_epoch, input bit expect_all);
    cbm_tx_carrier carrier;
    carrier = scenario.carrier_of[channel];
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      tx_epoch_t info;
      bit have_rtl;
      bit have_model;
      info = carrier.epoch_info(e);
      have_rtl = rtl_records[0][channel].exists(e);
      have_model = model_records[channel].exists(e);
      check(have_rtl == have_model,
            $sformatf("channel %0d epoch %0d: record from the block %0d, from the model %0d", channel,
                      e, have_rtl, have_model));
      if (expect_all) check(have_rtl, $sformatf("channel %0d epoch %0d: no record", channel, e));
      if (have_rtl) begin
        rx_record_t r;
        r = rtl_records[0][channel][e];
        if (expect_all) begin
          check(good(r), $sformatf("channel %0d epoch %0d: crc %0d locks %0d%0d%0d", channel, e,
                                   r.crc_ok, r.car_lock, r.sym_lock, r.frame_lock));
          check(r.toa_valid, $sformatf("channel %0d epoch %0d: ToA not valid", channel, e));
        end
        if (r.crc_ok)
          check(r.timecode == info.timecode,
                $sformatf("channel %0d epoch %0d: timecode %h, sent %h", channel, e, r.timecode,
                          info.timecode));
        check(r.polarity == info.inverted || !r.crc_ok,
              $sformatf("channel %0d epoch %0d: polarity %0d, sent inverted %0d", channel, e,
                        r.polarity, info.inverted));
      end
      if (have_rtl && have_model) begin
        rx_record_t r;
        ref_record_t m;
        r = rtl_records[0][channel][e];
        m = model_records[channel][e];
        check(r.crc_ok == m.crc_ok && r.crc_rx == m.crc_rx && r.timecode == m.timecode,
              $sformatf("channel %0d epoch %0d: frame differs from the model (crc %0d/%0d)", channel,
                        e, r.crc_ok, m.crc_ok));
        check(r.polarity == m.polarity && r.slip == m.slip,
              $sformatf("channel %0d epoch %0d: polarity %0d slip %0d, model %0d %0d", channel, e,
                        r.polarity, r.slip, m.polarity, m.slip));
        check({r.car_lock, r.sym_lock, r.frame_lock, r.toa_valid} ==
                  {m.car_lock, m.sym_lock, m.frame_lock, m.toa_valid},
              $sformatf("channel %0d epoch %0d: locks and ToA valid %0d%0d%0d%0d, model %0d%0d%0d%0d",
                        channel, e, r.car_lock, r.sym_lock, r.frame_lock, r.toa_valid, m.car_lock,
                        m.sym_lock, m.frame_lock, m.toa_valid));
      end
    end
  endtask

  // acquisition within four epochs, then the model from the later of the two first frames
  task automatic check_acquired(input int unsigned channel, output longint locked_epoch);
    longint start;
    longint deadline;
    longint model_locked;
    start = first_epoch(channel) - 1;
    deadline = acquisition_deadline(channel);
    locked_epoch = first_good(0, channel, start, deadline);
    model_locked = first_model_good(channel, start, deadline + 4);
    $display("channel %0d: onset before epoch %0d, block locked at epoch %0d, model at %0d, deadline %0d",
             channel, start + 1, locked_epoch, model_locked, deadline);
    check(locked_epoch >= 0,
          $sformatf("channel %0d: no locked frame with a valid CRC by epoch %0d", channel, deadline));
    if (locked_epoch < 0) locked_epoch = deadline;
  endtask

  task automatic write_toa(input int unsigned channel, input longint from_epoch, input longint to_epoch);
    cbm_tx_carrier carrier;
    carrier = scenario.carrier_of[channel];
    for (longint e = from_epoch; e <= to_epoch; e++) begin
      rx_record_t r;
      ref_record_t m;
      real truth;
      real block_error;
      real model_error;
      if (!rtl_records[0][channel].exists(e) || !model_records[channel].exists(e)) continue;
      r = rtl_records[0][channel][e];
      m = model_records[channel][e];
      if (!r.toa_valid || !r.crc_ok || !m.toa_valid || !m.crc_ok) continue;
      truth = carrier.epoch_info(e).tb_ns;
      block_error = toa_local_ns(r) + local_zero_tb_ns[0] - truth;
      model_error = m.toa_tb_ns - truth;
      measured[channel]++;
      if (out_handle != 0)
        $fdisplay(out_handle, "toa %0d %0d %0d %.6f %.6f %.3f", seed, channel, e, block_error,
                  model_error, scenario.esn0_db);
    end
  endtask

  task automatic case_frames();
    longint locked[NumChannels];
    longint last;
    plan_channels(0.0);
    start_case();
    last = first_epoch(0) + scenario.epochs;
    run_past_epoch(0, last + 1);
    for (int c = 0; c < NumChannels; c++) begin
      longint stop;
      check_acquired(c, locked[c]);
      stop = scenario.carrier_of[c].epoch_at_tb_ns(real'(sample_count) * ClockNs) - 2;
      compare_channel(c, locked[c], stop, 1'b1);
    end
  endtask

  task automatic case_toa();
    longint locked[NumChannels];
    longint settle;
    if (scenario.out_file != "") begin
      out_handle = $fopen(scenario.out_file, "w");
      if (out_handle == 0) $fatal(1, "cannot write %s", scenario.out_file);
    end
    plan_channels(0.0);
    start_case();
    settle = first_epoch(0) + 6;
    run_past_epoch(0, settle + scenario.measure_epochs + 1);
    for (int c = 0; c < NumChannels; c++) begin
      longint stop;
      longint from;
      check_acquired(c, locked[c]);
      from = (locked[c] + 2 > first_epoch(c) + 5) ? locked[c] + 2 : first_epoch(c) + 5;
      stop = from + scenario.measure_epochs - 1;
      compare_channel(c, locked[c], stop, 1'b1);
      write_toa(c, from, stop);
      check(measured[c] == scenario.measure_epochs,
            $sformatf("channel %0d: %0d ToA pairs, %0d wanted", c, measured[c],
                      scenario.measure_epochs));
    end
    if (out_handle != 0) $fclose(out_handle);
  endtask

  task automatic case_slip();
    longint locked;
    longint flip_epoch;
    logic [31:0] slips;
    plan_channels(0.0);
    flip_epoch = first_epoch(0) + 5;
    scenario.carrier_of[0].flip_symbol = flip_epoch * scenario.epoch_len + 200;
    start_case();
    run_past_epoch(0, flip_epoch + 3);
    check_acquired(0, locked);
    compare_channel(0, locked, flip_epoch + 3, 1'b1);
    if (rtl_records[0][0].exists(flip_epoch) && rtl_records[0][0].exists(flip_epoch + 1)) begin
      rx_record_t earlier;
      rx_record_t later;
      earlier = rtl_records[0][0][flip_epoch];
      later = rtl_records[0][0][flip_epoch + 1];
      check(later.slip && later.polarity != earlier.polarity,
            $sformatf("epoch after the phase jump: slip %0d polarity %0d, before %0d", later.slip,
                      later.polarity, earlier.polarity));
    end else begin
      check(1'b0, "records around the phase jump missing");
    end
    if (rtl_records[0][0].exists(flip_epoch + 2))
      check(!rtl_records[0][0][flip_epoch + 2].slip, "slip reported again on the next epoch");
    reg_read(0, chan_base(0) + ChanCycleSlips, slips);
    check(slips == 1, $sformatf("cycle slip counter %0d, expected 1", slips));
  endtask

  task automatic case_wrap();
    longint locked[NumChannels];
    longint last;
    plan_channels(0.0);
    start_case();
    last = first_epoch(0) + scenario.epochs;
    run_past_epoch(0, last + 1);
    for (int c = 0; c < NumChannels; c++) begin
      check_acquired(c, locked[c]);
      compare_channel(c, locked[c], last, 1'b1);
    end
  endtask

  task automatic case_chreset();
    longint locked[NumChannels];
    longint reset_epoch;
    longint recovered;
    plan_channels(0.0);
    start_case();
    reset_epoch = first_epoch(0) + 5;

    // reset lands 30 symbols into the sync word
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(reset_epoch) + 30.0 * scenario.symbol_ns());
    reg_write(0, RegSoftReset, 32'h1 << SoftResetChanShift);
    model.channels[0].channel_reset();
    run_past_epoch(0, reset_epoch + 6);

    check_acquired(0, locked[0]);
    check_acquired(1, locked[1]);
    check(!rtl_records[0][0].exists(reset_epoch),
          $sformatf("channel 0 issued a record from the sync word it was reset in (epoch %0d)",
                    reset_epoch));
    check(!model_records[0].exists(reset_epoch), "model issued a record from the reset sync word");
    recovered = first_good(0, 0, reset_epoch + 1, reset_epoch + 4);
    check(recovered > 0, "channel 0 did not lock again within four epochs of its reset");
    compare_channel(0, locked[0], reset_epoch - 1, 1'b1);
    compare_channel(1, locked[1], scenario.carrier_of[1].epoch_at_tb_ns(real'(sample_count) * ClockNs) - 2,
                    1'b1);
  endtask

  task automatic case_retune();
    longint locked[NumChannels];
    longint retune_epoch;
    longint stop;
    cbm_tx_carrier spare;
    plan_channels(0.0);
    spare = spare_carrier(11, 16'h0B0B);
    start_case();
    retune_epoch = first_epoch(1) + 5;
    run_until_ns(scenario.carrier_of[1].on_time_tb_ns(retune_epoch) + 100.0 * scenario.symbol_ns());
    check_acquired(1, locked[1]);

    // channel 1 moves to the spare carrier; the committed route change resets it
    reg_write(0, chan_base(1) + ChanRoute, 32'h1 | (32'd11 << 8) | (32'h1 << 16));
    commit_now(0);
    model.channels[1].cfg.bin = 11;
    model.channels[1].channel_reset();
    compare_channel(1, locked[1], retune_epoch - 1, 1'b1);
    scenario.map_channel(1, spare, 0, 11);
    run_until_ns(real'(sample_count) * ClockNs + 6.0 * scenario.period_ns());

    check_acquired(0, locked[0]);
    stop = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) - 2;
    compare_channel(0, locked[0], stop, 1'b1);
    begin
      longint from;
      longint found;
      from = spare.epoch_at_tb_ns(real'(sample_count) * ClockNs) - 6;
      found = first_good(0, 1, from, from + 4);
      check(found >= 0, "channel 1 did not lock to the new carrier within four epochs");
      if (found >= 0)
        check(rtl_records[0][1][found].timecode[37:22] == 16'h0B0B,
              "channel 1 later the retune carries another reference ID");
    end
  endtask

  // the other channel carries different traffic in the twin; channel 0 must not notice
  task automatic case_isolation();
    longint locked;
    longint stop;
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
    check_acquired(0, locked);
    stop = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) - 2;
    compare_channel(0, locked, stop, 1'b1);
    compared = 0;
    for (longint e = first_epoch(0) - 1; e <= stop; e++) begin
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
    check(compared >= scenario.epochs - 4, $sformatf("only %0d channel 0 records compared", compared));
  endtask

  task automatic run_case(input string name);
    case (name)
      "frames": case_frames();
      "toa": case_toa();
      "slip": case_slip();
      "wrap": case_wrap();
      "chreset": case_chreset();
      "retune": case_retune();
      "isolation": case_isolation();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
