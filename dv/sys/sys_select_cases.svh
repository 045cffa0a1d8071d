// nominal increment raised by 0.25 % to drift local time quickly; the edge codes then
// stay below the NCO's saturation limit because the scale is left at 3.0 ns
localparam real FastNs = 3.0075;
localparam real SymbolNs5M = 200.0;

function automatic int epoch_now(int unsigned c);
  return int'(carrier[c].epoch_at_tb_ns(real'(cycle) * NominalNs));
endfunction

function automatic int unsigned epoch_index(int unsigned c, longint epoch);
  return int'((carrier[c].start_n + longint'(epoch)) % carrier[c].epochs_per_second() % 1024);
endfunction

// build-out in ns; reading the low word latches the high word
task automatic read_buildout(output real ns);
  logic [31:0] low;
  logic [31:0] high;
  logic signed [39:0] value;
  reg_read(RegSelBuildoutLo, low);
  reg_read(RegSelBuildoutHi, high);
  value = {high[7:0], low};
  ns = real'(value) / 65536.0;
endtask

// selector state for the log
task automatic show_selector(input string what);
  logic [31:0] data;
  logic [31:0] eligible;
  int unsigned counts[2][3];
  real buildout_ns;
  reg_read(RegStatus, data);
  reg_read(RegSelEligible, eligible);
  read_buildout(buildout_ns);
  for (int c = 0; c < NumChannels; c++) begin
    logic [31:0] count;
    reg_read(chan_reg(c, ChanStatus), count);
    counts[c][2] = count;
    reg_read(chan_reg(c, ChanOutliers), count);
    counts[c][0] = count;
    reg_read(chan_reg(c, ChanIndexMismatches), count);
    counts[c][1] = count;
  end
  $display("%s: status 0x%08h, channels 0x%0h 0x%0h, eligible 0x%02h, build-out %.3f ns, outliers %0d %0d, index mismatches %0d %0d",
           what, data, counts[0][2], counts[1][2], eligible[7:0], buildout_ns, counts[0][0],
           counts[1][0], counts[0][1], counts[1][1]);
endtask

task automatic set_nominal(input real ns);
  logic [IncW-1:0] inc;
  inc = IncW'(longint'(ns * (2.0 ** 24))) << 24;
  reg_write(RegNcoIncLo, inc[31:0]);
  reg_write(RegNcoIncHi, 32'(inc[IncW-1:32]));
  commit_now();
endtask

task automatic wait_jam_and_track(input int unsigned channel);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  check(status[IntJam], $sformatf("loop jammed at the start-of-second epoch (status 0x%08h)",
                                  status));
  captures_off();
  wait_tb_ns(carrier[0].on_time_tb_ns(10));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == channel && loop_state == LoopTrack, $sformatf(
        "tracking channel %0d (state %0d, reference %0b on %0d)", channel, loop_state, ref_valid,
        ref_channel));
endtask

