  // zero taps without adaptation: the input 2L interpolants late, bit for bit
  task automatic case_zero_taps();
    exact_only = 1;
    start(1, 0, 10);
    for (int c = 1; c < NumChannels; c += 2) set_cfg(c, 0, 0, 10);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(400);
    for (int c = 1; c < NumChannels; c += 2) set_cfg(c, 1, 0, 10);
    wait_symbols(1200);
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(model[c].equalized && model[c].moves == 1, $sformatf(
                    "channel %0d: %0d moves to the equalized path", c, model[c].moves));
      u_check.check(outputs_checked[c] > 2000, $sformatf(
                    "channel %0d: only %0d outputs", c, outputs_checked[c]));
    end
  endtask

  // the equalizer off: the output is the input in the same cycle, whatever the taps and locks
  task automatic case_off();
    logic [31:0] rdata;
    bit err;
    exact_only = 1;
    start(0, 1, 8);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(300);
    for (int c = 0; c < NumChannels; c++) begin
      write_tap(c, 16, 1500.0);
      write_tap(c, 3, -700.0);
      access(c, 16, 0, '0, rdata, err);
    end
    pulse_clear(0);
    set_locks(1, 0, 1);
    wait_symbols(600);
    for (int c = 0; c < NumChannels; c++)
    u_check.check(!model[c].equalized, $sformatf("channel %0d left the undelayed path", c));
    u_check.check(undelayed_tokens > 1000 * NumChannels, $sformatf(
                  "%0d tokens checked on the undelayed path", undelayed_tokens));
  endtask

  // adaptation on an echo of 0.2 five symbols late through the composite pulse, with its
  // constants loaded, against the model's taps
  task automatic case_adapt();
    real worst;
    int kbd;
    if (!$value$plusargs("kbd=%d", kbd)) kbd = 5000;
    set_rate(real'(kbd) * 1.0e3, 1);
    $display("%0d kBd, p %h %h %h, q %h %h %h %h %h %h", kbd, composite_isi[0], composite_isi[1],
             composite_isi[2], composite_pulse[0], composite_pulse[1], composite_pulse[2],
             composite_pulse[3], composite_pulse[4], composite_pulse[5]);
    foreach (composite_isi[m])
    u_check.check(composite_isi[m] != '0, $sformatf("p_%0d of the composite pulse is zero", m + 1));
    settle_thresh = 16'd2000;
    start(1, 1, 8);
    wait_symbols(600);
    for (int c = 0; c < NumChannels; c++) set_locks(c, 1, 1);
    for (int round = 0; round < 3; round++) begin
      wait_symbols(1000);
      if (round == 1) residual_from = tick;
      for (int c = 0; c < NumChannels; c++) begin
        read_taps(c, TapTolerance, worst);
        $display("round %0d channel %0d: taps within %.4f LSB of the model", round, c, worst);
      end
    end

    // the model's error at on-time outputs, where the echo alone would leave 89 times the
    // noise power and a reference without the p constants would leave the direct wave's ISI
    for (int c = 0; c < NumChannels; c++) begin
      real residual;
      real power;
      residual = residual_sum[c] / real'(residual_count[c]);
      power = 2.0 * noise_sigma * noise_sigma;
      $display("channel %0d: model error %.0f LSB^2 over %0d on-time outputs, noise %.0f, A %.1f",
               c, residual, residual_count[c], power, model[c].amplitude);
      u_check.check(residual_count[c] > 1000 && residual < 4.0 * power, $sformatf(
                    "channel %0d: model leaves %.0f LSB^2 of echo and noise", c, residual));
      u_check.check(settled_seen[c][0] && settled_seen[c][1], $sformatf(
                    "channel %0d: settled not seen both ways", c));
    end
  endtask

  // tap writes, clears and commits landing on every kind of token
  task automatic case_boundary();
    int unsigned hits[7][3];
    string kinds[3] = '{"idle", "compute", "update"};
    string actions[7] = '{"write", "clear", "on", "adapt", "step", "isi", "several"};
    foreach (hits[a, k]) hits[a][k] = 0;
    start(1, 0, 6);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(300);
    for (int c = 0; c < NumChannels; c++) write_tap(c, 16, 1500.0);
    for (int round = 0; round < 400; round++) begin
      int c;
      int action;
      int kind;
      logic [31:0] rdata;
      bit err;
      c = $urandom % NumChannels;
      action = $urandom % 7;
      wait_mid(c);
      kind = model[c].update_next ? 2 : (count[c] == 0) ? 1 : 0;
      hits[action][kind]++;
      case (action)
        0: begin
          real value;
          value = real'(int'($urandom % 4000) - 2000);
          access(c, $urandom % (2 * EqTaps), 1, 32'($rtoi(value * real'(1 << EqTapFracW))), rdata,
                 err, 0);
        end
        1: begin
          clear[c] = 1'b1;
          model[c].clear_pending = 1;
          @(negedge clk);
          clear[c] = 1'b0;
        end
        2: begin
          cfg[c].eq_enable = !cfg[c].eq_enable;
          present(c);
        end
        3: begin
          cfg[c].eq_adapt = !cfg[c].eq_adapt;
          present(c);
        end
        4: begin
          cfg[c].eq_step = EqStepW'(4 + $urandom % 4);
          present(c);
        end
        5: begin
          cfg[c].eq_isi[$urandom%EqIsiTerms] = EqPulseW'($urandom % 4096) - EqPulseW'(2048);
          present(c);
        end

        // a commit, a clear and a read at one boundary: one change, and the read sees zero
        default: begin
          int unsigned word;
          cfg[c].eq_step = EqStepW'(4 + $urandom % 4);
          cfg[c].eq_isi[0] = cfg[c].eq_isi[0] + EqPulseW'(1);
          present(c);
          clear[c] = 1'b1;
          model[c].clear_pending = 1;
          fork
            begin
              @(negedge clk);
              clear[c] = 1'b0;
            end
          join_none
          word = $urandom % (2 * EqTaps);
          access(c, word, 0, '0, rdata, err, 0);
          u_check.check(!err && rdata == '0, $sformatf(
                        "channel %0d word %0d read with a clear at its boundary: %h", c, word,
                        rdata));
        end
      endcase
      repeat (1 + $urandom % 5) @(negedge clk);
      wait_symbols(1 + $urandom % 4);
    end
    foreach (hits[a, k])
    u_check.check(hits[a][k] > 0, $sformatf("no %s lands on an %s token", actions[a], kinds[k]));
    foreach (hits[a])
    $display("%s: %0d idle, %0d compute, %0d update", actions[a], hits[a][0], hits[a][1],
             hits[a][2]);
  endtask

  // writes are refused while on and adapt are set; words 48 to 63 are unmapped
  task automatic case_access();
    logic [31:0] rdata;
    bit err;
    start(0, 0, 10);
    access(1, 5, 1, 32'hFFF0_0123, rdata, err, 0);
    u_check.check(!err, "a write in the first cycle after the block reset ended with err");
    access(1, 5, 0, '0, rdata, err);
    u_check.check(!err && rdata == 32'hFFF0_0123, $sformatf("read back %h", rdata));
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 2 * EqTaps; w < 64; w++) begin
        access(c, w, 1, 32'h0000_1000, rdata, err);
        u_check.check(err, $sformatf("channel %0d: a write of word %0d without err", c, w));
        access(c, w, 0, '0, rdata, err);
        u_check.check(err, $sformatf("channel %0d: a read of word %0d without err", c, w));
      end
    end
    car_lock = '1;
    sym_lock = '1;
    set_cfg(0, 1, 0, 8);
    wait_symbols(300);
    write_tap(0, 16, 1200.0);
    access(0, 16, 0, '0, rdata, err);
    u_check.check(!err && $signed(rdata) == 1200 * 4096, $sformatf("read back %h", rdata));
    set_cfg(0, 1, 1, 8);
    wait_symbols(400);
    access(0, 20, 1, 32'h0001_0000, rdata, err);
    u_check.check(err, "a write while adapting ended without err");
    access(0, 20, 0, '0, rdata, err, 1, TapTolerance);
    set_locks(0, 0, 0);
    wait_symbols(10);
    access(0, 21, 1, 32'h0001_0000, rdata, err);
    u_check.check(err, "a write with on and adapt set but no lock ended without err");
    set_cfg(0, 0, 1, 8);
    wait_symbols(2);
    access(0, 21, 1, 32'h0001_0000, rdata, err);
    u_check.check(!err, "a write with the equalizer off ended with err");
    access(0, 21, 0, '0, rdata, err);
    u_check.check(rdata == 32'h0001_0000, $sformatf("read back %h", rdata));
  endtask

  // a tap driven past its range by an echo larger than the range
  task automatic case_saturation();
    logic [31:0] rdata;
    bit err;
    int unsigned word;
    amplitude = 30000.0;
    echo_gain = 1.25;
    echo_phase = 90.0;
    start(1, 0, 6);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(300);
    // imaginary part of the tap at the echo's delay of ten interpolants
    word = 2 * (10 - EqFirstTap) + 1;
    for (int c = 0; c < NumChannels; c++) write_tap(c, word, 32000.0);
    for (int c = 0; c < NumChannels; c++) set_cfg(c, 1, 1, 6);

    // later updates take the tap back inside as its neighbours grow, so it is read while the
    // adaptation starts until the model has it at the range at the read's boundary
    begin
      bit caught[NumChannels];
      foreach (caught[c]) caught[c] = 0;
      for (int attempt = 0; attempt < 200; attempt++) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (caught[c]) continue;
          access(c, word, 0, '0, rdata, err, 1, TapTolerance);
          if (model[c].access_rdata == 32'(WordMask >> 1)) begin
            caught[c] = 1;
            u_check.check(rdata == 32'(WordMask >> 1), $sformatf(
                          "channel %0d: tap at the range in the model reads %h", c, rdata));
          end
        end
      end
      foreach (caught[c])
      u_check.check(caught[c], $sformatf("channel %0d: tap never read at its range", c));
    end
    wait_symbols(300);
    for (int c = 0; c < NumChannels; c++)
    u_check.check(saturation_count[c] > 0 && model[c].saturations > 0, $sformatf(
                  "channel %0d: %0d saturation pulses", c, saturation_count[c]));
  endtask

  // a channel reset mid-adaptation, against a block that never sees it
  task automatic case_reset();
    logic [31:0] rdata;
    bit err;
    real worst;
    start(1, 1, 8);
    compare_twin = 1;
    access(0, 0, 0, '0, rdata, err, 0);
    u_check.check(!err && rdata == '0, $sformatf("first read after the reset: %h", rdata));
    wait_symbols(400);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(1000);
    wait_mid(0);
    reset_request[0] = 1;
    wait_symbols(200);
    u_check.check(gen[0] == gen_t'(1), "channel 0 was not reset");
    read_taps(1, TapTolerance, worst);
    wait_symbols(1000);
    read_taps(0, TapTolerance, worst);
    $display("channel 0 after its reset: taps within %.4f LSB of the model", worst);
    compare_twin = 0;
  endtask

  // lock loss clears the taps and restarts the settle count
  task automatic case_lock_loss();
    real worst;
    settle_thresh = 16'd1500;
    start(1, 1, 8);
    wait_symbols(400);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(2500);
    for (int c = 0; c < NumChannels; c++)
    u_check.check(settled_seen[c][1], $sformatf("channel %0d never settled", c));
    set_locks(0, 0, 1);
    wait_symbols(20);
    read_taps(0, 0.0, worst);
    u_check.check(model[0].tap_re[10-EqFirstTap] == 0.0, "model taps of channel 0 not cleared");
    set_locks(0, 1, 1);
    wait_symbols(2500);
    set_locks(1, 1, 0);
    wait_symbols(20);
    read_taps(1, 0.0, worst);
    set_locks(1, 1, 1);
    wait_symbols(300);
    read_taps(0, TapTolerance, worst);
  endtask

  // half-symbol intervals below two samples: interpolants wait in the hold, and with two
  // short intervals in a row one is dropped, so a steady interval T drops 1 - T/2 of them
  task automatic case_hold();
    real expected_drops;
    set_rate(BinRate / 3.8, 0);
    settle_thresh = 16'd1000;
    start(1, 1, 8);
    wait_symbols(300);
    car_lock = '1;
    sym_lock = '1;
    wait_symbols(1500);
    expected_drops = (1.0 - 1.9 / 2.0) * 2.0 * 1800.0;
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(model[c].holds > 100
                    && real'(model[c].dropped) > 0.8 * expected_drops
                    && real'(model[c].dropped) < 1.2 * expected_drops, $sformatf(
                    "channel %0d at 1.9 samples: %0d held, %0d dropped, about %0.0f expected", c,
                    model[c].holds, model[c].dropped, expected_drops));
    end
    interval = IntervalW'($rtoi(1.3 * 1048576.0));
    symbol_rate = BinRate / 2.6;
    wait_symbols(1500);
    for (int c = 0; c < NumChannels; c++) begin
      $display("channel %0d: %0d held, %0d dropped", c, model[c].holds, model[c].dropped);
      u_check.check(model[c].dropped > 100, $sformatf(
                    "channel %0d at 1.3 samples: %0d dropped", c, model[c].dropped));
      u_check.check(outputs_checked[c] > 3000, $sformatf(
                    "channel %0d: only %0d outputs", c, outputs_checked[c]));
    end
  endtask

  // the settle count holds at its top and the channel stays settled
  task automatic case_settle();
    start(1, 0, 10);
    wait_symbols(66000);
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(settle_count[c] == '1 && state[c].settled, $sformatf(
                    "channel %0d: settle count %0d, settled %0d", c, settle_count[c],
                    state[c].settled));
    end
  endtask

  task automatic run_case(string name);
    case (name)
      "zero_taps": case_zero_taps();
      "off": case_off();
      "adapt": case_adapt();
      "boundary": case_boundary();
      "access": case_access();
      "saturation": case_saturation();
      "reset": case_reset();
      "lock_loss": case_lock_loss();
      "hold": case_hold();
      "settle": case_settle();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
