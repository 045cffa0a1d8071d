// equalizer changes on the reference channel against the selector and the loop

localparam int unsigned ChanEqCtrl = 'h60;
localparam int unsigned ChanEqStatus = 'h70;
localparam int unsigned ChanEqClear = 'h74;
localparam int unsigned ChanEqPulse0 = 'h64;
localparam int unsigned ChanEqIsi0 = 'h78;
localparam logic [15:0] RegSelEqSettle = 16'h082C;
localparam int unsigned EqTapWords = 48;

// a settle threshold of 10 epochs at 2.5 MBd, five time constants of the taps at the reset
// step, against 5,000 symbols at reset, so that each wait fits the run
localparam int unsigned EqSettleSymbols = 2500;

// the echo 0.1 and 992 ns late, a whole number of bin 3 carrier cycles, so that it lies in
// phase with the direct wave and biases the ToA the most
localparam real EchoGain = 0.1;
localparam real EchoDelayNs = 992.0;

// loop natural frequency near the largest that the gain words hold at this epoch period,
// so that the bias change settles within the run
localparam real EqLoopRad = 2.0 * 3.14159265 * 20.0;

// a change reaches the selector at the channel's next boundary, and holdover follows in
// the next cycle; the rest is the polling read
localparam int unsigned HoldoverCycles = 32 + 2 + 8;

// recommended pulse constants at 2.5 MBd: q_-2 to q_3 in three words, p_1 to p_3 in two
localparam logic [31:0] EqPulseWords[3] = '{32'hF320_0341, 32'h28BE_28BE, 32'h0341_F320};
localparam logic [31:0] EqIsiWords[2] = '{32'hFCF3_00D5, 32'h0000_005A};

task automatic load_eq_constants(input int unsigned c);
  if (symbol_rate != 2.5e6) $fatal(1, "no recommended equalizer constants at %.0f Bd", symbol_rate);
  foreach (EqPulseWords[w]) reg_write(chan_reg(c, ChanEqPulse0 + 4 * w), EqPulseWords[w]);
  foreach (EqIsiWords[w]) reg_write(chan_reg(c, ChanEqIsi0 + 4 * w), EqIsiWords[w]);
endtask

function automatic longint epoch_cycles();
  return longint'(real'(period_ns_value()) / NominalNs);
endfunction

function automatic logic [15:0] tap_reg(int unsigned c, int unsigned word);
  return 16'h2800 + 16'(c) * 16'h100 + 16'(4 * word);
endfunction

task automatic read_eq(input int unsigned c, output bit settled, output int unsigned count);
  logic [31:0] data;
  reg_read(chan_reg(c, ChanEqStatus), data);
  settled = data[2];
  count = data[31:16];
endtask

// mean ToA of channel 0 less that of channel 1 over the pairs of one epoch whose records
// arrive after a cycle; channel 1 carries no echo and stays out of the selection
task automatic mean_pair_difference(input longint after, input int unsigned pairs,
                                    output real mean_ns, output int unsigned found);
  mean_ns = 0.0;
  found = 0;
  foreach (record_log[i]) begin
    if (found >= pairs) break;
    if (record_log[i].channel != 0 || record_log[i].arrival_cycle <= after ||
        !record_log[i].crc_ok || !record_log[i].toa_valid)
      continue;
    foreach (record_log[j]) begin
      if (record_log[j].channel == 1 && record_log[j].crc_ok && record_log[j].toa_valid &&
          record_log[j].index == record_log[i].index &&
          record_log[j].timecode_sec == record_log[i].timecode_sec) begin
        mean_ns += toa_diff(i, j);
        found++;
        break;
      end
    end
  end
  if (found > 0) mean_ns /= real'(found);
endtask

// holdover within a few cycles of the change that ends at change_cycle
task automatic expect_holdover(input string what, input longint change_cycle);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  longint seen;
  seen = -1;
  while (seen < 0 && cycle < change_cycle + 400) begin
    reg_read(RegIntStatus, status);
    if (status[IntHoldover]) seen = cycle;
  end
  check(seen >= 0 && seen - change_cycle <= HoldoverCycles, $sformatf(
        "%s: holdover %0d cycles after the change, at most %0d", what, seen - change_cycle,
        HoldoverCycles));
  check(status[IntRefLost], $sformatf("%s: reference loss flagged (status 0x%08h)", what, status));
  reg_write(RegIntStatus, status);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopHoldover && !ref_valid, $sformatf(
        "%s: holdover without a reference (state %0d, reference %0b)", what, loop_state, ref_valid));
endtask

