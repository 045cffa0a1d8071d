// equalizer changes on the reference channel against the selector and the loop

localparam int unsigned ChanEqCtrl = 'h60;
localparam int unsigned ChanEqSearch = 'h64;
localparam int unsigned ChanEqStatus = 'h70;
localparam int unsigned ChanEqClear = 'h74;
localparam logic [15:0] RegSelEqSettle = 16'h082C;
localparam logic [31:0] EqCtrlReset = 32'h0007_DC00;
localparam logic [31:0] EqOnAdapt = EqCtrlReset | 32'h3;
localparam logic [31:0] EqOnly = EqCtrlReset | 32'h1;
localparam int unsigned EqEstWords = 5;
localparam int unsigned EqTableWords = 512;
localparam int unsigned EqEchoTracking = 2;
localparam int unsigned EqSearchWindowSymbols = 32 * 32;
localparam int unsigned EqBlockSymbols = 32;

// the settle threshold at its reset value, 20 epochs at 2.5 MBd
localparam int unsigned EqSettleSymbols = 5000;

// the echo 0.1 and 992 ns late, a whole number of bin 3 carrier cycles, so that it lies in
// phase with the direct wave and biases the ToA the most; 2.48 symbols at 2.5 MBd
localparam real EchoGain = 0.1;
localparam real EchoDelayNs = 992.0;

// loop natural frequency near the largest that the gain words hold at this epoch period,
// so that the bias change settles within the run
localparam real EqLoopRad = 2.0 * 3.14159265 * 20.0;

// a change reaches the selector at the channel's next token boundary, and holdover follows
// in the next cycle; the rest is the polling read
localparam int unsigned HoldoverCycles = 32 + 2 + 8;

function automatic longint epoch_cycles();
  return longint'(real'(period_ns_value()) / NominalNs);
endfunction

function automatic real symbol_cycles();
  return 1.0e9 / symbol_rate / NominalNs;
endfunction

function automatic logic [15:0] est_reg(int unsigned c, int unsigned word);
  return 16'h2800 + 16'(c) * 16'h100 + 16'(4 * word);
endfunction

function automatic logic [15:0] table_reg(int unsigned c, int unsigned word);
  return 16'h8000 + 16'(c) * 16'h800 + 16'(4 * word);
endfunction

// the recommended pulse table of the rate, written while the equalizer is off
task automatic load_eq_table(input int unsigned c);
  logic [31:0] words[EqTableWords];
  cbm_eq_model_pkg::recommended_table(symbol_rate, 0.25, words);
  for (int w = 0; w < EqTableWords; w++) reg_write(table_reg(c, w), words[w]);
endtask

task automatic read_eq(input int unsigned c, output bit settled, output int unsigned count,
                       output int unsigned echo);
  logic [31:0] data;
  reg_read(chan_reg(c, ChanEqStatus), data);
  settled = data[2];
  echo = data[5:4];
  count = data[31:16];
endtask

task automatic show_estimate(input string what);
  logic [31:0] words[EqEstWords];
  for (int w = 0; w < EqEstWords; w++) reg_read(est_reg(0, w), words[w]);
  $display("%s: gain %.4f, %.4f j LSB, delay %.4f symbols, amplitude %.2f LSB, echo %0d",
           what, real'($signed(words[0])) / 1024.0, real'($signed(words[1])) / 1024.0,
           real'(words[2]) / 65536.0, real'($signed(words[3])) / 1024.0, words[4][1:0]);
endtask

// every receive record with the equalizer bits of its third beat
typedef struct {
  int unsigned channel;
  int unsigned index;
  bit on;
  bit adapt;
  bit settled;
  int unsigned echo;
  bit toa_valid;
  longint arrival_cycle;
} eq_record_t;

eq_record_t eq_record_log[$];
int unsigned eq_records_seen = 0;

