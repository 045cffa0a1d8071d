`timescale 1ns / 1ps

module tb_nco;
  import cbm_pkg::*;
  import cbm_nco_pkg::*;

  localparam longint unsigned Second = 64'd1_000_000_000;
  localparam int unsigned FracUnit = 48;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam logic [IncW-1:0] NominalInc = IncW'(3) << NsFracW;
  localparam logic [31:0] NominalScale = 32'h5555_5555;
  localparam int unsigned IncLatency = 9;
  localparam int unsigned ScaleLatency = 11;
  localparam int unsigned JamLatency = 10;
  localparam int unsigned LoadLatency = 7;
  // a load presented this many cycles after jam_i, or fewer, drops the jam
  localparam int unsigned LoadDropsJam = 9;
  // from this many cycles after jam_i the generators hold the jammed time
  localparam int unsigned JamReachesEdges = 6;
  localparam int unsigned LateDrops = LoadDropsJam - JamReachesEdges + 1;
  localparam logic [127:0] TimeRange = ((128'(1) << SecW) * Second) << FracUnit;

  logic clk;
  logic rst_n;
  nco_cfg_t cfg;
  logic signed [FreqW-1:0] freq;
  logic jam;
  time_step_t jam_step;
  logic load;
  local_time_t load_time;
  logic valid_clear;
  frame_t frame;
  logic [3:0] frame_phase;

  local_time_t time_value;
  logic [IncW-1:0] increment;
  logic [EpochCountW-1:0] epoch_count;
  logic [JamCountW-1:0] jam_count;
  frame_stamp_t frame_stamp;
  logic frame_stamp_valid;
  edge_out_t edges[NumEdges];
  logic time_valid;
  logic loaded;
  epoch_tick_t epoch_tick;
  logic stepped;
  // the epoch tick seeds after a step to the first boundary this far after the new time
  localparam longint unsigned SeedLeadNs = 1024;

  // a new period reaches the published cycles after the generator latency
  localparam int unsigned EdgeLatency = 5;
  logic [PeriodW-1:0] prog_history[EdgeLatency+1];
  logic [PeriodW-1:0] prog_in_force;
  logic [31:0] scale_history[ScaleLatency+1];
  logic [PeriodW-1:0] epoch_history[EdgeLatency+1];
  logic [PeriodW-1:0] epoch_in_force;

  int passed;
  int failed;
  longint unsigned cycle;
  longint unsigned jam_presented;
  int pps_before;
  bit reset_seen;
  bit first_strobe_seen[NumEdges];
  int first_strobes;

  cbm_nco dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .freq_i             (freq),
      .jam_i              (jam),
      .jam_step_i         (jam_step),
      .load_i             (load),
      .load_time_i        (load_time),
      .valid_clear_i      (valid_clear),
      .frame_i            (frame),
      .frame_phase_i      (frame_phase),
      .time_o             (time_value),
      .increment_o        (increment),
      .epoch_count_o      (epoch_count),
      .jam_count_o        (jam_count),
      .frame_stamp_o      (frame_stamp),
      .frame_stamp_valid_o(frame_stamp_valid),
      .edges_o            (edges),
      .epoch_o            (epoch_tick),
      .stepped_o          (stepped),
      .time_valid_o       (time_valid),
      .loaded_o           (loaded)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // time as one number of 2^-48 ns, seconds included
  function automatic logic [127:0] flat(input local_time_t t);
    return ((128'(t.sec) * Second + 128'(t.ns)) << FracUnit) + 128'(t.frac);
  endfunction

  function automatic local_time_t unflat(input logic [127:0] v);
    local_time_t t;
    logic [127:0] whole;
    whole  = v >> FracUnit;
    t.frac = v[FracUnit-1:0];
    t.sec  = SecW'(whole / Second);
    t.ns   = NsW'(whole % Second);
    return t;
  endfunction

  function automatic logic [IncW-1:0] expected_increment(input logic [IncW-1:0] nominal,
                                                         input logic signed [FreqW-1:0] word);
    longint sum;
    sum = longint'(nominal) + longint'(word);
    if (sum <= 0) return IncW'(1);
    if (sum >= (longint'(1) << IncW)) return '1;
    return IncW'(sum);
  endfunction

  function automatic longint unsigned period_of(input int g);
    case (g)
      EdgePps:  return Second;
      Edge10M:  return 64'd100;
      EdgeProg: return 64'(prog_in_force);
      default:  return 64'(epoch_in_force);
    endcase
  endfunction

  // code from the distance to the edge, in 2^-48 ns
  function automatic logic [16:0] code_of(input logic [63:0] distance, input logic [31:0] scale);
    logic [127:0] product;
    product = 128'(distance >> 28) * 128'(scale);
    product = (product + (128'(1) << 35)) >> 36;
    if (product > 128'hFFFF) return 17'h1FFFF;
    return 17'(product);
  endfunction

  // a requested step, in the order the steps land
  typedef struct {
    bit load;
    logic [127:0] step;
    local_time_t value;
    longint unsigned presented;
    longint unsigned due;
  } step_request_t;

  // a jam dropped after the generators took it: its step, the cycle in which it would have
  // stepped, and the load's step cycle, which ends the silent cycles
  typedef struct {
    logic [127:0] step;
    longint unsigned step_cycle;
    longint unsigned quiet_end;
    int offset;
  } late_drop_t;

  // monitor state
  local_time_t previous_time;
  logic [IncW-1:0] previous_increment;
  logic [JamCountW-1:0] previous_jam_count;
  logic previous_valid;
  logic [127:0] edge_floor[NumEdges];
  step_request_t requests[$];
  late_drop_t late_drops[$];
  int silenced[LateDrops];
  int given_way_late[LateDrops];
  bit strobe_held[NumEdges];
  bit strobe_kept[NumEdges];
  int strobes_dropped[NumEdges];
  logic [IncW-1:0] increment_history[IncLatency+1];
  logic [IncW-1:0] previous_nominal;
  int strobes_seen[NumEdges];
  int saturated_seen;
  int steps_seen;
  logic expect_valid_after_pps;
  bit valid_stays_low;
  logic previous_pps;
  logic [EpochCountW-1:0] previous_epoch_count;
  edge_out_t previous_edges[NumEdges];
  epoch_tick_t previous_tick;
  logic previous_stepped;
  int epoch_numbers_checked;
  int jam_ticks_checked;
  logic [127:0] step_time;
  bit awaiting_tick;
  logic [3:0] previous_phase;
  local_time_t stamp_time;
  logic [IncW-1:0] stamp_increment;
  frame_t stamp_frame;
  logic [JamCountW-1:0] stamp_jam_count;
  logic [EpochCountW-1:0] stamp_epoch_count;
  logic stamp_due;

  task automatic reset_monitor();
    previous_valid = 1'b0;
    for (int g = 0; g < NumEdges; g++) edge_floor[g] = '0;
    requests.delete();
    late_drops.delete();
    for (int g = 0; g < NumEdges; g++) strobe_held[g] = 1'b0;
    for (int g = 0; g < NumEdges; g++) strobe_kept[g] = 1'b0;
    expect_valid_after_pps = 1'b0;
    valid_stays_low = 1'b0;
    previous_pps = 1'b0;
    for (int g = 0; g < NumEdges; g++) previous_edges[g] = '0;
    previous_tick = '0;
    previous_stepped = 1'b0;
    awaiting_tick = 1'b0;
    previous_epoch_count = '0;
    stamp_due = 1'b0;
    for (int g = 0; g < NumEdges; g++) first_strobe_seen[g] = 1'b0;
    for (int i = 0; i <= EdgeLatency; i++) prog_history[i] = cfg.prog_period;
    prog_in_force = cfg.prog_period;
    for (int i = 0; i <= ScaleLatency; i++) scale_history[i] = cfg.code_scale;
    for (int i = 0; i <= EdgeLatency; i++) epoch_history[i] = cfg.epoch_period;
    epoch_in_force = cfg.epoch_period;
    for (int i = 0; i <= IncLatency; i++) increment_history[i] = NominalInc;
    previous_nominal = NominalInc;
  endtask

  // a discontinuity restarts every generator at the next whole second, except the epoch tick,
  // which takes the first epoch boundary at least the lead after the new time
  task automatic first_edges(input local_time_t t, output logic [127:0] floors[NumEdges]);
    logic [127:0] target;
    logic [127:0] period;
    for (int g = 0; g < NumEdges; g++) floors[g] = 128'(t.sec + 1) * Second << FracUnit;
    target = 128'(t.sec) * Second + 128'(t.ns) + 128'(SeedLeadNs);
    period = 128'(epoch_in_force);
    floors[EdgeEpoch] = ((target + period - 1) / period * period) << FracUnit;
  endtask

  task automatic raise_floors(input local_time_t t);
    first_edges(t, edge_floor);
  endtask

  // strobes of the previous cycle, judged once its successor shows whether it was a step; no
  // strobe is due from the step cycle of a jam dropped late to the load's step cycle
  task automatic judge_edges(input logic [127:0] start, input logic [IncW-1:0] length,
                             input edge_out_t seen[NumEdges], input epoch_tick_t tick,
                             input bit step, input int quiet_offset);
    for (int g = 0; g < NumEdges; g++) begin
      logic [127:0] unit;
      logic [127:0] candidate;
      logic [127:0] distance;
      bit expected;
      unit = 128'(period_of(g)) << FracUnit;
      candidate = ((start + unit - 1) / unit) * unit;
      if (candidate < edge_floor[g]) candidate = edge_floor[g];
      distance = candidate - start;
      expected = (distance < 128'(length)) && !step;
      if (expected && quiet_offset >= 0) begin
        silenced[quiet_offset-int'(JamReachesEdges)]++;
        expected = 1'b0;
      end
      if (seen[g].strobe) strobes_seen[g]++;
      // a missing strobe is judged with the next cycle, which may turn out to be a step
      strobe_held[g] = expected && !seen[g].strobe;
      strobe_kept[g] = expected && seen[g].strobe;
      if (!strobe_held[g]) begin
        check(seen[g].strobe == expected, $sformatf(
              "edge %0d strobe, expected %0d at %0d ns, edge %0d ns", g, expected,
              start >> FracUnit, candidate >> FracUnit));
      end
      if (seen[g].strobe && expected) begin
        logic [16:0] code;
        real step_ns;
        real rebuilt;
        real exact;
        code = code_of(64'(distance), scale_history[ScaleLatency]);
        if (code == 17'h1FFFF) begin
          saturated_seen++;
          check(seen[g].code == 16'hFFFF, "code saturates");
        end else begin
          check(seen[g].code == code[15:0], $sformatf(
                "edge %0d code %h, expected %h", g, seen[g].code, code[15:0]));
          // converter model: edge = cycle time + code / scale
          step_ns = 65536.0 / real'(scale_history[ScaleLatency]);
          rebuilt = real'(seen[g].code) * step_ns;
          exact   = real'(distance) / (2.0 ** 48);
          check((rebuilt - exact) <= step_ns && (exact - rebuilt) <= step_ns, $sformatf(
                "edge %0d rebuilt %.9f ns, exact %.9f ns, more than one code step apart",
                g,
                rebuilt,
                exact
                ));
        end
        edge_floor[g] = candidate + 1;
      end
      // the epoch tick names the boundary it marks
      if (g == EdgeEpoch) begin
        check(tick.tick == seen[g].strobe, "epoch boundary valid with the strobe");
        if (seen[g].strobe && expected) begin
          logic [127:0] whole;
          whole = candidate >> FracUnit;
          check(tick.sec == SecW'(whole / Second) && tick.ns == NsW'(whole % Second) &&
                    tick.number == EpochNumW'((whole % Second) / 128'(epoch_in_force)),
                $sformatf("epoch boundary %0d s %0d ns number %0d, expected %0d s %0d ns",
                          tick.sec, tick.ns, tick.number, whole / Second, whole % Second));
          epoch_numbers_checked++;
          // after a step the tick comes back within one epoch and the lead
          if (awaiting_tick) begin
            check(candidate - step_time <= (128'(epoch_in_force) + 128'(SeedLeadNs)) << FracUnit,
                  "epoch tick back within one epoch of the step");
            awaiting_tick = 1'b0;
            jam_ticks_checked++;
          end
        end
      end
    end
  endtask

  // the strobe of the cycle before a step gives way exactly when the generator's first edge
  // of the new time falls in the cycle after the step; for a jam dropped late, the new time is
  // the jammed time that the generators hold
  task automatic judge_before_step(input bit held[NumEdges], input bit kept[NumEdges],
                                   input bit step, input logic [127:0] now,
                                   input logic [127:0] floors[NumEdges], input int late_offset);
    for (int g = 0; g < NumEdges; g++) begin
      bit first_edge_now;
      first_edge_now = step && (floors[g] - now < 128'(increment));
      if (held[g]) begin
        check(first_edge_now, $sformatf("edge %0d strobe missing in cycle %0d", g, cycle - 2));
        if (first_edge_now && late_offset >= 0) begin
          given_way_late[late_offset-int'(JamReachesEdges)]++;
        end else if (first_edge_now) begin
          strobes_dropped[g]++;
        end
      end
      if (kept[g]) begin
        check(!first_edge_now, $sformatf(
              "edge %0d strobes in the cycles before and after a step", g));
      end
    end
  endtask

  task automatic monitor_cycle();
    logic [127:0] now;
    logic [127:0] expected_next;
    logic live;
    logic discontinuity;
    logic wrapped;
    bit held_before[NumEdges];
    bit kept_before[NumEdges];
    int quiet_offset;
    int late_offset;
    logic [127:0] late_step;
    now  = flat(time_value);
    live = (increment != '0);
    held_before = strobe_held;
    kept_before = strobe_kept;

    // every generator's first strobe after reset is at local time zero, with code 0
    for (int g = 0; g < NumEdges; g++) begin
      if (edges[g].strobe && !first_strobe_seen[g]) begin
        first_strobe_seen[g] = 1'b1;
        first_strobes++;
        check(now == 0 && edges[g].code == '0, $sformatf(
              "edge %0d first strobe at %0d s %0d ns with code %h, expected 0 s and code 0", g,
              time_value.sec, time_value.ns, edges[g].code));
      end
    end

    // published increment follows the loop word, and the nominal increment one cycle later
    for (int i = IncLatency; i > 0; i--) increment_history[i] = increment_history[i-1];
    increment_history[0] = expected_increment(previous_nominal, freq);
    previous_nominal = cfg.nominal_inc;
    if (live && previous_valid) begin
      check(increment == increment_history[IncLatency], "increment follows nominal plus word");
    end

    // the code of a cycle uses the scale committed with its nominal increment
    for (int i = ScaleLatency; i > 0; i--) scale_history[i] = scale_history[i-1];
    scale_history[0] = cfg.code_scale;

    discontinuity = 1'b0;
    wrapped = 1'b0;
    if (live && previous_valid) begin
      logic [PeriodW-1:0] prog_now;
      // the seconds wrap modulo 2^48
      expected_next = flat(previous_time) + 128'(previous_increment);
      if (expected_next >= TimeRange) begin
        expected_next = expected_next - TimeRange;
        wrapped = 1'b1;
      end
      if (now != expected_next) begin
        discontinuity = 1'b1;
        steps_seen++;
        check(jam_count == previous_jam_count + 1'b1, "discontinuity counted as a jam");
        if (requests.size() == 0) begin
          check(1'b0, "discontinuity without a request");
        end else begin
          step_request_t request;
          request = requests.pop_front();
          check(cycle == request.due, $sformatf(
                "%s presented in cycle %0d steps local time in cycle %0d, expected %0d",
                request.load ? "load" : "jam", request.presented, cycle - 1, request.due - 1));
          if (request.load) begin
            check(time_value == request.value, "software load value");
          end else begin
            check(now == expected_next + request.step, "jam step value");
          end
        end
      end else begin
        check(now > flat(previous_time) || wrapped, "local time monotonic");
        check(jam_count == previous_jam_count, "jam count steady");
      end
      quiet_offset = -1;
      late_offset = -1;
      late_step = '0;
      foreach (late_drops[i]) begin
        if (cycle - 1 >= late_drops[i].step_cycle && cycle - 1 <= late_drops[i].quiet_end) begin
          quiet_offset = late_drops[i].offset;
        end
        if (cycle - 1 == late_drops[i].step_cycle) begin
          late_offset = late_drops[i].offset;
          late_step = late_drops[i].step;
        end
      end
      judge_edges(flat(previous_time), previous_increment, previous_edges, previous_tick,
                  discontinuity, quiet_offset);
      check(previous_stepped == discontinuity, "stepped marks the step cycle");
      if (wrapped) begin
        for (int g = 0; g < NumEdges; g++) begin
          edge_floor[g] = (edge_floor[g] >= TimeRange) ? edge_floor[g] - TimeRange : '0;
        end
        step_time = step_time - TimeRange;
      end
      if (discontinuity) begin
        raise_floors(time_value);
        step_time = now;
        awaiting_tick = 1'b1;
      end
      if (late_offset >= 0) begin
        logic [127:0] jammed;
        logic [127:0] jammed_floors[NumEdges];
        jammed = now + late_step;
        first_edges(unflat(jammed), jammed_floors);
        judge_before_step(held_before, kept_before, 1'b1, jammed, jammed_floors, late_offset);
      end else begin
        judge_before_step(held_before, kept_before, discontinuity, now, edge_floor, -1);
      end
      for (int i = late_drops.size() - 1; i >= 0; i--) begin
        if (cycle - 1 >= late_drops[i].quiet_end) late_drops.delete(i);
      end
      if (requests.size() != 0 && cycle >= requests[0].due) begin
        check(1'b0, $sformatf("%s presented in cycle %0d has not stepped local time",
                              requests[0].load ? "load" : "jam", requests[0].presented));
        void'(requests.pop_front());
      end
      for (int i = EdgeLatency; i > 0; i--) prog_history[i] = prog_history[i-1];
      prog_history[0] = cfg.prog_period;
      prog_now = prog_history[EdgeLatency];
      if (prog_now != prog_in_force) begin
        edge_floor[EdgeProg] = 128'(time_value.sec + 1) * Second << FracUnit;
        prog_in_force = prog_now;
      end
      for (int i = EdgeLatency; i > 0; i--) epoch_history[i] = epoch_history[i-1];
      epoch_history[0] = cfg.epoch_period;
      if (epoch_history[EdgeLatency] != epoch_in_force) begin
        edge_floor[EdgeEpoch] = 128'(time_value.sec + 1) * Second << FracUnit;
        epoch_in_force = epoch_history[EdgeLatency];
        awaiting_tick = 1'b0;
      end
    end else begin
      for (int g = 0; g < NumEdges; g++) begin
        check(!edges[g].strobe || live, "no strobe before time runs");
      end
    end

    // time valid rises the cycle after the first second past a loop jam
    if (valid_stays_low) check(!time_valid, "TIME_VALID low while a dropped jam passes");
    if (previous_pps && expect_valid_after_pps) begin
      check(time_valid, "time valid after the second");
      expect_valid_after_pps = 1'b0;
    end
    previous_pps = edges[EdgePps].strobe;

    // epoch count
    if (previous_valid) begin
      if (previous_edges[EdgeEpoch].strobe) begin
        check(epoch_count == previous_epoch_count + 1'b1, "epoch count steps");
      end else begin
        check(epoch_count == previous_epoch_count, "epoch count steady");
      end
    end
    previous_epoch_count = epoch_count;

    // frame stamp from the step cycle
    if (stamp_due) begin
      check(frame_stamp_valid, "frame stamp valid");
      check(
          frame_stamp.frame == stamp_frame && frame_stamp.time_stamp == stamp_time
            && frame_stamp.increment == stamp_increment
            && frame_stamp.jam_count == stamp_jam_count
            && frame_stamp.epoch_count == stamp_epoch_count,
          "frame stamp contents");
    end else begin
      check(!frame_stamp_valid, "frame stamp only at the step");
    end
    stamp_due = (frame_phase == 0);
    stamp_time = time_value;
    stamp_increment = increment;
    stamp_frame = frame;
    stamp_jam_count = jam_count;
    stamp_epoch_count = epoch_count;

    previous_time = time_value;
    previous_increment = increment;
    previous_jam_count = jam_count;
    previous_edges = edges;
    previous_tick = epoch_tick;
    previous_stepped = stepped;
    previous_valid = live;
  endtask

  // the bench judges nothing before the first reset, because a power-up state may strobe
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      for (int g = 0; g < NumEdges; g++) begin
        check(!edges[g].strobe, $sformatf("edge %0d quiet in reset", g));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
      monitor_cycle();
      frame_phase <= frame_phase + 1'b1;
      if (frame_phase == 4'hF) frame <= frame + 1'b1;
    end
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // expected step of a jam or load presented in the next cycle, called at a negative edge
  function automatic void expect_jam(input longint signed seconds, input longint unsigned ns,
                                     input logic [NsFracW-1:0] fraction);
    step_request_t request;
    request.load = 1'b0;
    request.step = ((128'(seconds) * Second + 128'(ns)) << FracUnit) + 128'(fraction);
    request.value = '0;
    request.presented = cycle + 1;
    request.due = cycle + 2 + JamLatency;
    requests.push_back(request);
    jam_presented = request.presented;
  endfunction

  // a load drops every jam presented up to LoadDropsJam cycles before it, and silences the
  // generators from the step cycle of a jam that they already took to its own
  function automatic void expect_load(input local_time_t value);
    step_request_t request;
    for (int i = requests.size() - 1; i >= 0; i--) begin
      if (!requests[i].load && cycle + 1 - requests[i].presented <= LoadDropsJam) begin
        if (cycle + 1 - requests[i].presented >= JamReachesEdges) begin
          late_drop_t late;
          late.step = requests[i].step;
          late.step_cycle = requests[i].presented + JamLatency;
          late.quiet_end = cycle + 1 + LoadLatency;
          late.offset = int'(cycle + 1 - requests[i].presented);
          late_drops.push_back(late);
        end
        requests.delete(i);
      end
    end
    request.load = 1'b1;
    request.step = '0;
    request.value = value;
    request.presented = cycle + 1;
    request.due = cycle + 2 + LoadLatency;
    requests.push_back(request);
  endfunction

  task automatic request_load(input local_time_t value);
    @(negedge clk);
    load = 1'b1;
    load_time = value;
    expect_load(value);
    @(negedge clk);
    load = 1'b0;
  endtask

  task automatic request_jam(input longint signed seconds, input longint unsigned ns,
                             input logic [NsFracW-1:0] fraction);
    @(negedge clk);
    jam = 1'b1;
    jam_step.sec = SecW'(seconds);
    jam_step.ns = NsW'(ns);
    jam_step.frac = fraction;
    expect_jam(seconds, ns, fraction);
    @(negedge clk);
    jam = 1'b0;
  endtask

  // jam_i and load_i in one window, the load offset cycles after the jam (before it when
  // negative)
  task automatic present_jam_load(input int offset, input local_time_t value,
                                  input longint signed seconds, input longint unsigned ns,
                                  input logic [NsFracW-1:0] fraction);
    int first;
    int last;
    first = (offset < 0) ? offset : 0;
    last  = (offset > 0) ? offset : 0;
    @(negedge clk);
    for (int t = first; t <= last; t++) begin
      jam  = (t == 0);
      load = (t == offset);
      if (t == 0) begin
        jam_step.sec = SecW'(seconds);
        jam_step.ns = NsW'(ns);
        jam_step.frac = fraction;
        expect_jam(seconds, ns, fraction);
      end
      if (t == offset) begin
        load_time = value;
        expect_load(value);
      end
      @(negedge clk);
    end
    jam  = 1'b0;
    load = 1'b0;
  endtask

  task automatic clear_valid();
    @(negedge clk);
    valid_clear = 1'b1;
    @(negedge clk);
    valid_clear = 1'b0;
  endtask

  // local time of cycle m, called at a negative edge no later than in cycle m
  task automatic time_in_cycle(input longint unsigned m, output local_time_t t);
    check(cycle < m, $sformatf("cycle %0d read after it passed", m));
    while (cycle + 1 < m) @(negedge clk);
    t = time_value;
  endtask

  // A load from eight cycles before to 17 cycles after a jam. An earlier load places local
  // time so that, for the crossing cases, the time without the jam reaches the next second in
  // the first (crossing 1) or second (crossing 2) cycle after the jam's step cycle.
  task automatic load_jam_case(input int offset, input int crossing, input longint signed seconds,
                               input longint unsigned ns, input logic [NsFracW-1:0] fraction);
    localparam int unsigned Settle = 20;
    logic [JamCountW-1:0] count_before;
    int steps_before;
    int expected_steps;
    bit dropped;
    longint unsigned start_sec;
    int lead_cycles;
    local_time_t before_crossing;
    local_time_t after_crossing;
    start_sec = 64'(100 + 40 * crossing + offset);
    lead_cycles = (crossing == 0) ? 300 : int'(Settle) + 2 + crossing;
    clear_valid();
    run(50);
    request_load(before_second(start_sec, lead_cycles, 64'd3 << (FracUnit - 1), NominalInc));
    run(Settle);
    count_before = jam_count;
    steps_before = steps_seen;
    dropped = (offset >= 0) && (offset <= int'(LoadDropsJam));
    expected_steps = dropped ? 1 : 2;
    valid_stays_low = dropped;
    present_jam_load(offset, before_second(64'(500 + offset), 300, 64'd0, NominalInc), seconds, ns,
                     fraction);

    // the taken-back time crosses the second exactly where the crossing case puts it
    if (crossing != 0 && offset >= crossing + 3 && offset <= int'(LoadDropsJam)) begin
      time_in_cycle(jam_presented + JamLatency + longint'(crossing) - 1, before_crossing);
      time_in_cycle(jam_presented + JamLatency + longint'(crossing), after_crossing);
      check(before_crossing.sec == SecW'(start_sec) && after_crossing.sec == SecW'(start_sec + 1),
            $sformatf("load %0d cycles after the jam, crossing %0d: %0d s then %0d s", offset,
                      crossing, before_crossing.sec, after_crossing.sec));
    end

    run(700);
    valid_stays_low = 1'b0;
    check(jam_count == count_before + JamCountW'(expected_steps), $sformatf(
          "load %0d cycles after the jam: jam count %0d, expected %0d", offset,
          jam_count - count_before, expected_steps));
    check(steps_seen == steps_before + expected_steps, $sformatf(
          "load %0d cycles after the jam: %0d steps, expected %0d", offset,
          steps_seen - steps_before, expected_steps));
    // only a jam after the load leaves TIME_VALID to rise at the next second
    check(time_valid == (offset < 0), $sformatf(
          "load %0d cycles after the jam: TIME_VALID %0d after the second", offset, time_valid));
  endtask

  // jam_i high in two consecutive cycles, alone (offset 0) or with a load offset cycles after
  // it; the first cycle's jam is the one taken
  task automatic held_jam_case(input int offset);
    logic [JamCountW-1:0] count_before;
    int steps_before;
    clear_valid();
    run(50);
    count_before = jam_count;
    steps_before = steps_seen;
    @(negedge clk);
    for (int t = 0; t <= ((offset > 1) ? offset : 1); t++) begin
      jam = (t <= 1);
      jam_step.sec = '0;
      jam_step.ns = NsW'((t == 0) ? 700 : 900);
      jam_step.frac = '0;
      if (t == 0) expect_jam(64'sd0, 64'd700, '0);
      load = (offset > 0) && (t == offset);
      if (load) begin
        load_time = before_second(64'd900, 300, 64'd0, NominalInc);
        expect_load(load_time);
      end
      @(negedge clk);
    end
    jam  = 1'b0;
    load = 1'b0;
    run(700);
    check(jam_count == count_before + 1'b1 && steps_seen == steps_before + 1, $sformatf(
          "jam held two cycles, load after %0d: %0d steps", offset, steps_seen - steps_before));
  endtask

  // loads four and five cycles after a jam, so the first load cancels the jam in its add
  // stage and the second finds it in the accumulator
  task automatic two_loads_case();
    logic [JamCountW-1:0] count_before;
    int steps_before;
    clear_valid();
    run(50);
    count_before = jam_count;
    steps_before = steps_seen;
    valid_stays_low = 1'b1;
    @(negedge clk);
    for (int t = 0; t <= 5; t++) begin
      jam = (t == 0);
      load = (t >= 4);
      if (t == 0) begin
        jam_step.sec = SecW'(1);
        jam_step.ns = NsW'(250);
        jam_step.frac = '0;
        expect_jam(64'sd1, 64'd250, '0);
      end
      if (load) begin
        load_time = before_second(64'(950 + t), 300, 64'd0, NominalInc);
        expect_load(load_time);
      end
      @(negedge clk);
    end
    jam  = 1'b0;
    load = 1'b0;
    run(700);
    valid_stays_low = 1'b0;
    check(jam_count == count_before + 2'd2 && steps_seen == steps_before + 2, $sformatf(
          "loads four and five cycles after a jam: %0d steps", steps_seen - steps_before));
  endtask

  // A load 6 to 9 cycles after a jam that the generators have taken. Local time without the
  // jam crosses a second in the cycle before the jam's step cycle, and the jammed time lies
  // the given distance before a second in the cycle after it, so PPS, 10 MHz and the 16 ns
  // programmable output give way before the jam's step cycle and stay silent until the load's.
  task automatic late_drop_case(input int offset, input logic [63:0] jammed_distance);
    logic [JamCountW-1:0] count_before;
    int steps_before;
    longint unsigned start_sec;
    logic [127:0] second_edge;
    logic [127:0] base;
    longint unsigned base_cycle;
    longint unsigned crossing_cycle;
    logic [127:0] step;
    logic [127:0] whole_second;
    local_time_t at_crossing;
    start_sec = 64'(200 + 10 * offset) + (jammed_distance >> FracUnit);
    second_edge = 128'(start_sec + 1) * Second << FracUnit;
    whole_second = 128'(Second) << FracUnit;
    clear_valid();
    run(50);
    request_load(before_second(start_sec, 200, 64'd3 << (FracUnit - 1), NominalInc));
    run(100);
    count_before = jam_count;
    steps_before = steps_seen;
    valid_stays_low = 1'b1;

    // cycle whose interval holds the second, and the jam so that it is the one before the
    // jam's step cycle
    @(negedge clk);
    base = flat(time_value);
    base_cycle = cycle + 1;
    crossing_cycle = base_cycle;
    while (base + 128'(crossing_cycle - base_cycle + 1) * 128'(NominalInc) <= second_edge) begin
      crossing_cycle++;
    end
    step = second_edge + 128'(5) * whole_second - 128'(jammed_distance)
        - (base + 128'(crossing_cycle + 2 - base_cycle) * 128'(NominalInc));
    while (cycle + 11 < crossing_cycle) @(negedge clk);
    present_jam_load(offset, before_second(64'(900 + offset), 300, 64'd0, NominalInc),
                     64'(step / whole_second), 64'((step % whole_second) >> FracUnit),
                     NsFracW'(step));
    check(jam_presented + JamLatency == crossing_cycle + 1, $sformatf(
          "late drop %0d: jam in cycle %0d, crossing in cycle %0d", offset, jam_presented,
          crossing_cycle));
    at_crossing = unflat(base + 128'(crossing_cycle - base_cycle) * 128'(NominalInc));
    check(at_crossing.sec == SecW'(start_sec) && at_crossing.ns == NsW'(Second - 2),
          $sformatf("late drop %0d: %0d s %0d ns before the jam's step cycle", offset,
                    at_crossing.sec, at_crossing.ns));

    run(700);
    valid_stays_low = 1'b0;
    check(jam_count == count_before + 1'b1 && steps_seen == steps_before + 1, $sformatf(
          "late drop %0d: %0d steps, jam count %0d", offset, steps_seen - steps_before,
          jam_count - count_before));
    check(!time_valid, $sformatf("late drop %0d: TIME_VALID after the second", offset));
  endtask

  task automatic run_load_jam();
    for (int offset = -8; offset <= 17; offset++) begin
      load_jam_case(offset, 0, 64'sd0, 64'd100, 48'h1234_5678_9ABC);
      load_jam_case(offset, 1, 64'sd2, 64'd999_999_999, 48'hFFFF_FFFF_FFFF);
      load_jam_case(offset, 2, -64'sd1, 64'd999_999_000, 48'h0);
      load_jam_case(offset, 1, 64'sd1, 64'd300, 48'h8000_0000_0000);
    end
    held_jam_case(0);
    held_jam_case(5);
    two_loads_case();

    // jams dropped after the generators took them
    cfg.prog_period = PeriodW'(16);
    run(20);
    for (int offset = int'(JamReachesEdges); offset <= int'(LoadDropsJam); offset++) begin
      late_drop_case(offset, 64'd1 << FracUnit);
      late_drop_case(offset, (64'd2 << FracUnit) + (64'd1 << 46));
    end
    cfg.prog_period = PeriodW'(1000);
    run(20);
    for (int i = 0; i < int'(LateDrops); i++) begin
      $display("load %0d cycles after a jam: %0d strobes silenced, %0d given way", i
               + int'(JamReachesEdges), silenced[i], given_way_late[i]);
      check(silenced[i] > 0 && given_way_late[i] > 0, $sformatf(
            "load %0d cycles after a jam: strobes silenced and given way", i
            + int'(JamReachesEdges)));
    end
  endtask

  // steps to a time 1 or 2 ns before a second while an old edge falls near the step
  task automatic run_step_edge();
    int given_way_by_loads;
    cfg.prog_period = PeriodW'(16);
    run(20);
    for (int k = 0; k < 48; k++) begin
      // old PPS edge close to the step cycle
      request_load(before_second(64'(300 + k), 50, 64'd1 << 47, NominalInc));
      run(40 + (k % 24));
      request_load(before_second(64'(400 + k), 0, 64'(1 + (k % 2)) << FracUnit, NominalInc));
      run(400);
    end
    given_way_by_loads = strobes_dropped[EdgePps] + strobes_dropped[Edge10M]
        + strobes_dropped[EdgeProg];
    for (int k = 0; k < 48; k++) begin
      longint unsigned presented;
      logic [127:0] old_time;
      logic [127:0] new_time;
      logic [127:0] step;
      local_time_t start;
      // a jam whose new time lies 1 or 2 ns and a fraction before the second after next
      start = before_second(64'(600 + k), 5, 64'd0, NominalInc);
      request_load(start);
      presented = cycle;
      run(30 + k);
      @(negedge clk);
      // old time of the jam's step cycle, one increment and the step give the new time
      old_time = flat(start) + 128'(cycle + 1 + JamLatency - (presented + LoadLatency + 1))
          * 128'(NominalInc);
      new_time = (128'(600 + k + 2) * Second << FracUnit) - (128'(1 + (k % 2)) << FracUnit)
          - 128'(48'h5_0000_0000);
      step = new_time - old_time - 128'(NominalInc);
      jam = 1'b1;
      jam_step.sec = '0;
      jam_step.ns = NsW'(step >> FracUnit);
      jam_step.frac = NsFracW'(step);
      expect_jam(64'sd0, 64'(step >> FracUnit), NsFracW'(step));
      @(negedge clk);
      jam = 1'b0;
      run(400);
    end
    $display("strobes given way before a step: pps %0d, 10 MHz %0d, prog %0d",
             strobes_dropped[EdgePps], strobes_dropped[Edge10M], strobes_dropped[EdgeProg]);
    $display("given way before a load %0d, before a jam %0d", given_way_by_loads,
             strobes_dropped[EdgePps] + strobes_dropped[Edge10M] + strobes_dropped[EdgeProg]
             - given_way_by_loads);
    check(strobes_dropped[EdgePps] > 0 && strobes_dropped[Edge10M] > 0
              && strobes_dropped[EdgeProg] > 0, "old edges of every output met a step");
    check(given_way_by_loads > 0 && strobes_dropped[EdgeProg] > given_way_by_loads,
          "old edges met both a load and a jam");
  endtask

  // a nominal increment and its scale committed together, and back again
  task automatic run_inc_scale();
    logic [IncW-1:0] increments[2];
    logic [31:0] scales[2];
    increments[0] = IncW'((64'd29 << NsFracW) / 10);
    scales[0] = 32'(((64'd10 << 33) / 29 + 1) / 2);
    increments[1] = IncW'((64'd149 << NsFracW) / 50);
    scales[1] = 32'(((64'd50 << 33) / 149 + 1) / 2);
    cfg.prog_period = PeriodW'(16);
    run(20);
    for (int k = 0; k < 64; k++) begin
      // edges 0.95, 1.95 and 2.95 ns into their cycles, late enough to clip a mismatched pair
      request_load(before_second(64'(700 + k), 5, (64'd95 << FracUnit) / 100, NominalInc));
      run(30 + (k % 13));
      @(negedge clk);
      cfg.nominal_inc = increments[k%2];
      cfg.code_scale = scales[k%2];
      run(60 + k);
      @(negedge clk);
      cfg.nominal_inc = NominalInc;
      cfg.code_scale = NominalScale;
      run(70 + (k % 7));
    end
  endtask

  // loads of the last second before the seconds wrap
  task automatic run_sec_wrap();
    for (int k = 0; k < 7; k++) begin
      local_time_t value;
      int pps_count;
      value.sec = '1;
      value.ns = NsW'(999_991_000 + 1000 * k);
      value.frac = '0;
      pps_count = strobes_seen[EdgePps];
      request_load(value);
      run(3400 - 333 * k);
      check(time_value.sec == '0 && time_value.ns > NsW'(100), $sformatf(
            "seconds wrapped to 0 (%0d s %0d ns)", time_value.sec, time_value.ns));
      check(strobes_seen[EdgePps] == pps_count + 1, "one PPS at the wrap");
    end
  endtask

  // load so that a cycle starts exactly before the next second by the given distance
  function automatic local_time_t before_second(input longint unsigned seconds, input int cycles,
                                                input logic [63:0] distance,
                                                input logic [IncW-1:0] step);
    logic [127:0] target;
    target = (128'(seconds + 1) * Second << FracUnit) - 128'(distance) - 128'(cycles) * 128'(step);
    return unflat(target);
  endfunction

  // random words, loads near seconds, jams and period changes
  task automatic run_random();
    int unsigned prog_choices[8] = '{16, 20, 40, 64, 100, 125, 250, 1000};
    int unsigned epoch_choices[4] = '{10_000, 20_000, 50_000, 100_000};
    int actions;
    actions = 0;
    while (cycle < 150_000) begin
      int unsigned pick;
      run(20 + ($urandom % 400));
      @(negedge clk);
      pick = $urandom % 10;
      actions++;
      case (pick)
        0, 1, 2, 3: freq = FreqW'($signed($urandom) >>> ($urandom % 8));
        4:
        request_load(before_second(
                     64'($urandom % 1000),
                     20 + ($urandom % 300),
                     64'($urandom) << ($urandom % 17),
                     expected_increment(
                         cfg.nominal_inc, freq)
                     ));
        5: request_jam(64'($urandom % 5), 64'($urandom % 1_000_000_000), 48'($urandom));
        6: request_jam(-64'sd1, 64'd999_999_000 + 64'($urandom % 1000), 48'($urandom));
        7: cfg.prog_period = PeriodW'(prog_choices[$urandom%8]);
        8: cfg.epoch_period = PeriodW'(epoch_choices[$urandom%4]);
        // a smaller scale never clips by more than the assertion allows
        default: cfg.code_scale = NominalScale - 32'($urandom % (1 << 24));
      endcase
    end
    check(actions > 300, "random actions issued");
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    reset_monitor();
  endtask


  // strobe counts and the verdict, then the end of the run
  task automatic finish_counted();
    $display("strobes: pps %0d, 10 MHz %0d, prog %0d, epoch %0d, saturated %0d, steps %0d",
             strobes_seen[EdgePps], strobes_seen[Edge10M], strobes_seen[EdgeProg],
             strobes_seen[EdgeEpoch], saturated_seen, steps_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nco bench failed");
    $finish;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    reset_seen = 1'b0;
    first_strobes = 0;
    saturated_seen = 0;
    epoch_numbers_checked = 0;
    jam_ticks_checked = 0;
    steps_seen = 0;
    for (int g = 0; g < NumEdges; g++) strobes_dropped[g] = 0;
    for (int i = 0; i < LateDrops; i++) silenced[i] = 0;
    for (int i = 0; i < LateDrops; i++) given_way_late[i] = 0;
    for (int g = 0; g < NumEdges; g++) strobes_seen[g] = 0;
    cfg.nominal_inc = NominalInc;
    cfg.code_scale = NominalScale;
    cfg.prog_period = PeriodW'(1000);
    cfg.epoch_period = PeriodW'(10_000);
    freq = '0;
    jam = 1'b0;
    jam_step = '0;
    load = 1'b0;
    load_time = '0;
    valid_clear = 1'b0;
    frame = '0;
    frame_phase = '0;

    // a start from power-up state runs one edge before the reset arrives, with the design's
    // assertions off until then because that state is arbitrary
    if ($test$plusargs("start_live")) begin
      $assertoff(0, dut);
      rst_n = 1'b1;
      @(posedge clk);
      #0.1;
      for (int g = 0; g < NumEdges; g++) begin
        if (edges[g].strobe) $display("edge %0d strobes with code %h before the reset", g,
                                      edges[g].code);
      end
      #0.6;
    end
    rst_n = 1'b0;
    #0.1;
    $asserton(0, dut);
    reset_monitor();
    run(4);
    @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("start_live")) begin
      run(400);
      check(first_strobes == NumEdges, $sformatf("%0d of %0d generators strobed after reset",
                                                 first_strobes, NumEdges));
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "nco bench failed");
      $finish;
    end

    if ($test$plusargs("random")) begin
      run_random();
      finish_counted();
    end

    if ($test$plusargs("load_jam") || $test$plusargs("step_edge") || $test$plusargs("inc_scale")
        || $test$plusargs("sec_wrap")) begin
      run(2000);
      if ($test$plusargs("load_jam")) run_load_jam();
      if ($test$plusargs("step_edge")) run_step_edge();
      if ($test$plusargs("inc_scale")) run_inc_scale();
      if ($test$plusargs("sec_wrap")) run_sec_wrap();
      run(100);
      check(requests.size() == 0, "every requested step seen");
      finish_counted();
    end

    // nominal run from reset
    run(12_000);
    check(strobes_seen[Edge10M] >= 350, "10 MHz strobes from reset");
    check(strobes_seen[EdgeEpoch] >= 3, "epoch ticks from reset");

    // seconds rollover with the word slightly positive
    freq = 40'sd1 <<< 28;
    run(20);
    pps_before = strobes_seen[EdgePps];
    request_load(before_second(64'd41, 200, 64'd12345 << 30, expected_increment(NominalInc, freq)));
    run(400);
    check(time_value.sec == 42, "seconds rolled over");
    check(strobes_seen[EdgePps] == pps_before + 1, "one pps at the rollover");

    // word above nominal with the edge in the last femtoseconds of its cycle
    freq = 40'sd1 <<< 30;
    run(20);
    begin
      logic [IncW-1:0] step;
      step = expected_increment(NominalInc, freq);
      request_load(before_second(64'd99, 100, 64'(step) - 64'd64, step));
    end
    run(300);
    check(saturated_seen >= 3, "codes saturated at the second");

    // nominal increment, edge half a code step before the cycle end rounds up to the clip
    freq = '0;
    run(20);
    request_load(before_second(64'd120, 100, 64'd1 << 30, NominalInc));
    run(300);

    // increment clamped at both ends, from a sum of exactly zero and one, jam whose nanoseconds wrap
    cfg.nominal_inc = IncW'(5);
    freq = -40'sd5;
    run(100);
    freq = -40'sd4;
    run(100);
    cfg.nominal_inc = '0;
    freq = -40'sd5;
    run(200);
    cfg.nominal_inc = '1;
    cfg.code_scale = 32'h1000_0000;
    freq = 40'sd1000;
    run(500);
    request_jam(64'sd2, 64'd999_999_999, 48'hFFFF_FFFF_FFFF);
    run(300);
    cfg.nominal_inc = NominalInc;
    cfg.code_scale = NominalScale;
    freq = '0;
    run(200);

    // negative word and a programmable period change
    freq = -(40'sd1 <<< 33);
    cfg.prog_period = PeriodW'(250);
    run(2000);

    // loop jam forward, then to just before a second
    freq = 40'sd12345;
    request_load(before_second(64'd7, 2000, 64'd0, expected_increment(NominalInc, freq)));
    run(50);
    check(!time_valid, "software load leaves time valid clear");
    request_jam(64'sd1_700_000_000, 64'd1000, 48'h8000_0000_0001);
    expect_valid_after_pps = 1'b1;
    run(3000);
    check(time_valid, "time valid set by the jam's second");
    check(expect_valid_after_pps == 1'b0, "pps seen after the jam");

    // backward jam keeps time valid until the next load
    request_jam(-64'sd3, 64'd999_999_000, 48'h0);
    run(2000);
    check(time_valid, "time valid kept across a later jam");
    request_load(before_second(64'd1_000, 500, 64'd0, expected_increment(NominalInc, freq)));
    run(100);
    check(!time_valid, "software load clears time valid");

    // clear from the loop
    request_jam(64'sd0, 64'd100, 48'h0);
    expect_valid_after_pps = 1'b1;
    run(3000);
    check(time_valid, "time valid after second jam");
    @(negedge clk);
    valid_clear = 1'b1;
    @(negedge clk);
    valid_clear = 1'b0;
    run(2);
    check(!time_valid, "loop clear drops time valid");

    // reset in mid-traffic
    run(137);
    apply_reset();
    run(5);
    check(!(edges[EdgePps].strobe && time_value.sec != 0), "no stale strobe after reset");
    run(4000);

    // software load in the first cycle after reset
    rst_n = 1'b0;
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    reset_monitor();
    load = 1'b1;
    load_time = before_second(64'd314, 300, 64'd5 << 44, NominalInc);
    expect_load(load_time);
    pps_before = strobes_seen[EdgePps];
    @(negedge clk);
    load = 1'b0;
    run(600);
    // the edge at 0 s comes first, because the load lands after one interval of time
    check(time_value.sec == 315 && strobes_seen[EdgePps] == pps_before + 2, $sformatf(
          "load in the first cycle after reset, pps at its next second (%0d s, %0d pps)",
          time_value.sec,
          strobes_seen[EdgePps] - pps_before
          ));

    check(steps_seen == 10, $sformatf("ten discontinuities seen (%0d)", steps_seen));
    $display("strobes: pps %0d, 10 MHz %0d, prog %0d, epoch %0d, saturated %0d",
             strobes_seen[EdgePps], strobes_seen[Edge10M], strobes_seen[EdgeProg],
             strobes_seen[EdgeEpoch], saturated_seen);
    $display("epoch boundaries checked %0d, ticks after a step %0d", epoch_numbers_checked,
             jam_ticks_checked);
    check(epoch_numbers_checked > 0 && jam_ticks_checked > 0, "epoch boundaries checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nco bench failed");
    $finish;
  end

endmodule
