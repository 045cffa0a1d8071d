// one channel held off until the loop has jammed on the other, then given the higher priority
task automatic late_channel_run(input int unsigned first, input int unsigned late,
                                input real first_esn0_db, input real late_esn0_db);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit switched;
  longint switch_cycle;

  setup_time_run(5.0e6, 250, 19_994, 1.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  reg_write(chan_reg(late, ChanCtrl), 32'h0);
  reg_write(chan_reg(first, ChanRoute), (chan_route_value(first) & ~32'h0F00_0000) | (32'h1 << 24));
  reg_write(chan_reg(late, ChanRoute), (chan_route_value(late) & ~32'h0F00_0000) | (32'h3 << 24));
  commit_now();
  carrier[first].set_esn0(first_esn0_db, tx.noise_sigma);
  carrier[late].set_esn0(late_esn0_db, tx.noise_sigma);

  wait_jam_and_track(first);
  take_interrupts(status);
  reg_write(chan_reg(late, ChanCtrl), 32'h1);

  // the late channel needs lock, a full CRC window and a seeded average first
  switched = 1'b0;
  switch_cycle = -1;
  while (!switched && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(70)) begin
    wait_cycles(2000);
    read_status(loop_state, ref_valid, ref_channel, valid);
    switched = ref_valid && ref_channel == late;
    if (switched) switch_cycle = cycle;
  end
  show_selector("after the late channel's enable");
  take_interrupts(status);
  check(switched, $sformatf(
        "channel %0d of higher priority became the reference (reference %0b on %0d)", late,
        ref_valid, ref_channel));
  check(status[IntRefSwitch], $sformatf("switch flagged (status 0x%08h)", status));
  if (switched) begin
    $display("reference moved to channel %0d at epoch %0d", late,
             carrier[0].epoch_at_tb_ns(real'(switch_cycle) * NominalNs));
  end

  // it stays the reference while both remain eligible
  wait_tb_ns(real'(cycle) * NominalNs + 500_000.0);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == late && loop_state == LoopTrack, $sformatf(
        "channel %0d still tracked (state %0d, reference %0b on %0d)", late, loop_state,
        ref_valid, ref_channel));
endtask

// a loop soft reset between the last marker of a second and the start-of-second marker
// leaves the latter without a pair, so the loop must not jam on it
task automatic soft_reset_pair_run();
  logic [31:0] status;
  bit seen[NumChannels];
  int checked;
  longint reset_cycle;
  bit start_after_reset;

  setup_time_run(5.0e6, 250, 19_994, 1.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  check_record_age = 1'b0;
  monitor_records = 1'b1;
  for (int c = 0; c < NumChannels; c++) seen[c] = 1'b0;
  checked = 0;
  while (!(seen[0] && seen[1]) && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(7)) begin
    @(posedge clk);
    for (; checked < record_log.size(); checked++) begin
      sys_record_t record;
      record = record_log[checked];
      if (record.channel < NumChannels && record.crc_ok && record.toa_valid
          && record.index == epoch_index(record.channel, 5))
        seen[record.channel] = 1'b1;
    end
  end
  check(seen[0] && seen[1], "markers of the epoch before the start of the second arrived");
  // the selector serves a record a little after the stream shows it
  wait_cycles(3000);
  take_interrupts(status);
  check(!status[IntJam], $sformatf("no jam before the start-of-second marker (status 0x%08h)",
                                   status));

  captures_off();
  reset_cycle = cycle;
  reg_write(RegSoftReset, SoftResetDpll);
  wait_tb_ns(carrier[0].on_time_tb_ns(8) + 100_000.0);
  start_after_reset = 1'b0;
  foreach (record_log[i]) begin
    if (record_log[i].arrival_cycle > reset_cycle && record_log[i].start_of_second
        && record_log[i].crc_ok && record_log[i].toa_valid)
      start_after_reset = 1'b1;
  end
  check(start_after_reset, "a start-of-second marker arrived after the soft reset");
  take_interrupts(status);
  check(!status[IntJam], $sformatf(
        "no jam on a start-of-second marker without a pair since the soft reset (status 0x%08h)",
        status));
endtask

// transmitter at 5 MBd with 250-symbol frames on the epoch, L x T = P at any time scale; a
// zero pulse is enough where only the schedule and the selector matter
task automatic setup_transmitter(input logic [15:0] ref_id);
  real symbol_ns;
  symbol_ns = 1.0e9 / symbol_rate * time_scale;
  for (int w = 0; w < TxPulseWords; w++) reg_write(RegTxPulseBase + 16'(4 * w), 32'h0);
  reg_write(RegTxPeriodHi, 32'(longint'(symbol_ns)));
  reg_write(RegTxPeriodLo, 32'h0);
  reg_write(RegTxRecip, 32'(longint'($floor(549755813888.0 / symbol_ns + 0.5))));
  reg_write(RegTxEpochLen, 32'd250);
  reg_write(RegTxTimecode, 32'(ref_id));
  reg_write(RegTxCtrl, 32'h1);
endtask

// integrator in frequency-word LSBs
task automatic read_integrator(output real value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(RegDpllIntegLo, low);
  reg_read(RegDpllIntegHi, high);
  value = real'(longint'({high, low})) / real'(64'd1 << IntegFreqShift);
endtask

// a channel carrying the transmitter's reference ID is never taken while the transmitter
// is enabled, and a channel whose reference-enable bit is cleared is lost at once; channel 1
// has the higher priority throughout, so only these rules keep it from the reference.
// Local time runs five times faster than the models' time, so the loop at its widest, 10 Hz
// noise bandwidth (16 rad/s, damping one) at 4,000 epochs per second, settles from the
// master's 1e-9 frequency step in eight time constants, 2,000 epochs. The integrator wanders
// by several steps on the ToA noise alone, so a second run with +step=0 and the same seed
// gives the same noise without the step, and the step response is the difference of the
// two runs' dumps.
task automatic own_carrier_run();
  localparam real Scale = 5.0;
  localparam real NaturalRad = 16.0;
  localparam int StepEpoch = 60;
  localparam int Window = 200;
  logic [31:0] status;
  logic [31:0] collected;
  logic [31:0] eligible;
  logic [31:0] data;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit taken;
  int own_reads;
  int untracked;
  int settle_epochs;
  int last_epoch;
  int step_on;
  int dump;
  string dump_name;
  real step_ratio;
  real integ;
  real error_ns;

  step_on = 1;
  void'($value$plusargs("step=%d", step_on));
  step_ratio = (step_on != 0) ? 1.0e-9 : 0.0;
  dump = 0;
  if ($value$plusargs("dump=%s", dump_name)) begin
    dump = $fopen(dump_name, "w");
    check(dump != 0, $sformatf("dump file %s opened", dump_name));
  end

  time_scale = Scale;
  tx.noise_sigma = 0.005;
  start_esn0_db = 40.0;
  setup_time_run(5.0e6, 250, longint'(5.0e6 / 250.0 / Scale) - 6, 1.0, 1'b1, NaturalRad,
                 1'b1);
  transmitter_off = 1'b0;
  carrier[1].ref_id = 16'h0C0C;
  setup_transmitter(16'h0C0C);
  reg_write(chan_reg(1, ChanRoute), (chan_route_value(1) & ~32'h0F00_0000) | (32'h3 << 24));
  commit_now();

  // eight time constants of the step response, 1 / (wn T) epochs each
  settle_epochs = int'($ceil(8.0 / (NaturalRad * real'(period_ns_value()) * 1.0e-9)));
  last_epoch = StepEpoch + settle_epochs + Window;
  if (dump != 0) begin
    $fdisplay(dump, "step %0d settle %0d window %0d ratio %.3e lsb %.3f", StepEpoch,
              settle_epochs, Window, step_ratio, 1.0e-9 * inc_ns(model_inc) * (2.0 ** NsFracW));
  end

  // the jam and the reference stay on channel 0, through the step and after it
  wait_jam_and_track(0);
  take_interrupts(status);
  collected = 0;
  own_reads = 0;
  untracked = 0;
  for (int e = 11; e < last_epoch; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 30_000.0);
    take_interrupts(status);
    collected |= status;
    read_status(loop_state, ref_valid, ref_channel, valid);
    if (ref_valid && ref_channel == 1) own_reads++;
    if (!(ref_valid && ref_channel == 0 && loop_state == LoopTrack)) begin
      untracked++;
      $display("epoch %0d: state %0d, reference %0b on %0d", e, loop_state, ref_valid, ref_channel);
    end
    if (e == StepEpoch && step_ratio != 0.0) begin
      real step_tb_ns;
      step_tb_ns = real'(cycle) * NominalNs;
      for (int c = 0; c < NumChannels; c++) begin
        carrier[c].master_offset_ns -= step_tb_ns * step_ratio;
        carrier[c].rate_ppm += step_ratio * 1.0e6;
      end
      $display("master frequency stepped by 1e-9 at cycle %0d (epoch %0d)", cycle, e);
    end
    read_integrator(integ);
    local_error(error_ns);
    if (dump != 0) $fdisplay(dump, "%0d %.3f %.4f", e, integ, error_ns);
  end
  if (dump != 0) $fclose(dump);

  reg_read(RegSelEligible, eligible);
  show_selector("own carrier on channel 1");
  check(own_reads == 0, $sformatf("the own carrier on channel 1 was never the reference (%0d reads)",
                                  own_reads));
  check(untracked == 0, $sformatf("channel 0 tracked at every epoch from epoch 11 to %0d (%0d not)",
                                  last_epoch - 1, untracked));
  check(eligible[1:0] == 2'b01, $sformatf("only channel 0 eligible (0x%02h)", eligible[7:0]));
  check(!collected[IntRefSwitch] && !collected[IntRefLost], $sformatf(
        "no reference change while the own carrier is excluded (status 0x%08h)", collected));
  reg_read(chan_reg(1, ChanStatus), data);
  check(data[2:0] == 3'b111, $sformatf("channel 1 locked to the own carrier (status 0x%0h)", data));

  // channel 0 no longer enabled as reference: lost at once, and nothing else to take
  reg_write(RegSelRefEnable, 32'h0000_00FE);
  commit_now();
  wait_cycles(20);
  take_interrupts(status);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(status[IntRefLost] && status[IntHoldover] && !ref_valid && loop_state == LoopHoldover,
        $sformatf("reference-enable cleared: lost and holdover (status 0x%08h, state %0d, %0b)",
                  status, loop_state, ref_valid));
  wait_tb_ns(real'(cycle) * NominalNs + 300_000.0);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(!ref_valid && loop_state == LoopHoldover, $sformatf(
        "still in holdover with the own carrier the only candidate (state %0d, %0b on %0d)",
        loop_state, ref_valid, ref_channel));

  // with the transmitter disabled channel 1 may be taken
  reg_write(RegTxCtrl, 32'h0);
  commit_now();
  taken = 1'b0;
  while (!taken && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(last_epoch + 60)) begin
    wait_cycles(2000);
    read_status(loop_state, ref_valid, ref_channel, valid);
    taken = ref_valid && ref_channel == 1 && loop_state == LoopTrack;
  end
  show_selector("transmitter disabled");
  check(taken, $sformatf("channel 1 taken once the transmitter is disabled (state %0d, %0b on %0d)",
                         loop_state, ref_valid, ref_channel));
endtask

// the transmitter across the first jam: transmit records resume within two epochs of the
// jam (the first tick of the new time latches the frame of the tick after it), on the new
// time and with the new jam count, while PPS waits for the next second
task automatic transmit_jam_run();
  logic [31:0] status;
  logic [31:0] data;
  longint jam_cycle;
  int first_after;
  int prior;
  longint unsigned period_ns;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  transmitter_off = 1'b0;
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  period_ns = 64'(period_ns_value());

  setup_transmitter(16'h0C0C);
  commit_now();
  reg_read(RegTxState, data);
  check(data[2] == 1'b0, $sformatf("transmitter not idle once enabled (TX_STATE 0x%0h)", data));

  // records flow before the jam
  take_interrupts(status);
  jam_cycle = -1;
  while (jam_cycle < 0 && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(6) + 100_000.0) begin
    reg_read(RegIntStatus, status);
    if (status[IntJam]) jam_cycle = cycle;
  end
  check(jam_cycle >= 0, "loop jammed at the start-of-second epoch");
  prior = transmit_log.size();
  check(prior >= 2, $sformatf("transmit records before the jam (%0d)", prior));

  // the first record after the step, within two epochs and the seeding lead
  wait_cycles(longint'(period_ns));
  first_after = -1;
  foreach (transmit_log[i]) begin
    if (first_after < 0 && transmit_log[i].arrival_cycle > jam_cycle + 10) first_after = i;
  end
  check(first_after >= 0, "a transmit record within three epochs of the jam");
  if (first_after >= 0) begin
    sys_record_t r;
    longint unsigned boundary_ns;
    r = transmit_log[first_after];
    $display("first transmit record %0d cycles after the jam: %0d s %.3f ns, index %0d, jam count %0d",
             r.arrival_cycle - jam_cycle, r.toa_sec, r.toa_ns, r.index, r.jam_count);
    check(r.arrival_cycle - jam_cycle <= longint'(2 * period_ns / 3) + 400, $sformatf(
          "first transmit record after the jam within two epochs (%0d cycles)",
          r.arrival_cycle - jam_cycle));
    check(r.jam_count == transmit_log[prior - 1].jam_count + 1, $sformatf(
          "jam count of the first frame after the jam (%0d, before %0d)", r.jam_count,
          transmit_log[prior - 1].jam_count));
    check(r.toa_sec == r.timecode_sec, "on-time point in the frame's own second");
    boundary_ns = longint'(r.toa_ns);
    check(boundary_ns % period_ns == 0 && (boundary_ns / period_ns) % 1024 == r.index, $sformatf(
          "on-time point %.3f ns on the epoch grid with index %0d", r.toa_ns, r.index));
    check(r.status == 0 && r.kind == 1, "transmit record type and status");
  end

  // frames follow one per epoch after that
  wait_cycles(int'(4 * period_ns / 3));
  check(transmit_log.size() >= first_after + 4, $sformatf(
        "one transmit record per epoch after the jam (%0d records)", transmit_log.size()));
  for (int i = first_after + 1; i < transmit_log.size(); i++) begin
    check(transmit_log[i].index == (transmit_log[i-1].index + 1) % 1024 ||
          transmit_log[i].index == 0, $sformatf("consecutive transmit indexes (%0d after %0d)",
                                                 transmit_log[i].index, transmit_log[i-1].index));
  end
  reg_write(RegTxCtrl, 32'h0);
  commit_now();
endtask