always @(posedge clk) begin
  if (u_sink.record_count > eq_records_seen && u_sink.records.size() > 0) begin
    logic [RecordBeats*AxisDataW-1:0] bits;
    eq_record_t entry;
    eq_records_seen = u_sink.record_count;
    bits = u_sink.records[$];
    if (bits[3*AxisDataW-1-:2] == 2'd0) begin
      entry.channel = bits[2:0];
      entry.index = bits[79:70];
      entry.on = bits[2*AxisDataW+16];
      entry.adapt = bits[2*AxisDataW+17];
      entry.settled = bits[2*AxisDataW+18];
      entry.echo = bits[2*AxisDataW+19+:2];
      entry.toa_valid = bits[AxisDataW+126];
      entry.arrival_cycle = cycle;
      eq_record_log.push_back(entry);
    end
  end
end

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

// holdover within a number of cycles of the change that ends at change_cycle
task automatic expect_holdover(input string what, input longint change_cycle,
                               input longint limit_cycles);
  logic [31:0] status;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  longint seen;
  seen = -1;
  while (seen < 0 && cycle < change_cycle + limit_cycles + 400) begin
    reg_read(RegIntStatus, status);
    if (status[IntHoldover]) seen = cycle;
  end
  check(seen >= 0 && seen - change_cycle <= limit_cycles, $sformatf(
        "%s: holdover %0d cycles after the change, at most %0d", what, seen - change_cycle,
        limit_cycles));
  check(status[IntRefLost], $sformatf("%s: reference loss flagged (status 0x%08h)", what, status));
  reg_write(RegIntStatus, status);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopHoldover && !ref_valid, $sformatf(
        "%s: holdover without a reference (state %0d, reference %0b)", what, loop_state, ref_valid));
endtask

// channel 0 resumed once settled, with no build-out taken and no step of local time; the
// build-out may ramp by one step at the first used marker after the resumption
task automatic expect_resume(input string what, input real buildout_ns, input bit searches,
                             output longint resume_cycle);
  logic [31:0] status;
  logic [31:0] step_word;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit settled;
  int unsigned count;
  int unsigned echo;
  longint settled_cycle;
  longint deadline;
  int unsigned early;
  real error_ns;
  real held_ns;
  real now_ns;
  settled_cycle = -1;
  resume_cycle = -1;
  early = 0;
  held_ns = 0.0;
  deadline = cycle + longint'(real'(EqSettleSymbols + (searches ? 4 : 0) * EqSearchWindowSymbols) *
                              symbol_cycles()) + 6 * epoch_cycles();
  while (resume_cycle < 0 && cycle < deadline) begin
    wait_cycles(1000);
    read_eq(0, settled, count, echo);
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
  $display("%s: settled at cycle %0d, tracking again at cycle %0d, echo state %0d", what,
           settled_cycle, resume_cycle, echo);
  if (searches) check(echo == EqEchoTracking, $sformatf(
      "%s: the search found the echo and tracks it (echo state %0d)", what, echo));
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
    show_frequency();
  end
  $display("local time at most %.3f ns from the step response", worst);
  check(worst <= 0.25 * magnitude(step_ns) + 0.5, $sformatf(
        "local time within %.3f ns of the loop's step response over %0d reads, %.3f ns allowed",
        worst, samples, 0.25 * magnitude(step_ns) + 0.5));
endtask

