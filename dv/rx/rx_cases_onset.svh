  // a carrier planned silent starts only once its first symbol is placed after the enable
  localparam longint SilentSymbol = 64'sd1 <<< 40;

  // one ready on-time strobe per symbol, so the presence rule's strobe counts are symbols
  localparam int unsigned TrialPeriod = cbm_refmodel_pkg::DropStrobes;

  // records compared with the model beyond the deadline
  localparam int CompareEpochs = 4;

  real onset_enabled_ns;
  real onset_symbols[NumChannels];

  // the offset's sign alternates over the channels as in plan_channels; with +offset_high the
  // magnitude is drawn from +offset_low to +offset_high and the sign at random
  function automatic real onset_offset(int unsigned channel);
    real low;
    real high;
    if (!$value$plusargs("offset_high=%f", high))
      return (((channel % NumInputs + channel / NumInputs) % 2 == 0) ? 1.0 : -1.0) *
          scenario.offset_hz;
    low = 0.0;
    void'($value$plusargs("offset_low=%f", low));
    return (low + (high - low) * scenario.rng.uniform()) *
        ((scenario.rng.uniform() < 0.5) ? -1.0 : 1.0);
  endfunction

  // with +phases the carrier phase is +phase_index of that many equal steps of a cycle
  task automatic plan_silent(input int unsigned channels);
    int unsigned phases;
    int unsigned phase_index;
    bit fixed_phase;
    fixed_phase = $value$plusargs("phases=%d", phases);
    phase_index = 0;
    void'($value$plusargs("phase_index=%d", phase_index));
    for (int c = 0; c < channels; c++) begin
      int unsigned input_index;
      int unsigned bin;
      real offset;
      cbm_tx_carrier carrier;
      input_index = c % NumInputs;
      bin = 3 + 4 * (c / NumInputs);
      offset = onset_offset(c);
      carrier = scenario.add_carrier(input_index, bin, offset,
                                     ((offset < 0.0) ? -1.0 : 1.0) * scenario.rate_ppm, 0.0,
                                     16'h0A00 + c);
      carrier.first_symbol = SilentSymbol;
      if (fixed_phase) carrier.carrier_phase = TwoPi * real'(phase_index) / real'(phases);
      tx[input_index].add(carrier);
      scenario.map_channel(c, carrier, input_index, bin);
      twin_bin[c] = -1;
    end
  endtask

  // the first symbol is the one whose centre is nearest the given time
  function automatic void place_onset(int unsigned channel, real tb_ns);
    cbm_tx_carrier carrier;
    carrier = scenario.carrier_of[channel];
    carrier.first_symbol = longint'($floor((tb_ns - carrier.on_time_tb_ns(0)) /
                                           scenario.symbol_ns() + 0.5));
  endfunction

  // the last epoch whose record is due within four epochs of a time
  function automatic longint deadline_after(int unsigned channel, real tb_ns);
    return scenario.carrier_of[channel].epoch_at_tb_ns(
        tb_ns + 4.0 * scenario.period_ns() - 176.0 * scenario.symbol_ns());
  endfunction

  function automatic int unsigned planned_channels();
    int unsigned channels;
    channels = NumChannels;
    void'($value$plusargs("channels=%d", channels));
    if (channels < 1 || channels > NumChannels)
      $fatal(1, "+channels=%0d outside 1 to %0d", channels, NumChannels);
    return channels;
  endfunction

  task automatic run_past_deadlines(input int unsigned channels,
                                    input longint deadline[NumChannels]);
    real until_ns;
    until_ns = 0.0;
    for (int c = 0; c < channels; c++) begin
      real at_ns;
      at_ns = scenario.carrier_of[c].on_time_tb_ns(deadline[c] + CompareEpochs + 2);
      if (at_ns > until_ns) until_ns = at_ns;
    end
    run_until_ns(until_ns);
  endtask

  // lock of the block and of the model by the deadline, then the records against the model
  task automatic judge_lock(input int unsigned channel, input longint from_epoch,
                            input longint deadline, input string what);
    longint rtl_locked;
    longint model_locked;
    logic [31:0] status;
    rtl_locked = first_locked(0, channel, from_epoch, last_done(channel));
    model_locked = first_model_locked(channel, from_epoch, last_done(channel));
    reg_read(0, chan_base(channel) + ChanStatus, status);
    $display("channel %0d: %s, block locked at epoch %s, model at %s, deadline %0d, status %b",
             channel, what, epoch_text(rtl_locked), epoch_text(model_locked), deadline,
             status[2:0]);
    check(rtl_locked != NoEpoch && rtl_locked <= deadline,
          $sformatf("channel %0d: no record with all three locks by epoch %0d (first at %s)",
                    channel, deadline, epoch_text(rtl_locked)));
    check(model_locked != NoEpoch && model_locked <= deadline,
          $sformatf("channel %0d: the model has no record with all three locks by epoch %0d (first at %s)",
                    channel, deadline, epoch_text(model_locked)));
    check(status[2:0] == 3'b111, $sformatf("channel %0d: status %b at the end of the run",
                                            channel, status[2:0]));
    compare_channel(channel, rtl_locked, model_locked, last_done(channel));
  endtask

  // With +echo_high every carrier gets one echo of +echo gain at a delay drawn from +echo_low
  // to +echo_high symbols. The draws follow the onsets', so a seed places the same carriers
  // and onsets with and without the echo.
  task automatic plan_onset_echoes(input int unsigned channels);
    real low;
    real high;
    if (!$value$plusargs("echo_high=%f", high)) return;
    low = high;
    void'($value$plusargs("echo_low=%f", low));
    if (scenario.echo_gain == 0.0) $fatal(1, "+echo_high needs a nonzero +echo");
    for (int c = 0; c < channels; c++) begin
      cbm_tx_carrier carrier;
      carrier = scenario.carrier_of[c];
      carrier.echo_gain = scenario.echo_gain;
      carrier.echo_delay_ns = (low + (high - low) * scenario.rng.uniform()) * scenario.symbol_ns();
    end
  endtask

  // +equalizer loads the recommended pulse table and commits every channel's equalizer on and
  // adapting with the rest of the settings, ahead of the enable
  function automatic bit plan_onset_equalizer(int unsigned channels);
    if (!$test$plusargs("equalizer")) return 1'b0;
    eq_recommended = 1'b1;
    for (int c = 0; c < channels; c++) eq_ctrl_word[c] = eq_ctrl(1, 1);
    return 1'b1;
  endfunction

  // the epoch under way at a channel's onset, from which the log counts epochs
  function automatic longint onset_epoch(int unsigned channel);
    return scenario.carrier_of[channel].epoch_at_tb_ns(
        scenario.onset_tb_ns(scenario.carrier_of[channel]));
  endfunction

  function automatic string onset_relative(int unsigned channel, longint epoch);
    return (epoch == NoEpoch) ? "none" : $sformatf("%0d", epoch - onset_epoch(channel));
  endfunction

  // With +lock_times every channel's status is read every LockPollSymbols symbols, and the
  // first carrier and symbol lock after each onset is logged for the block and the model. The
  // model runs ahead of the block by the block's latency from the pins.
  localparam int unsigned LockPollSymbols = 4;
  real first_lock_symbols[2][2][NumChannels];
  bit lock_polling = 1'b0;
  bit lock_polled = 1'b0;

  function automatic void note_lock(int unsigned source, int unsigned channel, bit car, bit sym,
                                    real after);
    if (car && first_lock_symbols[source][0][channel] < 0.0)
      first_lock_symbols[source][0][channel] = after;
    if (sym && first_lock_symbols[source][1][channel] < 0.0)
      first_lock_symbols[source][1][channel] = after;
  endfunction

  task automatic poll_locks(input int unsigned channels);
    foreach (first_lock_symbols[s, k, c]) first_lock_symbols[s][k][c] = -1.0;
    lock_polling = 1'b1;
    while (lock_polling) begin
      real now_ns;
      now_ns = real'(sample_count) * ClockNs;
      for (int c = 0; c < channels; c++) begin
        logic [31:0] status;
        real after;
        reg_read(0, chan_base(c) + ChanStatus, status);
        after = (now_ns - scenario.onset_tb_ns(scenario.carrier_of[c])) / scenario.symbol_ns();
        if (after < 0.0) continue;
        note_lock(0, c, status[0], status[1], after);
        note_lock(1, c, model.channels[c].car_lock, model.channels[c].sym_lock, after);
      end
      run_until_ns(now_ns + real'(LockPollSymbols) * scenario.symbol_ns());
    end
    lock_polled = 1'b1;
  endtask

  function automatic string lock_text(real after);
    return (after < 0.0) ? "none" : $sformatf("%.0f", after);
  endfunction

  // carriers that start +onset symbols after the enable, or at random from +onset_min (zero
  // unless given) up to +onset_max
  task automatic case_onset();
    int unsigned channels;
    int unsigned acquired;
    real fixed_onset;
    real onset_min;
    real onset_max;
    bit fixed;
    bit equalized;
    longint enable_sample;
    longint deadline[NumChannels];

    channels = planned_channels();
    fixed = $value$plusargs("onset=%f", fixed_onset);
    if (!fixed && !$value$plusargs("onset_max=%f", onset_max))
      $fatal(1, "the onset case needs +onset or +onset_max");
    onset_min = 0.0;
    void'($value$plusargs("onset_min=%f", onset_min));
    if (!fixed && onset_min > onset_max)
      $fatal(1, "+onset_min=%.1f above +onset_max=%.1f", onset_min, onset_max);
    plan_silent(channels);
    for (int c = 0; c < channels; c++)
      onset_symbols[c] = fixed ? fixed_onset
                               : onset_min + (onset_max - onset_min) * scenario.rng.uniform();
    plan_onset_echoes(channels);
    equalized = plan_onset_equalizer(channels);
    enable_sample = sample_count;
    start_case();
    onset_enabled_ns = real'(sample_count) * ClockNs;
    $display("channels enabled at %.0f ns, noise RMS %.5f of full scale, carrier amplitude %.5f",
             onset_enabled_ns, scenario.noise_sigma, scenario.carrier_of[0].amplitude);
    for (int c = 0; c < channels; c++) begin
      cbm_tx_carrier carrier;
      carrier = scenario.carrier_of[c];
      place_onset(c, onset_enabled_ns + onset_symbols[c] * scenario.symbol_ns());
      deadline[c] = acquisition_deadline(c);
      $display("channel %0d: %.0f Hz from bin %0d, phase %.3f cycle, onset %.0f symbols after the enable, before epoch %0d",
               c, carrier.carrier_hz - real'(scenario.bin_of[c]) * BinSpacing, scenario.bin_of[c],
               carrier.carrier_phase / TwoPi,
               (scenario.onset_tb_ns(carrier) - onset_enabled_ns) / scenario.symbol_ns(),
               first_epoch(c));
      $display("channel %0d: onset %.1f symbols into epoch %0d, echo %.3f at %.3f symbols, equalizer %0d",
               c, (scenario.onset_tb_ns(carrier) - carrier.on_time_tb_ns(onset_epoch(c))) /
               scenario.symbol_ns(), onset_epoch(c), carrier.echo_gain,
               carrier.echo_delay_ns / scenario.symbol_ns(), equalized);
      check(scenario.onset_tb_ns(carrier) >= real'(sample_count) * ClockNs,
            $sformatf("channel %0d: onset placed in the past", c));
    end

    if ($test$plusargs("lock_times")) begin
      fork
        poll_locks(channels);
      join_none
    end

    // the model's loop at each onset, which a held channel keeps at zero
    for (int c = 0; c < channels; c++) begin
      fork
        automatic int unsigned channel = c;
        begin
          run_until_ns(scenario.onset_tb_ns(scenario.carrier_of[channel]));
          $display("channel %0d: at onset the model's loop is at %.1f kHz, present %0d, lock %0d",
                   channel, model.channels[channel].freq * BinRate / 1.0e3,
                   model.channels[channel].present, model.channels[channel].car_lock);
        end
      join_none
    end

    run_past_deadlines(channels, deadline);
    if (lock_polling) begin
      lock_polling = 1'b0;
      wait (lock_polled);
      for (int c = 0; c < channels; c++)
        $display("channel %0d: symbols from onset to carrier lock %s, symbol lock %s in the block, %s and %s in the model",
                 c, lock_text(first_lock_symbols[0][0][c]), lock_text(first_lock_symbols[0][1][c]),
                 lock_text(first_lock_symbols[1][0][c]), lock_text(first_lock_symbols[1][1][c]));
    end
    report_status(0);
    acquired = 0;
    for (int c = 0; c < channels; c++) begin
      judge_lock(c, first_epoch(c) - 1, deadline[c], "carrier onset");
      if (first_locked(0, c, first_epoch(c) - 1, deadline[c]) != NoEpoch) acquired++;
      $display("channel %0d: counted from the onset's epoch, block locked at %s, model at %s, deadline %s",
               c, onset_relative(c, first_locked(0, c, first_epoch(c) - 1, last_done(c))),
               onset_relative(c, first_model_locked(c, first_epoch(c) - 1, last_done(c))),
               onset_relative(c, deadline[c]));
      if (equalized) check_record_eq(c, enable_sample);
    end
    $display("%0d of %0d onsets acquired within four epochs", acquired, channels);
  endtask

  // A carrier present at the enable whose amplitude rises linearly over +ramp symbols. The
  // floor follows it, so no step passes and a trial must acquire it. The first trial after the
  // ramp's end starts at most two trial periods later, after a failed trial window and the
  // hold that follows its drop.
  task automatic case_fade();
    int unsigned channels;
    real ramp;
    real full[NumChannels];
    real ramp_end_ns;
    longint deadline[NumChannels];

    if (!$value$plusargs("ramp=%f", ramp)) $fatal(1, "the fade case needs +ramp");
    channels = planned_channels();
    plan_silent(channels);
    for (int c = 0; c < channels; c++) begin
      full[c] = scenario.carrier_of[c].amplitude;
      scenario.carrier_of[c].amplitude = 0.0;
      place_onset(c, 0.0);
    end
    start_case();
    onset_enabled_ns = real'(sample_count) * ClockNs;
    ramp_end_ns = onset_enabled_ns + ramp * scenario.symbol_ns();
    for (int c = 0; c < channels; c++) begin
      deadline[c] = deadline_after(c, ramp_end_ns + 2.0 * TrialPeriod * scenario.symbol_ns());
      $display("channel %0d: %.0f Hz from bin %0d, amplitude ramp to %.5f over %.0f symbols from the enable at %.0f ns, ending before epoch %0d",
               c, scenario.carrier_of[c].carrier_hz - real'(scenario.bin_of[c]) * BinSpacing,
               scenario.bin_of[c], full[c], ramp, onset_enabled_ns,
               scenario.carrier_of[c].epoch_at_tb_ns(ramp_end_ns) + 1);
    end

    // the amplitude steps once a symbol
    while (real'(sample_count) * ClockNs < ramp_end_ns) begin
      real share;
      share = (real'(sample_count) * ClockNs - onset_enabled_ns) /
          (ramp_end_ns - onset_enabled_ns);
      for (int c = 0; c < channels; c++) scenario.carrier_of[c].amplitude = full[c] * share;
      run_until_ns(real'(sample_count) * ClockNs + scenario.symbol_ns());
    end
    for (int c = 0; c < channels; c++) scenario.carrier_of[c].amplitude = full[c];

    run_past_deadlines(channels, deadline);
    report_status(0);
    for (int c = 0; c < channels; c++) begin
      longint ramp_deadline;
      longint rtl_locked;
      ramp_deadline = deadline_after(c, ramp_end_ns);
      rtl_locked = first_locked(0, c, scenario.carrier_of[c].epoch_at_tb_ns(onset_enabled_ns),
                                last_done(c));
      $display("channel %0d: four epochs after the ramp's end is epoch %0d, locked %s", c,
               ramp_deadline, (rtl_locked != NoEpoch && rtl_locked <= ramp_deadline) ?
               "within them" : "after them");
      judge_lock(c, scenario.carrier_of[c].epoch_at_tb_ns(onset_enabled_ns), deadline[c],
                 "fade-in, deadline four epochs after the second trial period from the ramp's end");
    end
  endtask

  task automatic run_onset_case(input string name, output bit known);
    known = 1'b1;
    case (name)
      "onset": case_onset();
      "fade": case_fade();
      default: known = 1'b0;
    endcase
  endtask
