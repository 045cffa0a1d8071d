// discipline loop and selector set-up, local time against the master

// gain word for a gain in frequency-word LSBs per ns: m x 2^(4 - s), with the
// largest shift that keeps the mantissa in 24 bits
function automatic logic [31:0] dpll_gain_word(real gain);
  int shift;
  real mantissa;
  shift = 0;
  while (shift < 63 && gain * (2.0 ** (shift + 1 - 4)) < 16777215.0) shift++;
  mantissa = gain * (2.0 ** (shift - 4));
  if (mantissa > 16777215.0) begin
    failed++;
    $error("gain %.3e does not fit a gain word", gain);
  end
  return (32'(shift) << 24) | (32'(longint'(mantissa)) & 32'h00FF_FFFF);
endfunction

// second-order loop of natural frequency wn (rad/s) and damping one at the epoch rate
task automatic configure_loop(input real natural_rad, input bit enable);
  real period_s;
  real scale;
  real kp;
  real ki;
  period_s = real'(period_ns_value()) * 1.0e-9;
  scale = NominalNs * time_scale * (2.0 ** NsFracW) / real'(period_ns_value());
  kp = 2.0 * natural_rad * period_s * scale;
  ki = (natural_rad * period_s) * (natural_rad * period_s) * scale;
  reg_write(RegDpllKp, dpll_gain_word(kp));
  reg_write(RegDpllKi, dpll_gain_word(ki));
  for (int step = 0; step < 4; step++) begin
    reg_write(dpll_acq_reg(step, 'h0), dpll_gain_word(kp));
    reg_write(dpll_acq_reg(step, 'h4), dpll_gain_word(ki));
    reg_write(dpll_acq_reg(step, 'h8), 32'h0);
  end
  reg_write(RegDpllCtrl, 32'h0000_0400 | 32'(enable));
  // ToAs of single epochs scatter by a few ns at 2.5 MBd, so the outlier and
  // agreement threshold is 100 ns, still far below any error of a whole epoch
  reg_write(RegSelOutlierThresh, 32'(longint'(100.0 * time_scale)) << 16);
  commit_now();
endtask

// integrator preload for a frequency offset of the master in ppm
task automatic preload_ppm(input real ppm);
  logic signed [FreqW-1:0] freq;
  logic signed [FreqW-1:0] wanted;
  wanted = FreqW'(longint'(ppm * 1.0e-6 * NominalNs * time_scale * (2.0 ** NsFracW)));
  preload_integrator(64'(signed'(wanted)) <<< IntegFreqShift, freq);
  check(freq == wanted, $sformatf("frequency word 0x%010h after the preload, 0x%010h expected",
                                  freq, wanted));
  model_inc = nominal_inc() + IncW'(wanted);
endtask

function automatic logic [IncW-1:0] nominal_inc();
  return IncW'(longint'(NominalNs * time_scale * (2.0 ** 24))) << (NsFracW - 24);
endfunction

// master time at a cycle, in whole seconds and ns, before the cable
function automatic void master_time(input int unsigned c, input longint at_cycle,
                                    output longint sec, output real ns);
  real total;
  longint whole;
  total = real'(carrier[c].start_n) * real'(period_ns_value()) +
      carrier[c].master_now_ns(real'(at_cycle) * NominalNs) * time_scale;
  whole = longint'($floor(total / 1.0e9));
  sec = longint'(carrier[c].start_seconds) + whole;
  ns = total - real'(whole) * 1.0e9;
endfunction

// local time less master time, read over APB; read_offset_cycles is the
// latch point of the time read before the access ends
int read_offset_cycles = 0;
local_time_t last_local_read;
bit have_local_read = 1'b0;

task automatic local_error(output real error_ns);
  local_time_t value;
  local_time_t expected;
  longint sec;
  real ns;
  read_time(value, expected);
  master_time(0, time_read_cycle - read_offset_cycles, sec, ns);
  error_ns = real'(longint'(value.sec) - sec) * 1.0e9 + real'(value.ns) +
      real'(value.frac) / (2.0 ** NsFracW) - ns;
  if (have_local_read) begin
    check(time_diff_ns(last_local_read, value) > 0.0, "local time read later than the last");
  end
  last_local_read = value;
  have_local_read = 1'b1;
endtask

// how many cycles before the end of a time read the value was latched,
// measured while the model is exact
task automatic measure_read_offset();
  local_time_t value;
  local_time_t expected;
  real difference;
  read_time(value, expected);
  difference = time_diff_ns(value, expected);
  read_offset_cycles = int'($floor(difference / inc_ns(model_inc) + 0.5));
  check(magnitude(difference - real'(read_offset_cycles) * inc_ns(model_inc)) < 1.0e-6, $sformatf(
        "time read on the cycle grid of the model (%.6f ns)", difference));
  $display("time read latched %0d cycles before the access ends", read_offset_cycles);
endtask

// anchors the model on a time read after a jam, with the increment in force
task automatic anchor_model_on_read();
  local_time_t value;
  local_time_t expected;
  logic [31:0] low;
  logic [31:0] high;
  logic signed [FreqW-1:0] freq;
  logic [79:0] sub;
  reg_read(RegDpllFreqLo, low);
  reg_read(RegDpllFreqHi, high);
  freq = {high[FreqW-33:0], low};
  model_inc = nominal_inc() + IncW'(freq);
  read_time(value, expected);
  @(negedge clk);
  sub = (80'(value.ns) << NsFracW) + 80'(value.frac) +
      80'(model_inc) * 80'(read_offset_cycles + cycle - time_read_cycle);
  model_sec = value.sec;
  model_sub = sub;
  if (model_sub >= SubPerSecond) begin
    model_sub = model_sub - SubPerSecond;
    model_sec = model_sec + 1;
  end
endtask

// interrupt status, cleared as read
task automatic take_interrupts(output logic [31:0] status);
  reg_read(RegIntStatus, status);
  if (status != 0) reg_write(RegIntStatus, status);
endtask

task automatic wait_tb_ns(input real tb_ns);
  while (real'(cycle) * NominalNs < tb_ns) @(posedge clk);
endtask

task automatic read_status(output int unsigned state, output bit ref_valid,
                           output int unsigned ref_channel, output bit valid);
  logic [31:0] data;
  reg_read(RegStatus, data);
  valid = data[0];
  state = (data >> StatusLoopShift) & 3;
  ref_valid = (data & StatusRefValid) != 0;
  ref_channel = (data >> StatusRefChannelShift) & 7;
endtask

// a longer nominal increment and the code scale that goes with it
task automatic scale_local_time();
  logic [IncW-1:0] inc;
  captures_off();
  inc = nominal_inc();
  code_scale_word = 32'(longint'((2.0 ** 32) / (NominalNs * time_scale)));
  code_step_ns = 65536.0 / real'(code_scale_word);
  edge_tolerance_ns = 0.5 * code_step_ns + 1.0e-6;
  reg_write(RegNcoCodeScale, code_scale_word);
  reg_write(RegNcoIncLo, inc[31:0]);
  reg_write(RegNcoIncHi, 32'(inc[IncW-1:32]));
  commit_now();
  model_inc = inc;
  captures_off();

  // 16 cycles are 240 ns, so the first edge after the load, which falls on the second,
  // is measured against a 1 us grid
  align_grid_ns = 1000.0;
endtask

// receiver, loop and local time set up for a run; local time is loaded just
// before a second so the epoch tick runs on the new period
task automatic setup_time_run(input real rate, input int unsigned length,
                              input longint unsigned start_n, input real ppm,
                              input bit match_delays, input real natural_rad,
                              input bit loop_enable);
  int offset;
  symbol_rate = rate;
  epoch_len = length;
  apply_reset(8);
  align_model("after reset", offset);
  if (time_scale != 1.0) scale_local_time();
  start_signal(start_n, ppm);
  load_window(0);
  reg_write(chz_reg(0, ChzCtrl), chz_ctrl_running);
  configure_receiver(match_delays);
  configure_loop(natural_rad, loop_enable);
  if (ppm != 0.0) preload_ppm(ppm);
  load_time(48'd4, SubPerSecond - sub_of(20_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  captures_on(real'(period_ns_value()), edge_tolerance_ns);
  measure_read_offset();
endtask

// epoch records from the stream

typedef struct {
  int unsigned channel;
  int unsigned gen;
  bit crc_ok;
  bit frame_lock;
  int unsigned esn0;
  longint unsigned timecode_sec;
  int unsigned index;
  bit start_of_second;
  longint unsigned toa_sec;
  real toa_ns;
  bit toa_valid;
  int unsigned epoch_count;
  int unsigned status;
  int unsigned kind;
  int unsigned jam_count;
  longint arrival_cycle;
} sys_record_t;

function automatic sys_record_t decode_record(logic [RecordBeats*AxisDataW-1:0] bits);
  sys_record_t record;
  logic [AxisDataW-1:0] head;
  logic [AxisDataW-1:0] tail;
  logic [AxisDataW-1:0] last;
  head = bits[AxisDataW-1:0];
  tail = bits[2*AxisDataW-1:AxisDataW];
  last = bits[3*AxisDataW-1:2*AxisDataW];
  record.channel = head[2:0];
  record.gen = head[6:3];
  record.crc_ok = head[7];
  record.frame_lock = head[12];
  record.esn0 = head[28:13];
  record.start_of_second = head[45];
  record.index = head[79:70];
  record.timecode_sec = head[127:80];
  record.toa_sec = tail[93:46];
  record.toa_ns = real'(tail[45:16]) + real'(tail[15:0]) / 65536.0;
  record.toa_valid = tail[126];
  record.epoch_count = tail[125:94];
  record.status = {last[12:0], head[51:45]};
  record.kind = last[127:126];
  record.jam_count = tail[101:94];
  return record;
endfunction

// every valid ToA lies on the local time scale in force when its record
// arrives, between its on-time point and the record's arrival
int unsigned records_seen = 0;
int unsigned records_valid = 0;
int unsigned records_bad = 0;
bit monitor_records = 1'b0;
bit check_record_age = 1'b1;
int last_index[NumChannels] = '{default: -1};
int unsigned index_gaps = 0;
int unsigned index_wraps = 0;
int unsigned markers[NumChannels] = '{default: 0};
// index of the last epoch of a second, where the next start-of-second record has
// index 0; -1 when no run crosses a second after its start
int second_last_index = -1;
real record_age_min_ns = 10_000.0;
real record_age_max_ns = 400_000.0;
sys_record_t record_log[$];
sys_record_t transmit_log[$];
bit show_records = 1'b0;

always @(posedge clk) begin
  if (monitor_records && u_sink.record_count > records_seen && u_sink.records.size() > 0) begin
    sys_record_t record;
    real age;
    records_seen = u_sink.record_count;
    record = decode_record(u_sink.records[$]);
    record.arrival_cycle = cycle;
    if (record.kind != 0) begin
      transmit_log.push_back(record);
    end else begin
      record_log.push_back(record);
      age = real'(longint'(model_sec) - longint'(record.toa_sec)) * 1.0e9 +
          real'(model_sub[NsFracW+:NsW]) - record.toa_ns;
      if (record.crc_ok && record.channel < NumChannels) begin
        if (last_index[record.channel] >= 0 &&
            record.index != (last_index[record.channel] + 1) % 1024 &&
            !(record.start_of_second && record.index == 0 &&
              last_index[record.channel] == second_last_index))
          index_gaps++;
        if (record.toa_valid) markers[record.channel]++;
        if (record.index == 0 && last_index[record.channel] == 1023) index_wraps++;
        last_index[record.channel] = record.index;
      end
      if (check_record_age || show_records) $display("record: channel %0d gen %0d crc %0b index %0d sec %0d esn0 0x%04h toa %0d s %.3f ns valid %0b, age %.1f us",
               record.channel, record.gen, record.crc_ok, record.index, record.timecode_sec,
               record.esn0, record.toa_sec, record.toa_ns, record.toa_valid, age / 1000.0);
      if (record.toa_valid) begin
        records_valid++;
        if (check_record_age && (age < record_age_min_ns || age > record_age_max_ns)) begin
          records_bad++;
          $display("ERROR: record of channel %0d, index %0d: valid ToA %.1f us before its arrival",
                   record.channel, record.index, age / 1000.0);
        end
      end
    end
  end
end
