// transmitter registers beyond the shared list
localparam logic [15:0] RegTxOffsetLo = 16'h0C10;
localparam logic [15:0] RegTxOffsetHi = 16'h0C14;
localparam logic [15:0] RegTxTune = 16'h0C1C;
localparam logic [15:0] RegTxGain = 16'h0C20;
localparam logic [15:0] RegTxTcStatus = 16'h0C28;
localparam logic [15:0] RegNcoJamCount = 16'h0A6C;
localparam logic [31:0] SoftResetTx = 32'h0002_0000;
localparam logic [DacW-1:0] DacMid = DacW'(1 << (DacW - 1));
localparam int unsigned TxStateIdle = 4;
localparam int unsigned IntLockLossShift = 16;
// a bin that no master uses, for the cases without the loop back
localparam int unsigned TxQuietBin = 9;
localparam real TxRollOff = 0.25;
localparam real StepSlackNs = 60.0;

typedef struct {
  longint sec;
  real ns;
} tx_stamp_t;

function automatic real stamp_diff_ns(tx_stamp_t a, tx_stamp_t b);
  return real'(b.sec - a.sec) * 1.0e9 + (b.ns - a.ns);
endfunction

function automatic tx_stamp_t model_stamp();
  tx_stamp_t stamp;
  stamp.sec = longint'(model_sec);
  stamp.ns = real'(model_sub) / (2.0 ** NsFracW);
  return stamp;
endfunction

function automatic tx_stamp_t stamp_add(tx_stamp_t a, real ns);
  tx_stamp_t sum;
  sum.sec = a.sec;
  sum.ns = a.ns + ns;
  while (sum.ns >= 1.0e9) begin
    sum.ns -= 1.0e9;
    sum.sec++;
  end
  while (sum.ns < 0.0) begin
    sum.ns += 1.0e9;
    sum.sec--;
  end
  return sum;
endfunction

