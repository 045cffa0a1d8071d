`timescale 1ns / 1ps

module tb_tx_unit;
  import cbm_pkg::*;
  import cbm_tx_ref_pkg::*;

  localparam longint NsUnits = 64'd1_000_000_000;
  localparam int unsigned Mid = 8192;
  localparam int unsigned History = 1024;
  // fixed latencies of the specification
  localparam int unsigned PinDelay = 108;
  localparam int unsigned CarrierDelay = 8;
  localparam int unsigned GainDelay = 8;
  localparam int unsigned LevelFracW = 8;
  localparam int unsigned LevelLag = 1;
  localparam int unsigned RecordLatency = 2;
  // cycles either side of a frame's edge in which tx_on_o may take either value
  localparam int unsigned OnMargin = 72;

  // run settings
  string test_case = "wave";
  real rate = 1.25e6;
  real alpha = 0.25;
  real ppm = 0.0;
  int unsigned bin = 3;
  int unsigned epoch_len = 250;
  int unsigned frames_wanted = 4;
  longint offset_units = 0;
  int unsigned gain_word = 16'h4000;
  string dump_name = "";
  string frames_name = "";
  int dump_fd = 0;
  int frames_fd = 0;

  logic clk;
  longint cycle;
  logic rst_n;

  cbm_tb_clock #(
      .WatchdogCycles(2_000_000),
      .ResetCycles(4)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  cbm_tb_checker u_check (.cycle_i(cycle));

  // inputs
  logic soft_rst = 1'b0;
  tx_cfg_t cfg;
  local_time_t time_now;
  logic [IncW-1:0] increment;
  epoch_tick_t epoch;
  logic [PeriodW-1:0] epoch_period;
  logic stepped = 1'b0;
  logic [JamCountW-1:0] jam_count = '0;
  logic [3:0] frame_phase = '0;
  ram_req_t ram_req = '0;

  // outputs
  ram_rsp_t ram_rsp;
  logic [DacW-1:0] dac_data;
  logic tx_on;
  logic [2:0] state;
  logic saturation;
  logic record_valid;
  tx_record_t record;

  cbm_tx dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst),
      .cfg_i         (cfg),
      .time_i        (time_now),
      .epoch_i       (epoch),
      .epoch_period_i(epoch_period),
      .stepped_i     (stepped),
      .jam_count_i   (jam_count),
      .frame_phase_i (frame_phase),
      .ram_req_i     (ram_req),
      .ram_rsp_o     (ram_rsp),
      .dac_data_o    (dac_data),
      .tx_on_o       (tx_on),
      .state_o       (state),
      .saturation_o  (saturation),
      .record_valid_o(record_valid),
      .record_o      (record)
  );

  // time scale of the bench: 2^-48 ns counted from zero
  typedef logic signed [127:0] units_t;

  units_t now_units;
  units_t next_edge;
  units_t step_units = '0;
  bit step_pending = 1'b0;
  longint base_sec = 100;

  function automatic units_t second_units();
    return units_t'(NsUnits) <<< 48;
  endfunction

  function automatic local_time_t split(units_t value);
    local_time_t result;
    units_t second;
    second = second_units();
    result.sec  = SecW'(value / second);
    result.ns   = NsW'((value % second) >>> 48);
    result.frac = value[47:0];
    return result;
  endfunction

  function automatic real rel_ns(units_t value);
    return real'(value - units_t'(base_sec) * second_units()) / Frac48;
  endfunction

  function automatic units_t period_units();
    return units_t'(epoch_period) <<< 48;
  endfunction

  function automatic units_t edge_after(units_t value);
    units_t period;
    period = period_units();
    return ((value + period - 1) / period) * period;
  endfunction

  // model and per-cycle history
  cbm_tx_ref model;
  real time_history[History];
  longint unsigned phase_history[History];
  longint level_history[History];
  logic [TxGainW-1:0] gain_history[History];
  longint unsigned carrier_acc = 0;
  longint last_stop = -1;

  // expected records: armed when symbol 0 enters the window
  typedef struct {
    tx_record_t record;
    real start_ns;
    real last_ns;
    longint due;
  } expect_t;
  expect_t expected[$];
  int record_latency = -1;
  int records_seen = 0;
  int frames_dropped = 0;

  // symbols enter in order, so a frame's symbol 0 follows the previous frame's last symbol
  real last_symbol_ns = -1.0e30;
  bit last_symbol_in = 1'b1;

  // observed figures
  longint samples_compared = 0;
  longint saturation_cycles[$];
  longint saturated_cycles[$];
  bit dumping = 1'b0;

  bind cbm_tx_mix tb_tx_probe u_level_probe (.level_i(64'(signed'(level_q))));

  // time NCO, epoch ticks and frame phase as the time side presents them
  always @(posedge clk) begin
    if (rst_n) begin
      units_t next;
      bit step_next;
      observe();

      // the step cycle's interval ends at its time plus the increment plus the step
      next = now_units + units_t'(increment);
      if (stepped) begin
        next += step_units;
        next_edge = edge_after(next);
        jam_count <= jam_count + 1'b1;
      end
      step_next = step_pending;
      step_pending = 1'b0;
      stepped <= step_next;
      now_units <= next;
      time_now <= split(next);
      frame_phase <= frame_phase + 1'b1;

      // a tick when the next cycle's interval holds the edge, never in a step cycle
      if (!step_next && next_edge >= next && next_edge < next + units_t'(increment)) begin
        local_time_t boundary;
        boundary = split(next_edge);
        epoch.tick <= 1'b1;
        epoch.sec <= boundary.sec;
        epoch.ns <= boundary.ns;
        epoch.number <= EpochNumW'(boundary.ns / epoch_period);
        next_edge = next_edge + period_units();
      end else begin
        epoch.tick <= 1'b0;
      end
    end
  end

  // what the pins must show in this cycle, then the checks
  task automatic observe();
    int slot;
    real tau;
    real ideal;
    real derivative;
    longint unsigned theta;
    logic [TxGainW-1:0] gain;
    longint level_now;
    longint level_used;
    bit compare;

    slot = int'(cycle % History);
    time_history[slot] = rel_ns(now_units);
    phase_history[slot] = carrier_acc;
    gain_history[slot] = cfg.gain;
    level_now = tb_tx_probe_pkg::level_raw;
    level_history[slot] = level_now;

    // the framer samples the configuration of the tick cycle
    if (epoch.tick && !stepped && !soft_rst) begin
      int count;
      int waiting;
      waiting = 0;
      foreach (expected[i]) if (expected[i].due < 0) waiting++;
      count = model.frames.size();
      model.latch(epoch, cfg, longint'(epoch_period), jam_count);

      // a frame latched while two wait is dropped
      if (model.frames.size() > count && waiting >= 2) begin
        void'(model.frames.pop_back());
        void'(model.records.pop_back());
        frames_dropped++;
      end else if (model.frames.size() > count) begin
        expect_t entry;
        entry.record = model.records[$];
        entry.start_ns = model.frames[$].on_time_ns - HalfSpan * model.frames[$].symbol_ns;
        entry.last_ns = model.frames[$].on_time_ns +
            (real'(model.frames[$].length - 1) - HalfSpan) * model.frames[$].symbol_ns;
        entry.due = -1;
        expected.push_back(entry);
        if (frames_fd != 0) begin
          $fdisplay(frames_fd, "frame %0d %.6f %.12f %0d %0d %0d %0d %0d %0d %0d", cycle,
                    model.frames[$].on_time_ns, model.frames[$].symbol_ns,
                    model.frames[$].length, entry.record.timecode.sec,
                    entry.record.timecode.index, entry.record.timecode.ref_id,
                    entry.record.timecode.status, entry.record.jam_count,
                    entry.record.timecode.leap);
        end
      end
    end

    // symbol 0 enters the window at the first baseband sample at or after c - 4T
    if (frame_phase == 0) begin
      bit entered;
      entered = 1'b0;
      if (!last_symbol_in && rel_ns(now_units) >= last_symbol_ns) begin
        last_symbol_in = 1'b1;
        entered = 1'b1;
      end
      foreach (expected[i]) begin
        if (expected[i].due < 0) begin
          if (!entered && last_symbol_in && rel_ns(now_units) >= expected[i].start_ns) begin
            expected[i].due = cycle;
            last_symbol_ns = expected[i].last_ns;
            last_symbol_in = 1'b0;
          end
          break;
        end
      end
    end

    // records in order, named as latched
    if (record_valid) begin
      records_seen++;
      if (expected.size() == 0) begin
        u_check.fail("record with no frame sent");
      end else begin
        expect_t entry;
        entry = expected.pop_front();
        u_check.check(record == entry.record, $sformatf(
                      "record sec %0d index %0d on %0d.%0d.%0d jam %0d, expected sec %0d index %0d on %0d.%0d.%0d jam %0d",
                      record.timecode.sec, record.timecode.index, record.on_time.sec,
                      record.on_time.ns, record.on_time.frac, record.jam_count,
                      entry.record.timecode.sec, entry.record.timecode.index,
                      entry.record.on_time.sec, entry.record.on_time.ns,
                      entry.record.on_time.frac, entry.record.jam_count));
        if (entry.due < 0) begin
          u_check.fail("record before its symbol 0 entered the window");
        end else if (record_latency < 0) begin
          record_latency = int'(cycle - entry.due);
          u_check.check(record_latency == RecordLatency, $sformatf(
                        "record %0d cycles after its symbol 0 entered", record_latency));
        end else begin
          u_check.check(int'(cycle - entry.due) == record_latency, $sformatf(
                        "record latency %0d, earlier %0d", cycle - entry.due, record_latency));
        end
      end
    end
    foreach (expected[i]) begin
      if (expected[i].due >= 0 && cycle - expected[i].due > 64) begin
        u_check.fail("no record 64 cycles after symbol 0 entered");
        expected[i].due = cycle;
      end
    end

    // the bus holds mid-scale whenever it is off
    if (!tx_on) u_check.check(dac_data == DacW'(Mid), $sformatf("dac 0x%04h while off", dac_data));
    u_check.check(state[1] == tx_on, "state bit 1 differs from tx_on_o");
    u_check.check(!state[2] || (!cfg.enable && !state[0] && !state[1]), $sformatf(
                  "idle with enable %0d state %03b", cfg.enable, state));

    // ideal sample of this cycle
    if (cycle >= PinDelay + 2) begin
      tau = time_history[int'((cycle - PinDelay) % History)];
      theta = phase_history[int'((cycle - CarrierDelay) % History)];
      model.retire((tau < rel_ns(now_units) ? tau : rel_ns(now_units)) - real'(OnMargin) * 3.0 - 100.0);
      gain = gain_history[int'((cycle - GainDelay) % History)];
      ideal = model.sample(tau, gain, PhaseW'(theta));

      // the unrounded level leads the pins by a fixed lag
      level_used = level_history[int'((cycle - LevelLag) % History)];
      if (tx_on) begin
        u_check.check(rounded_code(level_used) == int'(dac_data), $sformatf(
                      "dac 0x%04h is not the rounded level %0d", dac_data, level_used));
      end

      // saturation pulses and saturated samples are paired in order
      if (saturation) saturation_cycles.push_back(cycle);
      if (tx_on && saturates(level_used)) saturated_cycles.push_back(cycle);

      // stops: mid-scale and off from the next cycle
      if (last_stop >= 0 && cycle == last_stop + 1) begin
        u_check.check(dac_data == DacW'(Mid) && !tx_on, $sformatf(
                      "dac 0x%04h tx_on %0d in the cycle after a stop", dac_data, tx_on));
      end

      // outside every frame's span the pins are off, inside they are on
      compare = last_stop < 0 || cycle > last_stop;
      if (compare) begin
        bit within_span;
        bit beyond_span;
        within_span  = 1'b0;
        beyond_span = 1'b1;
        foreach (model.frames[f]) begin
          real start;
          real stop;
          real guard;
          guard = real'(OnMargin) * 3.0;
          start = model.frame_start(f);
          stop  = model.frame_end(f);
          if (tau > start + guard && tau < stop - guard) within_span = 1'b1;
          if (tau > start - guard && tau < stop + guard) beyond_span = 1'b0;
        end
        if (within_span) u_check.check(tx_on, "tx_on_o low inside a frame");
        if (beyond_span) u_check.check(!tx_on, "tx_on_o high outside every frame");
        if (beyond_span && ideal != 0.0) u_check.fail("ideal nonzero outside every frame");
        samples_compared++;
      end

      if (dumping && dump_fd != 0) begin
        derivative = (model.sample(tau + 0.05, gain, PhaseW'(theta)) -
                      model.sample(tau - 0.05, gain, PhaseW'(theta))) / 0.1;
        $fdisplay(dump_fd, "%0d %.6f %.9f %.9f %.9f %0d %0d %.12f", cycle, tau, ideal,
                  derivative, real'(level_used) / real'(1 << LevelFracW),
                  int'(dac_data) - int'(Mid), tx_on, $cos(2.0 * Pi * real'(theta) / Frac32));
      end
    end

    // stops act from the next cycle
    if (stepped || soft_rst) begin
      model.stop();
      last_stop = cycle;
      if (frames_fd != 0) $fdisplay(frames_fd, "stop %0d", cycle);
      while (expected.size() > 0 && expected[$].due < 0) void'(expected.pop_back());
      last_symbol_in = 1'b1;
    end

    // carrier accumulator of the next cycle
    if (soft_rst) carrier_acc = 0;
    else carrier_acc = (carrier_acc + longint'(cfg.tune)) & 64'hFFFF_FFFF;
  endtask

  function automatic int rounded_code(longint level);
    longint rounded;
    rounded = (level + (64'sd1 <<< (LevelFracW - 1))) >>> LevelFracW;
    if (rounded > 8191) rounded = 8191;
    if (rounded < -8192) rounded = -8192;
    return int'(rounded) + Mid;
  endfunction

  function automatic bit saturates(longint level);
    longint rounded;
    rounded = (level + (64'sd1 <<< (LevelFracW - 1))) >>> LevelFracW;
    return rounded > 8191 || rounded < -8192;
  endfunction

  // settings of a symbol rate with L x T = P
  function automatic tx_cfg_t rate_cfg(tx_cfg_t base, real symbol_rate, int unsigned length);
    tx_cfg_t value;
    real period;
    value = base;
    period = 1.0e9 / symbol_rate;
    value.period = TxPeriodW'(longint'($floor(period * Frac32 + 0.5)));
    value.recip = TxRecipW'(longint'($floor(549755813888.0 / period + 0.5)));
    value.epoch_len = EpochLenW'(length);
    return value;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_tick();
    do @(posedge clk); while (!epoch.tick);
  endtask

  // new active configuration from the cycle after a tick, as a commit gives it
  task automatic commit(tx_cfg_t value);
    wait_tick();
    cfg <= value;
  endtask

  task automatic jam(longint step_ns);
    @(posedge clk);
    step_units = units_t'(step_ns) <<< 48;
    step_pending = 1'b1;
  endtask

  task automatic soft_reset();
    @(posedge clk);
    soft_rst <= 1'b1;
    @(posedge clk);
    soft_rst <= 1'b0;
  endtask

  // one table access; the request holds until the ack
  task automatic table_access(input bit write, input int unsigned address, input logic [31:0] data,
                              output bit err, output logic [31:0] rdata);
    int waited;
    @(posedge clk);
    ram_req <= '{req: 1'b1, we: write, addr: RamAddrW'(address), wdata: data};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!ram_rsp.ack && waited < 16);
    u_check.check(ram_rsp.ack && waited <= 5, $sformatf("table access acked after %0d cycles", waited));
    err = ram_rsp.err;
    rdata = ram_rsp.rdata;
    ram_req <= '0;
  endtask

  logic [31:0] table_words[TableWords];

  task automatic load_table(real roll_off);
    bit err;
    logic [31:0] rdata;
    int overflow;
    overflow = 0;
    for (int j = 0; j < TableWords; j++) if (!table_fits(j, roll_off)) overflow++;
    u_check.check(overflow == 0, $sformatf(
                  "%0d table words of roll-off %.2f do not fit the word format and are loaded wrapped",
                  overflow, roll_off));
    for (int j = 0; j < TableWords; j++) begin
      table_words[j] = table_word(j, roll_off);
      table_access(1'b1, j, table_words[j], err, rdata);
      u_check.check(!err, $sformatf("idle write of word %0d refused", j));
    end
  endtask

  task automatic check_table(string when);
    bit err;
    logic [31:0] rdata;
    int wrong;
    wrong = 0;
    for (int j = 0; j < TableWords; j++) begin
      table_access(1'b0, j, '0, err, rdata);
      if (err || rdata != table_words[j]) wrong++;
    end
    u_check.check(wrong == 0, $sformatf("%0d table words read back wrong %s", wrong, when));
  endtask

  // an access that the transmitter must refuse, and the word it must not change
  task automatic refused_access(int unsigned address, string when);
    bit err;
    logic [31:0] rdata;
    table_access(1'b1, address, ~table_words[address % TableWords], err, rdata);
    u_check.check(err && rdata == '0, $sformatf("write %s: err %0d rdata 0x%08h", when, err, rdata));
    table_access(1'b0, address, '0, err, rdata);
    u_check.check(err && rdata == '0, $sformatf("read %s: err %0d rdata 0x%08h", when, err, rdata));
  endtask

  task automatic wait_records(int count);
    int target;
    target = records_seen + count;
    while (records_seen < target) @(posedge clk);
  endtask

  task automatic wait_idle();
    do @(posedge clk); while (!state[2]);
  endtask

  `include "tb_tx_unit_cases.svh"

  initial begin
    tx_cfg_t base;
    void'($value$plusargs("CASE=%s", test_case));
    void'($value$plusargs("rate=%f", rate));
    void'($value$plusargs("ppm=%f", ppm));
    void'($value$plusargs("bin=%d", bin));
    void'($value$plusargs("epoch_len=%d", epoch_len));
    void'($value$plusargs("frames=%d", frames_wanted));
    void'($value$plusargs("offset=%d", offset_units));
    void'($value$plusargs("gain=%h", gain_word));
    if ($value$plusargs("alpha=%f", alpha)) begin
    end
    void'($value$plusargs("dump=%s", dump_name));
    void'($value$plusargs("frames_dump=%s", frames_name));
    if (dump_name != "") begin
      dump_fd = $fopen(dump_name, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_name);
    end
    if (frames_name != "") begin
      frames_fd = $fopen(frames_name, "w");
      if (frames_fd == 0) $fatal(1, "cannot open %s", frames_name);
    end

    model = new();
    model.roll_off = alpha;
    model.base_sec = base_sec;

    // local time starts 0.9990 s into second 100
    epoch_period = PeriodW'(longint'($floor(real'(epoch_len) * 1.0e9 / rate + 0.5)));
    increment = IncW'(longint'($floor(3.0 * (1.0 + ppm * 1.0e-6) * Frac48 + 0.5)));
    now_units = units_t'(base_sec) * second_units() + (units_t'(999_000_000 + 123) <<< 48);
    time_now = split(now_units);
    next_edge = edge_after(now_units + units_t'(increment));
    epoch = '0;

    base = default_cfg();
    base.tune = PhaseW'(longint'(bin) << 27);
    base.gain = TxGainW'(gain_word);
    base.offset = TxOffsetW'(offset_units);
    base.ref_id = 16'hA51C;
    base.leap = 2'd1;
    base.status = 20'hA5A5B;
    cfg = rate_cfg(base, rate, epoch_len);
    cfg.enable = 1'b0;

    @(u_clock.released);
    run_case(test_case);
    // the checks of the last edge run before the report
    @(negedge clk);

    $display("records %0d, samples compared %0d, record latency %0d", records_seen,
             samples_compared, record_latency);
    if (dump_fd != 0) $fclose(dump_fd);
    if (frames_fd != 0) $fclose(frames_fd);
    u_check.report($sformatf("tb_tx_unit %s", test_case));
  end

  function automatic tx_cfg_t default_cfg();
    tx_cfg_t value;
    value = '0;
    value.gain = 16'h4000;
    value.epoch_len = EpochLenW'(2500);
    return value;
  endfunction

endmodule