// mean of local time less master time, read 20 us into each of a run of epochs
task automatic mean_error(input int first, input int count, output real mean_ns);
  real error_ns;
  mean_ns = 0.0;
  for (int e = first; e < first + count; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    local_error(error_ns);
    mean_ns += error_ns / real'(count);
  end
endtask

// stops the given carriers after the CRC of an epoch and waits for holdover
task automatic lose_carriers(input bit [1:0] which, input int epoch, output real saved[2]);
  logic [31:0] status;
  longint holdover_cycle;
  real loss_ns;
  take_interrupts(status);
  loss_ns = carrier[0].on_time_tb_ns(epoch) + 40_000.0;
  wait_tb_ns(loss_ns);
  for (int c = 0; c < NumChannels; c++) begin
    saved[c] = carrier[c].amplitude;
    if (which[c]) carrier[c].amplitude = 0.0;
  end
  holdover_cycle = -1;
  while (holdover_cycle < 0 && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(epoch + 3)) begin
    reg_read(RegIntStatus, status);
    if (status[IntHoldover]) holdover_cycle = cycle;
  end
  check(holdover_cycle >= 0, $sformatf("holdover within three epochs of the loss in epoch %0d",
                                       epoch));
  if (holdover_cycle >= 0)
    $display("holdover %.1f us after the carrier stopped",
             (real'(holdover_cycle) * NominalNs - loss_ns) / 1000.0);
endtask

function automatic int find_record(int unsigned channel, int unsigned index, longint after);
  foreach (record_log[i]) begin
    if (record_log[i].channel == channel && record_log[i].index == index &&
        record_log[i].arrival_cycle > after)
      return i;
  end
  return -1;
endfunction

// seconds kept apart, because a double holds 1.7e18 ns only to 256 ns
function automatic real toa_diff(int i, int j);
  return real'(longint'(record_log[i].toa_sec) - longint'(record_log[j].toa_sec)) * 1.0e9 +
      record_log[i].toa_ns - record_log[j].toa_ns;
endfunction

// the reference drops out, local time drifts in holdover on a wrong preloaded
// frequency, and the build-out taken when a channel returns ramps back to zero; that
// channel is the last reference, or with other set channel 1, whose carrier stops
// two epochs before the reference's

task automatic case_buildout(input bit other);
  localparam real DriftPpm = 100.0;
  localparam int unsigned DriftCycles = 200_000;
  localparam real StepNs = 1.0;
  localparam int unsigned SettleEpochs = 400;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real saved[2];
  real error_ns;
  real before_ns;
  real held_ns;
  real last_held_ns;
  real drift_ns;
  real buildout_before_ns;
  real buildout_ns;
  real first_buildout_ns;
  real last_buildout_ns;
  real residual_ns;
  real least_ns;
  longint drift_start;
  int back_epoch;
  int takeover_epoch;
  int zero_epoch;
  int limit;
  int ramp_faults;
  int unsigned taken;
  logic [31:0] status;
  real other_saved;

  taken = other ? 1 : 0;
  setup_time_run(5.0e6, 250, 19_994, 1.0, 1'b1, 2.0 * 3.14159265 * 10.0, 1'b1);
  if (!other) begin
    carrier[1].amplitude = 0.0;
    reg_write(chan_reg(1, ChanCtrl), 32'h0);
  end
  reg_write(RegSelBuildoutStep, 32'(longint'(StepNs * 65536.0)));
  commit_now();

  wait_jam_and_track(0);
  read_buildout(buildout_before_ns);
  mean_error(11, 4, before_ns);
  $display("before the loss: local time less master time %.3f ns, build-out %.3f ns", before_ns,
           buildout_before_ns);

  if (other) begin
    wait_tb_ns(carrier[1].on_time_tb_ns(15) + 40_000.0);
    other_saved = carrier[1].amplitude;
    carrier[1].amplitude = 0.0;
  end
  lose_carriers(2'b01, 17, saved);
  if (other) saved[1] = other_saved;
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopHoldover && !ref_valid, $sformatf(
        "holdover without a reference (state %0d, reference %0b)", loop_state, ref_valid));

  // wrong holdover frequency for a while, then the settled one again
  preload_ppm(1.0 + DriftPpm);
  drift_start = cycle;
  wait_cycles(DriftCycles);
  preload_ppm(1.0);
  drift_ns = real'(cycle - drift_start) * DriftPpm * 1.0e-6 * NominalNs;
  back_epoch = epoch_now(0) + 1;
  mean_error(back_epoch, 2, held_ns);
  $display("in holdover: local time less master time %.3f ns, %.3f ns expected", held_ns,
           before_ns + drift_ns);
  check(magnitude(held_ns - before_ns - drift_ns) < 3.0, $sformatf(
        "holdover drift %.3f ns, %.3f ns from the preloaded frequency", held_ns - before_ns,
        drift_ns));

  // the carrier returns in the PN fill of the next epoch
  back_epoch += 2;
  wait_tb_ns(carrier[0].on_time_tb_ns(back_epoch) + 40_000.0);
  if (other) take_interrupts(status);
  carrier[taken].amplitude = saved[taken];
  last_held_ns = held_ns;
  takeover_epoch = -1;
  for (int e = back_epoch + 1; e < back_epoch + 16 && takeover_epoch < 0; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    read_status(loop_state, ref_valid, ref_channel, valid);
    local_error(error_ns);
    if (loop_state == LoopTrack) takeover_epoch = e;
    else last_held_ns = error_ns;
  end
  check(takeover_epoch >= 0, "loop leaves holdover when the carrier returns");
  if (takeover_epoch < 0) return;
  $display("back in track at epoch %0d, %0d epochs after the carrier returned", takeover_epoch,
           takeover_epoch - back_epoch);
  check(ref_valid && ref_channel == taken, $sformatf("channel %0d is the reference (%0b on %0d)",
                                                     taken, ref_valid, ref_channel));
  if (other) begin
    take_interrupts(status);
    check(status[IntRefSwitch], $sformatf("switch flagged at the takeover (status 0x%08h)",
                                          status));
  end
  $display("local time step at the takeover %.3f ns", error_ns - last_held_ns);
  check(magnitude(error_ns - last_held_ns) <= 2.0, $sformatf(
        "local time moved %.3f ns at the takeover, at most 2 ns", error_ns - last_held_ns));

  // build-out takes up the drift and ramps to zero at the programmed step
  read_buildout(first_buildout_ns);
  $display("build-out at the takeover %.3f ns", first_buildout_ns);
  check(magnitude(first_buildout_ns - buildout_before_ns - (held_ns - before_ns)) <= 10.0,
        $sformatf("build-out %.3f ns takes up the drift of %.3f ns", first_buildout_ns,
                  held_ns - before_ns));
  last_buildout_ns = first_buildout_ns;
  zero_epoch = -1;
  ramp_faults = 0;
  limit = takeover_epoch + int'($ceil(magnitude(first_buildout_ns) / StepNs)) + 4;
  for (int e = takeover_epoch + 1; e <= limit && zero_epoch < 0; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    read_buildout(buildout_ns);
    if (magnitude(buildout_ns) > magnitude(last_buildout_ns) ||
        magnitude(last_buildout_ns) - magnitude(buildout_ns) > StepNs + 1.0e-6 ||
        buildout_ns * last_buildout_ns < 0.0) begin
      ramp_faults++;
      $display("ERROR: build-out %.5f ns after %.5f ns", buildout_ns, last_buildout_ns);
    end
    if (buildout_ns == 0.0) zero_epoch = e;
    last_buildout_ns = buildout_ns;
  end
  check(ramp_faults == 0, $sformatf("build-out moves toward zero by at most %.1f ns an epoch",
                                    StepNs));
  check(zero_epoch >= 0, $sformatf("build-out reaches zero by epoch %0d (%.5f ns left)", limit,
                                   last_buildout_ns));
  if (zero_epoch >= 0)
    $display("build-out zero at epoch %0d, %0d epochs after the takeover", zero_epoch,
             zero_epoch - takeover_epoch);

  // the loop removes the error that the build-out hands back
  least_ns = 1.0e9;
  for (int e = takeover_epoch + 100; e <= takeover_epoch + SettleEpochs; e += 50) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    local_error(error_ns);
    residual_ns = error_ns - before_ns;
    if (magnitude(residual_ns) < least_ns) least_ns = magnitude(residual_ns);
    $display("epoch %0d: local time less master time %.3f ns, %.3f ns from before the loss", e,
             error_ns, residual_ns);
  end
  check(least_ns < 0.5 * drift_ns, $sformatf(
        "offset comes within half the drift of its value before the loss (%.3f ns)", least_ns));
  check(magnitude(residual_ns) < 0.25 * drift_ns, $sformatf(
        "offset within a quarter of the drift after %0d epochs (%.3f ns)", SettleEpochs,
        residual_ns));
  reg_expect(chan_reg(taken, ChanOutliers), 32'h0, $sformatf("channel %0d outliers", taken));
  reg_expect(chan_reg(taken, ChanIndexMismatches), 32'h0, $sformatf(
             "channel %0d index mismatches", taken));
endtask

// local time drifts in holdover first by less and then by more than half an epoch
// (25 us); the selector must keep the first return and drop the second as index
// mismatches, because the ToA then lies more than P / 2 from the master time of n

task automatic drift_holdover(input real drift_ns);
  longint start;
  set_nominal(FastNs);
  start = cycle;
  wait_cycles(longint'(drift_ns / (FastNs - NominalNs)));
  set_nominal(NominalNs);
  $display("nominal increment raised for %0d cycles", cycle - start);
endtask

// the channels are reset before the carriers return, because after a gap this long
// they do not lock again on their own
task automatic return_carriers(input real saved[2], output int back_epoch);
  logic [31:0] status;
  back_epoch = epoch_now(0) + 1;
  take_interrupts(status);
  wait_tb_ns(carrier[0].on_time_tb_ns(back_epoch) + 40_000.0);
  reg_write(RegSoftReset, 32'h3 << SoftResetChanShift);
  for (int c = 0; c < NumChannels; c++) carrier[c].amplitude = saved[c];
endtask

task automatic case_drift_half_epoch();
  logic [31:0] outliers[2];
  logic [31:0] mismatches[2];
  logic [31:0] data;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real saved[2];
  real before_ns;
  real held_ns;
  real buildout_ns;
  int back_epoch;
  int takeover_epoch;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  wait_jam_and_track(0);
  mean_error(11, 2, before_ns);

  // first holdover, 20 us of drift
  lose_carriers(2'b11, 15, saved);
  drift_holdover(20_000.0);
  mean_error(epoch_now(0) + 1, 1, held_ns);
  $display("first holdover: local time %.3f ns ahead of where it was", held_ns - before_ns);
  check(held_ns - before_ns > 19_000.0 && held_ns - before_ns < 21_000.0, $sformatf(
        "local time drifted %.1f ns, below half an epoch", held_ns - before_ns));
  return_carriers(saved, back_epoch);
  takeover_epoch = -1;
  for (int e = back_epoch + 1; e < back_epoch + 10 && takeover_epoch < 0; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    show_selector($sformatf("epoch %0d", e));
    read_status(loop_state, ref_valid, ref_channel, valid);
    if (loop_state == LoopTrack) takeover_epoch = e;
  end
  check(takeover_epoch >= 0, "loop leaves holdover after a drift below half an epoch");
  check(ref_valid && ref_channel == 0, $sformatf("channel 0 taken again (%0b on %0d)", ref_valid,
                                                 ref_channel));
  read_buildout(buildout_ns);
  $display("build-out after the first return %.3f ns", buildout_ns);
  check(magnitude(buildout_ns - (held_ns - before_ns)) < 50.0, $sformatf(
        "build-out %.3f ns takes up the drift", buildout_ns));
  wait_tb_ns(carrier[0].on_time_tb_ns(back_epoch + 12));
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanOutliers), outliers[c]);
    reg_read(chan_reg(c, ChanIndexMismatches), mismatches[c]);
    check(mismatches[c] == 0, $sformatf("channel %0d: no index mismatch after a 20 us drift (%0d)",
                                        c, mismatches[c]));
    check(outliers[c] == 0, $sformatf(
          "channel %0d: no outlier, the reset cleared the average (%0d)", c, outliers[c]));
  end

  // second holdover, 10 us more, so the ToA lies about 30 us from the master time of n
  lose_carriers(2'b11, back_epoch + 13, saved);
  drift_holdover(10_000.0);
  mean_error(epoch_now(0) + 1, 1, held_ns);
  $display("second holdover: local time %.3f ns ahead of where it was", held_ns - before_ns);
  check(held_ns - before_ns > 27_000.0 && held_ns - before_ns < 33_000.0, $sformatf(
        "local time drifted %.1f ns, beyond half an epoch", held_ns - before_ns));
  return_carriers(saved, back_epoch);
  for (int e = back_epoch + 1; e <= back_epoch + 10; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 20_000.0);
    show_selector($sformatf("epoch %0d", e));
  end
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked again (status 0x%0h)", c, data));
    reg_read(chan_reg(c, ChanIndexMismatches), data);
    $display("channel %0d: %0d index mismatches after the second return", c, data - mismatches[c]);
    check(data - mismatches[c] >= 3, $sformatf(
          "channel %0d: markers more than P / 2 from the master time counted as index mismatches",
          c));
    reg_read(chan_reg(c, ChanOutliers), data);
    check(data == outliers[c], $sformatf(
          "channel %0d: the reset cleared the average, so the far markers are no outliers (%0d more)",
          c, data - outliers[c]));
  end
  // a far marker is not dropped, so the loop takes a reference back and leaves holdover
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopTrack && ref_valid, $sformatf(
        "loop leaves holdover on markers more than P / 2 from the master time (state %0d, reference %0b on %0d)",
        loop_state, ref_valid, ref_channel));
endtask

// the reference's own marker steps by one symbol for one epoch while channel 1 agrees
// with its history; the delay changes in the PN fill so the frame stays decodable

task automatic case_outlier_ref();
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real before_ns;
  real after_ns;
  real restore_ns;
  int shifted[2];
  int plain[2];

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  wait_jam_and_track(0);
  mean_error(11, 2, before_ns);
  take_interrupts(status);

  restore_ns = carrier[0].on_time_tb_ns(14) + 40_000.0;
  wait_tb_ns(carrier[0].on_time_tb_ns(13) + 40_000.0);
  carrier[0].delay_ns += SymbolNs5M;
  wait_tb_ns(restore_ns + SymbolNs5M);
  carrier[0].delay_ns -= SymbolNs5M;

  wait_tb_ns(carrier[0].on_time_tb_ns(20));
  for (int c = 0; c < NumChannels; c++) begin
    plain[c] = find_record(c, epoch_index(c, 13), 0);
    shifted[c] = find_record(c, epoch_index(c, 14), 0);
  end
  check(plain[0] >= 0 && plain[1] >= 0 && shifted[0] >= 0 && shifted[1] >= 0,
        "records of epochs 13 and 14 on both channels");
  if (plain[0] >= 0 && plain[1] >= 0 && shifted[0] >= 0 && shifted[1] >= 0) begin
    real step_ns;
    step_ns = toa_diff(shifted[0], shifted[1]) - toa_diff(plain[0], plain[1]);
    $display("channel 0's ToA in epoch 14 moved %.3f ns against channel 1", step_ns);
    check(magnitude(step_ns - SymbolNs5M) < 20.0 && record_log[shifted[0]].toa_valid &&
          record_log[shifted[0]].crc_ok, $sformatf(
          "the shifted marker arrives valid, %.3f ns late", step_ns));
  end

  reg_expect(chan_reg(0, ChanOutliers), 32'h1, "the reference's shifted marker is its outlier");
  reg_expect(chan_reg(1, ChanOutliers), 32'h0, "channel 1 agrees with its history");
  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf("channel %0d index mismatches",
                                                                  c));
    reg_expect(chan_reg(c, ChanCrcErrors), 32'h0, $sformatf("channel %0d CRC errors", c));
  end
  take_interrupts(status);
  check(!status[IntRefSwitch] && !status[IntRefLost] && !status[IntHoldover], $sformatf(
        "reference kept through the outlier (status 0x%08h)", status));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == LoopTrack, $sformatf(
        "tracking channel 0 after the outlier (state %0d, reference %0b on %0d)", loop_state,
        ref_valid, ref_channel));
  mean_error(20, 2, after_ns);
  check(magnitude(after_ns - before_ns) <= 2.0, $sformatf(
        "the outlier does not move local time (%.3f ns)", after_ns - before_ns));
endtask

// the reference is lost while channel 1 is kept ineligible by its CRC history, and
// local time drifts in holdover by more than the outlier threshold before channel 1
// becomes eligible; the lost reference's stale average must not keep it out

task automatic case_outlier_holdover();
  localparam real DriftPpm = 300.0;
  logic [31:0] status;
  logic [31:0] collected;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real saved[2];
  real before_ns;
  real held_ns;
  longint drift_start;
  real drift_ns;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  // 15-record CRC window, averaging shift 2
  reg_write(RegSelQuality, 32'h042F_03FB);
  commit_now();
  carrier[1].crc_bad[16] = 1'b1;
  carrier[1].crc_bad[20] = 1'b1;
  wait_jam_and_track(0);
  mean_error(11, 2, before_ns);

  lose_carriers(2'b01, 17, saved);
  wait_tb_ns(carrier[0].on_time_tb_ns(19) + 20_000.0);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopHoldover && !ref_valid, $sformatf(
        "holdover while channel 1 fails its CRC window (state %0d, reference %0b on %0d)",
        loop_state, ref_valid, ref_channel));
  preload_ppm(DriftPpm);
  drift_start = cycle;
  wait_tb_ns(carrier[0].on_time_tb_ns(29) + 20_000.0);
  preload_ppm(0.0);
  drift_ns = real'(cycle - drift_start) * DriftPpm * 1.0e-6 * NominalNs;
  mean_error(30, 1, held_ns);
  $display("local time drifted %.3f ns in holdover, %.3f ns expected", held_ns - before_ns,
           drift_ns);
  check(held_ns - before_ns > 120.0, $sformatf(
        "drift %.3f ns beyond the 100 ns outlier threshold", held_ns - before_ns));

  // channel 1's last 15 records pass CRC from its record of epoch 35 on
  wait_tb_ns(carrier[0].on_time_tb_ns(34) + 20_000.0);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopHoldover && !ref_valid, "no reference while channel 1's CRC window fails");
  take_interrupts(collected);
  wait_tb_ns(carrier[0].on_time_tb_ns(38) + 20_000.0);
  take_interrupts(status);
  collected |= status;
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 1 && loop_state == LoopTrack, $sformatf(
        "channel 1 taken after the drift (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));
  check(collected[IntRefSwitch], $sformatf("switch flagged (status 0x%08h)", collected));
  reg_expect(chan_reg(1, ChanOutliers), 32'h0, "channel 1 outliers");
  reg_expect(chan_reg(1, ChanIndexMismatches), 32'h0, "channel 1 index mismatches");
  reg_expect(chan_reg(1, ChanCrcErrors), 32'h2, "channel 1 CRC errors");
  reg_expect(chan_reg(0, ChanOutliers), 32'h0, "channel 0 outliers");
endtask

// channel 1 is retuned after its last CRC symbol while its request waits in the epoch
// unit; the stale record must still leave, and the selector must ignore it

task automatic retune_after_crc(input int epoch, input logic [31:0] tune, output longint at);
  reg_write(chan_reg(1, ChanTune), tune);
  wait_tb_ns(carrier[1].on_time_tb_ns(epoch) + 42_000.0);
  commit_now();
  at = last_write_setup_cycle;
endtask

task automatic case_retune_pending();
  logic [31:0] status;
  logic [31:0] collected;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  longint first_retune;
  longint second_retune;
  int unsigned old_gen;
  int unsigned wrong_index;
  int earlier;
  int stale;
  int reference;
  int later;
  real restore_ns;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  wait_jam_and_track(0);
  take_interrupts(collected);
  collected = '0;

  // a wrong index in epoch 12, which the selector would count if it took the record
  wrong_index = (epoch_index(1, 12) + 5) % 1024;
  carrier[1].index_override[12] = wrong_index;
  wait_tb_ns(carrier[1].on_time_tb_ns(12));
  earlier = find_record(1, epoch_index(1, 10), 0);
  check(earlier >= 0, "channel 1 record of epoch 10");
  old_gen = earlier >= 0 ? record_log[earlier].gen : 0;
  retune_after_crc(12, 32'h1, first_retune);
  wait_tb_ns(carrier[1].on_time_tb_ns(13) + 20_000.0);
  stale = find_record(1, wrong_index, 0);
  check(stale >= 0, "record of epoch 12 delivered after the retune");
  if (stale >= 0) begin
    $display("stale record %0d cycles after the retune, gen %0d", record_log[stale].arrival_cycle
             - first_retune, record_log[stale].gen);
    check(record_log[stale].arrival_cycle > first_retune && record_log[stale].gen == old_gen &&
          record_log[stale].crc_ok && record_log[stale].toa_valid, $sformatf(
          "the stale record leaves after the retune with gen %0d, valid CRC and ToA", old_gen));
  end

  // a marker one symbol late in epoch 20, which would seed the cleared average
  restore_ns = carrier[1].on_time_tb_ns(20) + 43_000.0;
  wait_tb_ns(carrier[1].on_time_tb_ns(19) + 40_000.0);
  later = find_record(1, epoch_index(1, 18), first_retune);
  check(later >= 0 && record_log[later].gen == ((old_gen + 1) % 16) && record_log[later].toa_valid,
        "channel 1 relocked with the next gen by epoch 18");
  carrier[1].delay_ns += SymbolNs5M;
  retune_after_crc(20, 32'h0, second_retune);
  wait_tb_ns(restore_ns + SymbolNs5M);
  carrier[1].delay_ns -= SymbolNs5M;
  wait_tb_ns(carrier[1].on_time_tb_ns(21) + 20_000.0);
  stale = find_record(1, epoch_index(1, 20), first_retune);
  reference = find_record(0, epoch_index(0, 20), first_retune);
  check(stale >= 0 && reference >= 0, "records of epoch 20 on both channels");
  if (stale >= 0 && reference >= 0) begin
    $display("stale record %0d cycles after the second retune, gen %0d, %.3f ns from channel 0",
             record_log[stale].arrival_cycle - second_retune, record_log[stale].gen,
             toa_diff(stale, reference));
    check(record_log[stale].arrival_cycle > second_retune &&
          record_log[stale].gen == ((old_gen + 1) % 16) && record_log[stale].toa_valid &&
          magnitude(toa_diff(stale, reference) - SymbolNs5M) < 30.0, $sformatf(
          "the late marker leaves after the retune with gen %0d", (old_gen + 1) % 16));
  end

  wait_tb_ns(carrier[1].on_time_tb_ns(32));
  later = find_record(1, epoch_index(1, 30), second_retune);
  check(later >= 0 && record_log[later].gen == ((old_gen + 2) % 16) && record_log[later].toa_valid,
        "channel 1 relocked with the gen after that by epoch 30");
  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf("channel %0d index mismatches",
                                                                  c));
    reg_expect(chan_reg(c, ChanOutliers), 32'h0, $sformatf("channel %0d outliers", c));
    reg_expect(chan_reg(c, ChanRequestOverruns), 32'h0, $sformatf("channel %0d request overruns",
                                                                  c));
  end
  take_interrupts(status);
  collected |= status;
  check(!collected[IntRefSwitch] && !collected[IntRefLost] && !collected[IntHoldover], $sformatf(
        "reference untouched by the stale records (status 0x%08h)", collected));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == LoopTrack, $sformatf(
        "tracking channel 0 (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));
endtask

// both channels reset ten symbols into the sync word of epoch 7 at 1,000 epochs per
// second, with the loop enabled after the pair of epochs 5 and 6 has been served

task automatic case_sync_reset();
  localparam int ResetEpoch = 7;
  logic [31:0] status;
  logic [31:0] data;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  longint reset_cycle;
  longint jam_cycle;
  longint pair_cycle;
  int pair_channel;
  int pair_index;
  int markers_before_pair;
  real error_ns;

  setup_time_run(2.5e6, 2500, 100, 0.0, 1'b1, 2.0 * 3.14159265 * 1.0, 1'b0);
  monitor_records = 1'b1;
  check_record_age = 1'b0;

  wait_tb_ns(carrier[0].on_time_tb_ns(ResetEpoch - 1) + 200_000.0);
  for (int c = 0; c < NumChannels; c++) begin
    int i;
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked by epoch %0d (status 0x%0h)", c,
                                         ResetEpoch - 1, data));
    i = find_record(c, epoch_index(c, ResetEpoch - 1), 0);
    check(i >= 0 && record_log[i].crc_ok && record_log[i].toa_valid, $sformatf(
          "channel %0d marker of epoch %0d", c, ResetEpoch - 1));
  end
  take_interrupts(status);
  check(!status[IntJam], "no jam while the loop is disabled");
  reg_write(RegDpllCtrl, 32'h0000_0401);
  commit_now();

  wait_tb_ns(carrier[0].on_time_tb_ns(ResetEpoch) + 10.0 * 1.0e9 / symbol_rate);
  reg_write(RegSoftReset, 32'h3 << SoftResetChanShift);
  reset_cycle = last_write_setup_cycle;

  jam_cycle = -1;
  while (jam_cycle < 0 && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(ResetEpoch + 4)) begin
    reg_read(RegIntStatus, status);
    if (status[IntJam]) jam_cycle = cycle;
  end
  check(jam_cycle >= 0, "loop jams after the reset");

  // no record from the sync word that straddles the reset
  for (int c = 0; c < NumChannels; c++) begin
    check(find_record(c, epoch_index(c, ResetEpoch), reset_cycle) < 0, $sformatf(
          "channel %0d: no record from the sync word of epoch %0d", c, ResetEpoch));
  end

  // the first pair of consecutive markers from one channel after the reset
  pair_cycle = -1;
  pair_channel = -1;
  pair_index = -1;
  markers_before_pair = 0;
  for (int c = 0; c < NumChannels; c++) begin
    int previous;
    previous = -1;
    foreach (record_log[i]) begin
      if (record_log[i].channel == c && record_log[i].arrival_cycle > reset_cycle &&
          record_log[i].crc_ok && record_log[i].toa_valid) begin
        if (previous >= 0 && record_log[i].index == (record_log[previous].index + 1) % 1024) begin
          if (pair_cycle < 0 || record_log[i].arrival_cycle < pair_cycle) begin
            pair_cycle = record_log[i].arrival_cycle;
            pair_channel = c;
            pair_index = record_log[i].index;
          end
          break;
        end
        previous = i;
      end
    end
  end
  foreach (record_log[i]) begin
    if (record_log[i].arrival_cycle > reset_cycle && record_log[i].crc_ok &&
        record_log[i].toa_valid && (pair_cycle < 0 || record_log[i].arrival_cycle < pair_cycle))
      markers_before_pair++;
  end
  check(pair_cycle >= 0, "a channel completes a pair of markers after the reset");
  $display("first pair after the reset: channel %0d, index %0d; %0d markers before it",
           pair_channel, pair_index, markers_before_pair);
  check(markers_before_pair >= 2, $sformatf(
        "both channels give a marker before the first pair (%0d)", markers_before_pair));
  if (jam_cycle >= 0 && pair_cycle >= 0) begin
    $display("jam %0d cycles after the record that completes the pair", jam_cycle - pair_cycle);
    check(jam_cycle > pair_cycle + 1000 && jam_cycle < pair_cycle + 1100, $sformatf(
          "the jam follows the pair's second record by the update latency (%0d cycles)",
          jam_cycle - pair_cycle));
  end

  wait_cycles(2_000);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0, $sformatf("reference on channel %0d, %0b, 0 expected",
                                                 ref_channel, ref_valid));
  local_error(error_ns);
  $display("local time less master time after the jam: %.3f ns", error_ns);
  check(magnitude(error_ns) < 10_000.0, "local time within 10 us of the master after the jam");
  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanCrcErrors), 32'h0, $sformatf("channel %0d CRC errors", c));
  end
endtask

// both carriers stop for 160 epochs (8 ms, or +GAP epochs); the channels must lock again
// within five epochs of their return, the acquisition target of four plus the partial
// first epoch

task automatic case_gap_reacquire();
  int gap_epochs;
  logic [31:0] data;
  real saved[2];
  int back_epoch;
  int locked_epoch[2];
  int first_record[2];

  if (!$value$plusargs("GAP=%d", gap_epochs)) gap_epochs = 160;
  setup_time_run(5.0e6, 250, 0, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b0);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  captures_off();
  wait_tb_ns(carrier[0].on_time_tb_ns(8));
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked by epoch 8 (status 0x%0h)", c, data));
  end

  wait_tb_ns(carrier[0].on_time_tb_ns(10) + 40_000.0);
  for (int c = 0; c < NumChannels; c++) begin
    saved[c] = carrier[c].amplitude;
    carrier[c].amplitude = 0.0;
  end
  back_epoch = 10 + gap_epochs;
  wait_tb_ns(carrier[0].on_time_tb_ns(back_epoch) + 40_000.0);
  for (int c = 0; c < NumChannels; c++) carrier[c].amplitude = saved[c];

  locked_epoch = '{-1, -1};
  for (int e = back_epoch + 1; e <= back_epoch + 8; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 45_000.0);
    show_selector($sformatf("epoch %0d", e));
    for (int c = 0; c < NumChannels; c++) begin
      reg_read(chan_reg(c, ChanStatus), data);
      if (locked_epoch[c] < 0 && data[2:0] == 3'b111) locked_epoch[c] = e;
    end
  end
  for (int c = 0; c < NumChannels; c++) begin
    first_record[c] = -1;
    for (int e = back_epoch + 1; e <= back_epoch + 5 && first_record[c] < 0; e++) begin
      if (find_record(c, epoch_index(c, e), 0) >= 0) first_record[c] = e;
    end
    $display("channel %0d: locked at epoch %0d, first record from epoch %0d", c, locked_epoch[c],
             first_record[c]);
    check(locked_epoch[c] >= 0 && locked_epoch[c] <= back_epoch + 5, $sformatf(
          "channel %0d locked within five epochs of the signal's return", c));
    check(first_record[c] >= 0, $sformatf(
          "channel %0d gives a record within five epochs of the signal's return", c));
  end
endtask

// a channel's markers move by one symbol for three epochs, then for good, then back;
// the fourth outlier in a row reseeds that channel's average and the third does not

task automatic shift_carrier(input int unsigned c, input int epoch, input real shift_ns);
  wait_tb_ns(carrier[c].on_time_tb_ns(epoch) + 40_000.0);
  carrier[c].delay_ns += shift_ns;
endtask

task automatic expect_outliers(input int epoch, input int unsigned count,
                               input logic [7:0] eligible, input string what);
  logic [31:0] data;
  wait_tb_ns(carrier[0].on_time_tb_ns(epoch) + 45_000.0);
  show_selector(what);
  reg_expect(chan_reg(1, ChanOutliers), 32'(count), $sformatf("%s: channel 1 outliers", what));
  reg_expect(chan_reg(0, ChanOutliers), 32'h0, $sformatf("%s: channel 0 outliers", what));
  reg_read(RegSelEligible, data);
  check(data[7:0] == eligible, $sformatf("%s: eligible 0x%02h, 0x%02h expected", what, data[7:0],
                                         eligible));
endtask

task automatic case_reseed();
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  real before_ns;
  real after_ns;
  real buildout_ns;
  int plain[2];
  int shifted[2];

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  wait_jam_and_track(0);
  mean_error(11, 2, before_ns);
  take_interrupts(status);
  expect_outliers(12, 0, 8'h03, "epoch 12");

  // three outliers, then an agreeing marker
  shift_carrier(1, 13, SymbolNs5M);
  shift_carrier(1, 16, -SymbolNs5M);
  expect_outliers(19, 3, 8'h03, "after three outliers");

  // four in a row reseed the average, which then sits one symbol from the reference's
  shift_carrier(1, 20, SymbolNs5M);
  expect_outliers(29, 7, 8'h01, "after the reseed");
  plain[0] = find_record(0, epoch_index(0, 12), 0);
  plain[1] = find_record(1, epoch_index(1, 12), 0);
  shifted[0] = find_record(0, epoch_index(0, 27), 0);
  shifted[1] = find_record(1, epoch_index(1, 27), 0);
  check(plain[0] >= 0 && plain[1] >= 0 && shifted[0] >= 0 && shifted[1] >= 0,
        "records of epochs 12 and 27 on both channels");
  if (plain[0] >= 0 && plain[1] >= 0 && shifted[0] >= 0 && shifted[1] >= 0) begin
    real step_ns;
    step_ns = toa_diff(shifted[1], shifted[0]) - toa_diff(plain[1], plain[0]);
    $display("channel 1's ToA in epoch 27 moved %.3f ns against channel 0", step_ns);
    check(magnitude(step_ns - SymbolNs5M) < 20.0 && record_log[shifted[1]].toa_valid &&
          record_log[shifted[1]].crc_ok, $sformatf("channel 1's markers %.3f ns late", step_ns));
  end

  // back to the old delay, four more outliers and a reseed, and eligible again
  shift_carrier(1, 30, -SymbolNs5M);
  expect_outliers(39, 11, 8'h03, "after the return");

  for (int c = 0; c < NumChannels; c++) begin
    reg_expect(chan_reg(c, ChanIndexMismatches), 32'h0, $sformatf("channel %0d index mismatches",
                                                                  c));
    reg_expect(chan_reg(c, ChanCrcErrors), 32'h0, $sformatf("channel %0d CRC errors", c));
  end
  take_interrupts(status);
  check(!status[IntRefSwitch] && !status[IntRefLost] && !status[IntHoldover], $sformatf(
        "reference kept through the reseeds (status 0x%08h)", status));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == LoopTrack, $sformatf(
        "tracking channel 0 (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));
  read_buildout(buildout_ns);
  check(buildout_ns == 0.0, $sformatf("no build-out without a switch (%.5f ns)", buildout_ns));
  mean_error(40, 2, after_ns);
  $display("local time less master time %.3f ns before, %.3f ns after", before_ns, after_ns);
  check(magnitude(after_ns - before_ns) <= 2.0, $sformatf(
        "the other channel's reseeds do not move local time (%.3f ns)", after_ns - before_ns));
endtask
