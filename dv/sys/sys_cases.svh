// outputs after reset, at nominal and above it

task automatic case_outputs();
  local_time_t previous;
  local_time_t current;
  local_time_t expected;
  int offset;
  int unsigned ten_start;
  int unsigned prog_start;
  int unsigned pps_start;
  logic [SecW-1:0] second;

  apply_reset(8);

  // first cycle after the synchronized release
  wait_reset_sync();
  reg_expect(RegId, IdValue, "ID in the first cycle after reset");
  check(u_apb.last_wait_cycles <= 4, $sformatf(
        "first access after reset waits %0d cycles, at most 4", u_apb.last_wait_cycles));
  reg_expect(RegBuild, BuildSmall, "build");
  reg_expect(RegStatus, 32'h0, "status after reset");
  reg_expect(RegNcoProgPeriod, NcoProgPeriodReset, "programmable period after reset");
  reg_expect(RegNcoCodeScale, NcoCodeScaleReset, "code scale after reset");
  reg_expect(RegNcoIncHi, 32'h0003_0000, "nominal increment after reset");
  check(time_valid === 1'b0, "TIME_VALID low after reset");

  // every generator strobes in the first cycle of local time, with code 0
  captures_off();
  align_model("after reset", offset);
  check(u_pps.edge_count > 0 && u_pps.edges[0].code == '0 && u_pps.edges[0].cycle < 20,
        "PPS strobes with code 0 at the start of local time");
  check(u_ten.edges[0].code == '0 && u_ten.edges[0].cycle < 20,
        "10 MHz strobes with code 0 at the start of local time");
  check(u_prog.edge_count > 0 && u_prog.edges[0].code == '0 && u_prog.edges[0].cycle < 20,
        "programmable output strobes with code 0 at the start of local time");

  // edges at nominal
  captures_on(1000.0, edge_tolerance_ns);
  ten_start = u_ten.edge_count;
  prog_start = u_prog.edge_count;
  wait_cycles(10_000);
  check(u_ten.edge_count - ten_start >= 299, $sformatf(
        "10 MHz: %0d edges in 10,000 cycles", u_ten.edge_count - ten_start));
  check(u_prog.edge_count - prog_start >= 29, $sformatf(
        "programmable output: %0d edges in 10,000 cycles", u_prog.edge_count - prog_start));

  // local time over APB
  read_time(previous, expected);
  for (int i = 0; i < 12; i++) begin
    wait_cycles(37 * i);
    read_time(current, expected);
    check(time_diff_ns(previous, current) > 0.0, $sformatf(
          "local time read %0d is later than the one before", i));
    check(magnitude(time_diff_ns(expected, current)) <= 8.0 * NominalNs, $sformatf(
          "local time read %0d within 8 cycles of the model (%.3f ns)", i,
          time_diff_ns(expected, current)));
    previous = current;
  end

  // software load 10 us before a second
  second = 48'd1_000_000_007;
  captures_off();
  pps_start = u_pps.edge_count;
  load_time(second - 1, SubPerSecond - sub_of(10_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  captures_on(1000.0, edge_tolerance_ns);
  wait_model(second, sub_of(5_000));
  check(u_pps.edge_count - pps_start == 1, $sformatf(
        "one PPS edge across the second, %0d seen", u_pps.edge_count - pps_start));
  if (u_pps.edge_count > pps_start) check_second_edge("PPS", load_latency, second);
  check(time_valid === 1'b0, "TIME_VALID low after a software load");

  wait_cycles(5_000);
  check(time_valid === 1'b0, "TIME_VALID still low");
  report_edges();
endtask

task automatic report_edges();
  $display("edges: %0d PPS, %0d 10 MHz, %0d programmable; saturated codes %0d, %0d, %0d",
           u_pps.edge_count, u_ten.edge_count, u_prog.edge_count, u_pps.saturated_count,
           u_ten.saturated_count, u_prog.saturated_count);
  $display("largest spacing error: 10 MHz %.3g ns, programmable %.3g ns, code step %.3g ns",
           u_ten.max_spacing_error_ns, u_prog.max_spacing_error_ns, code_step_ns);
endtask

// increment above nominal by 3e-5 ns (10 ppm), with one edge placed 3 + 1.5e-5 ns
// into its cycle, where the exact code is above 16 bits

task automatic case_saturation();
  int offset;
  int unsigned pps_start;
  logic [SecW-1:0] second;
  logic signed [FreqW-1:0] freq;
  logic [FreqW-1:0] excess;
  logic [79:0] start;
  real excess_ns;
  real error_ns;

  apply_reset(8);
  align_model("after reset", offset);
  second = 48'd1_000_000_007;
  load_time(second - 1, SubPerSecond - sub_of(10_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;

  excess = FreqW'(longint'(3.0e-5 * (2.0 ** NsFracW)));
  preload_integrator(64'(excess) << IntegFreqShift, freq);
  check(freq == excess, $sformatf("frequency word 0x%010h follows the preload, 0x%010h expected",
                                  freq, excess));
  model_inc = NominalInc + IncW'(freq);
  excess_ns = inc_ns(IncW'(freq));

  second = second + 2;
  start = SubPerSecond - 80'(model_inc) * 80'd3000 - 80'(NominalInc) - 80'(freq >>> 1);
  pps_start = u_pps.edge_count;
  load_time(second - 1, start);
  captures_on(1000.0, code_step_ns + excess_ns + 1.0e-6);
  wait_model(second, sub_of(5_000));
  check(u_pps.edge_count - pps_start == 1, "one PPS edge above nominal");
  if (u_pps.edge_count > pps_start) begin
    check(u_pps.edges[$].code == 16'hFFFF, $sformatf(
          "PPS code 0x%04h saturates at 0xFFFF", u_pps.edges[$].code));
    error_ns = u_pps.edges[$].ns;
    if (error_ns > 5.0e8) error_ns -= 1.0e9;
    $display("saturated PPS edge rebuilt %.3g ns (%.3f code steps) from the second", error_ns,
             error_ns / code_step_ns);
    // the specification's bound: one code step plus the increment's excess over nominal
    check(magnitude(error_ns) < code_step_ns + excess_ns, $sformatf(
          "saturated edge within %.3f code steps of the second (%.3f steps)",
          1.0 + excess_ns / code_step_ns, error_ns / code_step_ns));
  end
  check(u_ten.saturated_count > 0, "a 10 MHz code saturated");
  check(u_prog.saturated_count > 0, "a programmable code saturated");
  wait_cycles(20_000);
  check(time_valid === 1'b0, "TIME_VALID still low");
  report_edges();
endtask

// seconds rollover on an epoch tick with a shadow write near the commit cycle

// programmable edges in the first 30 us of a second: on the old grid, or none
// after the second when the period changed at its tick
task automatic check_prog_grid(input logic [SecW-1:0] sec, input logic [31:0] period,
                               input bit changed);
  int unsigned count;
  bit on_grid;
  count = 0;
  on_grid = 1'b1;
  foreach (u_prog.edges[i]) begin
    if (u_prog.edges[i].sec == longint'(sec) && u_prog.edges[i].ns > 1.0 &&
        u_prog.edges[i].ns < 30_000.0) begin
      real remainder;
      remainder = u_prog.edges[i].ns -
          real'(period) * $floor(u_prog.edges[i].ns / real'(period) + 0.5);
      if (magnitude(remainder) > edge_tolerance_ns) on_grid = 1'b0;
      count++;
    end
  end
  if (changed) begin
    check(count == 0, $sformatf(
          "second %0d: programmable output silent after its period changed, %0d edges seen", sec,
          count));
  end else begin
    check(on_grid && count >= 30_000 / period - 1, $sformatf(
          "second %0d: %0d programmable edges on the %0d ns grid", sec, count, period));
  end
endtask

task automatic case_rollover_commit();
  int offset;
  int unsigned pps_start;
  logic [SecW-1:0] second;
  longint pps_latency;
  longint predicted;
  longint done;
  int unsigned write_waits;
  logic [31:0] active;
  logic [31:0] shadow;
  logic [31:0] previous;
  logic [31:0] period;
  int landed[int];
  int first_late;
  int last_early;
  int periods[9] = '{500, 625, 640, 800, 1250, 1600, 2000, 2500, 3125};

  apply_reset(8);
  reg_write(RegNcoEpochPeriod, 32'd50_000);
  commit_now();
  reg_expect(RegNcoEpochPeriod, 32'd50_000, "epoch period written");
  captures_off();
  align_model("after reset", offset);

  // where the PPS strobe falls after a load
  second = 48'd2000;
  pps_start = u_pps.edge_count;
  load_time(second - 1, SubPerSecond - sub_of(20_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  captures_on(1000.0, edge_tolerance_ns);
  u_prog.period_ns = 0.0;
  u_prog.align_ns = 0.0;
  wait_model(second, sub_of(3_000));
  check(u_pps.edge_count == pps_start + 1, "PPS at the first rollover");
  pps_latency = last_pps_cycle - load_done_cycle;
  reg_write(RegNcoProgPeriod, 32'd1000);
  write_waits = u_apb.last_wait_cycles;
  previous = 32'd1000;

  for (int k = -4; k <= 4; k++) begin
    second = second + 1;
    period = 32'(periods[k+4]);
    load_time(second - 1, SubPerSecond - sub_of(20_000));
    predicted = load_done_cycle + pps_latency;
    reg_write(RegCommit, CommitArm);

    // the write's last edge lands k cycles from the PPS strobe
    while (cycle < predicted + k - 2 - longint'(write_waits)) @(posedge clk);
    reg_write(RegNcoProgPeriod, period);
    done = last_write_setup_cycle;
    wait_model(second, sub_of(30_000));
    check(last_pps_cycle == predicted, $sformatf(
          "rollover %0d: PPS at cycle %0d, %0d predicted", k, last_pps_cycle, predicted));

    reg_write(RegCfgView, 32'h1);
    reg_read(RegNcoProgPeriod, active);
    reg_write(RegCfgView, 32'h0);
    reg_read(RegNcoProgPeriod, shadow);
    check(shadow == period, $sformatf("write %0d cycles from the tick kept in the shadow",
                                      done - predicted));
    check(active == period || active == previous, $sformatf(
          "write %0d cycles from the tick: active 0x%0h is the new or the old value",
          done - predicted, active));
    landed[int'(done-predicted)] = (active == period);
    check_prog_grid(second, previous, active == period);
    $display("write %0d cycles from the PPS strobe: %s", done - predicted,
             active == period ? "committed at the tick" : "waits for the next commit");

    // the next commit takes it
    reg_write(RegCommit, CommitArm);
    wait_model(second, sub_of(60_000));
    reg_write(RegCfgView, 32'h1);
    reg_read(RegNcoProgPeriod, active);
    reg_write(RegCfgView, 32'h0);
    check(active == period, $sformatf("write %0d cycles from the tick active after the next commit",
                                      done - predicted));
    previous = period;
  end

  // writes before the commit cycle land at it, writes at or after it wait
  last_early = -100;
  first_late = 100;
  foreach (landed[offset_key]) begin
    if (landed[offset_key] && offset_key > last_early) last_early = offset_key;
    if (!landed[offset_key] && offset_key < first_late) first_late = offset_key;
  end
  check(last_early < first_late, "one boundary between writes that land and writes that wait");
  check(last_early > -100 && first_late < 100, "both outcomes seen around the commit cycle");

  // the commit edge is the edge that samples the tick, taken to be the PPS strobe's
  // edge at a rollover; a write lands when its setup edge, one before its last edge,
  // comes before it
  foreach (landed[offset_key]) begin
    check(landed[offset_key] == (offset_key - 1 < 0), $sformatf(
          "write with its setup edge %0d from the tick edge %s", offset_key - 1,
          landed[offset_key] ? "landed at the tick" : "waited for the next commit"));
  end
endtask

// each reset alone with traffic, and an access in the first cycle after it

task automatic soft_reset_probe(input logic [31:0] bits, input string what);
  logic [31:0] data;
  int unsigned ten_before;
  ten_before = u_ten.edge_count;
  reg_write(RegSoftReset, bits);
  reg_read(RegId, data);
  check(data == IdValue && u_apb.last_wait_cycles <= 1, $sformatf(
        "%s: ID read right after it, %0d wait cycles", what, u_apb.last_wait_cycles));
  wait_cycles(2_000);
  check(u_ten.edge_count - ten_before >= 59, $sformatf("%s: 10 MHz keeps running", what));
endtask

task automatic case_resets();
  int offset;
  logic [31:0] data;
  local_time_t current;
  local_time_t expected;

  apply_reset(8);
  captures_off();
  align_model("after reset", offset);
  captures_on(1000.0, edge_tolerance_ns);
  start_receiver(1'b1);
  wait_cycles(20_000);

  soft_reset_probe(32'h1, "channelizer 0 soft reset");
  reg_expect(chz_reg(0, ChzCtrl), chz_ctrl_running, "channelizer 0 configuration kept");
  soft_reset_probe(32'h1 << SoftResetChanShift, "channel 0 soft reset");
  soft_reset_probe(32'h2 << SoftResetChanShift, "channel 1 soft reset");
  reg_expect(chan_reg(1, ChanRoute), chan_route_value(1), "channel 1 route kept");
  soft_reset_probe(SoftResetDpll, "discipline loop soft reset");

  // global reset under traffic, released at an edge with an access waiting
  u_sink.ready_percent = 70;
  wait_cycles(3_000);
  apply_reset(5);
  wait_reset_sync();
  reg_expect(RegId, IdValue, "ID in the first cycle after the global reset");
  check(u_apb.last_wait_cycles <= 4, $sformatf(
        "first access after the global reset waits %0d cycles", u_apb.last_wait_cycles));
  reg_expect(chz_reg(0, ChzCtrl), ChzCtrlReset, "channelizer control back to its reset value");
  reg_expect(RegNcoProgPeriod, NcoProgPeriodReset, "programmable period back to reset");
  reg_expect(RegStatus, 32'h0, "status back to reset");
  read_time(current, expected);
  check(current.sec == 0 && current.ns < 1000, $sformatf(
        "local time restarted from zero (%0d s %0d ns)", current.sec, current.ns));
  captures_off();
  align_model("after the global reset", offset);
  captures_on(1000.0, edge_tolerance_ns);
  wait_cycles(5_000);
endtask

task automatic run_case(input string name);
  case (name)
    "outputs": case_outputs();
    "saturation": case_saturation();
    "rollover_commit": case_rollover_commit();
    "resets": case_resets();
    "jam": case_jam();
    "switch": case_switch();
    "crc_bad": case_crc_bad();
    "reset_stream": case_reset_stream();
    "index_wrap_20k": case_index_wrap(5.0e6);
    "index_wrap_10k": case_index_wrap(2.5e6);
    "buildout": case_buildout(1'b0);
    "drift_half_epoch": case_drift_half_epoch();
    "outlier_ref": case_outlier_ref();
    "outlier_holdover": case_outlier_holdover();
    "retune_pending": case_retune_pending();
    "sync_reset": case_sync_reset();
    "gap_reacquire": case_gap_reacquire();
    "reseed": case_reseed();
    "buildout_switch": case_buildout(1'b1);
    "time_valid_4k": case_time_valid();
    // equal Es/N0, the later channel in scan order has the higher priority
    "priority_up": late_channel_run(0, 1, 20.0, 20.0);
    // the reference has the better Es/N0 but the lower priority
    "priority_over_esn0": late_channel_run(1, 0, 26.0, 20.0);
    "soft_reset_pair": soft_reset_pair_run();
    "own_carrier": own_carrier_run();
    "transmit_jam": transmit_jam_run();
    "tx_own_loop": case_tx_own_loop();
    "tx_jam": case_tx_jam();
    "tx_table": case_tx_table();
    "tx_resets": case_tx_resets();
    "tx_stream": case_tx_stream();
    default: begin
      failed++;
      $error("unknown case %s", name);
    end
  endcase
endtask
