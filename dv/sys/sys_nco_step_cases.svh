// jam and load latencies of the time specification, the jam's from +JAM_STEP where given
int nco_jam_step_cycles = 10;
localparam int NcoLoadStepCycles = 7;

localparam logic [15:0] RegNcoIncrementLo = 16'h0A60;
localparam logic [15:0] RegNcoIncrementHi = 16'h0A64;
localparam logic [SecW-1:0] NcoLastSecond = '1;
localparam logic [127:0] NcoUnitsPerSecond = 128'(cbm_pkg::NsPerSecond) << NsFracW;

// local time in 2^-48 ns from zero seconds
function automatic logic [127:0] nco_units(local_time_t value);
  return ((128'(value.sec) * 128'(cbm_pkg::NsPerSecond) + 128'(value.ns)) << NsFracW) +
      128'(value.frac);
endfunction

function automatic local_time_t nco_time_of(logic [127:0] amount);
  local_time_t value;
  logic [127:0] ns;
  ns = amount >> NsFracW;
  value.frac = amount[NsFracW-1:0];
  value.ns = NsW'(ns % 128'(cbm_pkg::NsPerSecond));
  value.sec = SecW'(ns / 128'(cbm_pkg::NsPerSecond));
  return value;
endfunction

function automatic real nco_units_ns(logic [127:0] amount);
  return real'(amount >> NsFracW) + real'(amount[NsFracW-1:0]) / (2.0 ** NsFracW);
endfunction

function automatic local_time_t nco_time(logic [SecW-1:0] sec, longint unsigned ns);
  local_time_t value;
  value.sec  = sec;
  value.ns   = NsW'(ns);
  value.frac = '0;
  return value;
endfunction

// model time of every cycle while recording, so that a read is compared with the cycle it
// latched. The model takes a loaded value in the cycle after the load's step cycle.
bit nco_recording = 1'b0;
local_time_t nco_history[longint];
longint nco_step_cycle = -1;
local_time_t nco_step_value;

