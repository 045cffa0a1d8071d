localparam longint UpdateLatency = 1024;
localparam longint FreqLatency = 64;
localparam longint IntegMax = 64'sh7FFF_FFFF_FFFF_FFFF;
localparam longint FreqMax = (64'sd1 <<< (FreqW - 1)) - 1;

// receive records with the cycle in which the epoch unit issued them
typedef struct {
  int unsigned channel;
  bit marker;
  bit locked;
  longint unsigned timecode_sec;
  int unsigned index;
  longint unsigned toa_sec;
  longint toa_ns;
  longint toa_frac;
  longint issued;
  longint arrived;
} issued_record_t;

issued_record_t issued_records[$];
logic [RecordBeats*AxisDataW-1:0] stream_bits = '0;
int unsigned stream_beat = 0;
longint stream_issued = -1;
bit stream_busy = 1'b0;

function automatic issued_record_t issued_of(logic [RecordBeats*AxisDataW-1:0] bits,
                                             longint issued, longint arrived);
  issued_record_t record;
  logic [AxisDataW-1:0] head;
  logic [AxisDataW-1:0] tail;
  head = bits[AxisDataW-1:0];
  tail = bits[2*AxisDataW-1:AxisDataW];
  record.channel = head[2:0];
  record.marker = head[7] && tail[126];
  record.locked = head[12:10] == 3'b111;
  record.timecode_sec = head[127:80];
  record.index = head[79:70];
  record.toa_sec = tail[93:46];
  record.toa_ns = longint'(tail[45:16]);
  record.toa_frac = longint'(tail[15:0]);
  record.issued = issued;
  record.arrived = arrived;
  return record;
endfunction

// A record issued in cycle t offers its first beat in t + 1 when the stream is idle, so the
// issue cycle is known only for a record whose first beat follows an idle cycle and is taken
// at once. The cases that use it keep the sink always ready.
always @(posedge clk) begin
  if (!check_rst_n || !outputs_known) begin
    stream_beat = 0;
  end else if (rec_tvalid === 1'b1 && rec_tready === 1'b1) begin
    if (stream_beat == 0) stream_issued = stream_busy ? -1 : cycle - 1;
    if (stream_beat < RecordBeats) stream_bits[stream_beat*AxisDataW+:AxisDataW] = rec_tdata;
    stream_beat++;
    if (rec_tlast === 1'b1) begin
      if (stream_beat == RecordBeats && stream_bits[RecordBeats*AxisDataW-1-:2] == 2'd0)
        issued_records.push_back(issued_of(stream_bits, stream_issued, cycle));
      stream_beat = 0;
    end
  end
  stream_busy = outputs_known && rec_tvalid === 1'b1;
end

task automatic wait_until_cycle(input longint target);
  while (cycle < target) @(posedge clk);
endtask

// the first record of a channel that arrives after a cycle, -1 if none by the limit
task automatic next_record_of(input int unsigned channel, input longint after,
                              input longint limit, output int found);
  found = -1;
  while (found < 0 && cycle < limit) begin
    for (int i = issued_records.size() - 1; i >= 0; i--) begin
      if (issued_records[i].arrived <= after) break;
      if (issued_records[i].channel == channel) found = i;
    end
    if (found < 0) @(posedge clk);
  end
endtask

// loop words over APB

logic [31:0] loop_kp_word;
logic [31:0] loop_ki_word;
logic signed [39:0] last_error = '0;

task automatic read_loop_gains();
  reg_read(RegDpllKp, loop_kp_word);
  reg_read(RegDpllKi, loop_ki_word);
endtask

task automatic read_integ_word(output logic signed [63:0] value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(RegDpllIntegLo, low);
  reg_read(RegDpllIntegHi, high);
  value = {high, low};
endtask

task automatic read_freq_word(output logic signed [39:0] value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(RegDpllFreqLo, low);
  reg_read(RegDpllFreqHi, high);
  value = {high[7:0], low};
endtask

task automatic read_buildout_word(output logic signed [39:0] value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(RegSelBuildoutLo, low);
  reg_read(RegSelBuildoutHi, high);
  value = {high[7:0], low};
endtask

// loop equations

function automatic logic signed [127:0] gain_term(logic signed [39:0] error, logic [31:0] word);
  logic signed [127:0] product;
  product = error;
  product = product * $signed({1'b0, word[23:0]}) * 128'sd4096;
  return product >>> word[29:24];
endfunction

function automatic logic signed [127:0] clamp_wide(logic signed [127:0] value, longint limit);
  logic signed [127:0] high;
  logic signed [127:0] low;
  high = limit;
  low = -high - 1;
  if (value > high) return high;
  if (value < low) return low;
  return value;
endfunction

function automatic void loop_apply(input logic signed [39:0] error,
                                   inout logic signed [63:0] integ,
                                   output logic signed [39:0] freq);
  logic signed [127:0] wide;
  wide = integ;
  integ = 64'(clamp_wide(wide - gain_term(error, loop_ki_word), IntegMax));
  wide = integ;
  freq = 40'(clamp_wide((wide - gain_term(error, loop_kp_word)) >>> 24, FreqMax));
endfunction

function automatic longint floor_div(longint value, longint divisor);
  if (value >= 0) return value / divisor;
  return -((-value + divisor - 1) / divisor);
endfunction

// phase of a marker after the jam, 2^-16 ns: the ToA less the master time of the epoch that
// matches the index and lies nearest the ToA
function automatic bit marker_phase(issued_record_t record, longint period,
                                    output logic signed [39:0] phase);
  longint offset_ns;
  longint n;
  logic signed [127:0] wide;
  offset_ns = (longint'(record.toa_sec) - longint'(record.timecode_sec)) * 1_000_000_000 +
      record.toa_ns;
  n = floor_div(offset_ns + period / 2, period);
  wide = (offset_ns - n * period) * 65536 + record.toa_frac;
  phase = 40'(clamp_wide(wide, (64'sd1 <<< 39) - 1));
  return n >= 0 && n % 1024 == longint'(record.index);
endfunction

// the next marker of a channel, its update taken as the loop equations give it with
// e = p - b, and the frequency word changed at the record + 1,088 cycles
task automatic expect_update(input int unsigned channel, input string what, output bit updated);
  int i;
  issued_record_t record;
  logic signed [63:0] integ_before;
  logic signed [63:0] integ_after;
  logic signed [63:0] integ_model;
  logic signed [39:0] freq_after;
  logic signed [39:0] freq_model;
  logic signed [39:0] buildout;
  logic signed [39:0] phase;
  logic signed [39:0] error;
  bit known;

  updated = 1'b0;
  next_record_of(channel, cycle, cycle + 3 * longint'(period_ns_value()), i);
  check(i >= 0, $sformatf("%s: record of channel %0d", what, channel));
  if (i < 0) return;
  record = issued_records[i];
  check(record.marker && record.locked && record.issued >= 0, $sformatf(
        "%s: marker of channel %0d with a known issue cycle", what, channel));
  wait_until_cycle(record.issued + 100);
  read_integ_word(integ_before);
  read_buildout_word(buildout);
  known = marker_phase(record, longint'(period_ns_value()), phase);
  check(known, $sformatf("%s: index %0d of the marker matches its ToA", what, record.index));
  error = phase - buildout;
  wait_until_cycle(record.issued + UpdateLatency + FreqLatency + 40);
  read_freq_word(freq_after);
  read_integ_word(integ_after);
  integ_model = integ_before;
  loop_apply(error, integ_model, freq_model);
  updated = integ_after != integ_before;
  check(integ_after == integ_model && freq_after == freq_model, $sformatf(
        "%s: marker of index %0d (e %0d): integrator 0x%016h, frequency word 0x%010h, expected 0x%016h, 0x%010h",
        what, record.index, error, integ_after, freq_after, integ_model, freq_model));
  last_error = error;
endtask

// frequency word read back to back until a cycle; a read returns the word of its setup cycle

typedef struct {
  longint old_read;
  longint new_read;
  logic signed [39:0] word;
} freq_change_t;

task automatic watch_freq(input longint stop_cycle, output freq_change_t changes[$]);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] last_low;
  longint last_setup;
  changes.delete();
  reg_read(RegDpllFreqLo, last_low);
  last_setup = cycle - 1;
  while (cycle < stop_cycle) begin
    reg_read(RegDpllFreqLo, low);
    if (low != last_low) begin
      freq_change_t change;
      change.old_read = last_setup;
      change.new_read = cycle - 1;
      reg_read(RegDpllFreqHi, high);
      change.word = {high[7:0], low};
      changes.push_back(change);
      last_setup = change.new_read;
    end else begin
      last_setup = cycle - 1;
    end
    last_low = low;
  end
endtask

// A record's update reaches freq_o at its record + 1,088 cycles. The register read adds its
// own path, so the change is looked for in that cycle and the two after it.
function automatic bit change_for(freq_change_t change, longint issued);
  longint due;
  due = issued + UpdateLatency + FreqLatency;
  return change.new_read >= due && change.old_read <= due + 1;
endfunction

// the loop disabled for two epochs after its jam and enabled again keeps the jam, so the next
// markers are applied at once with the acquisition gains; one channel at 5 MBd and 250-symbol
// epochs, where only a start-of-second marker could jam again

task automatic case_loop_reenable();
  logic [31:0] jams;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] collected;
  logic signed [63:0] idle_integ;
  logic signed [63:0] integ;
  logic signed [39:0] freq;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit updated;
  int unsigned applied;
  int i;
  real before_ns;
  real after_ns;

  setup_time_run(5.0e6, 250, 19_994, 1.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  carrier[1].amplitude = 0.0;
  reg_write(chan_reg(1, ChanCtrl), 32'h0);

  // every acquisition step at twice the tracking gains, with a dwell longer than the run
  read_loop_gains();
  for (int step = 0; step < 4; step++) begin
    reg_write(dpll_acq_reg(step, 'h0), loop_kp_word - (32'h1 << 24));
    reg_write(dpll_acq_reg(step, 'h4), loop_ki_word - (32'h1 << 24));
    reg_write(dpll_acq_reg(step, 'h8), 32'd1000);
  end
  commit_now();
  loop_kp_word -= 32'h1 << 24;
  loop_ki_word -= 32'h1 << 24;

  wait_tb_ns(carrier[0].on_time_tb_ns(6) + 100_000.0);
  take_interrupts(status);
  check(status[IntJam], $sformatf("loop jammed at the start-of-second epoch (status 0x%08h)",
                                  status));
  captures_off();
  wait_tb_ns(carrier[0].on_time_tb_ns(10));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == LoopAcquire, $sformatf(
        "acquiring on channel 0 (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));
  reg_read(RegNcoJamCount, jams);
  check(jams[7:0] == 8'd2, $sformatf("jam count %0d after the load and the jam, 2 expected",
                                     jams[7:0]));
  for (int k = 0; k < 2; k++) expect_update(0, "acquiring", updated);
  local_error(before_ns);

  // disabled for two epochs
  take_interrupts(status);
  collected = '0;
  reg_write(RegDpllCtrl, 32'h0000_0400);
  commit_now();
  wait_cycles(20);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopIdle && ref_valid && ref_channel == 0, $sformatf(
        "disabled: state %0d, reference %0b on %0d", loop_state, ref_valid, ref_channel));
  read_integ_word(idle_integ);
  for (int k = 0; k < 2; k++) begin
    next_record_of(0, cycle, cycle + 3 * longint'(period_ns_value()), i);
    check(i >= 0, "record of channel 0 while disabled");
    if (i >= 0) wait_until_cycle(issued_records[i].issued + UpdateLatency + FreqLatency + 40);
    read_integ_word(integ);
    read_freq_word(freq);
    check(integ == idle_integ && freq == 40'(idle_integ >>> 24), $sformatf(
          "disabled: integrator 0x%016h and frequency word 0x%010h hold at 0x%016h",
          integ, freq, idle_integ));
  end

  // enabled again
  reg_write(RegDpllCtrl, 32'h0000_0401);
  commit_now();
  applied = 0;
  for (int k = 0; k < 4; k++) begin
    expect_update(0, $sformatf("marker %0d after the enable", k + 1), updated);
    if (updated) applied++;
  end
  $display("%0d of 4 markers after the enable applied", applied);
  check(applied == 4, $sformatf("all 4 markers after the enable applied (%0d)", applied));

  take_interrupts(status);
  collected |= status;
  check(!collected[IntJam], $sformatf("no jam after the enable (status 0x%08h)", collected));
  reg_read(RegNcoJamCount, data);
  check(data[7:0] == jams[7:0], $sformatf("jam count %0d after the enable, %0d before",
                                          data[7:0], jams[7:0]));
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(loop_state == LoopAcquire && ref_valid && ref_channel == 0, $sformatf(
        "after the enable: state %0d, reference %0b on %0d", loop_state, ref_valid,
        ref_channel));
  local_error(after_ns);
  $display("local time less master time %.3f ns before the disable, %.3f ns after the enable",
           before_ns, after_ns);
  check(magnitude(after_ns - before_ns) <= 2.0, $sformatf(
        "local time moved %.3f ns across the disable and enable, at most 2 ns",
        after_ns - before_ns));
endtask

// a software load or the loop's soft reset pulsed around the cycle in which the selector
// releases a held jam update (its record + 1,023) drops the jam. Local time runs at 15 ns a
// cycle with 1,000-symbol epochs, so the block sees 1 ms epochs and every paired marker asks
// for the jam, and each pulse waits for a new pair, two epochs of 66,667 cycles.

task automatic case_jam_release();
  localparam int Trials = 5;
  localparam int Loads = 3;
  int offsets[Trials] = '{-1, 0, 1, -1, 0};
  logic [31:0] jams;
  logic [31:0] data;
  logic [SecW-1:0] sec;
  logic [79:0] sub;
  local_time_t value;
  local_time_t expected;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit load;
  bit paired;
  bit passed_trial;
  int previous;
  int i;
  longint after;
  longint scan_after;
  longint limit;
  longint held_release;
  longint pulse;
  real time_error_ns;

  time_scale = 5.0;
  setup_time_run(5.0e6, 1000, 100, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0 / time_scale, 1'b1);
  carrier[1].amplitude = 0.0;
  reg_write(chan_reg(1, ChanCtrl), 32'h0);
  captures_off();
  check(period_ns_value() == 32'd1_000_000, $sformatf("epoch period %0d ns",
                                                      period_ns_value()));
  after = cycle;

  for (int trial = 0; trial < Trials; trial++) begin
    load = trial < Loads;

    // the second of two consecutive markers after the last pulse
    paired = 1'b0;
    previous = -1;
    scan_after = after;
    limit = after + 6 * 66_667;
    while (!paired) begin
      next_record_of(0, scan_after, limit, i);
      if (i < 0) break;
      scan_after = issued_records[i].arrived;
      if (issued_records[i].marker && issued_records[i].locked) begin
        paired = previous >= 0 && issued_records[i].issued >= 0 &&
            issued_records[i].index == issued_records[previous].index + 1;
        previous = i;
      end else begin
        previous = -1;
      end
    end
    check(paired, $sformatf("trial %0d: a pair of markers", trial));
    if (!paired) return;

    reg_read(RegNcoJamCount, jams);
    held_release = issued_records[i].issued + UpdateLatency - 1;
    pulse = held_release + offsets[trial];
    sec = 48'(9000 + trial);
    sub = sub_of(250_000_000);
    if (load) begin
      reg_write(RegNcoLoadNs, 32'(sub[NsFracW+:NsW]));
      reg_write(RegNcoLoadSecLo, sec[31:0]);
      reg_write(RegNcoLoadSecHi, 32'(sec[47:32]));
      reg_write(RegNcoLoadFracLo, 32'h0);
      reg_write(RegNcoLoadFracHi, 32'h0);
    end

    // the write's access phase is the pulse cycle
    wait_until_cycle(pulse - 2);
    if (load) begin
      reg_write(RegNcoLoad, 32'h1);
      @(negedge clk);
      model_sec = sec;
      model_sub = sub;
      shift_model(-load_latency);
    end else begin
      reg_write(RegSoftReset, SoftResetDpll);
    end
    check(last_write_setup_cycle == pulse, $sformatf(
          "trial %0d: pulse in cycle %0d, %0d intended", trial, last_write_setup_cycle, pulse));
    after = cycle;

    wait_cycles(3_000);
    reg_read(RegNcoJamCount, data);
    read_status(loop_state, ref_valid, ref_channel, valid);
    read_time(value, expected);
    time_error_ns = time_diff_ns(value, expected) -
        real'(read_offset_cycles) * inc_ns(model_inc);
    $display("trial %0d: %s %0d cycles from the release of the marker of index %0d: jam count %0d to %0d, state %0d, reference %0b, local time %0d s %0d ns, %.3f ns from the model",
             trial, load ? "load" : "soft reset", pulse - held_release, issued_records[i].index,
             jams[7:0], data[7:0], loop_state, ref_valid, value.sec, value.ns, time_error_ns);
    passed_trial = data[7:0] == jams[7:0] + 8'(load) && loop_state == LoopAcquire &&
        !ref_valid && !valid && magnitude(time_error_ns) < 0.5 * inc_ns(model_inc);
    check(data[7:0] == jams[7:0] + 8'(load), $sformatf(
          "trial %0d, %s at release %0d: jam count %0d, %0d expected", trial,
          load ? "load" : "soft reset", offsets[trial], data[7:0], jams[7:0] + 8'(load)));
    check(loop_state == LoopAcquire && !ref_valid && !valid, $sformatf(
          "trial %0d, %s at release %0d: state %0d, reference %0b, TIME_VALID %0b; acquire without a reference expected",
          trial, load ? "load" : "soft reset", offsets[trial], loop_state, ref_valid, valid));
    check(magnitude(time_error_ns) < 0.5 * inc_ns(model_inc), $sformatf(
          "trial %0d, %s at release %0d: local time %0d s %0d ns, %.3f ns from %s", trial,
          load ? "load" : "soft reset", offsets[trial], value.sec, value.ns, time_error_ns,
          load ? "the loaded time" : "the time before"));

    // a jam that went through is undone by a load away from any release
    if (!passed_trial) begin
      load_time(48'(9100 + trial), sub_of(250_000_000));
      after = cycle;
    end
  end
endtask

// two channels of one master, channel 1's records 500 cycles after channel 0's; a commit gives
// channel 1 the higher priority, so the ranking after channel 0's marker takes it while that
// marker's update is held, and channel 1's marker then gives an update of its own. Channel 0
// is then the reference again and is barred 212 cycles after its record, so that channel 1 is
// taken while channel 0's update is held.

task automatic case_held_updates();
  localparam real ExtraDelayNs = 1500.0;
  int a;
  int b;
  issued_record_t first;
  issued_record_t second;
  freq_change_t changes[$];
  logic [31:0] status;
  logic signed [63:0] integ_before;
  logic signed [63:0] integ_end;
  logic signed [63:0] integ_model;
  logic signed [63:0] integ_candidate;
  logic signed [39:0] freq_first;
  logic signed [39:0] freq_candidate;
  logic signed [39:0] freq_end;
  logic signed [39:0] buildout_first;
  logic signed [39:0] buildout_end;
  logic signed [39:0] phase_first;
  logic signed [39:0] phase_second;
  logic signed [39:0] error_first;
  logic signed [39:0] error_last[2];
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  bit updated;
  bit matched;
  bit known;
  bit second_used;
  longint limit;
  longint spacing;
  int near_first;
  int near_second;

  setup_time_run(5.0e6, 250, 19_994, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  carrier[1].delay_ns = CableDelayNs[0] + ExtraDelayNs;
  reg_write(chan_reg(1, ChanGroupDelay), 32'(longint'(ExtraDelayNs * 65536.0)));
  commit_now();
  wait_jam_and_track(0);
  read_loop_gains();
  for (int k = 0; k < 2; k++) expect_update(0, "tracking channel 0", updated);
  error_last[1] = last_error;

  // channel 1 raised above channel 0 between the records of one epoch and the next
  reg_write(chan_reg(1, ChanRoute), (chan_route_value(1) & ~32'h0F00_0000) | (32'h3 << 24));
  commit_now();
  take_interrupts(status);
  limit = cycle + 2 * longint'(period_ns_value());
  next_record_of(0, cycle, limit, a);
  check(a >= 0, "switch: record of channel 0");
  if (a < 0) return;
  first = issued_records[a];
  wait_until_cycle(first.issued + 100);
  read_integ_word(integ_before);
  read_buildout_word(buildout_first);
  next_record_of(1, first.arrived, first.issued + 1000, b);
  check(b >= 0, "switch: record of channel 1 within 1,000 cycles of channel 0's");
  if (b < 0) return;
  second = issued_records[b];
  spacing = second.issued - first.issued;
  $display("switch: records of index %0d issued in cycles %0d and %0d, %0d apart", first.index,
           first.issued, second.issued, spacing);
  check(first.marker && second.marker && first.issued >= 0 && second.issued >= 0 &&
        spacing >= 200 && spacing < 1000, $sformatf(
        "switch: both markers, a few hundred cycles apart (%0d)", spacing));
  wait_until_cycle(first.issued + 1000);
  watch_freq(second.issued + UpdateLatency + FreqLatency + 100, changes);
  read_freq_word(freq_end);
  read_integ_word(integ_end);
  read_buildout_word(buildout_end);
  foreach (changes[k])
    $display("switch: frequency word 0x%010h from between cycles %0d and %0d, record + %0d",
             changes[k].word, changes[k].old_read, changes[k].new_read,
             changes[k].new_read - first.issued);

  take_interrupts(status);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(status[IntRefSwitch] && ref_valid && ref_channel == 1 && loop_state == LoopTrack,
        $sformatf("switch: channel 1 tracked (status 0x%08h, state %0d, reference %0b on %0d)",
                  status, loop_state, ref_valid, ref_channel));
  check(changes.size() == 2, $sformatf(
        "switch: two updates, one for each marker (%0d changes of the frequency word)",
        changes.size()));
  check(changes.size() > 0 && change_for(changes[0], first.issued), $sformatf(
        "switch: channel 0's update reaches the frequency word at its record + %0d cycles",
        UpdateLatency + FreqLatency));
  check(changes.size() > 1 && change_for(changes[1], second.issued), $sformatf(
        "switch: channel 1's update reaches the frequency word at its record + %0d cycles",
        UpdateLatency + FreqLatency));

  // channel 0's update with e = p - b, then channel 1's first marker with the build-out set
  // so that e is the last error, whether that is channel 0's held one or the one before
  known = marker_phase(first, longint'(period_ns_value()), phase_first);
  known &= marker_phase(second, longint'(period_ns_value()), phase_second);
  check(known, "switch: indexes of both markers match their ToAs");
  error_first = phase_first - buildout_first;
  error_last[0] = error_first;
  integ_model = integ_before;
  loop_apply(error_first, integ_model, freq_first);
  check(changes.size() > 0 && changes[0].word == freq_first, $sformatf(
        "switch: frequency word 0x%010h after channel 0's marker (e %0d), 0x%010h expected",
        changes.size() > 0 ? changes[0].word : 40'h0, error_first, freq_first));
  matched = 1'b0;
  for (int k = 0; k < 2; k++) begin
    integ_candidate = integ_model;
    loop_apply(error_last[k], integ_candidate, freq_candidate);
    $display("switch: with e_last %0d, build-out %0d, integrator 0x%016h, frequency word 0x%010h",
             error_last[k], phase_second - error_last[k], integ_candidate, freq_candidate);
    if (freq_end == freq_candidate && integ_end == integ_candidate &&
        buildout_end == phase_second - error_last[k])
      matched = 1'b1;
  end
  check(matched, $sformatf(
        "switch: after channel 1's marker integrator 0x%016h, frequency word 0x%010h, build-out %0d follow both updates",
        integ_end, freq_end, buildout_end));

  // channel 0 the reference again, then barred while its update is held
  reg_write(chan_reg(1, ChanRoute), chan_route_value(1));
  reg_write(RegSelRefEnable, 32'h0000_00FD);
  commit_now();
  wait_cycles(2 * 16_667);
  reg_write(RegSelRefEnable, 32'h0000_00FF);
  commit_now();
  wait_cycles(16_667);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(ref_valid && ref_channel == 0 && loop_state == LoopTrack, $sformatf(
        "channel 0 tracked again (state %0d, reference %0b on %0d)", loop_state, ref_valid,
        ref_channel));
  reg_write(RegSelRefEnable, 32'h0000_00FE);
  take_interrupts(status);
  limit = cycle + 2 * longint'(period_ns_value());
  next_record_of(0, cycle, limit, a);
  check(a >= 0, "loss: record of channel 0");
  if (a < 0) return;
  first = issued_records[a];
  wait_until_cycle(first.issued + 100);
  read_buildout_word(buildout_first);
  wait_until_cycle(first.issued + 210);
  commit_now();
  $display("loss: channel 0 barred by a commit whose write ends %0d cycles after its record",
           last_write_setup_cycle - first.issued);
  next_record_of(1, first.arrived, first.issued + 1000, b);
  check(b >= 0, "loss: record of channel 1 within 1,000 cycles of channel 0's");
  if (b < 0) return;
  second = issued_records[b];
  check(second.issued >= 0 && second.issued - first.issued < 1000 - 100, $sformatf(
        "loss: channel 1's record %0d cycles after channel 0's", second.issued - first.issued));

  // a changed build-out shows that channel 1's marker was used at the service that took it
  wait_until_cycle(second.issued + 100);
  read_buildout_word(buildout_end);
  second_used = buildout_end != buildout_first;
  $display("loss: build-out %0d after channel 0's service, %0d after channel 1's", buildout_first,
           buildout_end);
  wait_until_cycle(first.issued + 1000);
  watch_freq(second.issued + UpdateLatency + FreqLatency + 100, changes);
  near_first = 0;
  near_second = 0;
  foreach (changes[k]) begin
    $display("loss: frequency word 0x%010h from between cycles %0d and %0d, record + %0d",
             changes[k].word, changes[k].old_read, changes[k].new_read,
             changes[k].new_read - first.issued);
    if (change_for(changes[k], first.issued)) near_first++;
    else if (change_for(changes[k], second.issued)) near_second++;
  end
  take_interrupts(status);
  read_status(loop_state, ref_valid, ref_channel, valid);
  check(status[IntRefLost] && ref_valid && ref_channel == 1 && loop_state == LoopTrack,
        $sformatf("loss: channel 1 taken and tracked (status 0x%08h, state %0d, reference %0b on %0d)",
                  status, loop_state, ref_valid, ref_channel));
  check(near_first == 1, $sformatf(
        "loss: channel 0's held update reaches the frequency word at its record + %0d cycles",
        UpdateLatency + FreqLatency));
  check(near_second == int'(second_used), $sformatf(
        "loss: %s at channel 1's record + %0d cycles (%0d seen)", second_used ?
        "channel 1's marker used at its take, so its update" : "no update", UpdateLatency +
        FreqLatency, near_second));
  check(near_first + near_second == changes.size(), $sformatf(
        "loss: no other change of the frequency word (%0d changes)", changes.size()));
endtask

task automatic run_sys_loop_case(input string name, output bit known);
  known = 1'b1;
  case (name)
    "loop_reenable": case_loop_reenable();
    "jam_release": case_jam_release();
    "held_updates": case_held_updates();
    default: known = 1'b0;
  endcase
endtask