// channel 0 resumed once settled, with no build-out taken and no step of local time; the
// build-out may ramp by one step at the first used marker after the resumption
task automatic expect_resume(input string what, input real buildout_ns, output longint resume_cycle);
  logic [31:0] status;
  logic [31:0] step_word;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit settled;
  int unsigned count;
  longint settled_cycle;
  longint deadline;
  int unsigned early;
  real now_ns;
  real error_ns;
  real held_ns;
  settled_cycle = -1;
  resume_cycle = -1;
  early = 0;
  held_ns = 0.0;
  deadline = cycle + 30 * epoch_cycles();
  while (resume_cycle < 0 && cycle < deadline) begin
    wait_cycles(1000);
    read_eq(0, settled, count);
    if (settled && settled_cycle < 0) settled_cycle = cycle;
    read_status(loop_state, ref_valid, ref_channel, valid);
    local_error(error_ns);
    if (loop_state == LoopTrack) resume_cycle = cycle;
    else held_ns = error_ns;
    if (loop_state != LoopTrack && !settled) check(loop_state == LoopHoldover, $sformatf(
        "%s: holdover while the channel settles (state %0d, count %0d)", what, loop_state, count));
    if (loop_state == LoopTrack && !settled) early++;
    if (cycle > settled_cycle + 4 * epoch_cycles() && settled_cycle >= 0 && resume_cycle < 0) break;
  end
  if (resume_cycle < 0) show_selector(what);
  check(early == 0, $sformatf("%s: tracking again before the equalizer settled", what));
  check(settled_cycle >= 0, $sformatf("%s: channel 0 never settled", what));
  check(resume_cycle >= 0, $sformatf("%s: no resumption within four epochs of the settle", what));
  if (resume_cycle < 0) return;
  $display("%s: settled at cycle %0d, tracking again at cycle %0d", what, settled_cycle,
           resume_cycle);
  check(ref_valid && ref_channel == 0, $sformatf("%s: resumed on channel %0d (valid %0b)", what,
                                                 ref_channel, ref_valid));
  take_interrupts(status);
  check(status[IntRefSwitch], $sformatf("%s: resumption flagged as a switch (status 0x%08h)",
                                        what, status));
  read_buildout(now_ns);
  reg_read(RegSelBuildoutStep, step_word);
  check(magnitude(now_ns - buildout_ns) <= real'(step_word) / 65536.0 + 1.0e-6, $sformatf(
        "%s: build-out %.5f ns at the resumption, %.5f ns before", what, now_ns, buildout_ns));
  $display("%s: local time less master time %.3f ns at the resumption, %.3f ns at the last read in holdover",
           what, error_ns, held_ns);
  check(magnitude(error_ns - held_ns) <= 1.0, $sformatf(
        "%s: local time stepped %.3f ns at the resumption", what, error_ns - held_ns));
endtask

