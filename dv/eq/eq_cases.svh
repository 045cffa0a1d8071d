  // the equalizer off: the output is the input, whatever the estimate, clears and locks
  task automatic case_off();
    logic [31:0] rdata;
    bit err;
    start(0, 1);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(300);
    for (int c = 0; c < NumChannels; c++) begin
      restore(c, 1500.0, -700.0, 3.25, 20000.0, EchoTrack);
      read_estimate(c);
    end
    pulse_clear(0);
    read_estimate(0);
    set_locks(1, 0, 1);
    table_access(1, 17, 0, '0, rdata, err);
    u_check.check(!err, "a table read with the equalizer off ended with err");
    wait_symbols(600);
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(!model[c].equalized, $sformatf("channel %0d left the undelayed path", c));
      u_check.check(model[c].settle_count == 0, $sformatf(
                    "channel %0d: model counts outputs on the undelayed path", c));
    end
    u_check.check(undelayed_tokens > 800 * NumChannels, $sformatf(
                  "%0d tokens checked on the undelayed path", undelayed_tokens));
  endtask

  // a zero estimate: the output is the input 2L interpolants late, bit for bit, also after a
  // move to the equalized path in mid-run
  task automatic case_zero();
    start(1, 0);
    for (int c = 1; c < NumChannels; c += 2) set_cfg(c, 0, 0);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(400);
    for (int c = 1; c < NumChannels; c += 2) set_cfg(c, 1, 0);
    wait_symbols(1200);
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(model[c].equalized && model[c].moves == 1, $sformatf(
                    "channel %0d: %0d moves to the equalized path", c, model[c].moves));
      u_check.check(outputs_checked[c] > 2000 && exact_checked[c] == outputs_checked[c],
                    $sformatf("channel %0d: %0d outputs, %0d of them exact", c,
                              outputs_checked[c], exact_checked[c]));
    end

    // ON presented when the block reset ends: the equalized path from the first token, and
    // no change
    start(1, 0);
    wait_symbols(600);
    for (int c = 0; c < NumChannels; c++)
    u_check.check(model[c].equalized && model[c].changes == 0 && change_count[c] == 0 &&
                  exact_checked[c] > 1000, $sformatf(
                  "channel %0d after a reset with ON: %0d changes, %0d exact outputs", c,
                  change_count[c], exact_checked[c]));
  endtask

  // echoes of every channel: gain, phase and delay differ from channel to channel. The gains
  // keep abs(a)^2 inside one octave, 2^22 to 2^23 LSB^2, because the delay's step halves or
  // doubles where abs(a)^2 crosses a power of two, and there a rounding difference between
  // the block and the model would give them different steps.
  function automatic void spread_echoes();
    real delays[8] = '{2.5, 4.0, 1.5, 6.25, 3.0, 9.5, 5.0, 2.0};
    real phases[8] = '{30.0, 120.0, 200.0, 290.0, 75.0, 160.0, 250.0, 340.0};
    real gains[3] = '{0.12, 0.114, 0.126};
    for (int c = 0; c < NumChannels; c++) set_echo(c, gains[c%3], phases[c%8], delays[c%8]);
  endfunction

  // search and track at a rate, against the model and, for the model, against the truth
  task automatic case_track();
    int kbd;
    int symbols;
    int unsigned first_token;
    if (!$value$plusargs("kbd=%d", kbd)) kbd = 5000;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 5200;
    set_rate(real'(kbd) * 1.0e3);
    spread_echoes();
    foreach (noise_sigma[c]) noise_sigma[c] = 800.0;
    settle_thresh = 16'd2000;
    start(1, 1);
    wait_symbols(50);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    first_token = model[0].tokens;

    // estimate reads around the first blocks of each track, where every update is large
    for (int c = 0; c < NumChannels; c++) begin
      while (model[c].track_starts == 0 && model[0].tokens < 8 * 4096) wait_symbols(16);
      for (int block = 0; block < 6; block++) begin
        wait_block(c);
        read_estimate(c);
      end
    end
    while (model[0].tokens - first_token < $rtoi(real'(symbols) * BinRate / symbol_rate))
      wait_symbols(100);
    for (int c = 0; c < NumChannels; c++) begin
      real gain_error;
      real delay_error;
      real residual;
      read_estimate(c);
      residual = residual_db(c);
      gain_error = $sqrt((model[c].est.gain_re - amplitude[c] * echo_re[c]) ** 2 +
                         (model[c].est.gain_im - amplitude[c] * echo_im[c]) ** 2) /
          (amplitude[c] * $sqrt(echo_re[c] ** 2 + echo_im[c] ** 2));
      delay_error = model[c].est.delay - echo_delay[c];
      $display("channel %0d: echo %.3f at %.2f symbols, model gain %.1f %.1f delay %.4f", c,
               $sqrt(echo_re[c] ** 2 + echo_im[c] ** 2), echo_delay[c], model[c].est.gain_re,
               model[c].est.gain_im, model[c].est.delay);
      $display("channel %0d: relative gain error %.4f, delay error %.4f symbol, residual %.1f dB",
               c, gain_error, delay_error, residual);
      u_check.check(model[c].track_starts == 1 && model[c].est.echo == EchoTrack, $sformatf(
                    "channel %0d: %0d track starts, echo state %0d", c, model[c].track_starts,
                    model[c].est.echo));
      u_check.check(gain_error < 0.1 && absolute(delay_error) < 0.05 && residual < -20.0,
                    $sformatf("channel %0d: the model's track is off the true echo", c));
      u_check.check(echo_seen[c][EchoTrack] && settled_seen[c][1], $sformatf(
                    "channel %0d: tracking or settled never seen at the ports", c));
    end

    // table accesses of a channel switched off complete in time while the others adapt
    if (NumChannels > 2) begin
      logic [31:0] rdata;
      bit err;
      set_cfg(NumChannels - 1, 0, 0);
      wait_symbols(10);
      for (int w = 0; w < 96; w++) begin
        table_access(NumChannels - 1, w, w % 3 == 2, table_words[w], rdata, err);
        u_check.check(!err, $sformatf("table word %0d of the channel switched off refused", w));
      end
      wait_symbols(200);
    end
  endtask

  // a clean channel adapting from a clear never starts a track
  task automatic case_clean();
    int symbols;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 12000;
    foreach (noise_sigma[c]) noise_sigma[c] = 1000.0 + 1000.0 * real'(c);
    start(1, 1);
    wait_symbols(50);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(symbols);
    for (int c = 0; c < NumChannels; c++) begin
      read_estimate(c);
      $display("channel %0d: %0d windows, %0d track starts, A %.1f", c, model[c].windows,
               model[c].track_starts, model[c].est.amp);
      u_check.check(model[c].windows >= 2 && model[c].track_starts == 0 &&
                    !echo_seen[c][EchoTrack] && !echo_seen[c][EchoLimit], $sformatf(
                    "channel %0d: %0d windows with %0d track starts on a clean channel", c,
                    model[c].windows, model[c].track_starts));
    end
  endtask

  // a track forced by an estimate write on a clean channel decays and ends in no echo
  task automatic case_false_start();
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    if (NumChannels > 1) set_search(1, 16'h0C30, 8, 0);
    wait_symbols(100);
    for (int c = 0; c < NumChannels; c++) begin
      restore(c, 1800.0, -900.0 * real'(c), 4.0 + 0.75 * real'(c), 20000.0, EchoTrack);
      read_estimate(c);
    end
    wait_symbols(200);
    for (int c = 0; c < NumChannels; c++) set_cfg(c, 1, 1);
    wait_symbols(5000);
    for (int c = 0; c < NumChannels; c++) begin
      read_estimate(c);
      u_check.check(model[c].track_ends == 1 && echo_seen[c][EchoTrack] &&
                    echo_seen[c][EchoNone], $sformatf(
                    "channel %0d: %0d track ends, echo state %0d", c, model[c].track_ends,
                    model[c].est.echo));
    end
  endtask

  // estimate writes refused while adapting, table accesses refused while on, the staging
  // register and an access in the first cycle after the block reset
  task automatic case_access();
    logic [31:0] rdata;
    bit err;
    int unsigned unmapped[6] = '{5, 6, 31, 32, 62, 63};
    start(0, 0);
    start(0, 0);
    est_access(1, 3, 1, 32'hFFF0_0123, rdata, err, 0);
    u_check.check(!err, "a write in the first cycle after the block reset ended with err");
    est_access(1, 3, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'hFFF0_0123, $sformatf("read back %h", rdata));

    // staging: point i takes the last even word written and the odd word
    table_access(1, 20, 1, 32'h0001_2345, rdata, err);
    table_access(1, 30, 1, 32'hFFFF_8765, rdata, err);
    table_access(1, 21, 1, 32'h0000_1111, rdata, err);
    table_access(1, 20, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'hFFFF_8765, $sformatf("point 10 value %h", rdata));
    table_access(1, 21, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'h0000_1111, $sformatf("point 10 slope %h", rdata));
    table_access(1, 31, 1, 32'hFFFF_FFF0, rdata, err);
    table_access(1, 30, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'hFFFF_8765, $sformatf("point 15 value %h", rdata));
    for (int w = 20; w < 32; w++) table_access(1, w, 1, table_words[w], rdata, err);
    for (int w = 20; w < 32; w++) table_access(1, w, 0, '0, rdata, err);

    // refusals follow the applied configuration
    car_lock = '1;
    sym_lock = '1;
    set_cfg(0, 1, 0);
    wait_symbols(20);
    table_access(0, 40, 1, 32'h0000_0100, rdata, err);
    u_check.check(err, "a table write while on ended without err");
    table_access(0, 40, 0, '0, rdata, err);
    u_check.check(err && rdata == '0, "a table read while on ended without err");
    write_word(0, 0, 32'h0000_8000);
    est_access(0, 0, 0, '0, rdata, err);
    set_cfg(0, 1, 1);
    wait_symbols(400);
    write_word(0, 0, 32'h0001_0000, 1);
    est_access(0, 0, 0, '0, rdata, err);
    set_locks(0, 0, 0);
    wait_symbols(10);
    write_word(0, 1, 32'h0001_0000, 1);
    set_cfg(0, 0, 1);
    wait_symbols(2);
    write_word(0, 1, 32'h0001_0000);
    est_access(0, 1, 0, '0, rdata, err);
    u_check.check(rdata == 32'h0001_0000, $sformatf("read back %h", rdata));
    table_access(0, 40, 0, '0, rdata, err);
    u_check.check(!err, "a table read with the equalizer off again ended with err");

    // delays outside 1.0 to 12.5 and a gain word beyond its 28 bits are held when the taps are
    // formed
    set_cfg(0, 1, 0);
    wait_block(0);
    write_word(0, 0, 32'($rtoi(1500.0 * 1024.0)));
    write_word(0, 1, 32'hFFFF_C000);
    write_word(0, 2, 32'($rtoi(0.5 * 65536.0)));
    write_word(0, 3, 32'($rtoi(20000.0 * 1024.0)));
    write_word(0, StateWord, 32'(EchoTrack));
    wait_block(0, 3);
    read_estimate(0);
    write_word(0, 2, 32'($rtoi(14.25 * 65536.0)));
    wait_block(0, 3);
    read_estimate(0);
    write_word(0, 0, 32'h7FFF_0000);
    wait_block(0, 3);
    read_estimate(0);
    set_cfg(0, 0, 0);

    // a table write on the equalized path restarts the settle count
    wait_symbols(100);
    u_check.check(model[0].equalized && model[0].settle_count > 50, "channel 0 is not counting");
    table_access(0, 40, 1, table_words[40], rdata, err);
    table_access(0, 41, 1, table_words[41], rdata, err);
    u_check.check(!err, "a table write with the equalizer off ended with err");
    wait_symbols(20);
    u_check.check(model[0].settle_count < 30, "the table write did not restart the settle count");
    for (int c = 0; c < NumChannels; c++) read_estimate(c);

    // unmapped words on the port
    foreach (unmapped[i]) begin
      est_access(i % NumChannels, unmapped[i], 0, '0, rdata, err);
      u_check.check(err, $sformatf("a read of word %0d ended without err", unmapped[i]));
      est_access(i % NumChannels, unmapped[i], 1, 32'h0001_0000, rdata, err);
      u_check.check(err, $sformatf("a write of word %0d ended without err", unmapped[i]));
    end
    for (int c = 0; c < NumChannels; c++) read_estimate(c);

    // amplitude beyond its range
    write_word(1, 3, 32'h7FFF_FFFF);
    est_access(1, 3, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'h07FF_FFFF, $sformatf("amplitude read back %h", rdata));
    write_word(1, 3, 32'h8000_0000);
    est_access(1, 3, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'hF800_0000, $sformatf("amplitude read back %h", rdata));
  endtask

  // one event on channel 0 while its update is pending in the engine, at a phase in tokens
  // after the block boundary that queued it
  task automatic race_event(string event_name, int phase);
    logic [31:0] rdata;
    bit err;
    wait_block(0);
    wait_tokens(0, phase);
    case (event_name)
      "retune": begin
        wait_mid(0);
        reset_request[0] = 1;
        set_echo(0, 0.12, 45.0 * real'(phase), 2.0 + 0.25 * real'(phase % 8));
      end
      "reset": begin
        wait_mid(0);
        reset_request[0] = 1;
      end
      "lock_loss": begin
        set_locks(0, (phase % 2) == 1, (phase % 2) == 0);
        wait_symbols(3);
        set_locks(0, 1, 1);
      end
      "clear": pulse_clear(0);
      "refused": write_word(0, phase % EqEstWords, 32'h0000_4000, 1);

      // the locks of the boundary before a reset still count at the first boundary after it
      "reset_lock": begin
        gen_t old_gen;
        wait_mid(0);
        old_gen = gen[0];
        reset_request[0] = 1;
        while (gen[0] == old_gen) @(negedge clk);
        set_locks(0, 0, 1);
        wait_symbols(3);
        set_locks(0, 1, 1);
      end

      // a commit, a clear and a read at one boundary: one change, and the read sees zero
      "several": begin
        logic [31:0] rdata;
        bit err;
        wait_mid(0);
        cfg[0].eq_step_gain = cfg[0].eq_step_gain ^ EqStepW'(1);
        clear[0] = 1'b1;
        model[0].clear_pending = 1;
        fork
          begin
            @(negedge clk);
            clear[0] = 1'b0;
          end
        join_none
        est_access(0, phase % 4, 0, '0, rdata, err, 0);
        u_check.check(!err && rdata == '0, $sformatf("a read with a clear at its boundary: %h",
                                                     rdata));
      end
      default: $fatal(1, "unknown race %s", event_name);
    endcase
    wait_block(0, 2);
    read_estimate(0);
  endtask

  // retune, reset, lock loss, clear and estimate writes against a pending result
  task automatic case_race();
    string events[7] = '{"retune", "reset", "lock_loss", "clear", "refused", "reset_lock",
                         "several"};
    int phases[22] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 24, 64, 128,
                       131};
    logic [31:0] rdata;
    bit err;
    int unsigned taken;
    spread_echoes();
    start(1, 1);
    compare_twin = 1;
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(200);
    foreach (events[e]) begin
      foreach (phases[p]) race_event(events[e], phases[p]);
      $display("%s: %0d stale results dropped so far, gen %0d", events[e], model[0].stale,
               model[0].gen);
    end

    // a read landing on a block boundary returns the estimate taken there; just after a
    // clear every take moves the amplitude by thousands of LSBs
    for (int round = 0; round < 4; round++) begin
      pulse_clear(0);
      wait_block(0, 1 + round % 2);
      wait_block_due(0);
      taken = model[0].takes;
      est_access(0, 3, 0, '0, rdata, err, 0);
      u_check.check(model[0].block_boundary && model[0].takes == taken + 1, $sformatf(
                    "read round %0d missed the take", round));
    end

    // a written estimate whose taps are queued, written again at every phase before they land
    set_cfg(0, 1, 0);
    wait_block(0, 2);
    restore(0, 1500.0, 600.0, 2.75, 20000.0, EchoTrack);
    foreach (phases[p]) begin
      wait_block(0);
      wait_tokens(0, phases[p]);
      write_word(0, p % 2, 32'($rtoi((1000.0 + 50.0 * real'(p)) * 1024.0)));
      wait_block(0, 2);
      read_estimate(0);
    end

    // a write landing on the block boundary that takes the taps of the previous write goes
    // into the request queued there
    for (int round = 0; round < 4; round++) begin
      write_word(0, round % 2, 32'($rtoi((1200.0 + 150.0 * real'(round)) * 1024.0)));
      wait_block(0);
      wait_block_due(0);
      taken = model[0].takes;
      est_access(0, 1 - round % 2, 1, 32'($rtoi((300.0 - 80.0 * real'(round)) * 1024.0)), rdata,
                 err, 0);
      u_check.check(model[0].block_boundary && model[0].takes == taken + 1 && !err, $sformatf(
                    "write round %0d missed the take", round));
      wait_block(0, 2);
      read_estimate(0);
    end
    compare_twin = 0;
    u_check.check(model[0].stale > 20, $sformatf("only %0d stale results", model[0].stale));
  endtask

  // the delay stopped at both limits and the gain held at its range, with their pulses
  task automatic case_limit();
    logic [31:0] rdata;
    bit err;
    set_echo(0, 0.125, 40.0, 13.2);
    if (NumChannels > 1) set_echo(1, 0.125, 220.0, 0.7);
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(100);
    restore(0, 20000.0 * echo_re[0], 20000.0 * echo_im[0], 12.2, 20000.0, EchoTrack);
    if (NumChannels > 1)
      restore(1, 20000.0 * echo_re[1], 20000.0 * echo_im[1], 1.3, 20000.0, EchoTrack);
    wait_symbols(200);
    for (int c = 0; c < NumChannels && c < 2; c++) set_cfg(c, 1, 1);
    wait_symbols(2000);
    for (int c = 0; c < NumChannels && c < 2; c++) begin
      read_estimate(c);
      u_check.check(model[c].limits > 0 && limit_count[c] > 0 && echo_seen[c][EchoLimit],
                    $sformatf("channel %0d: %0d limit pulses, model %0d", c, limit_count[c],
                              model[c].limits));
    end
  endtask

  // an amplitude written six times too large with the wrong sign, held by the slowest
  // reference step, drives the gain past its range in the first update at the smallest gain
  // step. Adaptation stops after the first pulse, so every later result is held at the
  // range too, because a loop at that step is unstable and would magnify the roundings.
  task automatic case_saturation();
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    for (int c = 0; c < NumChannels; c++) set_steps(c, (c % 2 == 0) ? 4 : 1, 13, 15);
    wait_symbols(100);
    for (int c = 0; c < NumChannels; c++)
    restore(c, 100.0, 0.0, 1.0 + real'(c), -120000.0, EchoTrack);
    wait_symbols(200);
    for (int c = 0; c < NumChannels; c++) set_cfg(c, 1, 1);
    for (int c = 0; c < NumChannels; c++) begin
      while (model[c].saturations == 0) wait_symbols(4);
      set_cfg(c, 1, 0);
    end
    wait_symbols(400);
    for (int c = 0; c < NumChannels; c++) begin
      read_estimate(c);
      u_check.check(saturation_count[c] > 0 && saturation_count[c] == model[c].saturations,
                    $sformatf("channel %0d: %0d saturation pulses, model %0d", c,
                              saturation_count[c], model[c].saturations));
    end
  endtask

  // an adapt-off at every phase of a pending update lands at the next block boundary, after
  // that boundary takes the result due, and writes are refused until it lands
  task automatic case_adapt_off();
    logic [31:0] rdata;
    bit err;
    int phases[10] = '{0, 1, 3, 7, 12, 16, 30, 70, 120, 131};
    spread_echoes();
    start(1, 1);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(2600);
    foreach (phases[p]) begin
      wait_block(0);
      wait_tokens(0, phases[p]);
      set_cfg(0, 1, 0);
      est_access(0, 0, 1, 32'h0000_1000, rdata, err, 0);
      wait_block(0);
      read_estimate(0);
      write_word(0, 3, 32'($rtoi(model[0].est.amp * 1024.0)));
      wait_block(0, 2);
      read_estimate(0);
      set_cfg(0, 1, 1);
    end

    // an adapt-off and a write at the same block boundary: the write sees the adapt-off
    for (int round = 0; round < 4; round++) begin
      int unsigned blocks;
      wait_block(0, 2);
      wait_block_due(0);
      blocks = model[0].blocks;
      cfg[0].eq_adapt = 1'b0;
      est_access(0, 3, 1, 32'($rtoi(model[0].est.amp * 1024.0)), rdata, err, 0);
      u_check.check(model[0].blocks == blocks + 1 && !err, $sformatf(
                    "round %0d: write with the adapt-off at a block boundary, err %0d", round,
                    err));
      wait_block(0, 2);
      read_estimate(0);
      set_cfg(0, 1, 1);
    end
    u_check.check(model[0].requests > 10, "too few requests on channel 0");
  endtask

  // half-symbol intervals below two samples: interpolants wait in the hold, and two short
  // intervals in a row drop one; first with a zero estimate, then with taps and adaptation
  task automatic case_hold();
    real expected_drops;
    set_rate(BinRate / 3.8);
    settle_thresh = 16'd1000;
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(1500);
    expected_drops = (1.0 - 1.9 / 2.0) * 2.0 * 1500.0;
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(model[c].holds > 100 && real'(model[c].dropped) > 0.7 * expected_drops &&
                    real'(model[c].dropped) < 1.3 * expected_drops, $sformatf(
                    "channel %0d at 1.9 samples: %0d held, %0d dropped, about %0.0f expected", c,
                    model[c].holds, model[c].dropped, expected_drops));
      u_check.check(exact_checked[c] == outputs_checked[c], $sformatf(
                    "channel %0d: outputs not exact with a zero estimate", c));
    end
    for (int c = 0; c < NumChannels; c++)
    restore(c, 1200.0, -500.0, 3.0 + real'(c), 20000.0, EchoTrack);
    wait_symbols(800);
    for (int c = 0; c < NumChannels; c++) set_cfg(c, 1, 1);
    wait_symbols(800);
    foreach (interval[c]) interval[c] = IntervalW'($rtoi(1.3 * 1048576.0));
    symbol_rate = BinRate / 2.6;
    wait_symbols(1500);
    for (int c = 0; c < NumChannels; c++) begin
      read_estimate(c);
      $display("channel %0d: %0d held, %0d dropped", c, model[c].holds, model[c].dropped);
      u_check.check(model[c].dropped > 300, $sformatf(
                    "channel %0d at 1.3 samples: %0d dropped", c, model[c].dropped));
    end
  endtask

  // block boundaries by both rules: 32 on-time outputs bind at 5 MBd, both bind at two
  // samples a half symbol, and 128 tokens bind below it; the taps move only at the boundaries
  task automatic case_block();
    real samples[3] = '{2.0, 1.95, 2.0833333};
    spread_echoes();
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) begin
      interval[c] = IntervalW'($rtoi(samples[c%3] * 1048576.0 + 0.5));
      if (c % 3 == 1) jitter[c] = 400000;
      set_locks(c, 1, 1);
    end
    symbol_rate = BinRate / 4.0;
    wait_symbols(100);
    for (int c = 0; c < NumChannels; c++)
    restore(c, 20000.0 * echo_re[c], 20000.0 * echo_im[c], echo_delay[c] + 0.2, 20000.0,
            EchoTrack);
    wait_symbols(100);
    for (int c = 0; c < NumChannels; c++) set_cfg(c, 1, 1);
    for (int block = 0; block < 40; block++) begin
      wait_block(0);
      read_estimate(0);
    end
    for (int c = 0; c < NumChannels; c++) begin
      read_estimate(c);
      $display("channel %0d: %0d blocks in %0d tokens", c, model[c].blocks, model[c].tokens);
      u_check.check(model[c].blocks > 30, $sformatf("channel %0d: %0d blocks", c,
                                                    model[c].blocks));
    end
  endtask

  // the settle count holds at its top and the channel stays settled
  task automatic case_settle();
    foreach (interval[c]) interval[c] = IntervalW'(2 * 1048576);
    symbol_rate = BinRate / 4.0;
    settle_thresh = 16'd1000;
    start(1, 0);
    wait_symbols(66000);
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(settle_count[c] == '1 && state[c].settled && settled_seen[c][0], $sformatf(
                    "channel %0d: settle count %0d, settled %0d", c, settle_count[c],
                    state[c].settled));
    end
  endtask

  // the recommended table against the sizing script's words, both roll-offs and three rates
  task automatic case_table();
    string folder;
    real rates[3] = '{1.25e6, 2.5e6, 5.0e6};
    real rolloffs[2] = '{0.25, 0.35};
    int compared;
    compared = 0;
    if (!$value$plusargs("table_dir=%s", folder)) $fatal(1, "no +table_dir");
    foreach (rates[r]) begin
      foreach (rolloffs[o]) begin
        string path;
        int file;
        string line;
        int rows;
        logic [31:0] words[TableWords];
        recommended_table(rates[r], rolloffs[o], words);
        path = $sformatf("%s/table_%0d_%0d.txt", folder, $rtoi(rates[r] / 1.0e3),
                         $rtoi(rolloffs[o] * 100.0 + 0.5));
        file = $fopen(path, "r");
        if (file == 0) $fatal(1, "cannot open %s", path);
        rows = 0;
        while ($fgets(line, file)) begin
          int index;
          real t;
          real value;
          real slope;
          int unsigned value_word;
          int unsigned slope_word;
          if (line.len() == 0 || line[0] == "#") continue;
          if ($sscanf(line, "%d %f %f %f 0x%h 0x%h", index, t, value, slope, value_word,
                      slope_word) != 6)
            $fatal(1, "unparsed line in %s: %s", path, line);
          u_check.check((words[2*index] & 32'hFFFFF) == value_word &&
                        (words[2*index+1] & 32'h7FFFF) == slope_word, $sformatf(
                        "%s point %0d: %05h %05h, script %05h %05h", path, index,
                        words[2*index] & 32'hFFFFF, words[2*index+1] & 32'h7FFFF, value_word,
                        slope_word));
          rows++;
        end
        $fclose(file);
        u_check.check(rows == EqTablePoints, $sformatf("%s: %0d points", path, rows));
        compared += rows;
      end
    end
    $display("%0d points compared with the script", compared);
    start(0, 0);
    wait_symbols(20);
  endtask

  // every interpolant exactly zero
  task automatic case_zero_input();
    logic [31:0] rdata;
    bit err;
    foreach (amplitude[c]) begin
      amplitude[c] = 0.0;
      noise_sigma[c] = 0.0;
    end
    start(1, 1);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(50);
    for (int c = 0; c < NumChannels; c++) pulse_clear(c);
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < NumChannels; c++) begin
        case (round)
          0: wait_block(c, 8);
          1: while (model[c].windows < 1) wait_symbols(4);
          2: while (model[c].windows < 2) wait_symbols(4);
          default: wait_block(c, 8);
        endcase
        for (int w = 0; w < EqEstWords; w++) begin
          est_access(c, w, 0, '0, rdata, err);
          if (w != 2 && w != StateWord)
            u_check.check(!err && rdata == '0, $sformatf(
                          "channel %0d round %0d: estimate word %0d is %h, not zero", c, round,
                          w, rdata));
          if (w == StateWord && round == 1)
            u_check.check(!err && rdata == 32'(EchoNone), $sformatf(
                          "channel %0d: echo state %0d after the first window", c, rdata));
        end
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      $display("channel %0d: %0d windows, %0d blocks, %0d track starts", c, model[c].windows,
               model[c].blocks, model[c].track_starts);
      u_check.check(model[c].est.amp == 0.0 && model[c].est.gain_re == 0.0 &&
                    model[c].est.gain_im == 0.0 && model[c].windows >= 2 &&
                    model[c].requests > 70, $sformatf(
                    "channel %0d: model amplitude %f, %0d windows, %0d requests", c,
                    model[c].est.amp, model[c].windows, model[c].requests));
      u_check.check(outputs_checked[c] > 4000 && exact_checked[c] == outputs_checked[c],
                    $sformatf("channel %0d: %0d outputs, %0d of them exact", c,
                              outputs_checked[c], exact_checked[c]));
    end
  endtask

  // taps held at their range
  task automatic case_tap_range();
    int points[8] = '{0, 64, 80, 96, 8, 56, 72, 88};
    real values[8] = '{-1.0, 1.25, -1.0, 1.5, -0.5, 1.25, -1.0, 1.5};
    real gains_re[2] = '{-131000.0, -131072.0};
    real gains_im[2] = '{-131000.0, 125000.0};
    int held_expected[2] = '{8, 11};
    foreach (table_words[w]) table_words[w] = '0;
    foreach (points[i]) table_words[2*points[i]] = table_code(values[i], EqTableValueFracW,
                                                              EqTableValueW);
    table_loaded = 0;
    table_share = 0.0;
    start(1, 0);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(100);
    for (int c = 0; c < NumChannels; c++) begin
      restore(c, gains_re[c%2], gains_im[c%2], 3.0, 20000.0, EchoTrack);
      read_estimate(c);
    end
    for (int c = 0; c < NumChannels; c++) wait_block(c, 3);
    count_held = 1;
    wait_symbols(1500);
    count_held = 0;
    for (int c = 0; c < NumChannels; c++) begin
      int held_taps;
      read_estimate(c);
      held_taps = 0;
      for (int r = 0; r < Rows; r++) begin
        if (model[c].tap_re[r] == TapMin || model[c].tap_re[r] == TapMax) held_taps++;
        if (model[c].tap_im[r] == TapMin || model[c].tap_im[r] == TapMax) held_taps++;
      end
      $display("channel %0d: %0d taps held, %0d and %0d outputs moved by the hold", c,
               held_taps, held_moved[c][0], held_moved[c][1]);
      u_check.check(held_taps == held_expected[c%2], $sformatf(
                    "channel %0d: %0d taps held at the range", c, held_taps));
      u_check.check(held_moved[c][0] > 300 && held_moved[c][1] > 300, $sformatf(
                    "channel %0d: %0d and %0d outputs moved by the hold", c, held_moved[c][0],
                    held_moved[c][1]));
      u_check.check(outputs_checked[c] > 2000 && exact_checked[c] < outputs_checked[c],
                    $sformatf("channel %0d: %0d outputs with taps", c, outputs_checked[c]));
    end
  endtask

  // results gone stale late
  task automatic case_stale();
    logic [31:0] rdata;
    bit err;
    int unsigned stale_before;
    int unsigned taken;
    spread_echoes();
    start(1, 1);
    for (int c = 1; c < NumChannels; c++) jitter[c] = 300000;
    compare_twin = 1;
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    wait_symbols(200);
    stale_before = model[0].stale;
    for (int phase = 0; phase < 24; phase++) begin
      wait_block(0);
      wait_tokens(0, phase);
      if (phase % 3 == 2) begin
        set_locks(0, 0, 1);
        wait_symbols(3);
        set_locks(0, 1, 1);
      end else begin
        pulse_clear(0);
      end
      wait_block(0);
    end
    u_check.check(model[0].stale >= stale_before + 20, $sformatf(
                  "%0d stale results after the clears", model[0].stale - stale_before));

    // writes with adapt off
    for (int round = 0; round < 2; round++) begin
      if (NumChannels > 1) set_cfg(1, round == 0, 1);
      set_cfg(0, 1, 0);
      wait_block(0, 2);
      restore(0, 1500.0, 600.0, 2.75, 20000.0, EchoTrack);
      stale_before = model[0].stale;

      // writes over queued requests
      for (int phase = 0; phase < 24; phase++) begin
        wait_block(0);
        wait_tokens(0, phase);
        write_word(0, phase % 4, (phase % 4 == 2) ? 32'($rtoi(2.5 * 65536.0)) :
                   32'($rtoi((1000.0 + 50.0 * real'(phase)) * 1024.0)));
        read_estimate(0);
      end
      wait_block(0, 2);
      read_estimate(0);
      u_check.check(model[0].stale >= stale_before + 20, $sformatf(
                    "round %0d: %0d stale results after the writes", round,
                    model[0].stale - stale_before));
    end

    // every word at a boundary
    for (int w = 0; w < EqEstWords; w++) begin
      logic [31:0] words[EqEstWords];
      words = '{32'($rtoi(1300.0 * 1024.0)), 32'($rtoi(-400.0 * 1024.0)),
                32'($rtoi(3.25 * 65536.0)), 32'($rtoi(19000.0 * 1024.0)), 32'(EchoTrack)};
      wait_block(0);
      wait_block_due(0);
      taken = model[0].blocks;
      est_access(0, w, 1, words[w], rdata, err, 0);
      u_check.check(model[0].block_boundary && model[0].blocks == taken + 1 && !err,
                    $sformatf("word %0d write missed the block boundary", w));
      wait_block(0, 2);
      read_estimate(0);
    end
    compare_twin = 0;
  endtask

  // A slope write to channel 1 waits while the engine reads channel 0's table, and the block
  // reset falls 0.5 ns before the next edge. No input of the table's macro may move then, and
  // every word must read back afterwards. The write rewrites its point's own words.
  task automatic case_table_reset();
    logic [31:0] rdata;
    bit err;
    int cuts;
    int waited;
    int unsigned point;
    start(0, 0);
    cuts = 0;
    for (int trial = 0; trial < 4; trial++) begin
      set_locks(0, 1, 1);
      set_cfg(0, 1, 1);
      wait_symbols(200);
      point = $urandom_range(TableWords / 2 - 1);
      table_access(1, 2 * point, 1, table_words[2*point], rdata, err);
      do @(negedge clk); while (!dut.u_engine.u_table.read_i);
      table_req.req = 1'b1;
      table_req.we = 1'b1;
      table_req.addr = RamAddrW'(512 + 2 * point + 1);
      table_req.wdata = table_words[2*point+1];
      // state 1 of the table's access is the wait for a free port
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(dut.u_engine.u_table.state_q == 2'd1 && dut.u_engine.u_table.read_i) &&
                 waited < 300);
      if (waited < 300) begin
        #0.5;
        rst_n = 1'b0;
        active = 0;
        cuts++;
      end
      @(posedge clk);
      table_req <= '0;
      car_lock = '0;
      sym_lock = '0;
      start(0, 0);
      for (int c = 0; c < NumChannels; c++) begin
        for (int w = 0; w < TableWords; w++) table_access(c, w, 0, '0, rdata, err);
      end
    end
    u_check.check(cuts == 4, $sformatf("%0d of 4 writes waited on the engine's reads", cuts));
  endtask

  task automatic run_case(string name);
    case (name)
      "off": case_off();
      "zero": case_zero();
      "track": case_track();
      "clean": case_clean();
      "false_start": case_false_start();
      "access": case_access();
      "race": case_race();
      "limit": case_limit();
      "saturation": case_saturation();
      "adapt_off": case_adapt_off();
      "hold": case_hold();
      "block": case_block();
      "settle": case_settle();
      "table": case_table();
      "zero_input": case_zero_input();
      "tap_range": case_tap_range();
      "stale": case_stale();
      "table_reset": case_table_reset();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