// local time of an earlier cycle, from the model at its current increment
function automatic tx_stamp_t local_at_cycle(longint at_cycle);
  return stamp_add(model_stamp(), -real'(cycle - at_cycle) * inc_ns(model_inc));
endfunction

// first epoch boundary at least 1,024 ns after a stepped time; the period divides the
// second, so a boundary past the second is a boundary of the next one
function automatic tx_stamp_t first_tick_after(tx_stamp_t step, longint unsigned period);
  tx_stamp_t tick;
  real boundary;
  boundary = $ceil((step.ns + 1024.0) / real'(period)) * real'(period);
  tick.sec = step.sec;
  tick.ns = boundary;
  if (boundary >= 1.0e9) begin
    tick.sec++;
    tick.ns = boundary - 1.0e9;
  end
  return tick;
endfunction

function automatic tx_stamp_t next_tick(tx_stamp_t tick, longint unsigned period);
  return stamp_add(tick, real'(period));
endfunction

function automatic tx_stamp_t record_on_time(sys_record_t record);
  tx_stamp_t stamp;
  stamp.sec = longint'(record.toa_sec);
  stamp.ns = record.toa_ns;
  return stamp;
endfunction

// pulse table as the transmitter specification builds it
function automatic real tx_pulse(real u, real roll_off);
  real taper;
  if (u >= 4.0 || u <= -4.0) return 0.0;
  taper = $cos(3.14159265358979323846 * u / 8.0);
  return cbm_tx_carrier::rrc(u, roll_off) * taper * taper;
endfunction

function automatic logic [31:0] tx_table_word(int j, real roll_off);
  real p[4];
  real q_this;
  real q_next;
  longint point;
  longint slope;
  for (int k = 0; k < 4; k++) p[k] = tx_pulse(real'(j - 1 + k) / 128.0, roll_off);
  q_this = p[1] - (p[2] - 2.0 * p[1] + p[0]) / 12.0;
  q_next = p[2] - (p[3] - 2.0 * p[2] + p[1]) / 12.0;
  point = longint'($floor(q_this * 131072.0 + 0.5));
  slope = longint'($floor(q_next * 262144.0 + 0.5)) - 2 * point;
  return {19'(point), 13'(slope)};
endfunction

function automatic logic [31:0] tx_tune_word(int unsigned bin);
  return 32'(bin) << 27;
endfunction

task automatic tx_write_offset(input longint offset_q16);
  logic [39:0] word;
  word = 40'(offset_q16);
  reg_write(RegTxOffsetLo, word[31:0]);
  reg_write(RegTxOffsetHi, 32'(word[39:32]));
endtask

// full configuration with the root-raised-cosine table, enabled in the shadow
task automatic tx_setup(input logic [15:0] ref_id, input int unsigned bin, input real rate,
                        input int unsigned length);
  real period;
  period = 1.0e9 / rate;
  for (int w = 0; w < TxPulseWords; w++) begin
    reg_write(RegTxPulseBase + 16'(4 * w), tx_table_word(w, TxRollOff));
  end
  reg_write(RegTxPeriodHi, 32'(longint'(period)));
  reg_write(RegTxPeriodLo, 32'h0);
  reg_write(RegTxRecip, 32'(longint'($floor((2.0 ** 39) / period + 0.5))));
  reg_write(RegTxEpochLen, 32'(length));
  tx_write_offset(0);
  reg_write(RegTxTune, tx_tune_word(bin));
  reg_write(RegTxGain, 32'h0000_4000);
  reg_write(RegTxTimecode, 32'(ref_id));
  reg_write(RegTxTcStatus, 32'h0);
  reg_write(RegTxCtrl, 32'h1);
  transmitter_off = 1'b0;
endtask

// transmit bus at every edge

longint tx_rise_cycle[$];
tx_stamp_t tx_rise_time[$];
longint tx_fall_cycle[$];
int unsigned dac_stray = 0;
logic tx_on_seen = 1'b0;

always @(posedge clk) begin
  if (outputs_known && check_rst_n) begin
    if (tx_on === 1'b1 && tx_on_seen !== 1'b1) begin
      tx_rise_cycle.push_back(cycle);
      tx_rise_time.push_back(model_stamp());
    end
    if (tx_on !== 1'b1 && tx_on_seen === 1'b1) tx_fall_cycle.push_back(cycle);
    if (tx_on !== 1'b1 && dac_data !== DacMid) begin
      dac_stray++;
      if (dac_stray <= 5) $display("ERROR: DAC bus 0x%04h with tx_on low at cycle %0d", dac_data, cycle);
    end
    tx_on_seen = tx_on;
  end else begin
    tx_on_seen = 1'b0;
  end
end

function automatic int first_after(ref longint cycles[$], input longint from);
  foreach (cycles[i]) if (cycles[i] >= from) return i;
  return -1;
endfunction

// every record on the stream in arrival order, with its reference ID and beat count

sys_record_t stream_log[$];
tx_stamp_t stream_time[$];
int unsigned stream_ref_id[$];
int unsigned stream_seen = 0;
int unsigned short_records = 0;
bit stream_logging = 1'b0;

always @(posedge clk) begin
  if (stream_logging && u_sink.record_count > stream_seen) begin
    int unsigned fresh;
    fresh = u_sink.record_count - stream_seen;
    stream_seen = u_sink.record_count;
    for (int k = 0; k < int'(fresh); k++) begin
      int position;
      sys_record_t record;
      position = u_sink.records.size() - int'(fresh) + k;
      if (position < 0) continue;
      record = decode_record(u_sink.records[position]);
      record.arrival_cycle = cycle;
      stream_log.push_back(record);
      stream_time.push_back(model_stamp());
      stream_ref_id.push_back(int'(u_sink.records[position][69:54]));
      if (u_sink.record_beats[position] != RecordBeats) short_records++;
    end
  end
end

// source of a record: channel c, or 2 for the transmitter
// logs records from the next one to arrive
task automatic start_stream_log();
  stream_seen = u_sink.record_count;
  stream_logging = 1'b1;
endtask

function automatic int unsigned record_source(sys_record_t record);
  return record.kind == 1 ? 2 : record.channel;
endfunction

function automatic bit tick_matches(sys_record_t record, tx_stamp_t tick, longint unsigned period,
                                    real offset_ns = 0.0);
  tx_stamp_t on_time;
  on_time = stamp_add(record_on_time(record), -offset_ns);
  return on_time.sec == tick.sec && on_time.ns == tick.ns && record.timecode_sec == tick.sec &&
      record.index == (longint'(tick.ns) / longint'(period)) % 1024;
endfunction

function automatic string stamp_text(tx_stamp_t stamp);
  return $sformatf("%0d s %.3f ns", stamp.sec, stamp.ns);
endfunction

// the transmitter across a step of local time: tx_on falls in the step window, the bus stays
// at mid-scale with tx_on low until the frame latched at the first tick after the step, whose
// record names that tick's successor, carries the new jam count and the transmit status in
// force before the commit that the first tick lands
task automatic check_tx_restart(input string what, input longint step_from,
                                input longint step_to, input int unsigned records_before,
                                input int unsigned jam_before, input logic [31:0] tag_old,
                                input logic [31:0] tag_new, input longint unsigned period,
                                input real symbol_ns, input real offset_ns, input bit exact,
                                input tx_stamp_t new_time);
  int fall;
  int rise;
  int first;
  int second;
  tx_stamp_t step_early;
  tx_stamp_t step_late;
  tx_stamp_t tick_early;
  tx_stamp_t tick_late;
  tx_stamp_t named;
  tx_stamp_t on_time;

  fall = first_after(tx_fall_cycle, step_from - 2);
  check(fall >= 0 && tx_fall_cycle[fall] <= step_to + 2, $sformatf(
        "%s: tx_on falls in the step window (cycles %0d to %0d, fall at %0d)", what, step_from,
        step_to, fall >= 0 ? tx_fall_cycle[fall] : -1));
  if (fall < 0) return;
  $display("%s: tx_on fell at cycle %0d, step window %0d to %0d", what, tx_fall_cycle[fall],
           step_from, step_to);

  // stepped time and the first tick of the new time
  step_early = local_at_cycle(step_from);
  step_late = local_at_cycle(step_to);
  tick_early = first_tick_after(stamp_add(step_early, -StepSlackNs), period);
  tick_late = first_tick_after(stamp_add(step_late, StepSlackNs), period);
  if (exact) begin
    tick_early = first_tick_after(new_time, period);
    tick_late = tick_early;
  end

  first = -1;
  second = -1;
  for (int i = int'(records_before); i < stream_log.size(); i++) begin
    if (stream_log[i].kind == 1 && stream_log[i].arrival_cycle > tx_fall_cycle[fall] + 8) begin
      if (first < 0) first = i;
      else if (second < 0) second = i;
    end
  end
  for (int i = int'(records_before); i < stream_log.size(); i++) begin
    if (stream_log[i].kind == 1 && stream_log[i].arrival_cycle > tx_fall_cycle[fall] + 8)
      check(stream_log[i].jam_count == (jam_before + 1) % 256, $sformatf(
            "%s: transmit record after the step carries jam count %0d (%0d)", what,
            (jam_before + 1) % 256, stream_log[i].jam_count));
  end
  check(first >= 0 && second >= 0, $sformatf("%s: two transmit records after the step", what));
  if (first < 0 || second < 0) return;

  on_time = record_on_time(stream_log[first]);
  named = next_tick(tick_early, period);
  check(tick_matches(stream_log[first], named, period, offset_ns) ||
        tick_matches(stream_log[first], next_tick(tick_late, period), period, offset_ns), $sformatf(
        "%s: first frame after the step named by the successor of the first tick (%s, index %0d; first tick %s)",
        what, stamp_text(on_time), stream_log[first].index, stamp_text(tick_early)));
  check(stream_log[first].status >> 2 == tag_old && stream_log[second].status >> 2 == tag_new,
        $sformatf("%s: transmit status of the first two frames %0d and %0d, %0d and %0d expected (commit at the first tick)",
                  what, stream_log[first].status >> 2, stream_log[second].status >> 2, tag_old,
                  tag_new));
  check(stamp_diff_ns(record_on_time(stream_log[first]), record_on_time(stream_log[second])) ==
        real'(period), $sformatf("%s: second frame one epoch after the first", what));
  $display("%s: first frame after the step %s index %0d, %0d cycles after the fall", what,
           stamp_text(on_time), stream_log[first].index,
           stream_log[first].arrival_cycle - tx_fall_cycle[fall]);

  // no burst: the bus comes back only for the new frame's leading pulse
  rise = first_after(tx_rise_cycle, tx_fall_cycle[fall]);
  check(rise >= 0, $sformatf("%s: tx_on rises again for the new frame", what));
  if (rise >= 0) begin
    real lead;
    lead = stamp_diff_ns(stamp_add(on_time, -4.0 * symbol_ns), tx_rise_time[rise]);
    check(lead >= 0.0 && lead <= 600.0, $sformatf(
          "%s: tx_on back %.1f ns after the new frame's first pulse starts, 0 to 600 ns expected",
          what, lead));
  end
endtask

// offset of a marker against the epoch its timecode names; zero ok when the index does not
// match the nearest epoch
function automatic real marker_offset_ns(sys_record_t record, longint unsigned period,
                                         output bit ok);
  real from_second;
  longint n;
  from_second = real'(longint'(record.toa_sec) - longint'(record.timecode_sec)) * 1.0e9 +
      record.toa_ns;
  n = longint'($floor(from_second / real'(period) + 0.5));
  ok = record.crc_ok && record.toa_valid && n >= 0 && n % 1024 == record.index;
  return from_second - real'(n) * real'(period);
endfunction

// mean marker offset of one channel over the records that arrived in a window
function automatic real mean_offset_ns(int unsigned channel, longint from_cycle, longint to_cycle,
                                       longint unsigned period, output int count);
  real sum;
  sum = 0.0;
  count = 0;
  foreach (stream_log[i]) begin
    bit ok;
    real offset;
    if (stream_log[i].kind != 0 || stream_log[i].channel != channel ||
        stream_log[i].arrival_cycle < from_cycle || stream_log[i].arrival_cycle > to_cycle)
      continue;
    offset = marker_offset_ns(stream_log[i], period, ok);
    if (!ok) continue;
    sum += offset;
    count++;
  end
  return count > 0 ? sum / real'(count) : 0.0;
endfunction

// own carrier looped back into channel 1 beside the master on channel 0. Local time is loaded
// 400 us before a second, so the own carrier gives a start-of-second marker pair, which has a
// known epoch number, well before the master's (epoch 20). Once the loop tracks the master,
// channel 1's group delay is set so that its offset agrees with channel 0's; from then on
// only the own-carrier rule keeps the higher-priority channel 1 from the reference. The
// master then steps its frequency by 1e-9.

task automatic case_tx_own_loop();
  localparam longint unsigned Period = 50_000;
  logic [31:0] status;
  logic [31:0] data;
  int unsigned loop_state;
  int unsigned ref_channel;
  bit ref_valid;
  bit valid;
  int unsigned own_reads;
  int unsigned tracked_reads;
  int unsigned own_records;
  int unsigned own_starts;
  longint jam_cycle;
  longint matched_cycle;
  real error_ns;
  real before_ns;
  real after_ns;
  real worst_ns;
  real step_tb_ns;
  real offset0;
  real offset1;
  int count0;
  int count1;
  int before_count;
  int after_count;
  logic [31:0] lock_losses;
  logic [31:0] group_delay;
  logic [31:0] weakest;

  setup_time_run(5.0e6, 250, 19_980, 1.0, 1'b1, 2.0 * 3.14159265 * 2.0, 1'b1);
  carrier[1].amplitude = 0.0;
  dac_loop_gain = 1.0;
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  start_stream_log();
  captures_off();
  reg_write(chan_reg(1, ChanRoute), (chan_route_value(1) & ~32'h0F00_0000) | (32'h3 << 24));
  tx_setup(16'h0C0C, ChannelBin[1], 5.0e6, 250);
  commit_now();
  load_time(48'd4, SubPerSecond - sub_of(400_000));
  captures_off();

  // the reference every epoch, through the jam and the step
  own_reads = 0;
  tracked_reads = 0;
  jam_cycle = -1;
  matched_cycle = -1;
  before_ns = 0.0;
  after_ns = 0.0;
  before_count = 0;
  after_count = 0;
  worst_ns = 0.0;
  step_tb_ns = 0.0;
  take_interrupts(status);
  for (int e = 4; e < 170; e++) begin
    wait_tb_ns(carrier[0].on_time_tb_ns(e) + 30_000.0);
    take_interrupts(status);
    if (status[IntJam] && jam_cycle < 0) jam_cycle = cycle;
    read_status(loop_state, ref_valid, ref_channel, valid);
    if (ref_valid && ref_channel == 1) own_reads++;
    if (e >= 26) begin
      if (ref_valid && ref_channel == 0 && loop_state == LoopTrack) tracked_reads++;
      else $display("epoch %0d: state %0d, reference %0b on %0d", e, loop_state, ref_valid, ref_channel);
    end

    // channel 1's offset brought onto channel 0's
    if (e == 30) begin
      offset0 = mean_offset_ns(0, cycle - 5 * 16_667, cycle, Period, count0);
      offset1 = mean_offset_ns(1, cycle - 5 * 16_667, cycle, Period, count1);
      reg_read(chan_reg(1, ChanGroupDelay), group_delay);
      $display("offsets before matching: channel 0 %.3f ns (%0d), channel 1 %.3f ns (%0d)",
               offset0, count0, offset1, count1);
      check(count0 >= 3 && count1 >= 3, "markers of both channels to match their offsets");
      group_delay = group_delay + 32'(longint'((offset1 - offset0) * 65536.0));
      reg_write(chan_reg(1, ChanGroupDelay), group_delay);
      commit_now();
      matched_cycle = cycle;
    end

    // local time against the master, before and after the step at epoch 60
    if (e == 60) begin
      step_tb_ns = real'(cycle) * NominalNs;
      for (int c = 0; c < NumChannels; c++) begin
        carrier[c].master_offset_ns += step_tb_ns * 0.001 * 1.0e-6 * -1.0;
        carrier[c].rate_ppm += 0.001;
      end
      $display("master frequency stepped by 1e-9 at cycle %0d", cycle);
    end
    if (e >= 40 && e < 60) begin
      local_error(error_ns);
      before_ns += error_ns;
      before_count++;
    end
    if (e >= 80) begin
      local_error(error_ns);
      after_ns += error_ns;
      after_count++;
      if (before_count > 0 && magnitude(error_ns - before_ns / before_count) > worst_ns)
        worst_ns = magnitude(error_ns - before_ns / before_count);
    end
  end

  // the own carrier's start-of-second pair came before the master's, and did not jam
  own_starts = 0;
  foreach (stream_log[i]) begin
    if (stream_log[i].kind == 0 && stream_log[i].channel == 1 && stream_log[i].crc_ok &&
        stream_log[i].toa_valid && stream_log[i].start_of_second && stream_ref_id[i] == 16'h0C0C &&
        (jam_cycle < 0 || stream_log[i].arrival_cycle < jam_cycle))
      own_starts++;
  end
  check(own_starts >= 1, $sformatf("own carrier's start-of-second marker before the jam (%0d)",
                                   own_starts));
  check(jam_cycle >= 0 && real'(jam_cycle) * NominalNs > carrier[0].on_time_tb_ns(20), $sformatf(
        "loop jammed on the master's start-of-second marker (epoch 20), not before (%.1f us after it)",
        (real'(jam_cycle) * NominalNs - carrier[0].on_time_tb_ns(20)) / 1000.0));
  check(own_reads == 0, $sformatf("own carrier never the reference (%0d epochs showed channel 1)",
                                  own_reads));
  check(tracked_reads == 144, $sformatf("channel 0 tracked at every epoch from epoch 26 (%0d of 144)",
                                        tracked_reads));

  // the loop back is real, and channel 1 agrees with channel 0 once matched
  own_records = 0;
  weakest = 32'hFFFF;
  foreach (stream_log[i]) begin
    if (stream_log[i].kind == 0 && stream_log[i].channel == 1 && stream_log[i].crc_ok &&
        stream_log[i].toa_valid && stream_ref_id[i] == 16'h0C0C) begin
      own_records++;
      if (stream_log[i].arrival_cycle > matched_cycle && stream_log[i].esn0 < weakest)
        weakest = stream_log[i].esn0;
    end
  end
  check(weakest >= (SelQualityReset & 32'hFFFF), $sformatf(
        "channel 1's Es/N0 at least the selector's minimum after the matching (0x%04h)", weakest));
  reg_read(chan_reg(1, ChanStatus), data);
  check(data[2:0] == 3'b111, $sformatf("channel 1 locked to the own carrier (status 0x%0h)", data));
  check(own_records >= 140, $sformatf("channel 1 gave %0d markers with the own reference ID",
                                      own_records));
  offset0 = mean_offset_ns(0, matched_cycle + 10 * 16_667, cycle, Period, count0);
  offset1 = mean_offset_ns(1, matched_cycle + 10 * 16_667, cycle, Period, count1);
  $display("offsets after matching: channel 0 %.3f ns (%0d), channel 1 %.3f ns (%0d)", offset0,
           count0, offset1, count1);
  check(count0 >= 100 && count1 >= 100 && magnitude(offset1 - offset0) < 10.0, $sformatf(
        "channel 1's offset within 10 ns of channel 0's, well inside the 100 ns threshold (%.3f ns)",
        offset1 - offset0));
  reg_read(RegSelEligible, data);
  check(data[1:0] == 2'b01, $sformatf("only channel 0 eligible (0x%02h)", data[7:0]));
  reg_read(chan_reg(0, ChanLockLosses), lock_losses);
  check(lock_losses == 0, $sformatf("channel 0 kept its lock (%0d losses)", lock_losses));

  before_ns /= real'(before_count);
  after_ns /= real'(after_count);
  $display("local time less master time: %.3f ns before the step, %.3f ns after it, worst %.3f ns off",
           before_ns, after_ns, worst_ns);
  $display("an untracked 1e-9 step would add %.3f ns by the end of the run",
           1.0e-9 * (real'(cycle) * NominalNs - step_tb_ns));
  check(magnitude(after_ns - before_ns) <= 2.0, $sformatf(
        "mean local time less master time moved %.3f ns across the step, at most 2 ns",
        after_ns - before_ns));
  check(worst_ns <= 5.0, $sformatf("every epoch after the step within 5 ns of the mean before (%.3f ns)",
                                   worst_ns));
  check(dac_stray == 0, $sformatf("DAC bus at mid-scale whenever tx_on is low (%0d cycles off)",
                                  dac_stray));
endtask

// the transmitter across the first jam and a software load, at 1,000 epochs per second
// (2.5 MBd, 2,500 symbols), with a commit kept armed

task automatic keep_armed(input logic [31:0] tag);
  reg_write(RegTxTcStatus, tag << 2);
  reg_write(RegCommit, CommitArm);
endtask

task automatic read_active(input logic [15:0] addr, output logic [31:0] value);
  reg_write(RegCfgView, 32'h1);
  reg_read(addr, value);
  reg_write(RegCfgView, 32'h0);
endtask

localparam longint unsigned JamPeriod = 1_000_000;
localparam real JamSymbolNs = 400.0;
// a negative offset with a fraction, so the on-time point lies in the epoch before its tick
localparam real OffsetNs = -300_000.5;

// a software load right after a commit, with the next commit armed; the loop is off
task automatic load_restart(input string what, input logic [SecW-1:0] sec,
                            input longint unsigned ns_value, input real offset_ns);
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] tag_old;
  logic [31:0] tag_new;
  logic [31:0] jam_count;
  longint load_cycle;
  longint commit_cycle;
  int unsigned records_before;
  int unsigned ten_count;
  int unsigned prog_count;
  int unsigned pps_count;
  tx_stamp_t new_time;
  tx_stamp_t tick;
  real lead_ns;
  local_time_t read_value;
  local_time_t read_expected;
  real read_error;

  check(tx_on === 1'b1, $sformatf("%s: transmitting before it", what));
  reg_read(RegNcoJamCount, jam_count);
  read_active(RegTxTcStatus, data);
  tag_old = (data >> 2) + 16;
  take_interrupts(status);
  keep_armed(tag_old);
  do reg_read(RegIntStatus, status); while (!status[IntCommit]);
  reg_write(RegIntStatus, 32'h1 << IntCommit);
  tag_new = tag_old + 1;
  keep_armed(tag_new);
  records_before = stream_log.size();
  ten_count = u_ten.edge_count;
  prog_count = u_prog.edge_count;
  pps_count = u_pps.edge_count;
  load_time(sec, sub_of(ns_value));
  load_cycle = load_done_cycle;
  read_time(read_value, read_expected);
  read_error = time_diff_ns(read_expected, read_value) +
      real'(read_offset_cycles) * inc_ns(model_inc);
  $display("%s: local time read %.9f ns from the model", what, read_error);
  check(magnitude(read_error) < 1.0e-6, $sformatf(
        "%s: local time after the load on the model (%.9f ns)", what, read_error));
  new_time.sec = longint'(sec);
  new_time.ns = real'(ns_value);
  tick = first_tick_after(new_time, JamPeriod);
  lead_ns = stamp_diff_ns(new_time, tick);
  check(time_valid === 1'b0, $sformatf("%s: TIME_VALID low", what));

  // the armed commit lands at the first tick at least 1,024 ns after the new time
  commit_cycle = -1;
  while (commit_cycle < 0 && cycle < load_cycle + 2 * 333_334) begin
    reg_read(RegIntStatus, status);
    if (status[IntCommit]) commit_cycle = cycle;
  end
  check(commit_cycle >= 0 && real'(commit_cycle - load_cycle) <= lead_ns / NominalNs + 60.0 &&
        real'(commit_cycle - load_cycle) >= lead_ns / NominalNs - 20.0, $sformatf(
        "%s: commit lands at the tick %.0f ns after the new time (%0d cycles after the load)",
        what, lead_ns, commit_cycle - load_cycle));

  // outputs silent until the next whole second: the first new edge of each is at it
  while (u_pps.edge_count == pps_count && cycle < load_cycle + 3_000_000) @(posedge clk);
  @(negedge clk);
  check(u_pps.edge_count == pps_count + 1, $sformatf("%s: one PPS edge (%0d)", what,
                                                     u_pps.edge_count - pps_count));
  if (u_pps.edge_count > pps_count) begin
    real from_second;
    from_second = real'(u_pps.edges[$].sec - longint'(sec) - 1) * 1.0e9 + u_pps.edges[$].ns;
    check(magnitude(from_second) <= code_step_ns * 1.01, $sformatf(
          "%s: PPS edge %.6f ns from the second", what, from_second));
  end
  check(u_ten.edges.size() > ten_count && u_prog.edges.size() > prog_count, $sformatf(
        "%s: 10 MHz and programmable output resume", what));
  if (u_ten.edges.size() > ten_count && u_prog.edges.size() > prog_count) begin
    real from_second;
    from_second = real'(u_ten.edges[ten_count].sec - longint'(sec) - 1) * 1.0e9 +
        u_ten.edges[ten_count].ns;
    check(magnitude(from_second) <= code_step_ns * 1.01, $sformatf(
          "%s: first 10 MHz edge %.6f ns from the second", what, from_second));
    from_second = real'(u_prog.edges[prog_count].sec - longint'(sec) - 1) * 1.0e9 +
        u_prog.edges[prog_count].ns;
    check(magnitude(from_second) <= code_step_ns * 1.01, $sformatf(
          "%s: first programmable edge %.6f ns from the second", what, from_second));
  end
  wait_cycles(3 * 333_334);
  check(time_valid === 1'b0, $sformatf("%s: TIME_VALID stays low", what));
  check_tx_restart(what, load_cycle, load_cycle + 12, records_before, jam_count, tag_old, tag_new,
                   JamPeriod, JamSymbolNs, offset_ns, 1'b1, new_time);
endtask

// a new offset committed at a tick, with the stream settled on it
task automatic new_offset(input real offset_ns);
  logic [31:0] status;
  tx_write_offset(longint'(offset_ns * 65536.0));
  take_interrupts(status);
  reg_write(RegCommit, CommitArm);
  do reg_read(RegIntStatus, status); while (!status[IntCommit]);
  wait_cycles(3 * 333_334);
endtask

task automatic case_tx_jam();
  localparam longint unsigned Period = JamPeriod;
  localparam real SymbolNs = JamSymbolNs;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] tag;
  logic [31:0] tag_old;
  logic [31:0] tag_new;
  logic [31:0] jam_count;
  longint jam_cycle;
  longint commit_cycle;
  int unsigned records_before;
  int unsigned ten_count;
  int unsigned prog_count;
  int unsigned pps_count;
  bit jam_seen;

  setup_time_run(2.5e6, 2500, 990, 0.0, 1'b1, 2.0 * 3.14159265 * 1.0, 1'b0);
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  start_stream_log();
  tx_setup(16'h0C0C, TxQuietBin, 2.5e6, 2500);
  tx_write_offset(longint'(OffsetNs * 65536.0));
  commit_now();

  // both channels locked by epoch 5 (n = 995), then the loop enabled
  wait_tb_ns(carrier[0].on_time_tb_ns(5) + 200_000.0);
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked at epoch 995 (status 0x%0h)", c, data));
  end
  check(tx_on === 1'b1, "transmitting before the jam");
  reg_write(RegDpllCtrl, 32'h0000_0401);
  commit_now();
  take_interrupts(status);

  // a new transmit status is committed at every tick until the jam
  tag = 1;
  keep_armed(tag);
  jam_seen = 1'b0;
  while (!jam_seen && real'(cycle) * NominalNs < carrier[0].on_time_tb_ns(9)) begin
    reg_read(RegIntStatus, status);
    jam_seen = status[IntJam];
    if (status[IntCommit]) begin
      reg_write(RegIntStatus, 32'h1 << IntCommit);
      if (!jam_seen) begin
        tag++;
        keep_armed(tag);
      end
    end
  end
  check(jam_seen, "loop jammed before the master's second");
  if (!jam_seen) return;
  jam_cycle = cycle;
  records_before = stream_log.size() > 4 ? stream_log.size() - 4 : 0;
  for (int i = stream_log.size() - 1; i >= 0; i--) begin
    if (stream_log[i].kind == 1) begin
      jam_count = stream_log[i].jam_count;
      break;
    end
  end
  wait_cycles(12);
  ten_count = u_ten.edge_count;
  prog_count = u_prog.edge_count;
  pps_count = u_pps.edge_count;

  // the frame latched at the first tick uses the active status, the next frame the armed one
  read_active(RegTxTcStatus, tag_old);
  reg_read(RegCommit, data);
  if (!data[0]) begin
    tag++;
    keep_armed(tag);
  end
  tag_new = tag;
  tag_old = tag_old >> 2;
  reg_read(RegTxTcStatus, data);
  check(data >> 2 == tag_new, "armed status in the shadow");

  // commits come back within one epoch and 1,024 ns of the step
  commit_cycle = -1;
  while (commit_cycle < 0 && cycle < jam_cycle + 2 * 333_334) begin
    reg_read(RegIntStatus, status);
    if (status[IntCommit]) commit_cycle = cycle;
  end
  check(commit_cycle >= 0 && commit_cycle - jam_cycle <= 333_334 + 342 + 40, $sformatf(
        "commit armed at the jam lands within one epoch of it (%0d cycles)",
        commit_cycle - jam_cycle));
  $display("jam: commit landed %0d cycles after the jam was seen", commit_cycle - jam_cycle);
  check(u_pps.edge_count == pps_count && u_ten.edge_count == ten_count &&
        u_prog.edge_count == prog_count, "no PPS, 10 MHz or programmable edge before the second");
  check(time_valid === 1'b0, "TIME_VALID low until the second");

  // outputs resume at the next whole second of the new time; the loop steers the
  // increment after the model is anchored, so the edges are held to 2 ns only
  captures_off();
  anchor_model_on_read();
  captures_on(real'(Period), 2.0);
  while (u_pps.edge_count == pps_count && cycle < jam_cycle + 3_000_000) @(posedge clk);
  @(negedge clk);
  check(u_pps.edge_count == pps_count + 1 && u_ten.edge_count == ten_count + 1 &&
        u_prog.edge_count == prog_count + 1, $sformatf(
        "PPS, 10 MHz and programmable output resume together at the second (%0d, %0d, %0d new edges)",
        u_pps.edge_count - pps_count, u_ten.edge_count - ten_count, u_prog.edge_count - prog_count));
  check(last_pps_cycle > commit_cycle, "ticks resumed before the second");
  wait_cycles(2);
  check(time_valid === 1'b1 && time_valid_rise_cycle == last_pps_cycle + 1, $sformatf(
        "TIME_VALID rises in the cycle after the PPS strobe (rise %0d, strobe %0d)",
        time_valid_rise_cycle, last_pps_cycle));

  // the jam's step cycle is ten cycles after the request, which the polling above sees 3 to 22
  // cycles late
  captures_off();
  wait_cycles(2 * 333_334);
  check_tx_restart("jam", jam_cycle - 12, jam_cycle + 7, records_before, jam_count, tag_old,
                   tag_new, Period, SymbolNs, OffsetNs, 1'b0, model_stamp());

  // software loads with the loop off, at four places against the epoch grid. The increment
  // is a little above nominal, so an edge just before a cycle boundary saturates its code and
  // is rebuilt up to one code step early; the edges are held to that.
  reg_write(RegDpllCtrl, 32'h0000_0400);
  commit_now();
  wait_cycles(1_000);
  captures_off();
  anchor_model_on_read();
  captures_on(real'(Period), code_step_ns * 1.01);
  $display("increment %.9f ns above nominal for the loads", inc_ns(model_inc) - NominalNs);
  wait_cycles(2 * 333_334);
  load_restart("load 300 us before a tick", 48'(MasterSeconds + 20), 996_700_000, OffsetNs);

  // offsets beyond half an epoch are clamped to one LSB inside it
  new_offset(-1_000_000.0);
  load_restart("load 1,024 ns before a tick", 48'(MasterSeconds + 30), 998_998_976,
               -500_000.0 + 1.0 / 65536.0);

  // a late frame, so two latched frames wait at the step
  new_offset(499_999.5);
  load_restart("load 1,023 ns before a tick", 48'(MasterSeconds + 40), 998_998_977, 499_999.5);
  new_offset(1_000_000.0);
  load_restart("load 500 ns before a second", 48'(MasterSeconds + 50), 999_999_500,
               500_000.0 - 1.0 / 65536.0);
  check(dac_stray == 0, $sformatf("DAC bus at mid-scale whenever tx_on is low (%0d cycles off)",
                                  dac_stray));
endtask

// pulse table writes in each phase of a disable

task automatic table_probe(input int unsigned word, input bit expect_error, input string what);
  logic err;
  logic [31:0] data;
  u_apb.write_err(RegTxPulseBase + 16'(4 * word), 32'h1234_5000 + 32'(word), 4'hF, err);
  check(err == expect_error, $sformatf("%s: table write %s (PSLVERR %0b)", what,
                                       expect_error ? "refused" : "accepted", err));
  // ack at most four cycles after the request, and PREADY in the cycle after the ack
  check(u_apb.last_wait_cycles <= 5, $sformatf("%s: table write answered after %0d wait cycles",
                                               what, u_apb.last_wait_cycles));
  u_apb.read(RegTxPulseBase + 16'(4 * word), data, err);
  check(err == expect_error && (expect_error ? data == 32'h0 : data == 32'h1234_5000 + 32'(word)),
        $sformatf(
        "%s: table read %s (PSLVERR %0b, 0x%08h)", what, expect_error ? "refused" : "accepted",
        err, data));
endtask

task automatic case_tx_table();
  localparam longint unsigned Period = 50_000;
  logic [31:0] status;
  logic [31:0] data;
  logic err;
  int offset;
  int fall;
  int last_tx;
  longint commit_cycle;
  int unsigned tail_probes;
  bit straddled;
  logic [31:0] states[$];
  tx_stamp_t commit_time;

  apply_reset(8);
  align_model("after reset", offset);
  reg_write(RegNcoEpochPeriod, 32'(Period));
  commit_now();
  load_time(48'd4, SubPerSecond - sub_of(20_000));
  align_model("after the load", load_latency);
  load_latency_known = 1'b1;
  captures_off();
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  start_stream_log();
  tx_setup(16'h0C0C, TxQuietBin, 5.0e6, 250);
  commit_now();

  // enabled and sending
  wait_cycles(3 * 16_667);
  reg_read(RegTxState, data);
  check(data == 32'h3, $sformatf("framing with tx_on high (TX_STATE 0x%0h)", data));
  table_probe(10, 1'b1, "enabled");

  // disable armed, tick not yet reached
  take_interrupts(status);
  reg_write(RegTxCtrl, 32'h0);
  reg_write(RegCommit, CommitArm);
  table_probe(20, 1'b1, "disable armed");
  reg_read(RegIntStatus, status);
  check(!status[IntCommit], "the disable had not landed during the probe");

  // after the tick, while the last frame and its tails leave
  commit_cycle = -1;
  while (commit_cycle < 0 && cycle < 100_000) begin
    reg_read(RegIntStatus, status);
    if (status[IntCommit]) commit_cycle = cycle;
  end
  commit_time = model_stamp();
  check(commit_cycle >= 0, "disable committed");
  reg_read(RegTxState, data);
  check(data[2] == 1'b0 && data[1:0] != 2'b00, $sformatf(
        "not idle after the disable's tick (TX_STATE 0x%0h)", data));
  table_probe(30, 1'b1, "after the disable's tick");
  tail_probes = 0;
  straddled = 1'b0;
  while (tx_on === 1'b1 && cycle < commit_cycle + 2 * longint'(Period) / 3 - 1_000) begin
    wait_cycles(1_500);
    if (tx_on !== 1'b1) break;
    u_apb.write_err(RegTxPulseBase + 16'(4 * 31), 32'hDEAD_BEEF, 4'hF, err);
    if (tx_on === 1'b1) begin
      tail_probes++;
      check(err, $sformatf("table write refused while tx_on is high, %0d cycles after the tick",
                           cycle - commit_cycle));
    end else begin
      straddled = 1'b1;
    end
  end
  check(tail_probes >= 10, $sformatf("%0d writes while the tails left", tail_probes));

  // TX_STATE through the end of the last frame: framing clears while the tails are still out
  states.delete();
  while (tx_on === 1'b1 && cycle < commit_cycle + 80_000) begin
    reg_read(RegTxState, data);
    if (states.size() == 0 || states[$] != data) states.push_back(data);
  end
  foreach (states[i]) $display("TX_STATE 0x%0h", states[i]);
  check(states.size() >= 2 && states[0] == 32'h3 && states[1] == 32'h2, $sformatf(
        "TX_STATE goes from framing with tx_on (0x3) to tx_on alone (0x2) before the fall (%0d states)",
        states.size()));
  foreach (states[i]) begin
    check(states[i] == 32'h3 || states[i] == 32'h2 || (i == states.size() - 1 && states[i] == 32'h4),
          $sformatf("TX_STATE 0x%0h while tx_on falls", states[i]));
  end

  // the first access once tx_on has fallen
  while (tx_on === 1'b1 && cycle < commit_cycle + 80_000) @(posedge clk);
  fall = first_after(tx_fall_cycle, commit_cycle);
  check(fall >= 0, "tx_on fell after the disable");
  table_probe(40, 1'b0, "first access after tx_on falls");
  reg_read(RegTxState, data);
  check(data == TxStateIdle, $sformatf("idle after tx_on falls (TX_STATE 0x%0h)", data));
  if (fall >= 0) begin
    $display("tx_on fell %0d cycles after the disable's commit was seen",
             tx_fall_cycle[fall] - commit_cycle);
    check(real'(tx_fall_cycle[fall] - commit_cycle) * NominalNs >= 2.0 * real'(Period) &&
          real'(tx_fall_cycle[fall] - commit_cycle) * NominalNs <= 2.0 * real'(Period) + 3_000.0,
          "tx_on falls two epochs and the tails after the disable's tick");
  end

  // the disable's tick still latched one frame, named by the next tick
  last_tx = -1;
  foreach (stream_log[i]) if (stream_log[i].kind == 1) last_tx = i;
  if (last_tx >= 0) begin
    real lead;
    lead = stamp_diff_ns(commit_time, record_on_time(stream_log[last_tx]));
    check(lead >= real'(Period) - 200.0 && lead <= real'(Period) + 50.0, $sformatf(
          "last frame named by the tick after the disable's tick (%.1f ns after it)", lead));
  end

  // refused writes changed nothing
  reg_expect(RegTxPulseBase + 16'(4 * 10), tx_table_word(10, TxRollOff), "word 10 unchanged");
  reg_expect(RegTxPulseBase + 16'(4 * 20), tx_table_word(20, TxRollOff), "word 20 unchanged");
  reg_expect(RegTxPulseBase + 16'(4 * 30), tx_table_word(30, TxRollOff), "word 30 unchanged");
  if (!straddled)
    reg_expect(RegTxPulseBase + 16'(4 * 31), tx_table_word(31, TxRollOff), "word 31 unchanged");

  // a partial write is refused even while idle
  u_apb.write_err(RegTxPulseBase + 16'(4 * 50), 32'hFFFF_FFFF, 4'h7, err);
  check(err, "table write with a byte strobe clear refused");
  reg_expect(RegTxPulseBase + 16'(4 * 50), tx_table_word(50, TxRollOff), "word 50 unchanged");
  wait_cycles(2 * 16_667);
  check(tx_on === 1'b0 && dac_data === DacMid, "bus idle after the disable");

  // a soft reset while the tails leave ends the disable at once
  reg_write(RegTxPulseBase + 16'(4 * 40), tx_table_word(40, TxRollOff));
  reg_write(RegTxCtrl, 32'h1);
  commit_now();
  wait_cycles(3 * 16_667);
  take_interrupts(status);
  reg_write(RegTxCtrl, 32'h0);
  reg_write(RegCommit, CommitArm);
  do reg_read(RegIntStatus, status); while (!status[IntCommit]);
  wait_cycles(20_000);
  reg_read(RegTxState, data);
  check(data == 32'h3 && tx_on === 1'b1, $sformatf(
        "last frame on its way after the second disable (TX_STATE 0x%0h)", data));
  reg_write(RegSoftReset, SoftResetTx);
  table_probe(60, 1'b0, "first access after a soft reset during the disable");
  reg_expect(RegTxState, TxStateIdle, "idle after the soft reset");
  reg_expect(RegTxPulseBase + 16'(4 * 40), tx_table_word(40, TxRollOff),
             "table kept through the soft reset");
  check(dac_stray == 0, $sformatf("DAC bus at mid-scale whenever tx_on is low (%0d cycles off)",
                                  dac_stray));
endtask

// block reset and transmitter soft reset, each in mid-frame with receive traffic

task automatic wait_mid_frame();
  int unsigned count;
  longint start;
  count = transmit_log.size();
  start = cycle;
  while (transmit_log.size() == count && cycle < start + 40_000) @(posedge clk);
  wait_cycles(6_000);
endtask

task automatic case_tx_resets();
  localparam longint unsigned Period = 50_000;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] losses[NumChannels];
  logic [31:0] frame_losses[NumChannels];
  int unsigned gen_before[NumChannels];
  longint write_cycle;
  int fall;
  int first;
  int unsigned records_before;
  tx_stamp_t reset_time;

  setup_time_run(5.0e6, 250, 0, 0.0, 1'b0, 2.0 * 3.14159265 * 2.0, 1'b0);
  captures_off();
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  start_stream_log();
  u_sink.ready_percent = 70;
  tx_setup(16'h0C0C, TxQuietBin, 5.0e6, 250);
  commit_now();
  wait_tb_ns(carrier[0].on_time_tb_ns(10));
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d locked before the resets (0x%0h)", c, data));
    reg_read(chan_reg(c, ChanLockLosses), losses[c]);
    reg_read(chan_reg(c, ChanFrameLockLosses), frame_losses[c]);
  end
  foreach (record_log[i]) gen_before[record_log[i].channel % NumChannels] = record_log[i].gen;
  index_gaps = 0;
  take_interrupts(status);

  // transmitter soft reset, then a commit in the next access
  wait_mid_frame();
  check(tx_on === 1'b1, "soft reset in mid-frame");
  records_before = stream_log.size();
  reg_write(RegSoftReset, SoftResetTx);
  write_cycle = last_write_setup_cycle;
  reg_write(RegCommit, CommitNow);
  check(u_apb.last_wait_cycles == 0, $sformatf("commit right after the soft reset, %0d wait cycles",
                                               u_apb.last_wait_cycles));
  reset_time = model_stamp();
  reg_read(RegIntStatus, status);
  check(status[IntCommit], "commit landed right after the soft reset");
  fall = first_after(tx_fall_cycle, write_cycle - 2);
  // the pulse is in the cycle after the setup edge and the bus is idle from the cycle after it
  check(fall >= 0 && tx_fall_cycle[fall] == write_cycle + 1, $sformatf(
        "tx_on low from the cycle after the soft reset (write at %0d, fall at %0d)", write_cycle,
        fall >= 0 ? tx_fall_cycle[fall] : -1));
  if (fall >= 0) $display("soft reset: tx_on fell %0d cycles after the write's setup count",
                          tx_fall_cycle[fall] - write_cycle);
  reg_expect(RegTxCtrl, 32'h1, "transmit configuration kept");

  // the receive side goes on, and the transmitter restarts at the next tick
  wait_cycles(4 * 16_667);
  for (int c = 0; c < NumChannels; c++) begin
    reg_read(chan_reg(c, ChanStatus), data);
    check(data[2:0] == 3'b111, $sformatf("channel %0d still locked after the soft reset (0x%0h)", c,
                                         data));
    reg_expect(chan_reg(c, ChanLockLosses), losses[c], $sformatf("channel %0d lock losses", c));
    reg_expect(chan_reg(c, ChanFrameLockLosses), frame_losses[c], $sformatf(
               "channel %0d frame lock losses", c));
  end
  foreach (record_log[i]) begin
    if (record_log[i].arrival_cycle > write_cycle)
      check(record_log[i].gen == gen_before[record_log[i].channel % NumChannels], $sformatf(
            "channel %0d generation kept", record_log[i].channel));
  end
  check(index_gaps == 0, $sformatf("no receive record lost (%0d gaps)", index_gaps));
  take_interrupts(status);
  check(status[IntLockLossShift+:NumChannels] == 0, $sformatf(
        "no lock loss flagged (status 0x%08h)", status));
  first = -1;
  for (int i = int'(records_before); i < stream_log.size(); i++) begin
    if (first < 0 && stream_log[i].kind == 1 && stream_log[i].arrival_cycle > write_cycle + 8)
      first = i;
  end
  check(first >= 0, "transmit records resume after the soft reset");
  if (first >= 0) begin
    tx_stamp_t tick;
    tick = first_tick_after(stamp_add(reset_time, -1024.0), Period);
    check(tick_matches(stream_log[first], next_tick(tick, Period), Period), $sformatf(
          "first frame after the soft reset latched at the next tick (%s, index %0d, tick %s)",
          stamp_text(record_on_time(stream_log[first])), stream_log[first].index,
          stamp_text(tick)));
  end
  check(dac_stray == 0, $sformatf("DAC bus at mid-scale whenever tx_on is low (%0d cycles off)",
                                  dac_stray));

  // block reset in mid-frame; the first access after it is a commit
  wait_mid_frame();
  check(tx_on === 1'b1, "block reset in mid-frame");
  @(posedge clk);
  #0.7;
  rst_n = 1'b0;
  transmitter_off = 1'b1;
  apply_reset(5);
  reg_write(RegCommit, CommitNow);
  check(u_apb.last_wait_cycles == 0, $sformatf(
        "commit in the first cycle after the block reset waits %0d cycles",
        u_apb.last_wait_cycles));
  reg_read(RegIntStatus, status);
  check(status[IntCommit], $sformatf("commit landed after the block reset (status 0x%08h)", status));
  reg_expect(RegId, IdValue, "ID after the block reset");
  reg_expect(RegTxState, TxStateIdle, "transmitter idle after the block reset");
  reg_expect(RegTxCtrl, 32'h0, "transmitter disabled after the block reset");
  wait_cycles(3 * 16_667);
  check(tx_on === 1'b0 && dac_data === DacMid, "bus idle after the block reset");
endtask

// transmit records beside receive records under backpressure: order, and whole drops

// issue time of a record, from its own time stamp and its source's measured lead
function automatic real issue_ns(int i, real lead[3], longint base_sec);
  return real'(longint'(stream_log[i].toa_sec) - base_sec) * 1.0e9 + stream_log[i].toa_ns +
      lead[record_source(stream_log[i])];
endfunction

task automatic check_stream_order(input int from, input int to, input real lead[3],
                                  input real tolerance, input longint base_sec,
                                  input string what);
  int unsigned misordered;
  int unsigned compared;
  misordered = 0;
  compared = 0;
  for (int i = from + 1; i < to; i++) begin
    if (!stream_log[i].toa_valid && stream_log[i].kind == 0) continue;
    for (int j = i - 1; j >= from && j >= i - 4; j--) begin
      if (!stream_log[j].toa_valid && stream_log[j].kind == 0) continue;
      compared++;
      if (issue_ns(j, lead, base_sec) > issue_ns(i, lead, base_sec) + tolerance) begin
        misordered++;
        if (misordered <= 5) $display("ERROR: %s: record %0d (source %0d) left before record %0d (source %0d), issued %.1f ns later",
                                      what, j, record_source(stream_log[j]), i,
                                      record_source(stream_log[i]),
                                      issue_ns(j, lead, base_sec) - issue_ns(i, lead, base_sec));
      end
    end
  end
  check(misordered == 0 && compared > 0, $sformatf(
        "%s: records leave in issue order (%0d of %0d pairs out of order)", what, misordered,
        compared));
endtask

// records missing from each source's sequence between two log positions
function automatic int unsigned missing_records(int from, int to);
  int last[3];
  int unsigned missing;
  last = '{-1, -1, -1};
  missing = 0;
  for (int i = from; i < to; i++) begin
    int unsigned source;
    source = record_source(stream_log[i]);
    if (stream_log[i].kind == 0 && !stream_log[i].crc_ok) continue;
    if (last[source] >= 0) missing += (int'(stream_log[i].index) - last[source] + 1023) % 1024;
    last[source] = int'(stream_log[i].index);
  end
  return missing;
endfunction

task automatic case_tx_stream();
  localparam longint unsigned Period = 50_000;
  logic [31:0] status;
  logic [31:0] drops;
  logic [31:0] drops_after;
  real lead[3];
  real low[3];
  real high[3];
  real tolerance;
  real target;
  longint base_sec;
  longint offset_q16;
  int mark;
  int stall_mark;
  int unsigned misplaced;
  int unsigned offsets_seen;
  int unsigned ahead;
  int unsigned behind;
  longint offsets[$];

  setup_time_run(5.0e6, 250, 0, 0.0, 1'b0, 2.0 * 3.14159265 * 2.0, 1'b0);
  captures_off();
  monitor_records = 1'b1;
  check_record_age = 1'b0;
  tx_setup(16'h0C0C, TxQuietBin, 5.0e6, 250);
  commit_now();
  base_sec = longint'(model_sec);
  wait_tb_ns(carrier[0].on_time_tb_ns(6));
  start_stream_log();

  // leads from time stamp to arrival at full ready
  mark = stream_log.size();
  wait_tb_ns(carrier[0].on_time_tb_ns(14));
  low = '{1.0e12, 1.0e12, 1.0e12};
  high = '{-1.0e12, -1.0e12, -1.0e12};
  for (int i = mark; i < stream_log.size(); i++) begin
    int unsigned source;
    real value;
    if (stream_log[i].kind == 0 && !stream_log[i].toa_valid) continue;
    source = record_source(stream_log[i]);
    value = stamp_diff_ns(record_on_time(stream_log[i]), stream_time[i]);
    if (value < low[source]) low[source] = value;
    if (value > high[source]) high[source] = value;
  end
  tolerance = 0.0;
  for (int s = 0; s < 3; s++) begin
    lead[s] = (low[s] + high[s]) / 2.0;
    if (high[s] - low[s] > tolerance) tolerance = high[s] - low[s];
    $display("source %0d: arrival %.1f to %.1f ns after its time stamp", s, low[s], high[s]);
  end
  check(high[0] > low[0] && high[1] > low[1] && high[2] > low[2], "records from all three sources");
  tolerance = tolerance + 60.0;

  // random backpressure
  reg_read(RegRecDropCount, drops);
  mark = stream_log.size();
  u_sink.ready_percent = 30;
  wait_tb_ns(carrier[0].on_time_tb_ns(30));
  u_sink.ready_percent = 100;
  wait_cycles(500);
  check_stream_order(mark, stream_log.size(), lead, tolerance, base_sec, "30% ready");
  check(missing_records(mark, stream_log.size()) == 0, "no record lost at 30% ready");
  reg_expect(RegRecDropCount, drops, "no drop at 30% ready");

  // the transmit record swept across the receive records of channel 0, a step per epoch
  target = 0.0;
  begin
    tx_stamp_t rx_time;
    tx_stamp_t tx_time;
    int rx_index;
    int tx_index;
    rx_index = -1;
    tx_index = -1;
    for (int i = stream_log.size() - 1; i >= 0 && (rx_index < 0 || tx_index < 0); i--) begin
      if (rx_index < 0 && stream_log[i].kind == 0 && stream_log[i].channel == 0 &&
          stream_log[i].toa_valid) rx_index = i;
      if (tx_index < 0 && stream_log[i].kind == 1) tx_index = i;
    end
    rx_time = stamp_add(record_on_time(stream_log[rx_index]), lead[0]);
    tx_time = stamp_add(record_on_time(stream_log[tx_index]), lead[2]);
    target = stamp_diff_ns(tx_time, rx_time);
    target = target - real'(Period) * $floor(target / real'(Period) + 0.5);
  end
  $display("transmit offset %.1f ns puts the transmit record on channel 0's", target);
  mark = stream_log.size();
  take_interrupts(status);
  offsets_seen = 0;
  offsets.push_back(0);
  for (int step = -16; step <= 16; step++) begin
    offset_q16 = longint'((target + 6.0 * real'(step)) * 65536.0);
    offsets.push_back(offset_q16);
    tx_write_offset(offset_q16);
    reg_write(RegCommit, CommitArm);
    do reg_read(RegIntStatus, status); while (!status[IntCommit]);
    reg_write(RegIntStatus, 32'h1 << IntCommit);
  end
  wait_cycles(3 * 16_667);
  check_stream_order(mark, stream_log.size(), lead, tolerance, base_sec, "offset sweep");
  check(missing_records(mark, stream_log.size()) == 0, "no record lost in the offset sweep");
  reg_expect(RegRecDropCount, drops, "no drop in the offset sweep");
  misplaced = 0;
  for (int i = mark; i < stream_log.size(); i++) begin
    bit placed;
    if (stream_log[i].kind != 1) continue;
    placed = 1'b0;
    foreach (offsets[k]) begin
      tx_stamp_t tick;
      tick = stamp_add(record_on_time(stream_log[i]), -real'(offsets[k]) / 65536.0);
      if (tick.ns == real'(longint'(tick.ns) / longint'(Period) * longint'(Period)) &&
          (longint'(tick.ns) / longint'(Period)) % 1024 == stream_log[i].index)
        placed = 1'b1;
    end
    if (placed) offsets_seen++;
    else misplaced++;
  end
  // the sweep must cross the receive record, so the transmit record ends up within 20 cycles
  // of it on either side
  ahead = 0;
  behind = 0;
  for (int i = mark + 1; i + 1 < stream_log.size(); i++) begin
    if (stream_log[i].kind != 1) continue;
    if (stream_log[i-1].kind == 0 && stream_log[i].arrival_cycle - stream_log[i-1].arrival_cycle <= 20)
      behind++;
    if (stream_log[i+1].kind == 0 && stream_log[i+1].arrival_cycle - stream_log[i].arrival_cycle <= 20)
      ahead++;
  end
  $display("offset sweep: %0d transmit records right behind a receive record, %0d right ahead",
           behind, ahead);
  check(behind > 0 && ahead > 0, "the sweep put transmit records on both sides of a receive record");
  check(misplaced == 0 && offsets_seen >= 30, $sformatf(
        "on-time points at their tick plus a written offset (%0d of %0d off)", misplaced,
        misplaced + offsets_seen));

  // timecode fields of every transmit record
  misplaced = 0;
  foreach (stream_log[i]) begin
    bit start;
    start = stream_log[i].index == 0 &&
        ((stream_log[i].toa_sec == stream_log[i].timecode_sec && stream_log[i].toa_ns < 25_000.0) ||
         stream_log[i].toa_sec + 1 == stream_log[i].timecode_sec);
    if (stream_log[i].kind == 1 && (stream_ref_id[i] != 16'h0C0C || stream_log[i].status[0] != start))
      misplaced++;
  end
  check(misplaced == 0, $sformatf("reference ID and start-of-second flag of every transmit record (%0d off)",
                                  misplaced));

  // stall: the FIFO fills with eight records and later ones are dropped whole
  take_interrupts(status);
  reg_read(RegRecDropCount, drops);
  stall_mark = stream_log.size();
  u_sink.ready_percent = 0;
  wait_cycles(6 * 16_667);
  u_sink.ready_percent = 100;
  wait_cycles(3 * 16_667);
  reg_read(RegRecDropCount, drops_after);
  take_interrupts(status);
  $display("stall: %0d records dropped, %0d missing from the stream", drops_after - drops,
           missing_records(mark, stream_log.size()));
  check(drops_after - drops >= 8, $sformatf("records dropped during the stall (%0d)",
                                           drops_after - drops));
  check(status[IntRecordDrop], "stream-drop interrupt set");
  check(missing_records(mark, stream_log.size()) == drops_after - drops, $sformatf(
        "every dropped record is missing whole from its source's sequence (%0d dropped, %0d missing)",
        drops_after - drops, missing_records(mark, stream_log.size())));
  check_stream_order(stall_mark, stream_log.size(), lead, tolerance, base_sec, "after the stall");
  check(short_records == 0 && u_sink.error_count == 0, $sformatf(
        "every record three beats (%0d short)", short_records));

  // the eight records held through the stall are the eight issued first
  if (stream_log.size() > stall_mark + 8) begin
    real held_last;
    real next_first;
    held_last = -1.0e18;
    for (int i = stall_mark; i < stall_mark + 8; i++) begin
      if (stream_log[i].toa_valid || stream_log[i].kind == 1)
        if (issue_ns(i, lead, base_sec) > held_last) held_last = issue_ns(i, lead, base_sec);
    end
    next_first = issue_ns(stall_mark + 8, lead, base_sec);
    check(next_first - held_last > real'(Period), $sformatf(
          "the record after the eight held ones was issued %.1f us later, after the drops",
          (next_first - held_last) / 1000.0));
  end
endtask