task automatic show_frequency();
  logic [31:0] low;
  logic [31:0] high;
  logic signed [FreqW-1:0] freq;
  reg_read(RegDpllFreqLo, low);
  reg_read(RegDpllFreqHi, high);
  freq = {high[FreqW-33:0], low};
  $display("  frequency word %0d, %.4f ppm", freq, real'(freq) / (NominalNs * (2.0 ** NsFracW)) * 1.0e6);
endtask

// the tracking error against the step response of the critically damped loop
task automatic follow_step(input longint resume_cycle, input real from_ns, input real step_ns,
                           input real to_time_constants);
  real t;
  real expected;
  real error_ns;
  real worst;
  int unsigned samples;
  worst = 0.0;
  samples = 0;
  for (real x = 0.5; x <= to_time_constants; x += 0.5) begin
    longint target;
    target = resume_cycle + longint'(x / EqLoopRad * 1.0e9 / NominalNs);
    if (target > cycle) wait_cycles(target - cycle);
    local_error(error_ns);
    t = real'(cycle - resume_cycle) * NominalNs * 1.0e-9 * EqLoopRad;
    expected = from_ns + step_ns * (1.0 - (1.0 - t) * $exp(-t));
    if (magnitude(error_ns - expected) > worst) worst = magnitude(error_ns - expected);
    samples++;
    $display("%.1f time constants: local time less master time %.3f ns, %.3f ns expected", t,
             error_ns, expected);
    show_selector("  selector");
    show_frequency();
  end
  check(worst <= 0.25 * magnitude(step_ns) + 0.5, $sformatf(
        "local time within %.3f ns of the loop's step response over %0d reads, %.3f ns allowed",
        worst, samples, 0.25 * magnitude(step_ns) + 0.5));
endtask

// with follow clear the loop is not waited for after the switch-on, so the clear, the stop
// and the restore come within 40 epochs of it
task automatic case_eq_reference(input bit follow);
  logic [31:0] taps[EqTapWords];
  logic [31:0] status;
  logic err;
  real buildout_ns;
  real biased_ns;
  real held_ns;
  real equalized_ns;
  real error_ns;
  real biased_pair_ns;
  real equalized_pair_ns;
  real bias_ns;
  int unsigned pairs;
  longint change_cycle;
  longint resume_cycle;
  longint mark_cycle;

  carrier[0].echo_gain = EchoGain;
  carrier[0].echo_delay_ns = EchoDelayNs;
  setup_time_run(2.5e6, 250, 9_994, 1.0, 1'b0, EqLoopRad, 1'b1);
  reg_write(RegSelRefEnable, 32'h1);
  reg_write(RegSelEqSettle, 32'(EqSettleSymbols));
  load_eq_constants(0);
  commit_now();
  monitor_records = 1'b1;
  check_record_age = 1'b0;

  wait_jam_and_track(0);
  wait_tb_ns(carrier[0].on_time_tb_ns(30));
  mark_cycle = cycle;
  mean_error(31, 4, biased_ns);

  // the loop holds still for a time constant before any change, within the wander that
  // single-epoch ToAs give at this bandwidth
  wait_cycles(longint'(1.0e9 / EqLoopRad / NominalNs));
  mean_error(epoch_now(0) + 1, 4, error_ns);
  show_frequency();
  check(magnitude(error_ns - biased_ns) <= 2.0, $sformatf(
        "loop steady before the change: %.3f ns, %.3f ns a time constant earlier", error_ns,
        biased_ns));
  biased_ns = error_ns;
  mean_pair_difference(mark_cycle, 4, biased_pair_ns, pairs);
  check(pairs == 4, $sformatf("%0d record pairs before the change, 4 wanted", pairs));
  read_buildout(buildout_ns);
  $display("echo on channel 0: local time less master time %.3f ns, ToA less channel 1's %.3f ns",
           biased_ns, biased_pair_ns);

  // the equalizer on and adapting for the reference
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqCtrl), 32'h0000_0A03);
  commit_now();
  change_cycle = cycle;
  expect_holdover("equalizer on", change_cycle);
  local_error(held_ns);
  expect_resume("equalizer on", buildout_ns, resume_cycle);
  if (resume_cycle < 0) return;

  // the bias that the equalizer removes, from the channel pair, sets the step the loop follows
  mark_cycle = cycle;
  wait_cycles(5 * epoch_cycles());
  mean_pair_difference(mark_cycle, 4, equalized_pair_ns, pairs);
  bias_ns = biased_pair_ns - equalized_pair_ns;
  $display("ToA less channel 1's %.3f ns once equalized, bias %.3f ns", equalized_pair_ns, bias_ns);
  check(pairs == 4 && magnitude(bias_ns) >= 2.0, $sformatf(
        "equalizer removes a bias of %.3f ns from %0d pairs, at least 2 ns expected", bias_ns,
        pairs));
  if (follow) begin
    follow_step(resume_cycle, held_ns, bias_ns, 5.0);
    mean_error(epoch_now(0) + 1, 4, equalized_ns);
    check(magnitude(equalized_ns - biased_ns - bias_ns) <= 1.0 + 0.05 * magnitude(bias_ns),
          $sformatf("local time moved %.3f ns, the bias removed is %.3f ns",
                    equalized_ns - biased_ns, bias_ns));
  end

  // a clear of the adapting reference
  read_buildout(buildout_ns);
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqClear), 32'h1);
  change_cycle = cycle;
  expect_holdover("clear", change_cycle);
  expect_resume("clear", buildout_ns, resume_cycle);
  if (resume_cycle < 0) return;
  if (follow) begin
    mean_error(epoch_now(0) + 2, 4, error_ns);
    check(magnitude(error_ns - equalized_ns) <= 1.5, $sformatf(
          "local time %.3f ns after the clear, %.3f ns before it", error_ns, equalized_ns));
  end

  // adaptation stopped, then the same taps restored over the bus
  read_buildout(buildout_ns);
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqCtrl), 32'h0000_0A01);
  commit_now();
  change_cycle = cycle;
  expect_holdover("adapt off", change_cycle);
  expect_resume("adapt off", buildout_ns, resume_cycle);
  if (resume_cycle < 0) return;
  for (int w = 0; w < EqTapWords; w++) reg_read(tap_reg(0, w), taps[w]);

  // the first write drops the reference, the others keep the wait
  read_buildout(buildout_ns);
  take_interrupts(status);
  for (int w = 0; w < EqTapWords; w++) begin
    u_apb.write_err(tap_reg(0, w), taps[w], 4'hF, err);
    check(!err, $sformatf("tap word %0d restored with adapt off without PSLVERR", w));
    if (w == 0) begin
      change_cycle = cycle;
      expect_holdover("restore", change_cycle);
    end
  end
  expect_resume("restore", buildout_ns, resume_cycle);
  if (resume_cycle < 0) return;
  if (follow) begin
    mean_error(epoch_now(0) + 2, 4, error_ns);
    check(magnitude(error_ns - equalized_ns) <= 1.5, $sformatf(
          "local time %.3f ns after the restore, %.3f ns before the clear", error_ns,
          equalized_ns));
  end
  for (int w = 0; w < EqTapWords; w++) begin
    logic [31:0] value;
    reg_read(tap_reg(0, w), value);
    check(value == taps[w], $sformatf("tap word %0d reads 0x%08h, restored 0x%08h", w, value,
                                      taps[w]));
  end
endtask

task automatic run_sys_eq_case(input string name, output bit known);
  known = 1'b1;
  case (name)
    "eq_reference": case_eq_reference(1'b1);
    "eq_restore": case_eq_reference(1'b0);
    default: known = 1'b0;
  endcase
endtask
