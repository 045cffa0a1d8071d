module tb_tx
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
();

  localparam real Pi = 3.14159265358979323846;
  localparam longint Watchdog = 2000000;
  localparam int HistoryLen = 256;
  localparam longint SecondNs = 64'd1_000_000_000;

  // run settings, from plusargs
  real symbol_ns;
  real roll_off;
  int epoch_len;
  longint period_ns;
  longint offset_code;
  longint cfg_offset_code;
  real offset_ns;
  int bin;
  real max_error_limit;
  int measure_epochs;
  int dump_file;
  string dump_path;

  logic clk;
  logic rst_n;
  longint cycle;

  cbm_tb_clock #(
      .WatchdogCycles(Watchdog),
      .CountInReset(1'b0),
      .ResetCycles(3)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .rst_no (rst_n),
      .cycle_o(cycle)
  );

  cbm_tb_checker #(.ErrorLimit(60)) u_check (.cycle_i(cycle));

  logic soft_rst = 1'b0;
  tx_cfg_t cfg;
  local_time_t now;
  epoch_tick_t epoch;
  logic stepped = 1'b0;
  logic [JamCountW-1:0] jam_count = '0;
  logic [3:0] frame_phase = '0;
  ram_req_t ram_req = '0;
  ram_rsp_t ram_rsp;
  logic [DacW-1:0] dac_data;
  logic tx_on;
  logic [2:0] state;
  logic saturation;
  logic record_valid;
  tx_record_t record;

  cbm_tx u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst),
      .cfg_i         (cfg),
      .time_i        (now),
      .epoch_i       (epoch),
      .epoch_period_i(PeriodW'(period_ns)),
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

  function automatic real rrc(input real u, input real a);
    if (u < 0.0) u = -u;
    if (u < 1.0e-12) return 1.0 - a + 4.0 * a / Pi;
    if ($abs(u - 1.0 / (4.0 * a)) < 1.0e-12) begin
      return a / $sqrt(2.0) * ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * a)) +
                               (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * a)));
    end
    return ($sin(Pi * u * (1.0 - a)) + 4.0 * a * u * $cos(Pi * u * (1.0 + a))) /
        (Pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u)));
  endfunction

  // root-raised-cosine under a Hann taper of 8 symbols
  function automatic real pulse(input real u, input real a);
    real taper;
    if (u >= 4.0 || u <= -4.0) return 0.0;
    taper = $cos(Pi * u / 8.0);
    return rrc(u, a) * taper * taper;
  endfunction

  function automatic longint round_half_up(input real x);
    return longint'($floor(x + 0.5));
  endfunction

  // pulse table words as the specification builds them
  function automatic logic [31:0] table_word(input int j, input real a);
    real p[4];
    real q0;
    real q1;
    longint point;
    longint slope;
    for (int k = 0; k < 4; k++) p[k] = pulse(real'(j - 1 + k) / 128.0, a);
    q0 = p[1] - (p[2] - 2.0 * p[1] + p[0]) / 12.0;
    q1 = p[2] - (p[3] - 2.0 * p[2] + p[1]) / 12.0;
    point = round_half_up(q0 * 131072.0);
    slope = round_half_up(q1 * 262144.0) - 2 * point;
    return {19'(point), 13'(slope)};
  endfunction

  task automatic table_access(input bit write, input int address, input logic [31:0] data,
                              output logic [31:0] rdata, output bit err);
    @(posedge clk);
    ram_req <= '{req: 1'b1, we: write, addr: RamAddrW'(address), wdata: data};
    do @(posedge clk); while (!ram_rsp.ack);
    rdata = ram_rsp.rdata;
    err = ram_rsp.err;
    ram_req <= '0;
  endtask

  longint since_reset = 0;

  // local time, and the epoch tick of the boundary inside each cycle's interval
  longint sec_now = 100;
  longint ns_now = 999_880_001;
  longint jump_ns = 0;
  bit tick_enable = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      longint next_ns;
      longint next_sec;
      longint boundary;
      epoch_tick_t tick;
      tick = '0;
      next_sec = sec_now;
      next_ns = ns_now + 3 + jump_ns;
      while (next_ns >= SecondNs) begin
        next_ns -= SecondNs;
        next_sec++;
      end
      // the boundary in [next, next + 3) belongs to the next cycle
      boundary = ((next_ns + period_ns - 1) / period_ns) * period_ns;
      if (jump_ns == 0 && boundary < next_ns + 3) begin
        tick.tick = 1'b1;
        tick.sec = SecW'(next_sec + boundary / SecondNs);
        tick.ns = NsW'(boundary % SecondNs);
        tick.number = EpochNumW'((boundary % SecondNs) / period_ns);
      end
      epoch <= tick;
      sec_now <= next_sec;
      ns_now <= next_ns;
      frame_phase <= frame_phase + 1'b1;
    end
  end

  assign now.sec = SecW'(sec_now);
  assign now.ns = NsW'(ns_now);
  assign now.frac = '0;

  // expected frames: symbols as the signal format defines them
  typedef struct {
    real anchor;
    real period;
    bit bits[];
    logic [TimecodeW-1:0] timecode;
    longint on_sec;
    longint on_ns;
    int on_frac;
    int jam;
  } frame_t;
  frame_t frames[$];
  tx_record_t expected_records[$];
  int records_seen = 0;
  int ticks_seen = 0;

  always @(posedge clk) if (rst_n && epoch.tick) ticks_seen++;

  always @(posedge clk) begin
    if (rst_n && epoch.tick && cfg.enable && !stepped) begin
      frame_t frame;
      cbm_tx_format_pkg::timecode_fields_t fields;
      longint sec1;
      longint ns1;
      longint number1;
      real anchor_abs;
      longint anchor_units;
      tx_record_t rec;
      sec1 = epoch.sec;
      ns1 = longint'(epoch.ns) + period_ns;
      number1 = longint'(epoch.number) + 1;
      if (ns1 >= SecondNs) begin
        ns1 -= SecondNs;
        sec1++;
        number1 = 0;
      end
      fields.seconds = sec1;
      fields.n = int'(number1 % 1024);
      fields.ref_id = int'(cfg.ref_id);
      fields.leap = int'(cfg.leap);
      fields.master_valid = cfg.status[1];
      frame.timecode = cbm_tx_format_pkg::pack_timecode(fields);
      frame.timecode[0] = (number1 == 0);
      cbm_tx_format_pkg::epoch_bits(frame.timecode, epoch_len, frame.bits);
      anchor_units = (sec1 * SecondNs + ns1) * 65536 + offset_code;
      frame.on_sec = anchor_units / (SecondNs * 65536);
      frame.on_ns = (anchor_units / 65536) % SecondNs;
      frame.on_frac = int'(anchor_units % 65536);
      anchor_abs = real'(sec1 - 100) * 1.0e9 + real'(ns1) + offset_ns;
      frame.anchor = anchor_abs;
      frame.period = symbol_ns;
      frame.jam = int'(jam_count);
      frames.push_back(frame);
      rec.timecode = frame.timecode;
      rec.on_time.sec = SecW'(frame.on_sec);
      rec.on_time.ns = NsW'(frame.on_ns);
      rec.on_time.frac = ToaFracW'(frame.on_frac);
      rec.jam_count = jam_count;
      expected_records.push_back(rec);
    end
  end

  // records in order, each with its frame's fields
  always @(posedge clk) begin
    if (rst_n && record_valid) begin
      tx_record_t want;
      records_seen++;
      if (expected_records.size() == 0) begin
        u_check.fail("transmit record without a latched frame");
      end else begin
        want = expected_records.pop_front();
        u_check.check(record == want, $sformatf(
                      "record: got sec %0d index %0d status %h on %0d.%0d+%0d jam %0d, want sec %0d index %0d on %0d.%0d+%0d",
                      record.timecode.sec, record.timecode.index, record.timecode.status,
                      record.on_time.sec, record.on_time.ns, record.on_time.frac,
                      record.jam_count, want.timecode.sec, want.timecode.index,
                      want.on_time.sec, want.on_time.ns, want.on_time.frac));
      end
    end
  end

  // ideal DAC value from the specification's waveform
  real history[HistoryLen];
  real error_sum = 0.0;
  real error_max = 0.0;
  longint error_count = 0;
  longint on_cycles = 0;
  real signal_sum = 0.0;
  logic signed [TxLevelW-1:0] level_before;

  always @(posedge clk) level_before <= u_dut.u_mix.level_q;

  function automatic real baseband(input real tau);
    real sum;
    sum = 0.0;
    foreach (frames[f]) begin
      real u0;
      int first;
      int last;
      u0 = (tau - frames[f].anchor) / frames[f].period;
      first = int'($floor(u0 - 4.0)) + 1;
      last = int'($ceil(u0 + 4.0)) - 1;
      if (first < 0) first = 0;
      if (last > epoch_len - 1) last = epoch_len - 1;
      for (int k = first; k <= last; k++) begin
        real u;
        u = u0 - real'(k);
        if (u > -4.0 && u < 4.0) sum += (frames[f].bits[k] ? -1.0 : 1.0) * pulse(u, roll_off);
      end
    end
    return sum;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      real tau;
      real theta;
      real ideal;
      real error;
      longint accumulator;
      history[since_reset%HistoryLen] = real'(sec_now - 100) * 1.0e9 + real'(ns_now);
      if (since_reset >= TxPinDelay) begin
        tau = history[(since_reset-TxPinDelay)%HistoryLen];
        accumulator = ((since_reset - TxCarrierDelay) * longint'(cfg.tune)) % (64'd1 << 32);
        if (since_reset < TxCarrierDelay) accumulator = 0;
        theta = 2.0 * Pi * real'(accumulator) / 4294967296.0;
        ideal = real'(cfg.gain) / 16384.0 * 1024.0 * baseband(tau) * $cos(theta);
        error = real'(int'(dac_data) - 8192) - ideal;
        if ($test$plusargs("debug") && u_dut.base.valid) begin
          $display("B %0d %0d %f %f", since_reset, u_dut.base.sample,
                   real'(u_dut.base.sample) / 131072.0,
                   baseband(history[(since_reset-TxBaseDelay)%HistoryLen]));
        end
        if ($test$plusargs("debug")) begin
          $display("W %0d %0d %0d %f %f", since_reset, tx_on, int'(dac_data) - 8192, ideal,
                   baseband(tau));
        end
        if (dump_file != 0 && tx_on) begin
          $fdisplay(dump_file, "%0d %0d %0d %.6f", since_reset, level_before, int'(dac_data) - 8192,
                    ideal);
        end
        if (tx_on) begin
          on_cycles++;
          error_sum += error * error;
          signal_sum += ideal * ideal;
          if ($abs(error) > error_max) error_max = $abs(error);
          u_check.check($abs(error) <= max_error_limit, $sformatf(
                        "DAC code %0d, ideal %f", int'(dac_data) - 8192, ideal));
        end else begin
          u_check.check(dac_data == 14'h2000, "DAC not at mid-scale while off");
          u_check.check($abs(ideal) < 0.5, $sformatf("ideal %f while off", ideal));
        end
        u_check.check(!saturation, "output saturated");
      end
      since_reset++;
    end
  end

  // drops the frames that a time step discards
  function automatic void drop_unstarted();
    while (frames.size() > 0 && expected_records.size() > 0) begin
      void'(frames.pop_back());
      void'(expected_records.pop_back());
    end
  endfunction

  initial begin
    logic [31:0] rdata;
    bit err;
    int table_errors;
    longint period_code;
    int ticks_before;

    if (!$value$plusargs("symbol_ns=%f", symbol_ns)) symbol_ns = 200.0;
    if (!$value$plusargs("roll_off=%f", roll_off)) roll_off = 0.25;
    if (!$value$plusargs("offset_ns=%f", offset_ns)) offset_ns = -3000.25;
    if (!$value$plusargs("bin=%d", bin)) bin = 3;
    if (!$value$plusargs("max_error=%f", max_error_limit)) max_error_limit = 1.0;
    if (!$value$plusargs("measure_epochs=%d", measure_epochs)) measure_epochs = 0;
    dump_file = 0;
    if ($value$plusargs("dump=%s", dump_path)) dump_file = $fopen(dump_path, "w");
    epoch_len = 250;
    period_ns = longint'(real'(epoch_len) * symbol_ns);
    offset_code = round_half_up(offset_ns * 65536.0);
    cfg_offset_code = offset_code;
    // the framer bounds the offset to less than half an epoch
    if (offset_code >= period_ns * 32768) offset_code = period_ns * 32768 - 1;
    if (offset_code <= -period_ns * 32768) offset_code = -period_ns * 32768 + 1;
    offset_ns = real'(offset_code) / 65536.0;
    period_code = longint'(symbol_ns) << 32;

    cfg = '0;
    cfg.enable = 1'b0;
    cfg.period = TxPeriodW'(period_code);
    cfg.recip = TxRecipW'(round_half_up(549755813888.0 / symbol_ns));
    cfg.offset = TxOffsetW'(cfg_offset_code);
    cfg.epoch_len = EpochLenW'(epoch_len);
    cfg.tune = PhaseW'(longint'(bin) << 27);
    cfg.gain = 16'h4000;
    cfg.ref_id = 16'h00A5;
    cfg.leap = 2'd1;
    cfg.status = 20'h00002;

    @(u_clock.released);
    @(posedge clk);
    u_check.check(state == 3'b100, "idle after reset");
    u_check.check(dac_data == 14'h2000, "mid-scale after reset");

    // table load and read-back while idle
    table_errors = 0;
    for (int j = 0; j < TxTableDepth; j++) begin
      table_access(1'b1, j, table_word(j, roll_off), rdata, err);
      if (err) table_errors++;
    end
    u_check.check(table_errors == 0, "table write refused while idle");
    for (int j = 0; j < TxTableDepth; j += 37) begin
      table_access(1'b0, j, '0, rdata, err);
      u_check.check(!err && rdata == table_word(j, roll_off), $sformatf("table word %0d", j));
    end
    table_access(1'b0, TxTableDepth, '0, rdata, err);
    u_check.check(err, "table address past the end accepted");

    // enable before the first tick of the run
    cfg.enable = 1'b1;
    wait (epoch.tick);
    @(posedge clk);
    table_access(1'b1, 5, 32'hDEAD_BEEF, rdata, err);
    u_check.check(err, "table write accepted while enabled");

    // a continuous run of frames for the waveform measurement, then a disable
    if (measure_epochs != 0) begin
      ticks_before = ticks_seen;
      wait (ticks_seen == ticks_before + measure_epochs);
      @(negedge clk);
      cfg.enable = 1'b0;
      wait (state[2]);
      repeat (200) @(posedge clk);
      u_check.check(expected_records.size() == 0,
                    $sformatf("%0d records missing", expected_records.size()));
      u_check.check(records_seen == measure_epochs + 1, $sformatf("%0d records, expected %0d",
                    records_seen, measure_epochs + 1));
      if (dump_file != 0) $fclose(dump_file);
      u_check.report("tx_waveform", "", $sformatf(
                     ", %0d records, %0d on cycles, max error %.3f codes, rms error %.3f codes",
                     records_seen, on_cycles, error_max, $sqrt(error_sum / real'(on_cycles))));
    end

    // step local time by 0.3 s in the middle of the second frame
    wait (sec_now == 101 && ns_now >= 20_000);
    @(negedge clk);
    u_check.check(tx_on, "transmitting before the step");
    jump_ns = 300_000_000;
    stepped = 1'b1;
    drop_unstarted();
    @(posedge clk);
    #0.1;
    jump_ns = 0;
    stepped = 1'b0;
    jam_count = jam_count + 1'b1;
    frames.delete();
    @(posedge clk);
    #0.1;
    u_check.check(!tx_on && dac_data == 14'h2000, "output not stopped after the step");

    // two frames after the step, then a disable committed at the second tick
    ticks_before = ticks_seen;
    wait (ticks_seen == ticks_before + 2);
    @(negedge clk);
    cfg.enable = 1'b0;
    wait (state[2]);
    repeat (200) @(posedge clk);
    u_check.check(!tx_on && state == 3'b100, "not idle after the disable");
    u_check.check(expected_records.size() == 0,
                  $sformatf("%0d records missing", expected_records.size()));
    table_access(1'b1, 5, table_word(5, roll_off), rdata, err);
    u_check.check(!err, "table write refused after the disable");
    u_check.check(records_seen == 4, $sformatf("%0d records, expected 4", records_seen));
    u_check.check(on_cycles > 0, "no samples on the bus");

    u_check.report("tx_sanity", "", $sformatf(
                   ", %0d records, %0d on cycles, max error %.3f codes, rms error %.3f codes, rms signal %.1f codes",
                   records_seen, on_cycles, error_max, $sqrt(error_sum / real'(on_cycles)),
                   $sqrt(signal_sum / real'(on_cycles))));
  end

endmodule
