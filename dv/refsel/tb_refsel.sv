module tb_refsel
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
  import cbm_refsel_pkg::*;
();

  localparam int unsigned NumChannels = 3;
  localparam longint Watchdog = 64'd2_000_000;
  localparam longint TicksPerNs = 64'd65536;
  localparam longint TicksPerSecond = 64'd1_000_000_000 * TicksPerNs;
  localparam longint Spacing = 200;
  localparam longint ThreshNs = 100;

  logic   clk;
  logic   rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock #(
      .WatchdogCycles(Watchdog)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker u_check (.cycle_i(cycle));

  logic soft_rst = 1'b0;
  sel_cfg_t cfg;
  chan_cfg_t chan_cfg[NumChannels];
  gen_t gen[NumChannels];
  chan_events_t chan_events[NumChannels];
  logic [PeriodW-1:0] local_period;
  logic tx_enable = 1'b0;
  logic [RefIdW-1:0] tx_ref_id = '0;
  epoch_record_t record;
  logic record_valid = 1'b0;
  logic epoch_tick = 1'b0;
  logic jammed = 1'b0;
  logic jam = 1'b0;
  logic time_load = 1'b0;
  eq_state_t eq_state[NumChannels];
  logic [NumChannels-1:0] eq_change = '0;
  // equalizer state that each channel's records carry, as at their sync detection
  eq_state_t record_eq[NumChannels];

  ref_update_t update;
  logic ref_live;
  channel_t ref_channel;
  logic ref_switch;
  logic ref_lost;
  logic signed [PhaseErrW-1:0] buildout;
  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] index_mismatch;
  logic [NumChannels-1:0] outlier;

  cbm_refsel #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .soft_rst_i      (soft_rst),
      .cfg_i           (cfg),
      .chan_cfg_i      (chan_cfg),
      .gen_i           (gen),
      .chan_events_i   (chan_events),
      .local_period_i  (local_period),
      .tx_enable_i     (tx_enable),
      .tx_ref_id_i     (tx_ref_id),
      .record_i        (record),
      .record_valid_i  (record_valid),
      .epoch_tick_i    (epoch_tick),
      .jammed_i        (jammed),
      .jam_i           (jam),
      .time_load_i     (time_load),
      .eq_state_i      (eq_state),
      .eq_change_i     (eq_change),
      .update_o        (update),
      .ref_live_o      (ref_live),
      .ref_channel_o   (ref_channel),
      .ref_switch_o    (ref_switch),
      .ref_lost_o      (ref_lost),
      .buildout_o      (buildout),
      .eligible_o      (eligible),
      .index_mismatch_o(index_mismatch),
      .outlier_o       (outlier)
  );

  // event counts and released updates
  int mismatch_count[NumChannels];
  int outlier_count[NumChannels];
  int switch_count;
  int lost_count;
  ref_update_t updates[$];
  longint update_cycles[$];
  longint record_cycles[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (index_mismatch[c]) mismatch_count[c]++;
        if (outlier[c]) outlier_count[c]++;
      end
      if (ref_switch) switch_count++;
      if (ref_lost) lost_count++;
      if (update.valid) begin
        updates.push_back(update);
        update_cycles.push_back(cycle);
      end
      if (record_valid) record_cycles.push_back(cycle);
    end
  end

  // time in 2^-16 ns
  function automatic toa_time_t toa_of(input longint ticks);
    toa_time_t toa;
    toa.sec  = SecW'(ticks / TicksPerSecond);
    toa.ns   = NsW'((ticks % TicksPerSecond) / TicksPerNs);
    toa.frac = ToaFracW'(ticks % TicksPerNs);
    return toa;
  endfunction

  function automatic time_step_t step_of(input longint ticks);
    time_step_t step;
    longint sec;
    longint rest;
    sec  = ticks / TicksPerSecond;
    rest = ticks - sec * TicksPerSecond;
    if (rest < 0) begin
      sec--;
      rest += TicksPerSecond;
    end
    step.sec  = SecW'(sec);
    step.ns   = NsW'(rest / TicksPerNs);
    step.frac = NsFracW'(rest % TicksPerNs) << (NsFracW - ToaFracW);
    return step;
  endfunction

  function automatic longint master_ticks(input longint sec, input longint number,
                                          input longint period_ns);
    return sec * TicksPerSecond + number * period_ns * TicksPerNs;
  endfunction

  // one epoch record, a marker unless crc_ok or toa_valid is cleared
  task automatic send(input int channel, input longint sec, input int index, input bit sos,
                      input longint toa_ticks, input bit crc_ok = 1'b1, input bit toa_valid = 1'b1,
                      input bit locked = 1'b1);
    epoch_record_t value;
    value = '0;
    value.channel = channel_t'(channel);
    value.gen = gen[channel];
    value.timecode.sec = SecW'(sec);
    value.timecode.index = EpochIndexW'(index);
    value.timecode.ref_id = 16'h1000 + 16'(channel);
    value.timecode.status[TcStatusSos] = sos;
    value.timecode.status[TcStatusMasterValid] = 1'b1;
    value.crc_ok = crc_ok;
    value.car_lock = locked;
    value.sym_lock = locked;
    value.frame_lock = locked;
    value.esn0 = 16'h0A00;
    value.toa = toa_of(toa_ticks);
    value.toa_valid = toa_valid;
    value.eq = record_eq[channel];
    @(negedge clk);
    record = value;
    record_valid = 1'b1;
    @(negedge clk);
    record_valid = 1'b0;
    record = '0;
  endtask

  // a marker's outcome: its index mismatch and outlier pulses, and the update it releases
  // (an update of -1 is not checked, where the reference is taken back)
  typedef struct {
    bit mismatch;
    bit outlier;
    int update;
  } outcome_t;

  task automatic expect_marker(input string what, input int channel, input longint sec,
                               input int index, input bit sos, input longint toa_ticks,
                               input outcome_t outcome, output ref_update_t released);
    int mismatch_before;
    int outlier_before;
    int updates_before;
    longint sent;
    mismatch_before = mismatch_count[channel];
    outlier_before  = outlier_count[channel];
    updates_before  = updates.size();
    send(channel, sec, index, sos, toa_ticks);
    sent = record_cycles[$];
    repeat (RefLatency + 4) @(posedge clk);
    @(negedge clk);
    u_check.check(mismatch_count[channel] - mismatch_before == int'(outcome.mismatch), $sformatf(
                  "%s: %0d index mismatch pulses, %0d expected",
                  what,
                  mismatch_count[channel] - mismatch_before,
                  outcome.mismatch
                  ));
    u_check.check(outlier_count[channel] - outlier_before == int'(outcome.outlier), $sformatf(
                  "%s: %0d outlier pulses, %0d expected",
                  what,
                  outlier_count[channel] - outlier_before,
                  outcome.outlier
                  ));
    if (outcome.update >= 0) begin
      u_check.check(updates.size() - updates_before == outcome.update, $sformatf(
                    "%s: %0d updates released, %0d expected",
                    what,
                    updates.size() - updates_before,
                    outcome.update
                    ));
    end
    released = '0;
    if (updates.size() > updates_before) begin
      released = updates[$];
      u_check.check(update_cycles[$] - sent == RefLatency, $sformatf(
                    "%s: update released %0d cycles after the record", what, update_cycles[$] - sent
                    ));
      u_check.check(released.channel == channel_t'(channel), $sformatf(
                    "%s: update names channel %0d", what, released.channel));
    end
  endtask

  function automatic outcome_t outcome(input bit mismatch, input bit outlier, input int update);
    outcome_t value;
    value.mismatch = mismatch;
    value.outlier  = outlier;
    value.update   = update;
    return value;
  endfunction

  // the loop's side of a jam requested by an update
  task automatic play_jam();
    @(negedge clk);
    jam = 1'b1;
    jammed = 1'b1;
    @(negedge clk);
    jam = 1'b0;
    repeat (Spacing) @(posedge clk);
  endtask

  task automatic pulse(ref logic line);
    @(negedge clk);
    line = 1'b1;
    @(negedge clk);
    line = 1'b0;
    repeat (Spacing) @(posedge clk);
  endtask

  task automatic start(input longint period_ns);
    rst_n = 1'b0;
    jammed = 1'b0;
    cfg = '0;
    cfg.outlier_thresh = 32'(ThreshNs * TicksPerNs);
    cfg.switch_margin = 32'h0000_0200;
    cfg.lost_epochs = 8'd200;
    cfg.min_esn0 = 16'h03FB;
    cfg.crc_window = 4'd0;
    cfg.buildout_step = 32'hFFFF_FFFF;
    cfg.offset_avg_shift = 4'd0;
    cfg.ref_enable = '1;
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg[c] = '0;
      chan_cfg[c].enable = (c == 0);
      chan_cfg[c].priority_level = 4'd1;
      chan_cfg[c].epoch_period = PeriodW'(period_ns);
      gen[c] = '0;
      chan_events[c] = '0;
      eq_state[c] = '0;
      record_eq[c] = '0;
      mismatch_count[c] = 0;
      outlier_count[c] = 0;
    end
    local_period = PeriodW'(period_ns);
    eq_change = '0;
    switch_count = 0;
    lost_count   = 0;
    updates.delete();
    update_cycles.delete();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
  endtask

  `include "refsel_cases.svh"

  initial begin
    string name;
    if (!$value$plusargs("CASE=%s", name)) name = "markers";
    case (name)
      "markers": case_markers();
      "sos_index": case_sos_index();
      "eq_unsettled": case_eq_unsettled();
      "eq_resume": case_eq_resume();
      "eq_other": case_eq_other();
      "eq_jam": case_eq_jam();
      "eq_record": case_eq_record();
      "eq_record_off": case_eq_record_off();
      "eq_track_start": case_eq_track_start();
      "release_pulse": case_release_pulse();
      "held_switch": case_held_switch();
      "held_loss": case_held_loss();
      "held_order": case_held_order();
      default: u_check.fail($sformatf("unknown case %s", name));
    endcase
    $display("%0d cycles simulated", cycle);
    u_check.report("refsel");
  end

endmodule
