  // epochs allowed from onset until every channel is settled: acquisition, two search windows
  // and the settle count after the track starts
  localparam int EqSettleLimit = 40;

  // the delay range and the lag step of the search, in symbols
  localparam real EqDelayLow = 1.0;
  localparam real EqDelayHigh = 12.5;
  localparam real SearchLagSymbols = 0.5;
  localparam int unsigned WindowSymbols = 32 * 32;

  real eq_delay_symbols[NumChannels];
  real eq_true_delay[NumChannels];
  real eq_true_gain[NumChannels];
  int unsigned eq_phase_index[NumChannels];
  longint eq_settled_epoch[NumChannels];
  int unsigned eq_polls[NumChannels];
  int unsigned eq_tracked[NumChannels];
  int eq_handle = 0;

  // every record of each dut whole, all three beats, by channel, with its arrival
  logic [3*128-1:0] whole_records[2][NumChannels][$];
  longint whole_arrival[2][NumChannels][$];

  // equalizer bits of beat 2 by epoch: echo state, settled, adapting, on
  logic [4:0] record_eq_bits[2][NumChannels][longint];

  for (genvar d = 0; d < 2; d++) begin : g_whole
    logic [3*128-1:0] beats = '0;
    int unsigned beat = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        beat = 0;
      end else if (rec_tvalid[d] === 1'b1 && rec_tready[d] === 1'b1) begin
        beats[beat*128+:128] = rec_tdata[d];
        if (rec_tlast[d] === 1'b1 || beat == 2) begin
          if (beat == 2 && rec_tlast[d] === 1'b1 && beats[2:0] < NumChannels) begin
            longint epoch;
            whole_records[d][beats[2:0]].push_back(beats);
            whole_arrival[d][beats[2:0]].push_back(sample_count);
            epoch = epoch_of(d, beats[2:0], real'(bus_sample) * ClockNs);
            record_eq_bits[d][beats[2:0]][epoch] = record_eq(beats);
          end
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  function automatic logic [4:0] record_eq(logic [3*128-1:0] beats);
    return {beats[256+20], beats[256+19], beats[256+18], beats[256+17], beats[256+16]};
  endfunction

  function automatic int unsigned record_echo(int unsigned channel, longint epoch);
    if (!record_eq_bits[0][channel].exists(epoch)) return 0;
    return record_eq_bits[0][channel][epoch][4:3];
  endfunction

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

  function automatic logic [31:0] eq_run_word();
    logic [31:0] word;
    if (!$value$plusargs("eq_ctrl=%h", word)) return EqRunWord;
    return word;
  endfunction

  function automatic bit in_range(real delay);
    return delay >= EqDelayLow && delay <= EqDelayHigh;
  endfunction

  // the delay can sit at a range end while it tracks there
  function automatic bit limit_allowed(int unsigned channel);
    return eq_true_delay[channel] < EqDelayLow + 0.25 || eq_true_delay[channel] > EqDelayHigh - 0.25;
  endfunction

  // channel c carries phase c mod 4, channels 0 to 3 delay_a and the others delay_b; a delay
  // of zero leaves the carrier without an echo. With echo2 set, a second echo of that gain
  // goes at the other group's delay.
  task automatic plan_echoes();
    real delay_a;
    real delay_b;
    real level_db;
    real second;
    if (!$value$plusargs("delay_a=%f", delay_a)) delay_a = 2.5;
    if (!$value$plusargs("delay_b=%f", delay_b)) delay_b = delay_a;
    if (!$value$plusargs("echo2=%f", second)) second = 0.0;
    eq_recommended = 1'b1;
    eq_watch = 1'b1;
    if ($value$plusargs("level_db=%f", level_db))
      scenario.noise_sigma = scenario.noise_sigma * 10.0 ** (level_db / 20.0);
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++) begin
      cbm_tx_carrier carrier;
      bit upper;
      carrier = scenario.carrier_of[c];
      upper = (NumChannels > 2) ? c >= 4 : c % 2 == 1;
      eq_phase_index[c] = c % 4;
      eq_delay_symbols[c] = upper ? delay_b : delay_a;
      if (eq_delay_symbols[c] > 0.0) begin
        carrier.echo_gain = scenario.echo_gain;
        carrier.echo_delay_ns = phased_delay_ns(carrier, eq_delay_symbols[c], eq_phase_index[c]);
      end else begin
        carrier.echo_gain = 0.0;
        carrier.echo_delay_ns = 0.0;
      end
      eq_true_gain[c] = carrier.echo_gain;
      eq_true_delay[c] = carrier.echo_delay_ns / scenario.symbol_ns();
      if (second > 0.0) begin
        rx_extra_echo_t extra;
        extra.carrier = carrier;
        extra.input_index = scenario.input_of[c];
        extra.gain = second;
        extra.delay_ns = phased_delay_ns(carrier, upper ? delay_a : delay_b, eq_phase_index[c]);
        extra_echoes.push_back(extra);
        $display("channel %0d: second echo %.3f at %.4f symbols", c, second,
                 extra.delay_ns / scenario.symbol_ns());
      end
      eq_ctrl_word[c] = eq_run_word();
      $display("channel %0d: bin %0d, %.1f kHz off, echo %.3f at %.3f ns (%.4f symbols), phase %0d degrees",
               c, scenario.bin_of[c], (carrier.carrier_hz - real'(scenario.bin_of[c]) * BinSpacing) / 1.0e3,
               carrier.echo_gain, carrier.echo_delay_ns, eq_true_delay[c], 90 * eq_phase_index[c]);
    end
  endtask

  // the first epoch whose sync detection follows now
  function automatic longint next_epoch(int unsigned channel);
    return scenario.carrier_of[channel].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
  endfunction

  typedef struct {
    bit on;
    bit adapting;
    bit settled;
    bit equalized;
    int unsigned echo;
    int unsigned count;
  } eq_status_t;

  task automatic read_eq_status(input int unsigned dut, input int unsigned channel,
                                output eq_status_t status);
    logic [31:0] value;
    reg_read(dut, chan_base(channel) + ChanEqStatus, value);
    status.on = value[0];
    status.adapting = value[1];
    status.settled = value[2];
    status.equalized = value[3];
    status.echo = value[5:4];
    status.count = value[31:16];
  endtask

  function automatic string eq_text(eq_status_t status);
    return $sformatf("on %0d adapting %0d settled %0d equalized %0d echo %0d count %0d", status.on,
                     status.adapting, status.settled, status.equalized, status.echo, status.count);
  endfunction

  // the epoch of the last of a channel's measured ToA pairs, once all are in
  function automatic longint last_measured(int unsigned channel, int unsigned epochs);
    longint from;
    from = eq_settled_epoch[channel];
    return toa_last(channel, from, from + longint'(epochs + SpareEpochs) - 1, epochs);
  endfunction

  // Once per epoch, every watched channel's status: the first epoch after settled is seen is the
  // first measured, and a channel that falls out of settled afterwards fails. Every read counts
  // towards the channel's echo-state polls. With until_measured set the wait ends once every
  // measured ToA pair is in rather than after the spare epochs.
  task automatic wait_settled(input bit watched[NumChannels], input int unsigned epochs,
                              input bit until_measured = 1'b0);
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
        eq_status_t status;
        if (!watched[c]) continue;
        read_eq_status(0, c, status);
        eq_polls[c]++;
        if (status.echo >= EchoTracking) eq_tracked[c]++;
        if (eq_settled_epoch[c] == NoEpoch) begin
          if (status.settled) begin
            eq_settled_epoch[c] = next_epoch(c);
            $display("channel %0d: settled by epoch %0d, %s, model count %0d", c,
                     eq_settled_epoch[c], eq_text(status), model.channels[c].eq.settle_count);
          end
        end else begin
          check(status.on && status.adapting && status.settled, $sformatf(
                "channel %0d: %s at epoch %0d, settled since epoch %0d", c, eq_text(status),
                epoch, eq_settled_epoch[c]));
        end
        if (eq_settled_epoch[c] == NoEpoch ||
            (last_done(c) < eq_settled_epoch[c] + longint'(epochs + SpareEpochs) &&
             (!until_measured || last_measured(c, epochs) == NoEpoch)))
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

  // A channel whose echo lies outside the range may never settle, so it is measured from a
  // fixed epoch after onset, with its status read once per epoch.
  task automatic watch_from(input bit watched[NumChannels], input int from,
                            input int unsigned epochs);
    longint last;
    foreach (eq_settled_epoch[c]) eq_settled_epoch[c] = first_epoch(c) + from;
    last = first_epoch(0) + from + epochs + SpareEpochs + 2;
    for (longint epoch = first_epoch(0); epoch <= last; epoch++) begin
      run_until_ns(scenario.carrier_of[0].on_time_tb_ns(epoch) + 0.5 * scenario.period_ns());
      for (int c = 0; c < NumChannels; c++) begin
        eq_status_t status;
        if (!watched[c]) continue;
        read_eq_status(0, c, status);
        eq_polls[c]++;
        if (status.echo >= EchoTracking) eq_tracked[c]++;
      end
    end
    for (int c = 0; c < NumChannels; c++)
      if (watched[c])
        $display("channel %0d: echo state tracking or at a limit in %0d of %0d reads, %0d track starts in the model",
                 c, eq_tracked[c], eq_polls[c], model.channels[c].eq.track_starts);
  endtask

  // saturation never, the delay limit only where the echo lies at or beyond a range end
  task automatic check_eq_flags(input bit watched[NumChannels]);
    for (int c = 0; c < NumChannels; c++) begin
      logic [31:0] flags;
      if (!watched[c]) continue;
      reg_read(0, chan_base(c) + ChanFlags, flags);
      check(!flags[EqSatFlag], $sformatf("channel %0d: gain saturation flagged", c));
      check(!flags[EqLimitFlag] || (eq_true_gain[c] > 0.0 && limit_allowed(c)),
            $sformatf("channel %0d: delay limit flagged for an echo at %.3f symbols", c,
                      eq_true_delay[c]));
    end
  endtask

  // The end state: an echo in the delay range is tracked, and the estimate agrees with the
  // model's in use at the same data.
  task automatic check_end_state(input bit watched[NumChannels]);
    for (int c = 0; c < NumChannels; c++)
      if (watched[c]) measure_eq_lag(c, 3);
    for (int c = 0; c < NumChannels; c++) begin
      rx_eq_estimate_t est;
      if (!watched[c]) continue;
      wait_block_phase(c, 0.33);
      read_estimate(0, c, est);
      $display("channel %0d: %s, true echo %.3f at %.4f symbols", c, estimate_text(est),
               eq_true_gain[c], eq_true_delay[c]);
      if (eq_true_gain[c] > 0.0 && in_range(eq_true_delay[c]))
        check(est.echo == EchoTracking || (est.echo == EchoLimit && limit_allowed(c)),
              $sformatf("channel %0d: echo state %0d for an echo at %.3f symbols", c, est.echo,
                        eq_true_delay[c]));
      compare_estimate(c, "at the end");
    end
  endtask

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

  // echo removal, and the echoes at and beyond the range ends: ToA of every channel after the
  // settle count, with the echo state of each record
  task automatic case_eq_toa();
    bit watched[NumChannels];
    int from;
    open_eq_output();
    plan_echoes();
    start_case();
    foreach (watched[c]) watched[c] = 1'b1;
    if ($value$plusargs("from_epoch=%d", from)) watch_from(watched, from, scenario.measure_epochs);
    else wait_settled(watched, scenario.measure_epochs, 1'b1);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) begin
      longint stop;
      int unsigned count;
      if (eq_settled_epoch[c] == NoEpoch) continue;
      stop = last_measured(c, scenario.measure_epochs);
      if (stop == NoEpoch) stop = eq_settled_epoch[c] + scenario.measure_epochs + SpareEpochs - 1;
      compare_eq_channel(c, stop);
      count = 0;
      for (longint e = eq_settled_epoch[c]; e <= stop && count < scenario.measure_epochs; e++) begin
        real block_error;
        real model_error;
        if (!toa_pair(c, e, block_error, model_error)) continue;
        count++;
        if (eq_handle != 0)
          $fdisplay(eq_handle, "eqtoa %0d %0d %.1f %.2f %.4f %0d %.3f %0d %0d %.6f %.6f", seed, c,
                    scenario.symbol_rate, scenario.alpha, eq_delay_symbols[c], eq_phase_index[c],
                    scenario.esn0_db, e, record_echo(c, e), block_error, model_error);
      end
      check(count == scenario.measure_epochs, $sformatf(
            "channel %0d: %0d ToA pairs after settling, %0d wanted", c, count, scenario.measure_epochs));
    end
    check_eq_flags(watched);
    check_end_state(watched);
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  // No harm: channels of the upper half watch the carriers of the lower half with the
  // equalizer adapting, the lower half with it off. With esn0_upper set, the later half of
  // the carriers run at that Es/N0, so one run holds two points.
  task automatic case_eq_harm();
    int unsigned half;
    bit watched[NumChannels];
    real upper_esn0;
    real carrier_esn0[NumChannels];
    half = NumChannels / 2;
    if (half == 0) $fatal(1, "the no-harm case needs two channels or more");
    if (!$value$plusargs("esn0_upper=%f", upper_esn0)) upper_esn0 = scenario.esn0_db;
    eq_recommended = 1'b1;
    eq_watch = 1'b1;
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
      carrier_esn0[c] = (half > 1 && c >= half / 2) ? upper_esn0 : scenario.esn0_db;
      carrier.set_esn0(carrier_esn0[c], scenario.noise_sigma);
      tx[input_index].add(carrier);
      scenario.map_channel(c, carrier, input_index, bin);
      scenario.map_channel(c + half, carrier, input_index, bin);
      twin_bin[c] = -1;
      twin_bin[c + half] = -1;
      eq_true_gain[c] = 0.0;
      eq_true_gain[c + half] = 0.0;
      eq_ctrl_word[c + half] = eq_run_word();
    end
    start_case();
    foreach (watched[c]) watched[c] = c >= half;
    wait_settled(watched, scenario.measure_epochs);
    report_status(0);
    for (int c = 0; c < half; c++) begin
      longint stop;
      int unsigned count;
      int unsigned tracked_records;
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
          $fdisplay(eq_handle, "eqharm %0d %0d %.1f %.2f %.3f %0d %.6f %.6f %.6f %.6f", seed, c,
                    scenario.symbol_rate, scenario.alpha, carrier_esn0[c], e, off_error, on_error,
                    off_model, on_model);
      end
      check(count == scenario.measure_epochs, $sformatf(
            "carrier %0d: %0d ToA pairs after settling, %0d wanted", c, count, scenario.measure_epochs));

      // the echo state of every record and of every poll, and the off channel's records clear
      tracked_records = 0;
      begin
        logic [4:0] on_bits[longint];
        logic [4:0] off_bits[longint];
        on_bits = record_eq_bits[0][c+half];
        off_bits = record_eq_bits[0][c];
        foreach (on_bits[e]) if (on_bits[e][4:3] >= EchoTracking) tracked_records++;
        foreach (off_bits[e])
          check(off_bits[e] == 5'd0, $sformatf(
                "channel %0d epoch %0d: equalizer bits %b with the equalizer off", c, e, off_bits[e]));
        $display("channel %0d: echo state tracking in %0d of %0d polls and %0d of %0d records",
                 c + half, eq_tracked[c+half], eq_polls[c+half], tracked_records, on_bits.num());
      end
      check(eq_tracked[c + half] == 0 && tracked_records == 0 && model.channels[c + half].eq.track_starts == 0,
            $sformatf("channel %0d: a track started without an echo (%0d polls, %0d records, model %0d starts)",
                      c + half, eq_tracked[c + half], tracked_records,
                      model.channels[c + half].eq.track_starts));
      if (eq_handle != 0)
        $fdisplay(eq_handle, "eqnotrack %0d %0d %.1f %.2f %.3f %0d %0d %0d", seed, c + half,
                  scenario.symbol_rate, scenario.alpha, carrier_esn0[c], eq_polls[c + half],
                  eq_tracked[c + half] + tracked_records, count * scenario.epoch_len);
    end
    check_eq_flags(watched);
    check_end_state(watched);
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  // Convergence from a clear: every channel is cleared, with the model, at its first poll with
  // both locks, and its status is read every poll symbols. The adapted count runs from the
  // clear, and from a lock-loss clear where adaptation stopped meanwhile. The estimate is read
  // once, starting ReadSymbols before the adapted count so that the five words of every
  // channel due at one poll are in by then, with the model's in use at the same data.
  localparam real ReadSymbols = 16.0;

  task automatic case_eq_converge();
    real adapted_limit;
    real poll_symbols;
    real level_db;
    real start_ns[NumChannels];
    bit done[NumChannels];
    int unsigned restarts[NumChannels];
    real limit_ns;
    bit pending;
    bit lag_measured;
    lag_measured = 1'b0;
    if (!$value$plusargs("adapted=%f", adapted_limit)) adapted_limit = 5000.0;
    if (!$value$plusargs("poll=%f", poll_symbols)) poll_symbols = 25.0;
    if (!$value$plusargs("level_db=%f", level_db)) level_db = 0.0;
    open_eq_output();
    plan_echoes();
    start_case();
    for (int c = 0; c < NumChannels; c++) begin
      start_ns[c] = -1.0;
      done[c] = 1'b0;
      restarts[c] = 0;
    end
    limit_ns = scenario.onset_tb_ns(scenario.carrier_of[0]) +
        (real'(EqSettleLimit) * real'(scenario.epoch_len) + adapted_limit) * scenario.symbol_ns();
    do begin
      real poll_ns;
      poll_ns = real'(sample_count) * ClockNs;
      pending = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        eq_status_t status;
        logic [31:0] lock;
        if (done[c]) continue;
        pending = 1'b1;
        if (start_ns[c] < 0.0) begin
          reg_read(0, chan_base(c) + ChanStatus, lock);
          if (lock[1:0] == 2'b11) begin
            model_eq_clear(c);
            reg_write(0, chan_base(c) + ChanEqClear, 32'h1);
            start_ns[c] = real'(sample_count) * ClockNs;
            $display("channel %0d: cleared at %.0f ns", c, start_ns[c]);
          end
          continue;
        end
        read_eq_status(0, c, status);
        if (status.adapting && !lag_measured) begin
          measure_eq_lag(c, 6);
          lag_measured = 1'b1;
        end
        if (!status.adapting) begin
          restarts[c]++;
          start_ns[c] = real'(sample_count) * ClockNs;
          $display("channel %0d: not adapting at %.0f ns (%s), counted again", c, poll_ns,
                   eq_text(status));
          continue;
        end
        if ((real'(sample_count) * ClockNs - start_ns[c]) / scenario.symbol_ns() >=
            adapted_limit - ReadSymbols) begin
          rx_eq_estimate_t est;
          rx_eq_estimate_t ref_est;
          real adapted;
          adapted = (real'(sample_count) * ClockNs - start_ns[c]) / scenario.symbol_ns();
          read_estimate(0, c, est);
          ref_est = model_estimate_at(c, sample_count - eq_lag);
          done[c] = 1'b1;
          $display("channel %0d: %.0f adapted symbols, %0d restarts, %s, model %s", c, adapted,
                   restarts[c], estimate_text(est), estimate_text(ref_est));
          if (eq_handle != 0)
            $fdisplay(eq_handle, "eqconv %0d %0d %.1f %.2f %.6f %0d %.3f %.1f %.1f %0d %.4f %.4f %.6f %.4f %0d %.4f %.4f %.6f %.4f",
                      seed, c, scenario.symbol_rate, scenario.alpha, eq_true_delay[c],
                      eq_phase_index[c], scenario.esn0_db, level_db, adapted, est.echo,
                      est.gain_re, est.gain_im, est.delay, est.amp, ref_est.echo, ref_est.gain_re,
                      ref_est.gain_im, ref_est.delay, ref_est.amp);
        end
      end
      if (pending) begin
        real next_ns;
        next_ns = poll_ns + poll_symbols * scenario.symbol_ns();
        for (int c = 0; c < NumChannels; c++) begin
          real due_ns;
          if (done[c] || start_ns[c] < 0.0) continue;
          due_ns = start_ns[c] + (adapted_limit - ReadSymbols) * scenario.symbol_ns();
          if (due_ns < next_ns) next_ns = due_ns;
        end
        run_until_ns(next_ns);
      end
    end while (pending && real'(sample_count) * ClockNs < limit_ns);
    for (int c = 0; c < NumChannels; c++)
      check(done[c], $sformatf("channel %0d: %.0f adapted symbols not reached", c, adapted_limit));
    report_status(0);
    for (int c = 0; c < NumChannels; c++) compare_eq_channel(c, last_done(c));
    begin
      bit watched[NumChannels];
      foreach (watched[c]) watched[c] = 1'b1;
      check_eq_flags(watched);
      check_end_state(watched);
    end
    if (eq_handle != 0) $fclose(eq_handle);
  endtask

  // Two echoes of 0.1 and echo2 on every carrier: the stronger is tracked, and the estimate
  // stays stable and with the model.
  task automatic case_eq_two_echoes();
    bit watched[NumChannels];
    plan_echoes();
    start_case();
    foreach (watched[c]) watched[c] = 1'b1;
    wait_settled(watched, scenario.measure_epochs);
    report_status(0);
    for (int c = 0; c < NumChannels; c++) compare_eq_channel(c, last_done(c));
    check_eq_flags(watched);
    check_end_state(watched);
    for (int c = 0; c < NumChannels; c++) begin
      rx_eq_estimate_t est;
      real weak_delay;
      real gain;
      weak_delay = extra_echoes[c].delay_ns / scenario.symbol_ns();
      read_estimate(0, c, est);
      gain = $sqrt(est.gain_re ** 2 + est.gain_im ** 2) / est.amp;
      $display("channel %0d: strong echo at %.3f, weak at %.3f symbols, estimate %.4f at %.4f",
               c, eq_true_delay[c], weak_delay, gain, est.delay);
      check(est.echo == EchoTracking && est.amp > 0.0 &&
                $sqrt((est.delay - eq_true_delay[c]) ** 2) <= SearchLagSymbols &&
                $sqrt((est.delay - eq_true_delay[c]) ** 2) < $sqrt((est.delay - weak_delay) ** 2) &&
                gain > (scenario.echo_gain + extra_echoes[c].gain) / 2.0,
            $sformatf("channel %0d: estimate %s does not follow the stronger echo", c,
                      estimate_text(est)));
    end
  endtask

  // An echo that appears once channel 0 reports no echo is found by a later search, within
  // the window then running and two more; channel 1 stays without an echo.
  task automatic case_eq_late_echo();
    bit watched[NumChannels];
    real appear_ns;
    real found_ns;
    real model_found_ns;
    real limit_ns;
    eq_status_t status;
    plan_echoes();
    for (int c = 0; c < NumChannels; c++) begin
      scenario.carrier_of[c].echo_gain = 0.0;
      eq_true_gain[c] = 0.0;
    end
    start_case();
    appear_ns = -1.0;
    limit_ns = scenario.onset_tb_ns(scenario.carrier_of[0]) +
        (8.0 * real'(scenario.epoch_len) + 3.0 * real'(WindowSymbols)) * scenario.symbol_ns();
    do begin
      run_until_ns(real'(sample_count) * ClockNs + 64.0 * scenario.symbol_ns());
      read_eq_status(0, 0, status);
    end while (status.echo != EchoNone && real'(sample_count) * ClockNs < limit_ns);
    check(status.echo == EchoNone, $sformatf("channel 0 never reported no echo: %s", eq_text(status)));
    scenario.carrier_of[0].echo_gain = scenario.echo_gain;
    eq_true_gain[0] = scenario.echo_gain;
    appear_ns = real'(sample_count) * ClockNs;
    $display("channel 0: echo %.3f at %.4f symbols appears at %.0f ns", scenario.echo_gain,
             eq_true_delay[0], appear_ns);

    found_ns = -1.0;
    model_found_ns = -1.0;
    limit_ns = appear_ns + 3.0 * real'(WindowSymbols) * scenario.symbol_ns();
    while (real'(sample_count) * ClockNs < limit_ns + 4.0 * 32.0 * scenario.symbol_ns() &&
           (found_ns < 0.0 || model_found_ns < 0.0)) begin
      run_until_ns(real'(sample_count) * ClockNs + 16.0 * scenario.symbol_ns());
      read_eq_status(0, 0, status);
      if (found_ns < 0.0 && status.echo >= EchoTracking) found_ns = real'(sample_count) * ClockNs;
      if (model_found_ns < 0.0 && model.channels[0].eq.track_starts > 0)
        model_found_ns = real'(sample_count) * ClockNs;
      for (int c = 1; c < NumChannels; c++) begin
        eq_status_t other;
        read_eq_status(0, c, other);
        check(other.echo < EchoTracking, $sformatf("channel %0d tracks without an echo: %s", c,
                                                   eq_text(other)));
      end
    end
    $display("channel 0: tracking %.0f symbols after the echo appeared, the model %.0f",
             (found_ns - appear_ns) / scenario.symbol_ns(),
             (model_found_ns - appear_ns) / scenario.symbol_ns());
    check(found_ns > 0.0 && found_ns <= limit_ns, $sformatf(
          "channel 0: the echo was not tracked within three windows of its appearance (%.0f ns)",
          found_ns));
    check(model_found_ns > 0.0 && found_ns - model_found_ns <= 48.0 * scenario.symbol_ns() &&
              model_found_ns - found_ns <= 48.0 * scenario.symbol_ns(),
          $sformatf("channel 0 tracks from %.0f ns, the model from %.0f ns", found_ns, model_found_ns));

    // the track settles on the echo
    foreach (watched[c]) watched[c] = 1'b1;
    run_until_ns(real'(sample_count) * ClockNs + 2000.0 * scenario.symbol_ns());
    report_status(0);
    for (int c = 0; c < NumChannels; c++) compare_eq_channel(c, last_done(c));
    check_eq_flags(watched);
    check_end_state(watched);
    begin
      rx_eq_estimate_t est;
      read_estimate(0, 0, est);
      check($sqrt((est.delay - eq_true_delay[0]) ** 2) <= SearchLagSymbols, $sformatf(
            "channel 0: delay %.4f against the echo's %.4f symbols", est.delay, eq_true_delay[0]));
    end
  endtask

  task automatic run_eq_case(input string name, output bit known);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    known = 1'b1;
    case (name)
      "eq_toa": case_eq_toa();
      "eq_harm": case_eq_harm();
      "eq_converge": case_eq_converge();
      "eq_two_echoes": case_eq_two_echoes();
      "eq_late_echo": case_eq_late_echo();
      default: known = 1'b0;
    endcase
  endtask
