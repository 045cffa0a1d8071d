  // equalizer registers
  localparam logic [15:0] EqCtrlOffset = 16'h60;
  localparam logic [15:0] EqStatusOffset = 16'h70;
  localparam logic [15:0] EqClearOffset = 16'h74;
  localparam logic [15:0] SelEqSettleAddr = 16'h082C;
  localparam logic [15:0] IntStatusAddr = 16'h0014;
  localparam logic [15:0] IntEnableAddr = 16'h0018;
  localparam int unsigned EqStepShift = 8;
  localparam int unsigned EqStepReset = 10;
  localparam int unsigned EqSatFlag = 2;
  localparam int unsigned EqTapWords = 2 * cbm_pkg::EqTaps;
  localparam int unsigned EqSettleReset = 5000;

  // a tap access waits at most two of its channel's tokens
  localparam int unsigned TapAccessCycles = 32 + 1;

  // every record of each dut whole, all three beats, by channel, with its arrival
  logic [3*128-1:0] whole_records[2][NumChannels][$];
  longint whole_arrival[2][NumChannels][$];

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
            whole_records[d][beats[2:0]].push_back(beats);
            whole_arrival[d][beats[2:0]].push_back(sample_count);
          end
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  end

  // equalizer bits of beat 2: settled, adapting, on
  function automatic logic [2:0] record_eq(logic [3*128-1:0] beats);
    return {beats[256+18], beats[256+17], beats[256+16]};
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
      logic [2:0] state;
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

  // equalizer state of every channel of each dut, as committed
  logic [31:0] eq_control[2][NumChannels];
  longint eq_on_sample = 0;

  function automatic logic [15:0] eq_tap_addr(int unsigned channel, int unsigned word);
    return 16'h2800 + 16'(channel) * 16'h100 + 16'(word) * 16'h4;
  endfunction

  function automatic logic [31:0] eq_word(bit on, bit adapt, int unsigned step);
    return 32'(on) | 32'(adapt) << 1 | 32'(step) << EqStepShift;
  endfunction

  // the model follows the committed word
  function automatic void model_eq(int unsigned channel, logic [31:0] word);
    model.channels[channel].cfg.eq_enable = word[0];
    model.channels[channel].cfg.eq_adapt = word[1];
    model.channels[channel].cfg.eq_step = word[11:8];
  endfunction

  typedef struct {
    bit on;
    bit adapting;
    bit settled;
    bit equalized;
    int unsigned count;
  } eq_status_t;

  task automatic read_eq_status(input int unsigned dut, input int unsigned channel,
                                output eq_status_t status);
    logic [31:0] value;
    reg_read(dut, chan_base(channel) + EqStatusOffset, value);
    status.on = value[0];
    status.adapting = value[1];
    status.settled = value[2];
    status.equalized = value[3];
    status.count = value[31:16];
  endtask

  function automatic string eq_text(eq_status_t status);
    return $sformatf("on %0d adapting %0d settled %0d equalized %0d count %0d", status.on,
                     status.adapting, status.settled, status.equalized, status.count);
  endfunction

  int unsigned worst_tap_wait = 0;

  task automatic read_taps(input int unsigned dut, input int unsigned channel,
                           output logic [31:0] taps[EqTapWords]);
    for (int w = 0; w < EqTapWords; w++) begin
      reg_read(dut, eq_tap_addr(channel, w), taps[w]);
      if (dut == 0 && g_agent[0].u_apb.last_wait_cycles > worst_tap_wait)
        worst_tap_wait = g_agent[0].u_apb.last_wait_cycles;
    end
  endtask

  // zero over the whole tap window, the unmapped words excluded
  task automatic expect_taps_zero(input int unsigned dut, input int unsigned channel,
                                  input string when);
    logic [31:0] taps[EqTapWords];
    int unsigned nonzero;
    read_taps(dut, channel, taps);
    nonzero = 0;
    foreach (taps[w]) if (taps[w] != 0) nonzero++;
    check(nonzero == 0, $sformatf("dut %0d channel %0d %s: %0d of %0d tap words not zero", dut,
                                  channel, when, nonzero, EqTapWords));
  endtask

  // every word sign-extended from EqTapW bits
  task automatic check_tap_extension(input int unsigned dut, input int unsigned channel);
    logic [31:0] taps[EqTapWords];
    int unsigned bad;
    read_taps(dut, channel, taps);
    bad = 0;
    foreach (taps[w]) begin
      logic [31:0] extended;
      extended = 32'(signed'(taps[w][cbm_pkg::EqTapW-1:0]));
      if (extended != taps[w]) bad++;
    end
    check(bad == 0, $sformatf("dut %0d channel %0d: %0d tap words not sign-extended", dut,
                              channel, bad));
  endtask

  // taps against the model's once adaptation has stopped; the model's taps are in double
  // precision, so the two agree to a share of the tap vector's length
  task automatic compare_model_taps(input int unsigned channel, input real delay_ns);
    logic [31:0] taps[EqTapWords];
    real difference;
    real length;
    real best;
    int unsigned best_tap;
    read_taps(0, channel, taps);
    difference = 0.0;
    length = 0.0;
    best = -1.0;
    best_tap = 0;
    for (int w = 0; w < EqTapWords; w++) begin
      real block_tap;
      real model_tap;
      block_tap = real'($signed(taps[w])) / 4096.0;
      model_tap = model.channels[channel].eq.tap_value(w);
      difference += (block_tap - model_tap) * (block_tap - model_tap);
      length += model_tap * model_tap;
      if (w % 2 == 1) begin
        real size;
        size = block_tap * block_tap + (real'($signed(taps[w-1])) / 4096.0) ** 2;
        if (size > best) begin
          best = size;
          best_tap = w / 2 + cbm_pkg::EqFirstTap;
        end
      end
    end
    difference = $sqrt(difference);
    length = $sqrt(length);
    $display("channel %0d: taps %.2f LSB long in the model, %.2f LSB off in the block, largest c_%0d of %.1f LSB, echo at %.2f half-symbols",
             channel, length, difference, best_tap, $sqrt(best),
             2.0 * delay_ns / scenario.symbol_ns());
    check(length > 0.0 && difference <= 0.4 * length + 1.0,
          $sformatf("channel %0d: taps %.2f LSB off the model's, whose length is %.2f LSB", channel,
                    difference, length));
  endtask

  task automatic commit_eq(input int unsigned dut, input int unsigned channel,
                           input logic [31:0] word);
    reg_write(dut, chan_base(channel) + EqCtrlOffset, word);
    commit_now(dut);
    eq_control[dut][channel] = word;
    if (dut == 0) model_eq(channel, word);
  endtask

  // start-up with the equalizer word committed with the rest, before the channels are enabled
  task automatic start_eq_case();
    eq_recommended = 1'b1;
    for (int i = 0; i < NumInputs; i++) tx[i].noise_sigma = scenario.noise_sigma;
    load_prototype();
    for (int c = 0; c < NumChannels; c++) begin
      if (scenario.carrier_of[c] != null) begin
        plan_channel_cfg(c);
        model_eq(c, eq_control[0][c]);
      end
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
    for (int i = 0; i < NumInputs; i++) begin
      for (int n = 0; n < WindowTaps; n++)
        reg_write(dut, 16'h4000 + 16'(i) * 16'h800 + 16'(n) * 16'h4, 32'($signed(prototype_words[n])));
      reg_write(dut, chz_base(i) + ChzCtrl, ChzRun);
    end
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned bin;
      bin = (dut == 1 && twin_bin[c] >= 0) ? twin_bin[c] : scenario.bin_of[c];
      if (scenario.carrier_of[c] != null) begin
        configure_channel(dut, c, bin);
        reg_write(dut, chan_base(c) + EqCtrlOffset, eq_control[dut][c]);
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

  function automatic int unsigned eq_step_arg();
    int unsigned step;
    step = EqStepReset;
    void'($value$plusargs("eq_step=%d", step));
    return step;
  endfunction

  // equalizer on and adapting from reset on every channel
  task automatic case_eq_acquisition();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    plan_echo();
    plan_channels(0.0);
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < NumChannels; c++) eq_control[d][c] = eq_word(1, 1, eq_step_arg());
    start_eq_case();
    run_past_epoch(0, first_epoch(0) + scenario.epochs + 1);
    report_status(0);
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
      check(!flags[EqSatFlag], $sformatf("channel %0d: tap saturation flagged (0x%08h)", c, flags));
      check_tap_extension(0, c);
      check_record_eq(c, eq_on_sample);
    end

    // adaptation stopped on every channel with one commit, then the taps held still
    for (int c = 0; c < NumChannels; c++) begin
      reg_write(0, chan_base(c) + EqCtrlOffset, eq_word(1, 0, eq_step_arg()));
      eq_control[0][c] = eq_word(1, 0, eq_step_arg());
    end
    commit_now(0);
    for (int c = 0; c < NumChannels; c++) model_eq(c, eq_control[0][c]);
    repeat (100) @(posedge clk);
    for (int c = 0; c < NumChannels; c++) compare_model_taps(c, scenario.echo_delay_ns);
    $display("longest tap read: %0d wait cycles", worst_tap_wait);
    check(worst_tap_wait <= TapAccessCycles, $sformatf(
          "tap read waited %0d cycles, at most %0d", worst_tap_wait, TapAccessCycles));
  endtask

  // channel 0 alike in both duts; the other channels carry other carriers and echoes, adapt
  // with another step and are cleared, reset and written in the twin only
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
      scenario.carrier_of[c].echo_delay_ns = 600.0 + 130.0 * real'(c);
    end
    spare = spare_carrier(NumChannels > 2 ? 9 : 11, 16'h0C0D);
    spare.echo_gain = 0.15;
    spare.echo_delay_ns = 700.0;
    for (int c = 0; c < NumChannels; c++) begin
      eq_control[0][c] = eq_word(1, 1, EqStepReset);
      eq_control[1][c] = (c == 0) ? eq_control[0][c] : eq_word(1, 1, 6 + c % 3);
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
      case (k % 3)
        0: reg_write(1, chan_base(other) + EqClearOffset, 32'h1);
        1: reg_write(1, RegSoftReset, 32'h1 << (SoftResetChanShift + other));
        default: begin
          reg_write(1, chan_base(other) + EqCtrlOffset, eq_word(1, 0, 12));
          commit_now(1);
          reg_write(1, eq_tap_addr(other, 2 * k % EqTapWords), 32'h0000_4000);
          reg_write(1, chan_base(other) + EqCtrlOffset, eq_control[1][other]);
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
      if (in_first && in_twin) begin
        compared++;
        check(rtl_records[0][0][e].raw == rtl_records[1][0][e].raw,
              $sformatf("epoch %0d: channel 0 records differ\n  %h\n  %h", e,
                        rtl_records[0][0][e].raw, rtl_records[1][0][e].raw));
      end
    end
    $display("channel 0: %0d records compared bit for bit between the two builds", compared);
    check(compared >= scenario.epochs - 4, $sformatf("only %0d channel 0 records compared", compared));
    check(whole_records[0][0].size() == whole_records[1][0].size(),
          $sformatf("channel 0: %0d whole records, %0d in the twin", whole_records[0][0].size(),
                    whole_records[1][0].size()));
    for (int i = 0; i < whole_records[0][0].size() && i < whole_records[1][0].size(); i++)
      check(whole_records[0][0][i] == whole_records[1][0][i],
            $sformatf("channel 0 record %0d differs\n  %h\n  %h", i, whole_records[0][0][i],
                      whole_records[1][0][i]));
    begin
      logic [31:0] taps[2][EqTapWords];
      eq_status_t status[2];
      // the same cycles on both buses, because the taps move while they are read
      fork
        read_taps(0, 0, taps[0]);
        read_taps(1, 0, taps[1]);
      join
      check(taps[0] == taps[1], "channel 0 taps differ between the two builds");
      fork
        read_eq_status(0, 0, status[0]);
        read_eq_status(1, 0, status[1]);
      join
      check(status[0].on == status[1].on && status[0].adapting == status[1].adapting &&
                status[0].settled == status[1].settled,
            $sformatf("channel 0 equalizer state differs: %s, twin %s", eq_text(status[0]),
                      eq_text(status[1])));
    end
  endtask

  // channel reset, retune, lock loss or block reset of channel 0 while it adapts
  task automatic case_eq_reset();
    string kind;
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    longint event_epoch;
    longint from;
    longint found;
    real event_ns;
    eq_status_t earlier;
    eq_status_t later;
    eq_status_t other_earlier;
    eq_status_t other_later;
    cbm_tx_carrier spare;
    logic [31:0] value;
    real saved_amplitude;
    if (!$value$plusargs("reset=%s", kind)) kind = "channel";
    plan_echo();
    plan_channels(0.0);
    if (kind == "retune") begin
      spare = spare_carrier(11, 16'h0B0C);
      spare.echo_gain = 0.1;
      spare.echo_delay_ns = 800.0;
    end
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_word(1, 1, eq_step_arg());
    eq_control[1] = eq_control[0];
    start_eq_case();
    event_epoch = first_epoch(0) + 5;
    event_ns = scenario.carrier_of[0].on_time_tb_ns(event_epoch) + 100.0 * scenario.symbol_ns();
    run_until_ns(event_ns);
    read_eq_status(0, 0, earlier);
    read_eq_status(0, 1, other_earlier);
    $display("before the %s: channel 0 %s, channel 1 %s", kind, eq_text(earlier),
             eq_text(other_earlier));
    check(earlier.adapting && earlier.count > 0,
          $sformatf("channel 0 adapting before the %s: %s", kind, eq_text(earlier)));
    check_acquired(0, rtl_locked[0], model_locked[0]);
    check_acquired(1, rtl_locked[1], model_locked[1]);
    compare_channel(0, rtl_locked[0], model_locked[0], event_epoch - 1);

    case (kind)
      "channel": begin
        // the commit and a tap read follow the reset pulse back to back
        reg_write(0, RegSoftReset, 32'h1 << SoftResetChanShift);
        model.channels[0].channel_reset();
        commit_now(0);
        timed_tap_read(0, "after the channel reset");
      end
      "retune": begin
        reg_write(0, ChanRoute + chan_base(0), 32'h1 << 16 | 32'd11 << 8);
        commit_now(0);
        model.channels[0].cfg.bin = 11;
        model.channels[0].channel_reset();
        scenario.map_channel(0, spare, 0, 11);
        timed_tap_read(0, "in the retune cycle");
        commit_now(0);
        reg_read(0, chan_base(0) + EqStatusOffset, value);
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
      expect_taps_zero(0, 0, "after the lock loss");
      $display("after the lock loss: channel 0 %s", eq_text(later));
      check(!later.adapting && later.count < earlier.count,
            $sformatf("lock loss restarts the settle count: before %s, after %s", eq_text(earlier),
                      eq_text(later)));
      scenario.carrier_of[0].amplitude = saved_amplitude;
      from = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
      run_until_ns(scenario.carrier_of[0].on_time_tb_ns(from + 6));
      found = first_locked(0, 0, from, from + 3);
      check(found != NoEpoch, "channel 0 did not lock again within four epochs of its carrier's return");
      if (found != NoEpoch) check_block(0, found, last_done(0));
      read_eq_status(0, 0, later);
      check(later.adapting, $sformatf("channel 0 adapts again after relock: %s", eq_text(later)));
      check_acquired(1, rtl_locked[1], model_locked[1]);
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
        found = first_locked(0, c, from, from + 3);
        check(found != NoEpoch, $sformatf("channel %0d did not lock within four epochs of the block reset", c));
        if (found != NoEpoch) check_block(c, found, last_done(c));
        read_eq_status(0, c, later);
        check(later.on && later.adapting && later.equalized,
              $sformatf("channel %0d after the block reset: %s", c, eq_text(later)));
      end
      return;
    end

    // the settle count restarts with the data, about as many symbols ago as the reset
    repeat (1000) @(posedge clk);
    read_eq_status(0, 0, later);
    read_eq_status(0, 1, other_later);
    $display("after the %s: channel 0 %s, channel 1 %s", kind, eq_text(later), eq_text(other_later));
    check(later.on && later.equalized && !later.adapting && !later.settled &&
              real'(later.count) <= (real'(sample_count) * ClockNs - event_ns) / scenario.symbol_ns() + 2.0,
          $sformatf("channel 0 settle count restarted by the %s: %s", kind, eq_text(later)));
    check(other_later.count > other_earlier.count && other_later.adapting,
          $sformatf("channel 1 untouched by the %s: before %s, after %s", kind,
                    eq_text(other_earlier), eq_text(other_later)));
    expect_taps_zero(0, 0, {"after the ", kind});

    from = scenario.carrier_of[0].epoch_at_tb_ns(real'(sample_count) * ClockNs) + 1;
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(from + 6));
    report_status(0);
    if (kind == "channel")
      check(!rtl_records[0][0].exists(event_epoch),
            $sformatf("channel 0 issued a record from the epoch of its reset (%0d)", event_epoch));
    found = first_locked(0, 0, from, from + 3);
    check(found != NoEpoch, $sformatf("channel 0 did not lock within four epochs of its %s", kind));
    if (found != NoEpoch) check_block(0, found, last_done(0));
    read_eq_status(0, 0, later);
    check(later.adapting, $sformatf("channel 0 adapts again after the %s: %s", kind, eq_text(later)));
    compare_channel(1, rtl_locked[1], model_locked[1], last_done(1));
  endtask

  // a tap read that must complete within two tokens; PREADY follows the ack by a cycle
  task automatic timed_tap_read(input int unsigned channel, input string when);
    logic [31:0] value;
    logic err;
    g_agent[0].u_apb.read(eq_tap_addr(channel, 0), value, err);
    $display("tap read %s: %0d wait cycles", when, g_agent[0].u_apb.last_wait_cycles);
    check(!err && g_agent[0].u_apb.last_wait_cycles <= TapAccessCycles,
          $sformatf("tap read %s: PSLVERR %0d after %0d wait cycles, at most %0d", when, err,
                    g_agent[0].u_apb.last_wait_cycles, TapAccessCycles));
  endtask

  // block reset of a few cycles, then a commit and a tap read in the first cycle after the
  // synchronized release, the reset values, and the configuration again
  task automatic block_reset_with_access();
    logic [31:0] value;
    logic err;
    eq_status_t status;
    @(posedge clk);
    #0.7 rst_n = 1'b0;
    release_sample = -1;
    release_request = 1'b0;
    repeat (8) @(posedge clk);
    release_request = 1'b1;
    do @(negedge clk); while (release_sample < 0 || sample_count < release_sample + SampleZeroDelay + 1);
    g_agent[0].u_apb.write_err(RegCommit, CommitNowBit, 4'hF, err);
    check(!err, "commit in the first cycle after the block reset ended with PSLVERR");
    timed_tap_read(0, "after the block reset");
    for (int c = 0; c < NumChannels; c++) begin
      expect_word(0, chan_base(c) + EqCtrlOffset, 32'h0000_0A00);
      read_eq_status(0, c, status);
      check(!status.on && !status.adapting && !status.settled && !status.equalized &&
                status.count == 0,
            $sformatf("channel %0d equalizer status after the block reset: %s", c, eq_text(status)));
      reg_read(0, chan_base(c) + ChanFlags, value);
      check(value == 0, $sformatf("channel %0d flags 0x%08h after the block reset", c, value));
      expect_taps_zero(0, c, "after the block reset");
    end
    expect_word(0, SelEqSettleAddr, EqSettleReset);
    configure_eq_dut(0);
  endtask

  // taps written near the top of their range while the equalizer is off, then on with the
  // shortest step on a locked channel, which must saturate at the first updates
  task automatic case_eq_saturation();
    longint rtl_locked[NumChannels];
    longint model_locked[NumChannels];
    logic [31:0] value;
    logic [31:0] taps[EqTapWords];
    logic err;
    eq_status_t status;
    longint epoch;
    int unsigned waited;
    localparam logic [31:0] NearTop = 32'h07FF_FFF0;
    plan_echo();
    plan_channels(0.0);
    for (int c = 0; c < NumChannels; c++) eq_control[0][c] = eq_word(0, 0, EqStepReset);
    eq_control[1] = eq_control[0];
    start_eq_case();
    epoch = first_epoch(0) + 4;
    run_until_ns(scenario.carrier_of[0].on_time_tb_ns(epoch));
    check_acquired(0, rtl_locked[0], model_locked[0]);

    // on without adaptation: a tap write is taken and reads back
    commit_eq(0, 0, eq_word(1, 0, EqStepReset));
    run_until_ns(real'(sample_count) * ClockNs + 200.0 * scenario.symbol_ns());
    read_eq_status(0, 0, status);
    check(status.count > 100, $sformatf("settle count before the tap write: %s", eq_text(status)));
    g_agent[0].u_apb.write_err(eq_tap_addr(0, 46), 32'h0000_0010, 4'hF, err);
    check(!err, "tap write with adapt clear ended with PSLVERR");
    reg_read(0, eq_tap_addr(0, 46), value);
    check(value == 32'h0000_0010, $sformatf("tap word 46 reads 0x%08h after the write", value));
    read_eq_status(0, 0, status);
    check(status.on && !status.adapting && status.equalized && status.count < 20,
          $sformatf("tap write restarts the settle count: %s", eq_text(status)));

    // adapting: the write is refused and its value never lands
    commit_eq(0, 0, eq_word(1, 1, EqStepReset));
    run_until_ns(real'(sample_count) * ClockNs + 20.0 * scenario.symbol_ns());
    g_agent[0].u_apb.write_err(eq_tap_addr(0, 10), 32'h0123_4560, 4'hF, err);
    check(err, "tap write while adapting completed without PSLVERR");
    reg_read(0, eq_tap_addr(0, 10), value);
    check(value != 32'h0123_4560, "refused tap write reached the tap");
    read_eq_status(0, 0, status);
    check(status.adapting, $sformatf("channel 0 adapting: %s", eq_text(status)));

    // off: taps out of use and writable
    commit_eq(0, 0, eq_word(0, 1, EqStepReset));
    for (int w = 0; w < EqTapWords; w++) begin
      g_agent[0].u_apb.write_err(eq_tap_addr(0, w), NearTop, 4'hF, err);
      check(!err, $sformatf("tap word %0d write with the equalizer off ended with PSLVERR", w));
    end
    read_taps(0, 0, taps);
    foreach (taps[w])
      check(taps[w] == NearTop, $sformatf("tap word %0d reads 0x%08h, written 0x%08h", w, taps[w],
                                          NearTop));
    read_eq_status(0, 0, status);
    check(!status.on && !status.adapting && status.equalized,
          $sformatf("off after on stays on the equalized path: %s", eq_text(status)));
    reg_write(0, chan_base(0) + ChanFlags, 32'hFFFF_FFFF);
    reg_write(0, IntStatusAddr, 32'hFFFF_FFFF);
    reg_write(0, IntEnableAddr, 32'h1 << 24);
    reg_read(0, chan_base(0) + ChanStatus, value);
    check(value[1:0] == 2'b11, $sformatf("channel 0 locked before adaptation starts (0x%08h)", value));
    reg_read(0, chan_base(0) + ChanFlags, value);
    check(!value[EqSatFlag] && irq[0] === 1'b0,
          $sformatf("saturation flag 0x%08h or interrupt %b before adaptation", value, irq[0]));

    commit_eq(0, 0, eq_word(1, 1, 4));
    waited = 0;
    do begin
      repeat (64) @(posedge clk);
      reg_read(0, chan_base(0) + ChanFlags, value);
      waited++;
    end while (!value[EqSatFlag] && waited < 100);
    $display("saturation flagged at poll %0d after the commit", waited);
    check(value[EqSatFlag], $sformatf("no tap saturation flagged (0x%08h)", value));
    reg_read(0, IntStatusAddr, value);
    check(value[24], $sformatf("channel 0 error interrupt not raised (0x%08h)", value));
    check(irq[0] === 1'b1, "interrupt output low with the channel error bit enabled");
    check_tap_extension(0, 0);

    // sticky until written with one, once the equalizer is off
    commit_eq(0, 0, eq_word(0, 0, EqStepReset));
    repeat (64) @(posedge clk);
    reg_read(0, chan_base(0) + ChanFlags, value);
    check(value[EqSatFlag], $sformatf("saturation flag not sticky (0x%08h)", value));
    reg_write(0, chan_base(0) + ChanFlags, 32'h1 << EqSatFlag);
    reg_read(0, chan_base(0) + ChanFlags, value);
    check(!value[EqSatFlag], $sformatf("saturation flag not cleared (0x%08h)", value));
  endtask

  task automatic run_eq_ctrl_case(input string name, output bit known);
    known = 1'b1;
    case (name)
      "eq_acquisition": case_eq_acquisition();
      "eq_isolation": case_eq_isolation();
      "eq_reset": case_eq_reset();
      "eq_saturation": case_eq_saturation();
      default: known = 1'b0;
    endcase
  endtask