// receiver and loop with the echo on channel 0, its table loaded, tracking after the jam
task automatic eq_setup();
  carrier[0].echo_gain = EchoGain;
  carrier[0].echo_delay_ns = EchoDelayNs;
  setup_time_run(2.5e6, 250, 9_994, 1.0, 1'b0, EqLoopRad, 1'b1);
  reg_write(RegSelRefEnable, 32'h1);
  reg_write(RegSelEqSettle, 32'(EqSettleSymbols));
  load_eq_table(0);
  commit_now();
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  wait_jam_and_track(0);
endtask

// with follow clear the loop is not waited for after the switch-on, so the clear, the stop
// and the restore come as soon as each previous change has resumed
task automatic case_eq_reference(input bit follow);
  logic [31:0] estimate[EqEstWords];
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

  eq_setup();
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
  reg_write(chan_reg(0, ChanEqCtrl), EqOnAdapt);
  commit_now();
  change_cycle = cycle;
  expect_holdover("equalizer on", change_cycle, HoldoverCycles);
  local_error(held_ns);
  expect_resume("equalizer on", buildout_ns, 1'b1, resume_cycle);
  if (resume_cycle < 0) return;
  show_estimate("equalizer on");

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
    $display("local time less master time %.3f ns after five time constants, %.3f ns before the switch-on",
             equalized_ns, biased_ns);
    check(magnitude(equalized_ns - biased_ns - bias_ns) <= 1.0 + 0.05 * magnitude(bias_ns),
          $sformatf("local time moved %.3f ns, the bias removed is %.3f ns",
                    equalized_ns - biased_ns, bias_ns));
  end

  // a clear of the adapting reference, which searches again
  read_buildout(buildout_ns);
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqClear), 32'h1);
  change_cycle = cycle;
  expect_holdover("clear", change_cycle, HoldoverCycles);
  expect_resume("clear", buildout_ns, 1'b1, resume_cycle);
  if (resume_cycle < 0) return;
  show_estimate("after the clear");
  if (follow) begin
    mean_error(epoch_now(0) + 2, 4, error_ns);
    check(magnitude(error_ns - equalized_ns) <= 1.5, $sformatf(
          "local time %.3f ns after the clear, %.3f ns before it", error_ns, equalized_ns));
  end

  // adaptation stopped, which takes effect at the next block boundary
  read_buildout(buildout_ns);
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqCtrl), EqOnly);
  commit_now();
  change_cycle = cycle;
  expect_holdover("adapt off", change_cycle,
                  longint'(real'(2 * EqBlockSymbols) * symbol_cycles()) + HoldoverCycles);
  expect_resume("adapt off", buildout_ns, 1'b0, resume_cycle);
  if (resume_cycle < 0) return;
  for (int w = 0; w < EqEstWords; w++) reg_read(est_reg(0, w), estimate[w]);

  // the same estimate written back; the first write drops the reference
  read_buildout(buildout_ns);
  take_interrupts(status);
  for (int w = 0; w < EqEstWords; w++) begin
    u_apb.write_err(est_reg(0, w), estimate[w], 4'hF, err);
    check(!err, $sformatf("estimate word %0d restored with adapt off without PSLVERR", w));
    if (w == 0) begin
      change_cycle = cycle;
      expect_holdover("restore", change_cycle, HoldoverCycles);
    end
  end
  expect_resume("restore", buildout_ns, 1'b0, resume_cycle);
  if (resume_cycle < 0) return;
  if (follow) begin
    mean_error(epoch_now(0) + 2, 4, error_ns);
    check(magnitude(error_ns - equalized_ns) <= 1.5, $sformatf(
          "local time %.3f ns after the restore, %.3f ns before the clear", error_ns,
          equalized_ns));
  end
  for (int w = 0; w < EqEstWords; w++) begin
    logic [31:0] value;
    reg_read(est_reg(0, w), value);
    check(value == estimate[w], $sformatf("estimate word %0d reads 0x%08h, restored 0x%08h", w,
                                          value, estimate[w]));
  end

  // a write while adapting is refused and leaves the estimate
  reg_write(chan_reg(0, ChanEqCtrl), EqOnAdapt);
  commit_now();
  wait_cycles(100);
  u_apb.write_err(est_reg(0, 2), 32'h0000_8000, 4'hF, err);
  check(err, "estimate write while adapting ends with PSLVERR");
endtask

function automatic int last_record_of(int unsigned channel);
  for (int i = eq_record_log.size() - 1; i >= 0; i--)
    if (eq_record_log[i].channel == channel) return i;
  return -1;
endfunction

function automatic int first_record_after(int unsigned channel, longint after);
  foreach (eq_record_log[i])
    if (eq_record_log[i].channel == channel && eq_record_log[i].arrival_cycle > after) return i;
  return -1;
endfunction

task automatic read_integrator_word(output longint value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(RegDpllIntegLo, low);
  reg_read(RegDpllIntegHi, high);
  value = longint'({high, low});
endtask

// Channel 1's frames run 20 us ahead of channel 0's, and channel 0's equalizer settles just
// before channel 1's record of an epoch. The ranking after that record resumes channel 0, so
// channel 0's record of the same epoch, whose sync came before the settle, is the first to
// reach the loop after the resumption. Its marker must not steer the loop, the next one must.
task automatic case_eq_marker();
  localparam int unsigned Threshold = 1000;
  localparam real LeadNs = 20_000.0;
  localparam real SettleBeforeNs = 4_000.0;
  logic [31:0] status;
  longint integ_resumed;
  longint integ_between;
  longint integ_after;
  longint arrival0;
  longint arrival1;
  longint change_at;
  longint settled_seen;
  int last0;
  int last1;
  int straddle;
  int next;
  bit settled;
  bit resumed_early;
  int unsigned count;
  int unsigned echo;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;

  carrier[1].master_offset_ns = LeadNs;
  eq_setup();
  reg_write(RegSelEqSettle, 32'(Threshold));
  commit_now();
  wait_tb_ns(carrier[0].on_time_tb_ns(14));

  // record arrivals repeat with the epoch period
  last0 = last_record_of(0);
  last1 = last_record_of(1);
  check(last0 >= 0 && last1 >= 0, "records of both channels before the change");
  if (last0 < 0 || last1 < 0) return;
  arrival0 = eq_record_log[last0].arrival_cycle + 8 * epoch_cycles();
  arrival1 = eq_record_log[last1].arrival_cycle + 8 * epoch_cycles();
  if (arrival1 > arrival0) arrival1 -= epoch_cycles();
  change_at = arrival1 - longint'(SettleBeforeNs / NominalNs) -
      longint'(real'(Threshold) * symbol_cycles());
  $display("records of epoch %0d due at cycles %0d (channel 1) and %0d (channel 0), the change at %0d",
           eq_record_log[last0].index + 8, arrival1, arrival0, change_at);
  check(arrival0 - arrival1 > longint'(0.5 * LeadNs / NominalNs), $sformatf(
        "channel 1's record comes %0d cycles before channel 0's", arrival0 - arrival1));
  wait_cycles(change_at - cycle);

  // ON without ADAPT, so the count runs from the commit without a track start
  take_interrupts(status);
  reg_write(chan_reg(0, ChanEqCtrl), EqOnly);
  commit_now();
  expect_holdover("equalizer on without adapt", cycle, HoldoverCycles);

  // the settle before channel 1's record, and the resumption at its ranking
  settled_seen = -1;
  while (cycle < arrival1 - 200) begin
    read_eq(0, settled, count, echo);
    if (settled && settled_seen < 0) settled_seen = cycle;
    wait_cycles(100);
  end
  check(settled_seen >= 0, $sformatf("channel 0 settled before channel 1's record at cycle %0d",
                                     arrival1));
  wait_cycles(arrival1 + 300 - cycle);
  read_status(loop_state, ref_valid, ref_channel, valid);
  resumed_early = ref_valid && ref_channel == 0;
  check(resumed_early, $sformatf(
        "channel 0 resumed at channel 1's record, before its own (reference %0b on %0d)",
        ref_valid, ref_channel));
  read_integrator_word(integ_resumed);

  // after the release of channel 0's next record, and after that of the one that follows
  straddle = -1;
  while (straddle < 0 && cycle < arrival0 + epoch_cycles() / 2) begin
    straddle = first_record_after(0, arrival1);
    @(posedge clk);
  end
  check(straddle >= 0, "channel 0's record after channel 1's arrives");
  if (straddle < 0) return;
  wait_cycles(eq_record_log[straddle].arrival_cycle + 1024 + 500 - cycle);
  read_integrator_word(integ_between);
  next = -1;
  while (next < 0 && cycle < eq_record_log[straddle].arrival_cycle + 3 * epoch_cycles() / 2) begin
    next = first_record_after(0, eq_record_log[straddle].arrival_cycle);
    @(posedge clk);
  end
  check(next >= 0, "channel 0's following record arrives");
  if (next < 0) return;
  wait_cycles(eq_record_log[next].arrival_cycle + 1024 + 500 - cycle);
  read_integrator_word(integ_after);

  check(first_record_after(0, settled_seen) == straddle,
        "no record of channel 0 between the settle and channel 1's record");
  $display("settled by cycle %0d; record %0d at cycle %0d says on %0b settled %0b; record %0d at cycle %0d says on %0b settled %0b",
           settled_seen, eq_record_log[straddle].index, eq_record_log[straddle].arrival_cycle,
           eq_record_log[straddle].on, eq_record_log[straddle].settled, eq_record_log[next].index,
           eq_record_log[next].arrival_cycle, eq_record_log[next].on, eq_record_log[next].settled);
  check(eq_record_log[straddle].toa_valid && eq_record_log[straddle].on &&
        !eq_record_log[straddle].settled, $sformatf(
        "channel 0's first record after the settle carries a marker detected before it (index %0d)",
        eq_record_log[straddle].index));
  check(eq_record_log[straddle].arrival_cycle > arrival1 &&
        eq_record_log[straddle].arrival_cycle < arrival1 + epoch_cycles() / 2, $sformatf(
        "that record arrives after channel 1's, at cycle %0d", eq_record_log[straddle].arrival_cycle));
  check(eq_record_log[next].toa_valid && eq_record_log[next].settled, $sformatf(
        "the record after it carries a settled marker (index %0d)", eq_record_log[next].index));
  $display("integrator %0d at the resumption, %0d after the unsettled marker, %0d after the settled one",
           integ_resumed, integ_between, integ_after);
  check(integ_between == integ_resumed,
        "the marker detected before the settle does not steer the loop after the resumption");
  check(integ_after != integ_between, "the first settled marker steers the loop");
  read_eq(0, settled, count, echo);
  check(settled, "channel 0 still settled at the end");
endtask

task automatic run_sys_eq_case(input string name, output bit known);
  known = 1'b1;
  case (name)
    "eq_reference": case_eq_reference(1'b1);
    "eq_restore": case_eq_reference(1'b0);
    "eq_marker": case_eq_marker();
    default: known = 1'b0;
  endcase
endtask
