// first jam at 1,000 epochs per second (2.5 MBd, 2,500 symbols, 1 ms); the loop
// is enabled between the markers of epochs 998 and 999, so the jam lands a
// little under 1 ms before a master second

task automatic case_jam();
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] margin;
  logic [31:0] landed;
  logic [31:0] active;
  longint jam_cycle;
  int unsigned ten_count;
  int unsigned prog_count;
  int unsigned pps_count;
  int unsigned last_prog;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit jam_seen;
  real error_ns;
  int offset;

  setup_time_run(2.5e6, 2500, 990, 0.0, 1'b1, 2.0 * 3.14159265 * 1.0, 1'b0);
  u_sink.ready_percent = 70;
  monitor_records = 1'b1;

  // both channels locked well before epoch 998 (n = 998 is epoch 8)
  wait_tb_ns(carrier[0].on_time_tb_ns(8) + 200_000.0);
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked at epoch 998 (status 0x%0h)", c,
                                         data));
  end
  take_interrupts(status);
  check(time_valid === 1'b0, "TIME_VALID low before the jam");

  // loop on; a commit is armed at every epoch tick until the jam
  reg_write(RegDpllCtrl, 32'h0000_0401);
  commit_now();
  reg_write(RegCfgView, 32'h1);
  reg_read(RegSelSwitchMargin, landed);
  reg_write(RegCfgView, 32'h0);
  margin = 32'd100;
  last_prog = u_prog.edge_count;
  jam_seen = 1'b0;
  while (!jam_seen && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(9) + 400_000.0) begin
    reg_read(RegIntStatus, status);
    jam_seen = status[IntJam];
    if (!jam_seen && u_prog.edge_count != last_prog) begin
      last_prog = u_prog.edge_count;
      if (margin > 100) landed = margin;
      margin++;
      reg_write(RegSelSwitchMargin, margin);
      reg_write(RegCommit, CommitArm);
    end
  end
  check(jam_seen, "loop jammed on the marker pair of epochs 998 and 999");
  if (!jam_seen) return;
  jam_cycle = cycle;

  // the status bit is set at the request, up to ten cycles before the step cycle
  wait_cycles(12);
  ten_count = u_ten.edge_count;
  prog_count = u_prog.edge_count;
  pps_count = u_pps.edge_count;
  $display("jam seen at cycle %0d, %.1f us after the on-time point of epoch 999", jam_cycle,
           (real'(jam_cycle) * NominalNs - carrier[0].on_time_tb_ns(9)) / 1000.0);

  // the commit armed before the jam is still pending
  reg_write(RegCfgView, 32'h1);
  reg_read(RegSelSwitchMargin, active);
  reg_write(RegCfgView, 32'h0);
  check(margin > 100 && active == landed, $sformatf(
        "commit armed before the jam not applied yet (active %0d, armed %0d, last landed %0d)",
        active, margin, landed));

  // outputs resume together at the next whole second of the new time
  captures_off();
  anchor_model_on_read();
  captures_on(real'(period_ns_value()), edge_tolerance_ns);
  while (u_pps.edge_count == pps_count && cycle < jam_cycle + 400_000) @(posedge clk);
  @(negedge clk);
  check(u_pps.edge_count == pps_count + 1, "PPS resumes after the jam");
  check(u_ten.edge_count == ten_count + 1 && u_prog.edge_count == prog_count + 1, $sformatf(
        "no edge between the jam and the second (10 MHz %0d, programmable %0d new edges)",
        u_ten.edge_count - ten_count, u_prog.edge_count - prog_count));
  if (u_pps.edge_count > pps_count) begin
    real from_second;
    from_second = real'(u_pps.edges[$].sec - longint'(MasterSeconds + 1)) * 1.0e9 +
        u_pps.edges[$].ns;
    check(magnitude(from_second) <= edge_tolerance_ns, $sformatf(
          "PPS resumes %.6f ns from second %0d", from_second, MasterSeconds + 1));
    check(u_pps.edges[$].code == u_ten.edges[$].code &&
          u_pps.edges[$].code == u_prog.edges[$].code, "the three outputs resume with one code");
  end

  // the edges after the second against local time read over APB
  align_model("after the jam", offset);
  check(offset == 0, $sformatf(
        "edges after the jam agree with local time read over APB (%0d cycles apart)", offset));

  wait_cycles(2);
  check(time_valid === 1'b1 && time_valid_rise_cycle == last_pps_cycle + 1, $sformatf(
        "TIME_VALID rises in the cycle after the PPS strobe (rise %0d, strobe %0d)",
        time_valid_rise_cycle, last_pps_cycle));

  // the armed commit lands at the first epoch boundary after the jam, which is that second here
  // because the jam falls less than one epoch before it
  reg_write(RegCfgView, 32'h1);
  reg_read(RegSelSwitchMargin, active);
  reg_write(RegCfgView, 32'h0);
  check(active == margin, $sformatf("commit armed before the jam applied at the second (%0d, %0d)",
                                    active, margin));

  read_status(loop_state, ref_valid, ref_channel, valid);
  check(valid && ref_valid && ref_channel == 0, $sformatf(
        "status after the jam: TIME_VALID %0b, reference %0b on channel %0d", valid, ref_valid,
        ref_channel));
  local_error(error_ns);
  $display("local time less master time after the jam: %.3f ns", error_ns);
  check(magnitude(error_ns) < 10_000.0, "local time within 10 us of the master after the jam");

  // both channels keep valid, agreeing markers through and after the jam
  captures_off();
  take_interrupts(status);
  wait_tb_ns(carrier[0].on_time_tb_ns(13) + 200_000.0);
  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanOutliers), 32'h0, $sformatf("channel %0d outliers", c));
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf("channel %0d index mismatches", c));
    reg_expect(chan_reg(c, ChanCrcErrors), 32'h0, $sformatf("channel %0d CRC errors", c));
  end
  take_interrupts(status);
  check(!status[IntRefSwitch] && !status[IntRefLost], $sformatf(
        "no reference change after the jam (status 0x%08h)", status));
  local_error(error_ns);
  $display("local time less master time four epochs later: %.3f ns", error_ns);
  check(records_valid >= 10 && records_bad == 0, $sformatf(
        "%0d records with a valid ToA, %0d of them off the local time scale", records_valid,
        records_bad));
endtask

// reference lost mid-epoch, holdover, then the other channel taken without a
// step; 20,000 epochs per second (5 MBd, 250 symbols, 50 us), master 1 ppm fast

task automatic case_switch();
  logic [31:0] status;
  logic [31:0] data;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real error_ns;
  real before_ns;
  real after_ns;
  real loss_ns;
  longint holdover_cycle;
  longint unsigned start_n;

  longint jam_cycle;
  longint commit_cycle;

  start_n = 19_994;
  setup_time_run(5.0e6, 250, start_n, 1.0, 1'b0, 2.0 * 3.14159265 * 2.0, 1'b1);

  // jam on the start-of-second marker (epoch 6)
  take_interrupts(status);
  jam_cycle = -1;
  while (jam_cycle < 0 && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(6) + 100_000.0) begin
    reg_read(RegIntStatus, status);
    if (status[IntJam]) jam_cycle = cycle;
  end
  check(jam_cycle >= 0, $sformatf("loop jammed at the start-of-second epoch (status 0x%08h)",
                                  status));

  // the epoch tick resumes at the first boundary of the new time, not at its next second, so
  // a commit armed at the jam lands within one epoch (16,667 cycles) and the seeding lead
  reg_write(RegCommit, CommitArm);
  commit_cycle = -1;
  while (jam_cycle >= 0 && commit_cycle < 0 && cycle < jam_cycle + 40_000) begin
    reg_read(RegIntStatus, status);
    if (status[IntCommit]) commit_cycle = cycle;
  end
  check(commit_cycle >= 0 && commit_cycle - jam_cycle <= 16_667 + 342 + 100, $sformatf(
        "commit armed at the jam lands within one epoch of it (%0d cycles)",
        commit_cycle - jam_cycle));
  $display("commit armed at the jam landed %0d cycles after it", commit_cycle - jam_cycle);
  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  captures_off();

  wait_tb_ns(carrier[0].on_time_tb_ns(10));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == 2, $sformatf(
        "tracking channel 0 (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));

  before_ns = 0.0;
  for (int e = 11; e < 15; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 10_000.0);
    local_error(error_ns);
    before_ns += error_ns / 4.0;
  end

  // carrier 0 stops 40 us into epoch 17, after its last CRC symbol, so that the
  // lock loss rather than a failed CRC takes the reference away
  take_interrupts(status);
  loss_ns = carrier[0].on_time_tb_ns(17) + 40_000.0;
  wait_tb_ns(loss_ns);
  carrier[0].amplitude = 0.0;
  holdover_cycle = -1;
  while (holdover_cycle < 0 && real'(cycle) * NominalNs < carrier[1].on_time_tb_ns(19)) begin
    reg_read(RegIntStatus, status);
    if (status[IntHoldover]) holdover_cycle = cycle;
  end
  check(holdover_cycle >= 0, "holdover entered within two epochs of the loss");
  if (holdover_cycle >= 0)
    $display("holdover %.1f us after the carrier stopped",
             (real'(holdover_cycle) * NominalNs - loss_ns) / 1000.0);

  wait_tb_ns(carrier[0].on_time_tb_ns(21));
  take_interrupts(status);
  check(status[IntRefLost] && status[IntHoldover] && status[IntRefSwitch], $sformatf(
        "reference lost, holdover and a switch flagged (status 0x%08h)", status));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 1 && loop_state == 2, $sformatf(
        "tracking channel 1 (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));

  after_ns = 0.0;
  for (int e = 22; e < 26; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 10_000.0);
    local_error(error_ns);
    after_ns += error_ns / 4.0;
  end
  $display("local time less master time: %.3f ns before the loss, %.3f ns after the switch",
           before_ns, after_ns);
  check(magnitude(after_ns - before_ns) <= 2.0, $sformatf(
        "local time moved %.3f ns across the switch, at most 2 ns", after_ns - before_ns));

  // a marker with a wrong index on the reference is dropped and counted
  carrier[1].index_override[28] = ((start_n + 28) % 20_000 + 5) % 1024;
  wait_tb_ns(carrier[1].on_time_tb_ns(31));
  reg_expect(chan_reg(1, ChanIndexMismatches), 32'h1, "channel 1 wrong index counted once");
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 1, "channel 1 stays the reference across the dropped marker");
  take_interrupts(status);
  check(!status[IntRefSwitch], "no switch after the dropped marker");
endtask

// the reference fails three CRCs in four while the other channel is clean

task automatic case_crc_bad();
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  int unsigned switches;
  int unsigned bad;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  bad = 0;
  for (int e = 12; e < 36; e++) begin
    if ((e - 12) % 4 != 3) begin
      carrier[0].crc_bad[e] = 1'b1;
      bad++;
    end
  end

  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  check(status[IntJam], "loop jammed at the start-of-second epoch");
  captures_off();
  wait_tb_ns(carrier[0].on_time_tb_ns(11));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0, "channel 0 is the reference before its CRCs fail");
  take_interrupts(status);

  switches = 0;
  for (int e = 12; e < 40; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 45_000.0);
    take_interrupts(status);
    if (status[IntRefSwitch]) switches++;
    read_status(loop_state, ref_valid, ref_channel, valid);
    if (switches > 0)
      check(ref_valid && ref_channel == 1, $sformatf(
            "epoch %0d: reference stays on channel 1 (%0b on %0d)", e, ref_valid, ref_channel));
  end
  check(switches == 1, $sformatf("the selector moved once, %0d switches seen", switches));
  reg_expect(chan_reg(0, ChanCrcErrors), 32'(bad), "channel 0 CRC errors");
  reg_expect(chan_reg(1, ChanCrcErrors), 32'h0, "channel 1 CRC errors");
endtask

// each soft reset with records waiting in the stream, then the global reset

task automatic stream_reset_probe(input logic [31:0] bits, input string what);
  int unsigned records;
  int unsigned beats;
  logic [31:0] data;

  u_sink.ready_percent = 0;
  wait_cycles(2 * 16_667);
  check(rec_tvalid === 1'b1, $sformatf("%s: records wait in the stream", what));
  records = u_sink.record_count;

  reg_write(RegSoftReset, bits);
  u_sink.ready_percent = 100;
  @(posedge clk);
  beats = u_sink.beat_count;
  @(posedge clk);
  @(negedge clk);
  check(u_sink.beat_count == beats + 1, $sformatf(
        "%s: a beat transfers in the first cycle after the reset", what));
  reg_read(RegId, data);
  check(data == IdValue, $sformatf("%s: APB access right after the reset", what));
  wait_cycles(200);
  check(u_sink.record_count >= records + 2, $sformatf(
        "%s: waiting records delivered whole (%0d)", what, u_sink.record_count - records));
  wait_cycles(6 * 16_667);
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("%s: channel %0d locked again (status 0x%0h)", what, c,
                                         data));
  end
endtask

task automatic case_reset_stream();
  logic [31:0] data;
  int unsigned records;

  setup_time_run(5.0e6, 250, 0, 0.0, 1'b0, 2.0 * 3.14159265 * 2.0, 1'b0);
  captures_off();
  u_sink.ready_percent = 60;
  wait_tb_ns(carrier[0].on_time_tb_ns(8));
  check(u_sink.record_count >= 4, $sformatf("records flowing by epoch 8 (%0d)",
                                            u_sink.record_count));

  stream_reset_probe(32'h1, "channelizer 0 soft reset");
  stream_reset_probe(32'h1 << SoftResetChanShift, "channel 0 soft reset");
  stream_reset_probe(32'h2 << SoftResetChanShift, "channel 1 soft reset");
  stream_reset_probe(SoftResetDpll, "discipline loop soft reset");

  // global reset with records waiting
  u_sink.ready_percent = 0;
  wait_cycles(2 * 16_667);
  u_sink.ready_percent = 100;
  apply_reset(5);
  records = u_sink.record_count;
  reg_expect(RegId, IdValue, "ID in the first cycle after the global reset");
  wait_cycles(1_000);
  check(u_sink.record_count == records && rec_tvalid === 1'b0,
        "no record left in the stream after the global reset");
endtask

// the index wraps from 1023 to 0 after the jam, at 20,000 or 10,000 epochs per
// second; the jam falls on the start-of-second epoch, so the wrap is 1,024 epochs later

task automatic case_index_wrap(input real rate);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real error_ns;
  real first_error_ns;
  longint unsigned start_n;
  longint unsigned per_second;
  int unsigned wrap_epoch;

  per_second = longint'(rate / 250.0);
  start_n = per_second - 6;
  setup_time_run(rate, 250, start_n, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  check_record_age = 1'b0;
  monitor_records = 1'b1;

  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  check(status[IntJam], "loop jammed at the start-of-second epoch");
  captures_off();
  wait_tb_ns(carrier[0].on_time_tb_ns(10));
  local_error(first_error_ns);
  take_interrupts(status);
  index_gaps = 0;
  index_wraps = 0;

  // epoch 6 carries n = 0, so n = 1024 is epoch 1030
  wrap_epoch = 1030;
  for (int e = 100; e < wrap_epoch + 10; e += 100) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e));
    $display("epoch %0d: %0d records, %0d wraps", e, records_seen, index_wraps);
  end
  wait_tb_ns(carrier[0].on_time_tb_ns(wrap_epoch + 6));

  check(index_wraps == 2, $sformatf("both channels' indexes wrapped (%0d wraps)", index_wraps));
  check(index_gaps == 0, $sformatf("no epoch missing from the records (%0d gaps)", index_gaps));
  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf(
               "channel %0d index mismatches across the wrap", c));
    reg_expect(chan_reg(c, ChanOutliers), 32'h0, $sformatf("channel %0d outliers", c));
  end
  take_interrupts(status);
  check(!status[IntRefSwitch] && !status[IntRefLost] && !status[IntHoldover], $sformatf(
        "reference kept across the wrap (status 0x%08h)", status));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == 2, $sformatf(
        "tracking channel 0 after the wrap (state %0d, reference %0b on %0d)", loop_state,
        ref_valid, ref_channel));
  local_error(error_ns);
  $display("local time less master time: %.3f ns after the jam, %.3f ns after the wrap",
           first_error_ns, error_ns);
  check(magnitude(error_ns - first_error_ns) < 10.0, "local time held to the master across the wrap");
endtask

// TIME_VALID at 4,000 epochs per second, one second after the jam, with three index
// wraps and a second rollover in between. Local time runs at 15 ns per cycle and
// every time in the carrier models is stretched by five, so the block sees 1 MBd
// and 250 us epochs from the same sample stream as a 5 MBd run at 3 ns.

task automatic case_time_valid();
  localparam int FirstEpoch = 10;
  logic [31:0] status;
  logic [31:0] collected;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real first_error_ns;
  real error_ns;
  longint unsigned per_second;
  int last_epoch;
  int unsigned pps_count;
  longint jam_cycle;
  local_time_t value;
  local_time_t expected;
  real second_ns;

  time_scale = 5.0;
  per_second = longint'(5.0e6 / 250.0 / time_scale);
  setup_time_run(5.0e6, 250, per_second - 6, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0 / time_scale,
                 1'b1);
  check(period_ns_value() == 32'd250_000 && per_second == 4000, $sformatf(
        "epoch period %0d ns, %0d epochs per second", period_ns_value(), per_second));
  check_record_age = 1'b0;
  monitor_records = 1'b1;
  second_last_index = int'((per_second - 1) % 1024);

  // jam on the start-of-second epoch (epoch 6, n = 0)
  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  check(status[IntJam], $sformatf("loop jammed at the start-of-second epoch (status 0x%08h)",
                                  status));
  jam_cycle = cycle;
  pps_count = u_pps.edge_count;
  captures_off();
  check(time_valid === 1'b0 && time_valid_rise_cycle < 0, "TIME_VALID low after the jam");

  wait_tb_ns(carrier[0].on_time_tb_ns(FirstEpoch));
  local_error(first_error_ns);
  take_interrupts(collected);
  index_gaps = 0;
  index_wraps = 0;
  markers = '{default: 0};

  // the local second after the jam's second starts with master epoch 4006; the 10 MHz
  // edges are dropped as the run goes, because only their count is used
  last_epoch = int'(2 * per_second) - int'(per_second - 6);
  for (int e = 400; e < last_epoch; e += 400) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e));
    u_ten.edges.delete();
    $display("epoch %0d: %0d records, %0d wraps, TIME_VALID %b", e, records_seen, index_wraps,
             time_valid);
  end
  wait_tb_ns(carrier[0].on_time_tb_ns(last_epoch - 1) + 20_000.0);
  check(time_valid === 1'b0 && u_pps.edge_count == pps_count, $sformatf(
        "TIME_VALID low and no PPS strobe in the epoch before the second (%0d strobes)",
        u_pps.edge_count - pps_count));

  wait_tb_ns(carrier[0].on_time_tb_ns(last_epoch) + 20_000.0);
  check(u_pps.edge_count == pps_count + 1, $sformatf("one PPS strobe after the jam, %0d seen",
                                                     u_pps.edge_count - pps_count));
  check(time_valid === 1'b1 && time_valid_rise_cycle == last_pps_cycle + 1, $sformatf(
        "TIME_VALID rises in the cycle after the PPS strobe (rise %0d, strobe %0d)",
        time_valid_rise_cycle, last_pps_cycle));
  $display("TIME_VALID %.6f s of local time after the jam request",
           real'(time_valid_rise_cycle - jam_cycle) * inc_ns(model_inc) * 1.0e-9);
  read_time(value, expected);
  second_ns = real'(time_read_cycle - read_offset_cycles - last_pps_cycle) * inc_ns(model_inc);
  check(value.sec == 48'(MasterSeconds + 2) &&
        magnitude(real'(value.ns) - second_ns) <= 2.0 * inc_ns(model_inc), $sformatf(
        "PPS at local second %0d: read %0d ns into it, %.1f ns expected from the strobe",
        value.sec, value.ns, second_ns));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(valid && ref_valid && ref_channel == 0 && loop_state == LoopTrack, $sformatf(
        "status: TIME_VALID %0b, state %0d, reference %0b on %0d", valid, loop_state, ref_valid,
        ref_channel));
  take_interrupts(status);
  collected |= status;
  check(collected[IntTimeValid], $sformatf("TIME_VALID interrupt (status 0x%08h)", collected));
  check(!collected[IntRefSwitch] && !collected[IntRefLost] && !collected[IntHoldover], $sformatf(
        "reference kept through the second (status 0x%08h)", collected));

  // the records of the next second's first epoch follow the rollover
  wait_tb_ns(carrier[0].on_time_tb_ns(last_epoch + 2) + 20_000.0);
  check(index_wraps == 6, $sformatf("three index wraps on each channel (%0d)", index_wraps));
  check(index_gaps == 0, $sformatf("no epoch missing from the records (%0d gaps)", index_gaps));
  for (int c = 0; c < NumChannels; c++) begin
    check(markers[c] == last_epoch + 2 - FirstEpoch, $sformatf(
          "channel %0d: %0d markers from epoch %0d to %0d", c, markers[c], FirstEpoch,
          last_epoch + 1));
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf("channel %0d index mismatches",
                                                                  c));
    reg_expect(chan_reg(c, ChanOutliers), 32'h0, $sformatf("channel %0d outliers", c));
  end
  local_error(error_ns);
  $display("local time less master time: %.3f ns after the jam, %.3f ns at TIME_VALID",
           first_error_ns, error_ns);
  check(magnitude(error_ns - first_error_ns) < 10.0 * time_scale, $sformatf(
        "local time held to the master through the second (%.3f ns)", error_ns - first_error_ns));
endtask
