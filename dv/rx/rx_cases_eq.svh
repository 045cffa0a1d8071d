  localparam logic [31:0] EqRunWord = 32'h0000_0A03;
  localparam logic [15:0] EqTapWindow = 16'h2800;
  localparam int unsigned EqTapWordCount = 2 * cbm_pkg::EqTaps;
  localparam int unsigned EqSatBit = 2;
  localparam real TapWordScale = 4096.0;

  // epochs allowed from onset until every channel is settled
  localparam int EqSettleLimit = 40;

  real eq_delay_symbols[NumChannels];
  int unsigned eq_phase_index[NumChannels];
  longint eq_settled_epoch[NumChannels];
  int eq_handle = 0;

  task automatic open_eq_output();
    if (scenario.out_file == "") return;
    eq_handle = $fopen(scenario.out_file, "w");
    if (eq_handle == 0) $fatal(1, "cannot write %s", scenario.out_file);
  endtask

  // The echo's carrier phase against the direct wave is -2 pi f delay, so the delay nearest
  // the wanted one that gives phase index x 90 degrees is taken, a few ns off at most.
  function automatic real phased_delay_ns(cbm_tx_carrier carrier, real symbols, int unsigned index);
    real cycles;
    real quarter;
    quarter = real'(index) / 4.0;
    cycles = carrier.carrier_hz * symbols * scenario.symbol_ns() * 1.0e-9;
    return ($floor(cycles + quarter + 0.5) - quarter) / carrier.carrier_hz * 1.0e9;
  endfunction

  // channel c carries phase c mod 4, channels 0 to 3 delay_a and the others delay_b; a delay
  // of zero leaves the carrier without an echo
  task automatic plan_echoes();
    real delay_a;
    real delay_b;
    real level_db;
    if (!$value$plusargs("delay_a=%f", delay_a)) delay_a = 2.5;
    if (!$value$plusargs("delay_b=%f", delay_b)) delay_b = delay_a;
    eq_recommended = 1'b1;
    if ($value$plusargs("level_db=%f", level_db))
      scenario.noise_sigma = scenario.noise_sigma * 10.0 ** (level_db / 20.0);
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++) begin
      cbm_tx_carrier carrier;
      carrier = scenario.carrier_of[c];
      eq_phase_index[c] = c % 4;
      eq_delay_symbols[c] = (c < 4) ? delay_a : delay_b;
      if (eq_delay_symbols[c] > 0.0) begin
        carrier.echo_gain = scenario.echo_gain;
        carrier.echo_delay_ns = phased_delay_ns(carrier, eq_delay_symbols[c], eq_phase_index[c]);
      end else begin
        carrier.echo_gain = 0.0;
        carrier.echo_delay_ns = 0.0;
      end
      eq_ctrl_word[c] = eq_run_word();
      $display("channel %0d: bin %0d, %.1f kHz off, echo %.3f at %.3f ns (%.4f symbols), phase %0d degrees",
               c, scenario.bin_of[c], (carrier.carrier_hz - real'(scenario.bin_of[c]) * BinSpacing) / 1.0e3,
               carrier.echo_gain, carrier.echo_delay_ns, carrier.echo_delay_ns / scenario.symbol_ns(),
               90 * eq_phase_index[c]);
    end
  endtask

  function automatic logic [31:0] eq_run_word();
    logic [31:0] word;
    if (!$value$plusargs("eq_ctrl=%h", word)) return EqRunWord;
    return word;
  endfunction

  // the first epoch whose sync detection follows now
  function automatic longint next_epoch(int unsigned channel);
    return scenario.carrier_of[channel].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
  endfunction

  // Once per epoch, every watched channel's status: the first epoch after settled is seen is the
  // first measured, and a channel that falls out of settled afterwards fails.
  task automatic wait_settled(input bit watched[NumChannels], input int unsigned epochs);
    longint epoch;
    longint limit;
    bit pending;
    foreach (eq_settled_epoch[c]) eq_settled_epoch[c] = NoEpoch;
    epoch = first_epoch(0);
    limit = epoch + EqSettleLimit + epochs + SpareEpochs + 2;
    do begin
      run_until_ns(scenario.carrier_of[0].on_time_tb_ns(epoch) + 0.5 * scenario.period_ns());
      pending = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        logic [31:0] status;
        if (!watched[c]) continue;
        reg_read(0, chan_base(c) + ChanEqStatus, status);
        if (eq_settled_epoch[c] == NoEpoch) begin
          if (status[2]) begin
            eq_settled_epoch[c] = next_epoch(c);
            $display("channel %0d: settled by epoch %0d, status 0x%08h, model count %0d", c,
                     eq_settled_epoch[c], status, model.channels[c].eq.settle_count);
          end
        end else begin
          check(status[2:0] == 3'b111, $sformatf(
                "channel %0d: status 0x%08h at epoch %0d, settled since epoch %0d", c, status,
                epoch, eq_settled_epoch[c]));
        end
        if (eq_settled_epoch[c] == NoEpoch ||
            last_done(c) < eq_settled_epoch[c] + longint'(epochs + SpareEpochs))
          pending = 1'b1;
      end
      epoch++;
    end while (pending && epoch < limit);
    for (int c = 0; c < NumChannels; c++)
      if (watched[c])
        check(eq_settled_epoch[c] != NoEpoch, $sformatf(
              "channel %0d: not settled %0d epochs after onset", c, EqSettleLimit));
    run_until_ns(real'(sample_count) * ClockNs + scenario.period_ns());
  endtask

  task automatic check_no_saturation();
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] flags;
      reg_read(0, chan_base(c) + ChanFlags, flags);
      check(!flags[EqSatBit], $sformatf("channel %0d: tap saturation flagged", c));
    end
  endtask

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

  // frames and locks against the model over the whole run
  task automatic compare_eq_channel(input int unsigned channel, input longint stop);
    longint rtl_locked;
    longint model_locked;
    check_acquired(channel, rtl_locked, model_locked);

    // a late lock has already failed, and the frames after it are still compared
    if (rtl_locked == NoEpoch) begin
      rtl_locked = first_locked(0, channel, first_epoch(channel) - 1, stop);
      $display("channel %0d: block first locked at epoch %s", channel, epoch_text(rtl_locked));
    end
    compare_channel(channel, rtl_locked, model_locked, stop);
  endtask

  // echo removal: ToA of every channel after the settle count
  task automatic case_eq_toa();
    bit watched[NumChannels];
    open_eq_output();
    plan_echoes();
    start_case();
    foreach (watched[c]) watched[c] = 1'b1;
    wait_settled(watched, scenario.measure_epochs);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      longint stop;
      int unsigned count;
      if (eq_settled_epoch[c] == NoEpoch) continue;
      stop = eq_settled_epoch[c] + scenario.measure_epochs + SpareEpochs - 1;
      compare_eq_channel(c, stop);
      count = 0;
      for (longint e = eq_settled_epoch[c]; e <= stop && count < scenario.measure_epochs; e++) begin
        real block_error;
        real model_error;
        if (!toa_pair(c, e, block_error, model_error)) continue;
        count++;
        if (eq_handle != 0)
          $fdisplay(eq_handle, "eqtoa %0d %0d %.1f %.4f %0d %.3f %0d %.6f %.6f", seed, c,
                    scenario.symbol_rate, eq_delay_symbols[c], eq_phase_index[c], scenario.esn0_db, e,
                    block_error, model_error);
      end
      check(count == scenario.measure_epochs, $sformatf(
            "channel %0d: %0d ToA pairs after settling, %0d wanted", c, count, scenario.measure_epochs));
    end
    check_no_saturation();
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  // no harm: channels of the upper half watch the carriers of the lower half with the
  // equalizer adapting, the lower half with it off
  task automatic case_eq_harm();
    int unsigned half;
    bit watched[NumChannels];
    half = NumChannels / 2;
    if (half == 0) $fatal(1, "the no-harm case needs two channels or more");
    eq_recommended = 1'b1;
    open_eq_output();
    for (int c = 0; c < half; c++) begin
      int unsigned input_index;
      int unsigned bin;
      real sign;
      cbm_tx_carrier carrier;
      input_index = c % NumInputs;
      bin = 3 + 4 * (c / NumInputs);
      sign = ((c % NumInputs + c / NumInputs) % 2 == 0) ? 1.0 : -1.0;
      carrier = scenario.add_carrier(input_index, bin, sign * scenario.offset_hz,
                                     sign * scenario.rate_ppm, 0.0, 16'h0A00 + c);
      carrier.echo_gain = 0.0;
      tx[input_index].add(carrier);
      scenario.map_channel(c, carrier, input_index, bin);
      scenario.map_channel(c + half, carrier, input_index, bin);
      twin_bin[c] = -1;
      twin_bin[c + half] = -1;
      eq_ctrl_word[c + half] = eq_run_word();
    end
    start_case();
    foreach (watched[c]) watched[c] = c >= half;
    wait_settled(watched, scenario.measure_epochs);
    report_status(0);
    for (int c = 0; c < half; c++) begin
      longint stop;
      int unsigned count;
      if (eq_settled_epoch[c + half] == NoEpoch) continue;
      stop = eq_settled_epoch[c + half] + scenario.measure_epochs + SpareEpochs - 1;
      compare_eq_channel(c, stop);
      compare_eq_channel(c + half, stop);
      count = 0;
      for (longint e = eq_settled_epoch[c + half]; e <= stop && count < scenario.measure_epochs; e++) begin
        real off_error;
        real on_error;
        real off_model;
        real on_model;
        if (!toa_pair(c, e, off_error, off_model) || !toa_pair(c + half, e, on_error, on_model))
          continue;
        count++;
        if (eq_handle != 0)
          $fdisplay(eq_handle, "eqharm %0d %0d %0d %.3f %.6f %.6f %.6f %.6f", seed, c, e,
                    scenario.esn0_db, off_error, on_error, off_model, on_model);
      end
      check(count == scenario.measure_epochs, $sformatf(
            "carrier %0d: %0d ToA pairs after settling, %0d wanted", c, count, scenario.measure_epochs));
    end
    check_no_saturation();
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  // Convergence from zero taps: every channel's taps are read over the bus through the last
  // window of symbols before the adapted count and averaged, and the model's taps and
  // amplitude are taken at the same reads. The count runs from the poll before the one that
  // first saw the channel adapting, so it never falls short of the true count, and the line
  // carries the count at the start of the last read.
  task automatic case_eq_converge();
    real adapted_limit;
    real window;
    real poll_symbols;
    real level_db;
    real adapt_start_ns[NumChannels];
    real sum[NumChannels][EqTapWordCount];
    real model_sum[NumChannels][EqTapWordCount];
    real amplitude_sum[NumChannels];
    real adapted_last[NumChannels];
    int unsigned reads[NumChannels];
    bit done[NumChannels];
    int unsigned restarts[NumChannels];
    real previous_poll_ns;
    real limit_ns;
    bit pending;
    if (!$value$plusargs("adapted=%f", adapted_limit)) adapted_limit = 5000.0;
    if (!$value$plusargs("window=%f", window)) window = 250.0;
    if (!$value$plusargs("poll=%f", poll_symbols)) poll_symbols = 25.0;
    if (!$value$plusargs("level_db=%f", level_db)) level_db = 0.0;
    open_eq_output();
    plan_echoes();
    start_case();
    for (int c = 0; c < NumChannels; c++) begin
      adapt_start_ns[c] = -1.0;
      amplitude_sum[c] = 0.0;
      reads[c] = 0;
      done[c] = 1'b0;
      restarts[c] = 0;
      for (int w = 0; w < EqTapWordCount; w++) begin
        sum[c][w] = 0.0;
        model_sum[c][w] = 0.0;
      end
    end
    previous_poll_ns = real'(sample_count) * ClockNs;
    limit_ns = scenario.onset_tb_ns(scenario.carrier_of[0]) +
        (real'(EqSettleLimit) * real'(scenario.epoch_len) + adapted_limit) * scenario.symbol_ns();
    do begin
      real poll_ns;
      poll_ns = real'(sample_count) * ClockNs;
      pending = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        logic [31:0] status;
        real adapted;
        if (done[c]) continue;
        pending = 1'b1;
        reg_read(0, chan_base(c) + ChanEqStatus, status);
        if (!status[1]) begin
          if (adapt_start_ns[c] >= 0.0) begin
            restarts[c]++;
            $display("channel %0d: adaptation stopped at %.0f ns, status 0x%08h, counted again",
                     c, poll_ns, status);
            reads[c] = 0;
            amplitude_sum[c] = 0.0;
            for (int w = 0; w < EqTapWordCount; w++) begin
              sum[c][w] = 0.0;
              model_sum[c][w] = 0.0;
            end
          end
          adapt_start_ns[c] = -1.0;
          continue;
        end
        if (adapt_start_ns[c] < 0.0) adapt_start_ns[c] = previous_poll_ns;
        adapted = (real'(sample_count) * ClockNs - adapt_start_ns[c]) / scenario.symbol_ns();
        if (adapted >= adapted_limit) begin
          done[c] = 1'b1;
          check(reads[c] > 0, $sformatf("channel %0d: no tap read in the window", c));
          if (reads[c] > 0 && eq_handle != 0) begin
            string words;
            string model_words;
            words = "";
            model_words = "";
            for (int w = 0; w < EqTapWordCount; w++) begin
              words = {words, $sformatf(" %.3f", sum[c][w] / real'(reads[c]))};
              model_words = {model_words, $sformatf(" %.3f", model_sum[c][w] / real'(reads[c]))};
            end
            $fdisplay(eq_handle, "eqtaps %0d %0d %.1f %.4f %.6f %.3f %.1f %0d %.4f %.1f %0d%s", seed,
                      c, scenario.symbol_rate, scenario.carrier_of[c].echo_delay_ns,
                      real'(eq_phase_index[c]) * TwoPi / 4.0, scenario.esn0_db, level_db,
                      eq_run_word() >> 8 & 32'hF, amplitude_sum[c] / real'(reads[c]),
                      adapted_last[c], reads[c], words);
            $fdisplay(eq_handle, "eqmodel %0d %0d %.1f %.4f %.6f %.3f %.1f %0d %.4f %.1f %0d%s", seed,
                      c, scenario.symbol_rate, scenario.carrier_of[c].echo_delay_ns,
                      real'(eq_phase_index[c]) * TwoPi / 4.0, scenario.esn0_db, level_db,
                      eq_run_word() >> 8 & 32'hF, amplitude_sum[c] / real'(reads[c]),
                      adapted_last[c], reads[c], model_words);
          end
          $display("channel %0d: %0d tap reads up to %.1f adapted symbols, %0d restarts", c,
                   reads[c], adapted_last[c], restarts[c]);
        end else if (adapted >= adapted_limit - window) begin
          adapted_last[c] = adapted;
          for (int w = 0; w < EqTapWordCount; w++) begin
            logic [31:0] value;
            reg_read(0, EqTapWindow + 16'(c) * 16'h100 + 16'(w) * 16'h4, value);
            sum[c][w] += real'($signed(value));
            model_sum[c][w] += model.channels[c].eq.tap_value(w) * TapWordScale;
          end
          amplitude_sum[c] += model.channels[c].eq.amplitude;
          reads[c]++;
        end
      end
      previous_poll_ns = poll_ns;
      if (pending) run_until_ns(poll_ns + poll_symbols * scenario.symbol_ns());
    end while (pending && real'(sample_count) * ClockNs < limit_ns);
    for (int c = 0; c < NumChannels; c++)
      check(done[c], $sformatf("channel %0d: %.0f adapted symbols not reached", c, adapted_limit));
    report_status(0);
    for (int c = 0; c < NumChannels; c++) compare_eq_channel(c, last_done(c));
    check_no_saturation();
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  task automatic run_eq_case(input string name, output bit known);
    known = 1'b1;
    case (name)
      "eq_toa": case_eq_toa();
      "eq_harm": case_eq_harm();
      "eq_converge": case_eq_converge();
      default: known = 1'b0;
    endcase
  endtask