always @(negedge clk) begin
  local_time_t previous;
  if (nco_recording) begin
    nco_history[cycle] = model_time;
    nco_history.delete(cycle - 30_000);
  end
  if (cycle == nco_step_cycle) begin
    previous  = nco_time_of(nco_units(nco_step_value) - 128'(model_inc));
    model_sec = previous.sec;
    model_sub = (80'(previous.ns) << NsFracW) + 80'(previous.frac);
  end
end

// the model set so that a latched cycle shows a read value
task automatic nco_anchor(input local_time_t value, input longint latch);
  local_time_t now;
  @(negedge clk);
  now = nco_time_of(nco_units(value) + 128'(model_inc) * 128'(cycle - latch));
  model_sec = now.sec;
  model_sub = (80'(now.ns) << NsFracW) + 80'(now.frac);
  @(posedge clk);
endtask

// no generator strobes twice within three cycles
bit nco_spacing_on = 1'b0;
longint nco_last_strobe[3] = '{-10, -10, -10};

always @(posedge clk) begin
  logic [2:0] strobes;
  strobes = {prog_strobe, ref10m_strobe, pps_strobe};
  if (!check_rst_n) begin
    nco_last_strobe = '{-10, -10, -10};
  end else if (nco_spacing_on && outputs_known) begin
    for (int g = 0; g < 3; g++) begin
      if (strobes[g] === 1'b1) begin
        if (cycle - nco_last_strobe[g] < 3) begin
          failed++;
          $display("ERROR: %s strobes in cycle %0d, %0d cycles after its last strobe",
                   g == 0 ? "PPS" : g == 1 ? "10 MHz" : "programmable output", cycle,
                   cycle - nco_last_strobe[g]);
        end
        nco_last_strobe[g] = cycle;
      end
    end
  end
end

// every strobe and code while recording
typedef struct {
  longint cycle;
  int unsigned generator;
  logic [CodeW-1:0] code;
} nco_strobe_t;

bit nco_strobe_recording = 1'b0;
nco_strobe_t nco_strobes[$];

always @(posedge clk) begin
  if (nco_strobe_recording && outputs_known) begin
    if (pps_strobe === 1'b1) nco_strobes.push_back('{cycle, 0, pps_code});
    if (ref10m_strobe === 1'b1) nco_strobes.push_back('{cycle, 1, ref10m_code});
    if (prog_strobe === 1'b1) nco_strobes.push_back('{cycle, 2, prog_code});
  end
end

// register access

task automatic nco_write_load(input local_time_t value);
  reg_write(RegNcoLoadNs, 32'(value.ns));
  reg_write(RegNcoLoadSecLo, value.sec[31:0]);
  reg_write(RegNcoLoadSecHi, 32'(value.sec[47:32]));
  reg_write(RegNcoLoadFracLo, value.frac[31:0]);
  reg_write(RegNcoLoadFracHi, 32'(value.frac[47:32]));
endtask

task automatic nco_read(output local_time_t value, output longint latch);
  local_time_t expected;
  read_time(value, expected);
  latch = time_read_cycle - read_offset_cycles;
endtask

// nanoseconds alone, one read every two cycles
task automatic nco_read_ns(output longint latch, output bit agrees);
  logic [31:0] word;
  reg_read(RegNcoTimeNs, word);
  latch  = cycle - read_offset_cycles;
  agrees = nco_history.exists(latch) && 32'(nco_history[latch].ns) == word;
endtask

task automatic nco_jam_count(output int unsigned count);
  logic [31:0] word;
  reg_read(RegNcoJamCount, word);
  count = word[7:0];
endtask

// NCO_LOAD.GO timed so that the load's step cycle is a given cycle. The write's setup edge
// and the step cycle are taken from one load seen at the ports, and every later load is
// checked against the model.
int nco_go_lead = -1;
int nco_go_step = -1;

task automatic nco_load_at(input longint step, input local_time_t value, input string what);
  longint called;
  local_time_t seen;
  longint latch;
  logic [127:0] since;

  nco_write_load(value);
  if (nco_go_lead < 0) begin
    @(posedge clk);
    called = cycle;
    reg_write(RegNcoLoadFracHi, 32'(value.frac[47:32]));
    #0.1;
    nco_go_lead = int'(last_write_setup_cycle - called);
  end
  if (nco_go_step < 0) begin
    @(posedge clk);
    reg_write(RegNcoLoad, 32'h1);
    #0.1;
    called = last_write_setup_cycle;
    wait_cycles(20);
    nco_read(seen, latch);
    since = nco_units(seen) - nco_units(value);
    nco_go_step = int'(latch - 1 - longint'(since / 128'(model_inc)) - called);
    check(since % 128'(model_inc) == 0 && nco_go_step > 0 && nco_go_step < 20, $sformatf(
          "%s: local time read after a load is the loaded time plus whole increments", what));
    $display("load step cycle %0d cycles after the setup edge of NCO_LOAD.GO", nco_go_step);
    nco_anchor(seen, latch);
    return;
  end

  if (cycle >= step - nco_go_step - nco_go_lead) begin
    failed++;
    $display("ERROR: %s: load step cycle %0d out of reach at cycle %0d", what, step, cycle);
    return;
  end
  do @(posedge clk); while (cycle < step - nco_go_step - nco_go_lead);
  nco_step_value = value;
  nco_step_cycle = step;
  reg_write(RegNcoLoad, 32'h1);
  #0.1;
  check(last_write_setup_cycle + nco_go_step == step, $sformatf(
        "%s: NCO_LOAD.GO set up for step cycle %0d (%0d)",
        what,
        step,
        last_write_setup_cycle + nco_go_step
        ));
endtask

// a software load while a loop jam is on its way. The run reaches a jam quickly with the
// start-of-second marker at 20,000 epochs per second, and channel 1 is off so that channel 0
// alone asks for it. Every later jam needs the master's next second three epochs on, because
// the next epoch's marker is measured before the load and cannot pair with one after it. The
// jam's step cycle is found against the stream's record by reads of either parity in two
// calibration jams. The loaded time lies 10 us before a second, so that the outputs resume at
// that second within the trial and TIME_VALID can be checked after its PPS strobe.

localparam longint unsigned NcoJamFirstStart = 19_994;
localparam int NcoJamReadFrom = 800;
localparam int NcoJamReadSpan = 600;
localparam int NcoJamDropLast = 5;
localparam int NcoJamStrobeLead = 40;
localparam int NcoJamMoveAt = 2000;

longint nco_record_cycle;
longint nco_irq_rise = -1;
logic nco_irq_last = 1'b0;

always @(posedge clk) begin
  if (irq === 1'b1 && nco_irq_last !== 1'b1) nco_irq_rise <= cycle;
  nco_irq_last <= irq;
end

task automatic nco_wait_jam_record(input string what);
  int first;
  nco_record_cycle = -1;
  first = record_log.size();
  while (nco_record_cycle < 0 && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(
      carrier[0].epochs_per_second() - carrier[0].start_n + 2
  )) begin
    @(posedge clk);
    for (int i = first; i < record_log.size(); i++) begin
      if (record_log[i].channel == 0 && record_log[i].start_of_second && record_log[i].crc_ok &&
          record_log[i].toa_valid && nco_record_cycle < 0)
        nco_record_cycle = record_log[i].arrival_cycle;
    end
  end
  check(nco_record_cycle >= 0, $sformatf("%s: start-of-second marker of channel 0", what));
endtask

task automatic nco_next_second();
  for (int c = 0; c < NumChannels; c++) carrier[c].start_n = carrier[0].start_n - 3;
endtask

// the last read on the model and the first one off it
task automatic nco_bracket(input longint from, input int parity, output longint last_on,
                           output longint first_off);
  longint latch;
  bit agrees;
  last_on   = -1;
  first_off = -1;
  while (cycle < from) @(posedge clk);
  nco_read_ns(latch, agrees);
  if ((latch - from) % 2 != parity) @(posedge clk);
  for (int i = 0; i < NcoJamReadSpan / 2 && first_off < 0; i++) begin
    nco_read_ns(latch, agrees);
    if (agrees) last_on = latch;
    else first_off = latch;
  end
endtask

// the cycle whose interval holds a time, from the model of the current cycle
task automatic nco_cycle_of(input local_time_t edge_time, output longint at);
  logic [127:0] now;
  @(negedge clk);
  now = nco_units(model_time);
  at  = cycle + longint'((nco_units(edge_time) - now) / 128'(model_inc));
  @(posedge clk);
endtask

function automatic int unsigned nco_strobe_count(int unsigned generator, longint from, longint to);
  int unsigned count;
  count = 0;
  foreach (nco_strobes[i])
  if (nco_strobes[i].generator == generator && nco_strobes[i].cycle >= from &&
        nco_strobes[i].cycle <= to)
    count++;
  return count;
endfunction

function automatic bit nco_strobed(int unsigned generator, longint at);
  return nco_strobe_count(generator, at, at) == 1;
endfunction

localparam string NcoGenerator[3] = '{"PPS", "10 MHz", "programmable output"};

// a load whose first edge of the new time comes two or three cycles after an edge of the old
// time. The old time reaches a whole second at cycle x, the load steps local time in cycle x +
// gap, and the new time is a whole second less ahead_ns in the cycle after the step.
task automatic nco_step_edge(input int variant, input int gap, input longint unsigned ahead_ns);
  local_time_t old_second;
  local_time_t new_value;
  longint x;
  longint step;
  longint new_edge;
  string what;

  what = $sformatf("load %0d ns before a second, %0d cycles after an old edge", ahead_ns, gap);
  old_second = nco_time(48'(20 + 20 * variant), 0);
  nco_load_at(cycle + 100, nco_time(old_second.sec - 1, 999_997_000), what);
  while (cycle <= nco_step_cycle) @(posedge clk);
  nco_cycle_of(old_second, x);
  step = x + gap;
  new_value =
      nco_time_of(nco_units(nco_time(old_second.sec + 10, 0)) - (128'(ahead_ns) << NsFracW));
  nco_load_at(step, new_value, what);
  while (cycle < step + 8) @(posedge clk);

  // a new time on the second itself takes the second after it
  new_edge = ahead_ns == 0 ? -1 : step + 1 + longint'(ahead_ns / 3);

  for (int g = 0; g < 3; g++) begin
    bit dropped;
    dropped = new_edge >= 0 && new_edge - x < 3;
    check(nco_strobed(g, x) != dropped, $sformatf(
          "%s: %s edge of the old second %s", what, NcoGenerator[g], dropped ? "dropped" : "kept"));
    if (new_edge < 0)
      check(nco_strobe_count(g, x + 1, step + 6) == 0, $sformatf(
            "%s: %s silent after the step", what, NcoGenerator[g]));
    else
      check(nco_strobed(g, new_edge) && nco_strobe_count(g, x + 1, step + 6) == 1, $sformatf(
            "%s: %s strobes once, at the new second in cycle %0d after the step",
            what,
            NcoGenerator[g],
            new_edge - step
            ));
  end
endtask

task automatic case_nco_step_spacing();
  int offset;
  apply_reset(5);
  align_model("after reset", offset);
  load_time(48'd9, SubPerSecond - sub_of(3_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  measure_read_offset();

  // edges checked on their grids, their spacing across the steps by the three-cycle rule
  captures_on(1000.0, edge_tolerance_ns);
  u_pps.period_ns = 0.0;
  u_ten.period_ns = 0.0;
  u_prog.period_ns = 0.0;
  nco_recording = 1'b1;
  nco_spacing_on = 1'b1;
  nco_strobe_recording = 1'b1;
  nco_load_at(0, nco_time(48'd10, 0), "first load");

  // the old edge gives way when the new one comes two cycles after it
  nco_step_edge(0, 1, 0);
  nco_step_edge(1, 1, 1);
  nco_step_edge(2, 1, 2);
  nco_step_edge(3, 2, 1);
  nco_step_edge(4, 1, 4);
  check(u_pps.edge_count > 0 && u_ten.edge_count > 0 && u_prog.edge_count > 0, "edges captured");
endtask

// a new nominal increment with its code scale committed by NOW, and back to 3.0 ns, with a
// 16 ns programmable period. The increment of every cycle comes from reads of local time on
// either side of each commit, and every strobe's code is checked with the scale that matches
// the increment of its interval.

localparam longint unsigned NcoProgPeriodNs = 16;

function automatic logic [IncW-1:0] nco_inc_of(real ns);
  return IncW'(longint'(ns * (2.0 ** 24))) << (NsFracW - 24);
endfunction

function automatic logic [31:0] nco_scale_of(real ns);
  return 32'(longint'((2.0 ** 32) / ns));
endfunction

// the first cycle with the new increment between two reads
task automatic nco_switch_cycle(input local_time_t from_time, input longint from,
                                input local_time_t to_time, input longint to,
                                input logic [IncW-1:0] old_inc, input logic [IncW-1:0] new_inc,
                                input string what, output longint switch_at);
  logic signed [129:0] total;
  logic signed [129:0] excess;
  logic signed [129:0] step;
  total = 130'(nco_units(to_time)) - 130'(nco_units(from_time));
  excess = total - 130'(new_inc) * 130'(to - from);
  step = 130'(old_inc) - 130'(new_inc);
  switch_at = -1;
  if (excess % step == 0 && excess / step >= 0 && excess / step <= 130'(to - from))
    switch_at = from + longint'(excess / step);
  check(switch_at >= 0, $sformatf(
        "%s: local time advances by one increment and then the other", what));
endtask

// the code of a strobe against the next edge on its grid, within half a code step, or
// saturated and early by at most one code step
function automatic bit nco_code_ok(logic [127:0] at, logic [IncW-1:0] inc, logic [31:0] scale,
                                   longint unsigned period_ns, logic [CodeW-1:0] code,
                                   output real error_ns);
  logic [127:0] period;
  logic [127:0] next_edge;
  real distance;
  real per_ns;
  period = 128'(period_ns) << NsFracW;
  next_edge = (at + period - 1) / period * period;
  distance = nco_units_ns(next_edge - at);
  per_ns = real'(scale) / 65536.0;
  error_ns = code / per_ns - distance;
  if (next_edge - at >= 128'(inc)) return 1'b0;
  if (code == '1) return error_ns <= 1.0e-7 && error_ns >= -1.0 / per_ns - 2.0 ** -20;
  return error_ns <= 0.5 / per_ns + 2.0 ** -20 && error_ns >= -0.5 / per_ns - 2.0 ** -20;
endfunction

function automatic bit nco_has_edge(logic [127:0] at, logic [IncW-1:0] inc,
                                    longint unsigned period_ns);
  logic [127:0] period;
  period = 128'(period_ns) << NsFracW;
  return (at + period - 1) / period * period - at < 128'(inc);
endfunction

task automatic nco_pair_change(input real ns, input int delay);
  local_time_t time_a;
  local_time_t time_b;
  local_time_t time_c;
  longint latch_a;
  longint latch_b;
  longint latch_c;
  longint first_new;
  longint first_back;
  logic [IncW-1:0] nominal;
  logic [IncW-1:0] changed;
  logic [31:0] low;
  logic [31:0] high;
  logic [127:0] at;
  longint unsigned periods[3];
  int unsigned strobes;
  int unsigned codes;
  real worst_ns;
  string what;

  what = $sformatf("%.2f ns and back, %0d cycles later", ns, delay);
  nominal = NominalInc;
  changed = nco_inc_of(ns);
  periods = '{64'd1_000_000_000, 64'd100, NcoProgPeriodNs};
  captures_off();
  nco_strobes.delete();
  nco_strobe_recording = 1'b1;

  nco_read(time_a, latch_a);
  wait_cycles(delay);
  reg_write(RegNcoIncLo, changed[31:0]);
  reg_write(RegNcoIncHi, 32'(changed[IncW-1:32]));
  reg_write(RegNcoCodeScale, nco_scale_of(ns));
  commit_now();
  wait_cycles(60);
  nco_read(time_b, latch_b);
  reg_read(RegNcoIncrementLo, low);
  reg_read(RegNcoIncrementHi, high);
  check({high[IncW-33:0], low} == changed, $sformatf(
        "%s: NCO_INCREMENT 0x%013h, 0x%013h written", what, {high[IncW-33:0], low}, changed));
  reg_write(RegNcoIncLo, nominal[31:0]);
  reg_write(RegNcoIncHi, 32'(nominal[IncW-1:32]));
  reg_write(RegNcoCodeScale, NcoCodeScaleReset);
  commit_now();
  wait_cycles(60);
  nco_read(time_c, latch_c);
  nco_strobe_recording = 1'b0;

  nco_switch_cycle(time_a, latch_a, time_b, latch_b, nominal, changed, what, first_new);
  nco_switch_cycle(time_b, latch_b, time_c, latch_c, changed, nominal, what, first_back);
  if (first_new < 0 || first_back < 0) return;
  $display("%s: new increment from cycle %0d, nominal again from cycle %0d", what,
           first_new - latch_a, first_back - latch_a);

  // every edge strobed in its cycle with a code of the matching scale
  strobes = 0;
  codes = 0;
  worst_ns = 0.0;
  at = nco_units(time_a);
  for (longint c = latch_a; c < latch_c; c++) begin
    logic [IncW-1:0] inc;
    logic [31:0] scale;
    inc   = c >= first_new && c < first_back ? changed : nominal;
    scale = c >= first_new && c < first_back ? nco_scale_of(ns) : NcoCodeScaleReset;
    for (int g = 0; g < 3; g++) begin
      bit found;
      found = 1'b0;
      foreach (nco_strobes[i]) begin
        if (nco_strobes[i].cycle == c && nco_strobes[i].generator == g) begin
          real error_ns;
          found = 1'b1;
          codes++;
          check(nco_code_ok(at, inc, scale, periods[g], nco_strobes[i].code, error_ns), $sformatf(
                "%s: %s code 0x%04h in cycle %0d matches its edge (%.6f ns off)",
                what,
                NcoGenerator[g],
                nco_strobes[i].code,
                c - latch_a,
                error_ns
                ));
          if (magnitude(error_ns) > worst_ns) worst_ns = magnitude(error_ns);
        end
      end
      if (nco_has_edge(at, inc, periods[g])) strobes++;
      check(found == nco_has_edge(at, inc, periods[g]), $sformatf(
            "%s: %s %s in cycle %0d",
            what,
            NcoGenerator[g],
            found ? "strobes without an edge" : "misses its edge",
            c - latch_a
            ));
    end
    at = at + 128'(inc);
  end
  check(at == nco_units(time_c), $sformatf("%s: local time follows the increments", what));
  check(codes == strobes && strobes > 30, $sformatf(
        "%s: %0d strobes for %0d edges", what, codes, strobes));
  $display("%s: %0d strobes checked, largest edge error %.6f ns", what, codes, worst_ns);

  nco_anchor(time_c, latch_c);
  captures_on(real'(NcoProgPeriodNs), edge_tolerance_ns);
  wait_cycles(200);
endtask

task automatic case_nco_inc_scale();
  int offset;
  apply_reset(5);
  align_model("after reset", offset);
  reg_write(RegNcoProgPeriod, 32'(NcoProgPeriodNs));
  commit_now();
  load_time(48'd5, SubPerSecond - sub_of(3_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  measure_read_offset();
  nco_spacing_on = 1'b1;
  nco_recording  = 1'b1;

  // a time 0.05 ns past whole nanoseconds puts some edges in the last 0.05 ns of an interval
  nco_load_at(
      0, nco_time_of(
      nco_units(nco_time(48'd6, 0)) - (128'(2000) << NsFracW) + (128'(5) << (NsFracW - 2)) / 25),
      "first load");
  captures_on(real'(NcoProgPeriodNs), edge_tolerance_ns);
  wait_cycles(900);
  check(u_prog.edge_count > 30, "programmable output on its 16 ns period");

  for (int delay = 0; delay < 15; delay += 5) begin
    nco_pair_change(2.9, delay);
    nco_pair_change(2.98, delay);
  end
endtask

// loads just below 2^48 s, and the wrap to 0 s with a single PPS strobe

task automatic case_nco_second_wrap();
  local_time_t first;
  local_time_t second;
  longint first_latch;
  longint second_latch;
  longint wrap_cycle;
  logic [127:0] elapsed;
  logic [127:0] wrap_span;
  int offset;

  apply_reset(5);
  align_model("after reset", offset);
  load_time(48'd4, SubPerSecond - sub_of(3_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  measure_read_offset();
  captures_on(1000.0, edge_tolerance_ns);
  nco_recording = 1'b1;
  nco_spacing_on = 1'b1;
  wrap_span = NcoUnitsPerSecond << SecW;

  for (longint unsigned ns = 999_991_000; ns <= 999_997_000; ns += 1000) begin
    string what;
    what = $sformatf("load of 2^48 - 1 s and %0d ns", ns);
    load_time(NcoLastSecond, sub_of(ns));
    nco_read(first, first_latch);
    check(nco_history.exists(first_latch) && first == nco_history[first_latch], $sformatf(
          "%s: local time read %0d.%09d s", what, first.sec, first.ns));

    // the edges at the wrap are checked here, because the captures count seconds without it
    @(negedge clk);
    wrap_cycle = cycle + longint'((wrap_span - nco_units(model_time)) / 128'(model_inc));
    @(posedge clk);
    while (cycle < wrap_cycle - 5) @(posedge clk);
    `SYS_CAPTURE_HOLD(u_pps)
    `SYS_CAPTURE_HOLD(u_ten)
    `SYS_CAPTURE_HOLD(u_prog)
    nco_strobes.delete();
    nco_strobe_recording = 1'b1;
    wait_cycles(40);
    nco_strobe_recording = 1'b0;
    `SYS_CAPTURE_RESUME(u_pps)
    `SYS_CAPTURE_RESUME(u_ten)
    `SYS_CAPTURE_RESUME(u_prog)

    check(nco_strobe_count(0, wrap_cycle - 6, cycle) == 1 && nco_strobed(0, wrap_cycle), $sformatf(
          "%s: PPS strobes once, at the wrap", what));
    foreach (nco_strobes[i]) begin
      if (nco_strobes[i].cycle == wrap_cycle) begin
        local_time_t at;
        real error_ns;
        at = nco_history[wrap_cycle];
        error_ns = real'(nco_strobes[i].code) / (real'(NcoCodeScaleReset) / 65536.0) -
            (at.sec == 0 ? 0.0 : 1.0e9 - real'(at.ns) - real'(at.frac) / (2.0 ** NsFracW));
        check((at.sec == NcoLastSecond || nco_units(at) == 0) && magnitude(error_ns
              ) <= edge_tolerance_ns, $sformatf(
              "%s: %s edge at 0 s (%.6f ns off)",
              what,
              NcoGenerator[nco_strobes[i].generator],
              error_ns
              ));
      end
    end
    foreach (nco_strobes[i])
    if (nco_strobes[i].generator == 0)
      $display(
          "%s: PPS %0d cycles after the load's write, code 0x%04h",
          what,
          nco_strobes[i].cycle - load_done_cycle,
          nco_strobes[i].code
      );
    check(nco_strobed(1, wrap_cycle) && nco_strobed(2, wrap_cycle), $sformatf(
          "%s: 10 MHz and programmable output strobe at the wrap", what));

    nco_read(second, second_latch);
    elapsed = 128'(model_inc) * 128'(second_latch - first_latch);
    check(second.sec == 0 && (nco_units(first) + elapsed) % wrap_span == nco_units(second),
          $sformatf("%s: local time goes on from 0 s (%0d.%09d s read)", what, second.sec, second.ns
          ));
  end
endtask

// every strobe from one cycle up to another against the model's time of its cycle
task automatic nco_strobes_follow(input string what, input longint from, input longint to,
                                  input longint unsigned periods[3]);
  for (longint c = from; c < to; c++) begin
    logic [127:0] at;
    if (!nco_history.exists(c)) begin
      check(1'b0, $sformatf("%s: model time of cycle %0d recorded", what, c));
      return;
    end
    at = nco_units(nco_history[c]);
    for (int g = 0; g < 3; g++) begin
      bit found;
      found = 1'b0;
      foreach (nco_strobes[i]) begin
        if (nco_strobes[i].cycle == c && nco_strobes[i].generator == g) begin
          real error_ns;
          found = 1'b1;
          check(nco_code_ok(at, model_inc, code_scale_word, periods[g], nco_strobes[i].code,
                            error_ns), $sformatf(
                "%s: %s code 0x%04h in cycle %0d matches its edge (%.6f ns off)",
                what,
                NcoGenerator[g],
                nco_strobes[i].code,
                c,
                error_ns
                ));
        end
      end
      if (found != nco_has_edge(at, model_inc, periods[g]))
        check(1'b0, $sformatf(
              "%s: %s %s in cycle %0d", what, NcoGenerator[g],
              found ? "strobes without an edge" : "misses its edge", c));
    end
  end
endtask

int nco_read_cycles = -1;
longint nco_record_spacing = -1;
localparam logic [15:0] RegNcoEpochCount = 16'h0A68;

task automatic nco_epoch_count(output logic [31:0] count, output longint latch);
  reg_read(RegNcoEpochCount, count);
  latch = cycle - read_offset_cycles;
endtask

// the cycle after jam_i that carries an epoch boundary of the time without the jam: the jam's
// step cycle in runs of parity 0, or two cycles before the load's step cycle where that comes
// first, and the cycle before the load's step cycle in those of parity 1. The second run of
// the first load after the generators take the jam has it in the cycle before the jam's step
// cycle instead, where the strobe must stay.
function automatic int nco_edge_target(int d, int parity);
  if (parity == 0 && d + NcoLoadStepCycles > nco_jam_step_cycles) return nco_jam_step_cycles;
  if (parity == 1 && d == NcoJamDropLast + 1) return nco_jam_step_cycles - 1;
  return d + NcoLoadStepCycles - 1 - (parity == 0 ? 1 : 0);
endfunction

// a loaded value less than one period above the base that puts an edge of that period 1 ns
// into the interval of a later cycle, with no step between
function automatic local_time_t nco_placed_value(local_time_t base, longint load_step,
                                                 longint at, longint unsigned period_ns);
  logic [127:0] grid;
  logic [127:0] edge_units;
  grid = 128'(period_ns) << NsFracW;
  edge_units = nco_units(base) + 128'(model_inc) * 128'(at - load_step - 1) +
      (128'(1) << NsFracW);
  return nco_time_of(nco_units(base) + (grid - edge_units % grid) % grid);
endfunction

// one load presented d cycles after jam_i, with reads of local time in cycles of one parity
// counted from jam_i. A load before the jam's step cycle drops the jam. From six cycles after
// jam_i the generators already hold the jammed time, so they stay quiet from the cycle in
// which the jam would have stepped. A load in that cycle or later comes after the jam, and
// local time steps twice. The loaded value puts an epoch boundary next_target cycles after the
// next jam_i.
task automatic nco_load_jam_trial(input int d, input int parity, input longint step_low,
                                  input local_time_t base, input longint unsigned periods[3],
                                  input longint unsigned epoch_period, input int next_target);
  string what;
  local_time_t value;
  longint jam;
  longint jam_step;
  longint load_step;
  longint quiet_from;
  longint second_cycle;
  longint latch;
  longint first_latch;
  longint anchor_latch;
  longint epoch_latch;
  longint epoch_latch_after;
  logic [127:0] anchor_units;
  logic [127:0] first_tick;
  logic [31:0] word;
  logic [31:0] epochs;
  logic [31:0] epochs_after;
  bit two_steps;
  bit on_load;
  bit agrees;
  int unsigned count;
  int unsigned count_after;
  int unsigned quiet_edges;
  int unsigned ticks;
  int near_tick;
  logic [31:0] status;

  two_steps = d >= nco_jam_step_cycles;
  what = $sformatf("load %0d cycles after jam_i, reads of parity %0d", d, parity);
  nco_wait_jam_record(what);
  if (nco_record_cycle < 0) return;
  nco_strobes.delete();
  nco_jam_count(count);
  nco_epoch_count(epochs, epoch_latch);
  take_interrupts(status);
  check(time_valid === 1'b0, $sformatf("%s: TIME_VALID low before the jam", what));
  jam = nco_record_cycle + step_low - nco_jam_step_cycles;
  jam_step = jam + nco_jam_step_cycles;
  load_step = jam + d + NcoLoadStepCycles;
  quiet_from = d > NcoJamDropLast ? jam_step : load_step;
  value = base;
  if (next_target >= 0)
    value = nco_placed_value(base, load_step, nco_record_cycle + nco_record_spacing + step_low -
                             nco_jam_step_cycles + next_target, epoch_period);
  nco_load_at(load_step, value, what);

  // reads on the model, but for the jammed time between the two steps. The first read waits
  // a cycle when its latch would have the other parity, so that both runs together read every
  // cycle from jam_i + 11.
  if ((cycle + nco_read_cycles - read_offset_cycles - jam) % 2 != parity) @(posedge clk);
  first_latch = -1;
  anchor_latch = -1;
  on_load = 1'b0;
  while (cycle < (jam_step > load_step ? jam_step : load_step) + 24) begin
    reg_read(RegNcoTimeNs, word);
    latch = cycle - read_offset_cycles;
    agrees = nco_history.exists(latch) && 32'(nco_history[latch].ns) == word;
    if (first_latch < 0 && (latch - jam) % 2 == parity) first_latch = latch;
    if (first_latch < 0) @(posedge clk);
    if (latch > load_step) on_load = 1'b1;
    if (two_steps && latch > jam_step && latch <= load_step) begin
      if (anchor_latch < 0) begin
        anchor_latch = latch;
        anchor_units = 128'(word) << NsFracW;
      end
      check(!agrees && (128'(word) << NsFracW) + (128'(1) << NsFracW) >
            anchor_units + 128'(model_inc) * 128'(latch - anchor_latch) &&
            (128'(word) << NsFracW) < anchor_units + (128'(1) << NsFracW) +
            128'(model_inc) * 128'(latch - anchor_latch), $sformatf(
            "%s: local time in cycle jam_i + %0d is the jammed time (%0d ns)",
            what,
            latch - jam,
            word
            ));
    end else begin
      check(agrees, $sformatf(
            "%s: local time in cycle jam_i + %0d is %s (%0d ns)",
            what,
            latch - jam,
            on_load ? "the loaded time" : "the time without the jam",
            word
            ));
    end
  end
  if (!two_steps)
    check(first_latch <= jam_step + 2, $sformatf(
          "%s: reads from cycle jam_i + %0d, by the jam's step cycle + 2", what,
          first_latch - jam));

  // the master's next second moves at the same distance from the record in every jam
  while (cycle < nco_record_cycle + NcoJamMoveAt) @(posedge clk);
  nco_next_second();

  // the outputs resume at the loaded time's next second
  nco_cycle_of(nco_time(value.sec + 1, 0), second_cycle);
  while (cycle < second_cycle + 4) @(posedge clk);
  nco_strobes_follow($sformatf("%s, before the step", what), jam - NcoJamStrobeLead, quiet_from,
                     periods);
  check(nco_strobe_count(0, quiet_from, second_cycle - 1) +
        nco_strobe_count(1, quiet_from, second_cycle - 1) +
        nco_strobe_count(2, quiet_from, second_cycle - 1) == 0, $sformatf(
        "%s: no strobe from cycle jam_i + %0d to the loaded time's next second", what,
        quiet_from - jam));
  nco_strobes_follow($sformatf("%s, at the second", what), second_cycle, second_cycle + 4,
                     periods);
  for (int g = 0; g < 3; g++)
    check(nco_strobed(g, second_cycle), $sformatf(
          "%s: %s strobes at the loaded time's next second, %0d cycles after the load", what,
          NcoGenerator[g], second_cycle - load_step));
  check(time_valid === 1'b0, $sformatf("%s: TIME_VALID low after the PPS strobe", what));

  // the epoch boundary placed by the previous load
  check(nco_has_edge(nco_units(nco_history[jam + nco_edge_target(d, parity)]), model_inc,
                     epoch_period), $sformatf(
        "%s: epoch boundary of the time without the jam in cycle jam_i + %0d", what,
        nco_edge_target(d, parity)));
  quiet_edges = 0;
  for (longint c = quiet_from; c < load_step; c++)
    for (int g = 0; g < 3; g++)
      if (nco_has_edge(nco_units(nco_history[c]), model_inc, periods[g])) quiet_edges++;

  // epoch ticks of the time without the jam up to the quiet window, none in it, and from the
  // first epoch boundary more than 1,023 ns after the loaded time
  nco_epoch_count(epochs_after, epoch_latch_after);
  first_tick = nco_units(nco_time(value.sec, value.ns + 1024));
  first_tick = (first_tick + (128'(epoch_period) << NsFracW) - 1) /
      (128'(epoch_period) << NsFracW) * (128'(epoch_period) << NsFracW);
  wait_cycles(3);
  ticks = 0;
  near_tick = 0;
  for (longint c = epoch_latch - 2; c <= epoch_latch_after + 2; c++) begin
    logic [127:0] at;
    bit tick;
    at = nco_units(nco_history[c]);
    if (c > load_step)
      tick = nco_has_edge(at, model_inc, epoch_period) && at + 128'(model_inc) > first_tick;
    else tick = c < quiet_from && nco_has_edge(at, model_inc, epoch_period);
    if (tick && c >= epoch_latch && c < epoch_latch_after) ticks++;
    if (tick && (c >= epoch_latch - 2 && c <= epoch_latch + 2 ||
                 c >= epoch_latch_after - 2 && c <= epoch_latch_after + 2))
      near_tick++;
  end
  check(near_tick == 0, $sformatf("%s: no epoch tick within two cycles of a count read", what));
  check(epochs_after - epochs == ticks, $sformatf(
        "%s: epoch count %0d to %0d, %0d ticks expected", what, epochs, epochs_after, ticks));

  nco_jam_count(count_after);
  check(count_after == (count + (two_steps ? 2 : 1)) % 256, $sformatf(
        "%s: jam count %0d to %0d, %0d expected", what, count, count_after,
        (count + (two_steps ? 2 : 1)) % 256));
  reg_read(RegIntStatus, status);
  check(status[IntJam], $sformatf("%s: the loop asked for the jam (status 0x%08h)", what, status
        ));
  $display("%s: reads from jam_i + %0d, jam count %0d to %0d, %0d epoch ticks, %0d edges of the time without the jam held back, outputs resumed %0d cycles after the load",
           what, first_latch - jam, count, count_after, ticks, quiet_edges,
           second_cycle - load_step);
  if (anchor_latch >= 0)
    $display("%s: jammed time %0d ns in cycle jam_i + %0d", what, anchor_units >> NsFracW,
             anchor_latch - jam);
endtask

task automatic case_nco_load_jam(input bit late);
  local_time_t value;
  longint last_on;
  longint first_off;
  longint step_low;
  longint step_high;
  longint unsigned periods[3];
  int unsigned count;
  int unsigned count_after;
  logic [31:0] status;
  logic [31:0] prog_period;
  logic [31:0] epoch_period;
  longint called;
  longint first_record;
  int loads[$];

  void'($value$plusargs("JAM_STEP=%d", nco_jam_step_cycles));
  setup_time_run(5.0e6, 250, NcoJamFirstStart, 0.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  captures_off();
  reg_write(chan_reg(1, ChanCtrl), 32'h0);
  reg_read(RegNcoProgPeriod, prog_period);
  periods = '{64'd1_000_000_000, 64'd100, 64'(prog_period)};
  reg_read(RegNcoEpochPeriod, epoch_period);
  u_sink.ready_percent = 100;
  check_record_age = 1'b0;
  monitor_records = 1'b1;
  nco_recording = 1'b1;
  nco_spacing_on = 1'b1;
  nco_strobe_recording = 1'b1;
  value = nco_time(48'd7, 999_945_000);
  wait_cycles(2);
  #0.1;
  called = cycle;
  reg_read(RegNcoTimeNs, status);
  nco_read_cycles = int'(cycle - called);
  nco_load_at(0, nco_time(48'd5, 0), "first load");

  // loads up to NcoJamDropLast drop the jam before the generators take it, the later ones
  // before its step cycle after they have
  if (late) begin
    for (int d = NcoJamDropLast + 1; d < nco_jam_step_cycles; d++) loads.push_back(d);
  end else begin
    for (int d = 0; d <= NcoJamDropLast; d++) loads.push_back(d);
    for (int d = nco_jam_step_cycles; d <= nco_jam_step_cycles + 2; d++) loads.push_back(d);
  end

  // calibration, with irq_o on the jam alone, which rises two cycles after the loop's request
  step_low  = -1;
  step_high = -1;
  reg_write(RegIntEnable, 32'h1 << IntJam);
  for (int run = 0; run < 2; run++) begin
    nco_wait_jam_record($sformatf("calibration %0d", run));
    if (nco_record_cycle < 0) return;
    nco_jam_count(count);
    take_interrupts(status);
    wait_cycles(4);
    nco_irq_rise = -1;
    nco_bracket(nco_record_cycle + NcoJamReadFrom, run, last_on, first_off);
    check(last_on >= 0 && first_off >= 0, $sformatf(
          "calibration %0d: local time steps within %0d cycles of the record",
          run,
          NcoJamReadFrom + NcoJamReadSpan
          ));
    if (last_on < 0 || first_off < 0) return;
    nco_jam_count(count_after);
    check(count_after == (count + 1) % 256, $sformatf(
          "calibration %0d: one jam count increment (%0d to %0d)", run, count, count_after));
    check(nco_irq_rise >= 0 && first_off - 1 - nco_irq_rise + 2 >= nco_jam_step_cycles &&
          last_on - nco_irq_rise + 2 <= nco_jam_step_cycles, $sformatf(
          "calibration %0d: local time steps %0d cycles after the loop's request (%0d to %0d)",
          run,
          nco_jam_step_cycles,
          last_on - nco_irq_rise + 2,
          first_off - 1 - nco_irq_rise + 2
          ));
    if (run == 0 || last_on - nco_record_cycle > step_low) step_low = last_on - nco_record_cycle;
    if (run == 0 || first_off - 1 - nco_record_cycle < step_high)
      step_high = first_off - 1 - nco_record_cycle;
    if (run == 0 || step_low != step_high) begin
      first_record = nco_record_cycle;
      nco_load_at(nco_record_cycle + NcoJamMoveAt, value, $sformatf("calibration %0d", run));
    end else begin
      nco_record_spacing = nco_record_cycle - first_record;
      nco_load_at(nco_record_cycle + NcoJamMoveAt, nco_placed_value(
                  value, nco_record_cycle + NcoJamMoveAt, nco_record_cycle + nco_record_spacing +
                  step_low - nco_jam_step_cycles + nco_edge_target(loads[0], 0),
                  64'(epoch_period)), "calibration 1");
    end
    nco_next_second();
  end
  reg_write(RegIntEnable, 32'h0);
  take_interrupts(status);
  check(step_low == step_high, $sformatf(
        "jam step cycle found (%0d to %0d after the record)", step_low, step_high));
  if (step_low != step_high) return;
  $display("jam step cycle %0d cycles after the start-of-second record, jam_i %0d, records %0d cycles apart, programmable period %0d ns, epoch period %0d ns",
           step_low, step_low - nco_jam_step_cycles, nco_record_spacing, prog_period,
           epoch_period);

  // each load twice, the next trial's edge placed by the load before it
  foreach (loads[i]) begin
    for (int parity = 0; parity < 2; parity++)
      nco_load_jam_trial(loads[i], parity, step_low, value, periods, 64'(epoch_period),
                         parity == 0 ? nco_edge_target(loads[i], 1) :
                         i + 1 < loads.size() ? nco_edge_target(loads[i+1], 0) : -1);
  end

  // the step cycle found at first still holds
  nco_wait_jam_record("check");
  if (nco_record_cycle < 0) return;
  nco_bracket(nco_record_cycle + NcoJamReadFrom, 0, last_on, first_off);
  check(last_on - nco_record_cycle <= step_low && first_off - 1 - nco_record_cycle >= step_low,
        $sformatf(
        "jam step cycle again %0d after the record (%0d to %0d)",
        step_low,
        last_on - nco_record_cycle,
        first_off - 1 - nco_record_cycle
        ));
endtask

task automatic run_sys_nco_case(input string name, output bit known);
  known = 1'b1;
  case (name)
    "nco_load_jam": case_nco_load_jam(1'b0);
    "nco_load_jam_late": case_nco_load_jam(1'b1);
    "nco_step_spacing": case_nco_step_spacing();
    "nco_inc_scale": case_nco_inc_scale();
    "nco_second_wrap": case_nco_second_wrap();
    default: known = 1'b0;
  endcase
endtask
