  // enable committed at a tick; the framer finds it at the next one
  task automatic start_sending();
    tx_cfg_t value;
    value = cfg;
    value.enable = 1'b1;
    commit(value);
  endtask

  task automatic stop_sending();
    tx_cfg_t value;
    value = cfg;
    value.enable = 1'b0;
    commit(value);
  endtask

  // a steady stream at one rate and roll-off, dumped for the spectral targets
  task automatic case_wave();
    load_table(alpha);
    check_table("after the load");
    dumping = 1'b1;
    start_sending();
    wait_records(frames_wanted + 1);
    dumping = 1'b0;
  endtask

  // first frame after enable and after a jam, at the offset of the run
  task automatic case_offset();
    load_table(alpha);
    dumping = 1'b1;
    start_sending();
    wait_records(2);

    // a jam in the middle of the third frame
    wait_tick();
    wait_cycles(int'(real'(epoch_period) / 3.0 / 2.0));
    jam(64'sd12_345_679);
    wait_cycles(8);
    u_check.check(!tx_on && dac_data == DacW'(Mid), "sending right after the jam");
    wait_records(3);
    wait_cycles(int'(real'(epoch_period) / 3.0 / 2.0));

    // a backward jam just before a tick
    do @(posedge clk); while (!(next_edge - now_units < (units_t'(300) <<< 48) &&
                                next_edge > now_units));
    jam(-64'sd7_000_001);
    wait_records(3);
    dumping = 1'b0;
  endtask

  // table access refused in every phase of a disable, accepted once idle
  task automatic case_disable();
    int records_before;
    load_table(alpha);
    start_sending();
    wait_records(2);
    refused_access(17, "while sending");

    // the frame latched at the disable's own tick is still sent whole, and no later one
    stop_sending();
    records_before = records_seen;
    refused_access(18, "after the disable, the last frame latched and waiting");
    $display("%0d: last frame latched, state %03b", cycle, state);
    wait_tick();
    wait_cycles(4);
    u_check.check(records_seen == records_before + 1, "the last frame has not started at its tick");
    refused_access(19, "last frame sending");
    $display("%0d: last frame sending, state %03b", cycle, state);
    do @(posedge clk); while (state[0]);
    u_check.check(tx_on, "tx_on_o low as the window empties");
    refused_access(21, "tails in the interpolator");
    $display("%0d: window empty, tails leaving", cycle);
    wait_idle();
    $display("%0d: idle", cycle);
    u_check.check(!tx_on && dac_data == DacW'(Mid), "idle with the bus on");
    u_check.check(records_seen == records_before + 1, $sformatf(
                  "%0d frames after the disable, expected 1", records_seen - records_before));
    refused_access(512, "idle, beyond the table");
    refused_access(4095, "idle, top address");
    check_table("after the disable");

    // idle: writes and reads are served, and the stream does not restart by itself
    table_words[21] = 32'h1234_5678;
    begin
      bit err;
      logic [31:0] rdata;
      table_access(1'b1, 21, table_words[21], err, rdata);
      u_check.check(!err, "idle write refused");
      table_access(1'b0, 21, '0, err, rdata);
      u_check.check(!err && rdata == 32'h1234_5678, $sformatf("idle read 0x%08h", rdata));
      table_words[21] = table_word(21, alpha);
      table_access(1'b1, 21, table_words[21], err, rdata);
    end
    wait_tick();
    wait_tick();
    u_check.check(records_seen == records_before + 1, "a frame after the transmitter went idle");
    u_check.check(state == 3'b100, $sformatf("state %03b while idle", state));
  endtask

  // soft reset mid-frame, then one with a commit and a table access in the next cycle
  task automatic case_soft_reset();
    tx_cfg_t value;
    bit err;
    logic [31:0] rdata;
    load_table(alpha);
    dumping = 1'b1;
    start_sending();
    wait_records(2);
    wait_cycles(int'(real'(epoch_period) / 3.0 / 3.0));
    soft_reset();
    wait_cycles(2);
    u_check.check(!tx_on && dac_data == DacW'(Mid), "sending after the soft reset");
    u_check.check(!state[0] && !state[1], $sformatf("state %03b after the soft reset", state));
    wait_records(2);

    // commit of a new gain and carrier in the first cycle after the reset, with a read
    wait_cycles(int'(real'(epoch_period) / 3.0 / 4.0));
    @(posedge clk);
    soft_rst <= 1'b1;
    @(posedge clk);
    soft_rst <= 1'b0;
    value = cfg;
    value.gain = 16'h3000;
    value.tune = PhaseW'(longint'(bin + 4) << 27);
    cfg <= value;
    ram_req <= '{req: 1'b1, we: 1'b0, addr: RamAddrW'(5), wdata: '0};
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!ram_rsp.ack && waited < 16);
      u_check.check(ram_rsp.ack && waited <= 5, "no ack for the read after the soft reset");
      u_check.check(ram_rsp.err && ram_rsp.rdata == '0, "read served while enabled");
      ram_req <= '0;
    end
    wait_records(2);

    // the same with a disable committed in the first cycle after: idle at once, write served
    wait_cycles(int'(real'(epoch_period) / 3.0 / 4.0));
    @(posedge clk);
    soft_rst <= 1'b1;
    @(posedge clk);
    soft_rst <= 1'b0;
    value = cfg;
    value.enable = 1'b0;
    cfg <= value;
    table_words[7] = 32'hCAFE_0123;
    ram_req <= '{req: 1'b1, we: 1'b1, addr: RamAddrW'(7), wdata: table_words[7]};
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!ram_rsp.ack && waited < 16);
      u_check.check(ram_rsp.ack && waited <= 5, "no ack for the write after the soft reset");
      u_check.check(!ram_rsp.err, "write refused although idle after the soft reset");
      ram_req <= '0;
    end
    wait_cycles(4);
    u_check.check(state == 3'b100, $sformatf("state %03b after reset and disable", state));
    table_access(1'b0, 7, '0, err, rdata);
    u_check.check(!err && rdata == table_words[7], $sformatf("word 7 reads 0x%08h", rdata));
    table_words[7] = table_word(7, alpha);
    table_access(1'b1, 7, table_words[7], err, rdata);
    dumping = 1'b0;
  endtask

  // a flat pulse near the table's largest point at a large gain: every saturated sample gives one pulse
  task automatic case_saturation();
    bit err;
    logic [31:0] rdata;
    for (int j = 0; j < TableWords; j++) begin
      table_words[j] = {18'h1_F000, 14'h0};
      table_access(1'b1, j, table_words[j], err, rdata);
      u_check.check(!err, $sformatf("idle write of word %0d refused", j));
    end
    start_sending();
    wait_records(2);
    wait_tick();
    wait_cycles(256);
    u_check.check(saturated_cycles.size() > 100, $sformatf("only %0d saturated samples",
                                                           saturated_cycles.size()));
    u_check.check(saturation_cycles.size() == saturated_cycles.size(), $sformatf(
                  "%0d saturation pulses for %0d saturated samples", saturation_cycles.size(),
                  saturated_cycles.size()));
    if (saturation_cycles.size() == saturated_cycles.size() && saturated_cycles.size() > 0) begin
      longint lag;
      int wrong;
      lag = saturation_cycles[0] - saturated_cycles[0];
      wrong = 0;
      foreach (saturated_cycles[i]) if (saturation_cycles[i] - saturated_cycles[i] != lag) wrong++;
      u_check.check(wrong == 0 && lag >= -4 && lag <= 4, $sformatf(
                    "saturation pulses %0d cycles from their samples, %0d out of step", lag, wrong));
      $display("saturated samples %0d, pulse lag %0d cycles", saturated_cycles.size(), lag);
    end
  endtask

  // a symbol period with its reciprocal as software computes it
  function automatic void set_period(ref tx_cfg_t value, input real period);
    value.period = TxPeriodW'(longint'($floor(period * Frac32 + 0.5)));
    value.recip = TxRecipW'(longint'($floor(549755813888.0 / period + 0.5)));
  endfunction

  // registers that break the whole-symbols rule, then an epoch length below 250
  task automatic case_rule();
    tx_cfg_t value;
    load_table(alpha);
    dumping = 1'b1;
    start_sending();
    wait_records(2);

    // symbols 1 ns long: frames 250 ns longer than the epoch
    value = cfg;
    set_period(value, 1.0e9 / rate + 1.0);
    commit(value);
    wait_records(3);

    // 1 ns short: gaps of 250 ns
    value = cfg;
    set_period(value, 1.0e9 / rate - 1.0);
    commit(value);
    wait_records(3);

    // back to the rule with an epoch length of 100, which acts as 250
    value = cfg;
    set_period(value, 1.0e9 / rate);
    value.epoch_len = EpochLenW'(100);
    commit(value);
    wait_records(3);
    dumping = 1'b0;
  endtask

  // offsets of exactly half an epoch and of a whole epoch, clamped to within half an epoch;
  // they only grow, so no frame overlaps the one before it
  task automatic case_clamp();
    tx_cfg_t value;
    load_table(alpha);
    dumping = 1'b1;
    value = cfg;
    value.enable = 1'b1;
    value.offset = TxOffsetW'(-longint'(epoch_period) * 32768);
    commit(value);
    wait_records(2);

    value = cfg;
    value.offset = TxOffsetW'(-longint'(epoch_period) * 65536);
    commit(value);
    wait_records(2);

    // a gap of one epoch between the two ends
    value = cfg;
    value.offset = TxOffsetW'(longint'(epoch_period) * 65536);
    commit(value);
    wait_records(3);

    value = cfg;
    value.offset = TxOffsetW'(longint'(epoch_period) * 32768);
    commit(value);
    wait_records(3);
    dumping = 1'b0;
  endtask

  // frames four dozen epochs long: the third frame latched while two wait is dropped
  task automatic case_queue();
    tx_cfg_t value;
    load_table(alpha);
    value = cfg;
    value.enable = 1'b1;
    value.epoch_len = EpochLenW'(16383);
    commit(value);
    wait_records(1);
    repeat (5) wait_tick();
    wait_cycles(8);
    u_check.check(frames_dropped >= 3, $sformatf("%0d frames dropped", frames_dropped));
    u_check.check(records_seen == 1, $sformatf("%0d records while the first frame is sent",
                                               records_seen));
    u_check.check(state[0] && tx_on, $sformatf("state %03b while sending", state));
    soft_reset();
    wait_cycles(4);
    u_check.check(!tx_on && dac_data == DacW'(Mid) && !state[0], "sending after the soft reset");
  endtask

  // time steps right after a tick, while the tails leave and while idle, then a second enable
  task automatic case_steps();
    load_table(alpha);
    dumping = 1'b1;
    start_sending();
    wait_records(2);

    // the frame latched at this tick is dropped before its symbol 0 and gives no record
    wait_tick();
    jam(64'sd1_000_003);
    wait_records(2);

    // a disable, then a step while the last frame's tails leave the interpolator
    stop_sending();
    wait_tick();
    do @(posedge clk); while (state[0]);
    u_check.check(tx_on, "tx_on_o low as the window empties");
    jam(-64'sd20_000_000);
    wait_cycles(4);
    u_check.check(!tx_on && dac_data == DacW'(Mid), "tails sent after the step");
    wait_cycles(8);
    u_check.check(state == 3'b100, $sformatf("state %03b after the step", state));

    // a step while idle changes nothing, and a new enable starts at the next tick
    jam(64'sd500_000_001);
    wait_tick();
    u_check.check(state == 3'b100 && !tx_on, "not idle after a step while idle");
    start_sending();
    wait_records(2);

    // a disable and at the next tick an enable: one silent epoch, the new frame latched
    // while the last one's tails leave
    stop_sending();
    start_sending();
    wait_records(3);
    dumping = 1'b0;
  endtask

  // gain, carrier and timecode fields committed while sending
  task automatic case_live();
    tx_cfg_t value;
    load_table(alpha);
    dumping = 1'b1;
    start_sending();
    wait_records(2);

    value = cfg;
    value.gain = 16'h2A00;
    value.tune = PhaseW'(longint'(bin + 6) << 27);
    value.ref_id = 16'h0F0F;
    value.leap = 2'd2;
    value.status = 20'h0_0002;
    commit(value);
    wait_records(2);

    // a carrier off the bin centers and the largest gain the targets cover
    value = cfg;
    value.gain = 16'h4000;
    value.tune = 32'h1234_5679;
    commit(value);
    wait_records(2);
    dumping = 1'b0;
  endtask

  // the block reset low over a single rising edge while idle, the pulse table kept through it
  task automatic case_reset_edge();
    load_table(alpha);
    wait_cycles(20);
    @(posedge clk);
    #0.3;
    force rst_n = 1'b0;
    @(posedge clk);
    #0.3;
    release rst_n;
    wait_cycles(20);
    u_check.check(tx_on === 1'b0 && dac_data === DacW'(Mid) && state[2] === 1'b1,
                  "idle with the DAC bus at mid-scale after the reset");
    check_table("after a reset over one edge");
  endtask

  task automatic run_case(string name);
    case (name)
      "wave": case_wave();
      "offset": case_offset();
      "disable": case_disable();
      "soft_reset": case_soft_reset();
      "saturation": case_saturation();
      "rule": case_rule();
      "clamp": case_clamp();
      "queue": case_queue();
      "steps": case_steps();
      "live": case_live();
      "reset_edge": case_reset_edge();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
