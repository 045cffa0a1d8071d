`timescale 1ns / 1ps

module tb_dpll;
  import cbm_pkg::*;
  import cbm_nco_pkg::*;

  localparam int unsigned DpllLatency = 63;
  localparam real EpochNs = 1.0e6;
  localparam real NominalNs = 3.0;
  localparam real NoiseNs = 0.3;
  localparam real FreqStep = 1.0e-9;
  localparam real Damping = 0.7071067811865476;
  localparam real TargetLimit = 0.05;
  localparam longint unsigned WatchdogCycles = 64'd40_000_000;

  logic clk;
  logic rst_n;
  logic soft_rst;
  dpll_cfg_t cfg;
  ref_update_t update;
  logic ref_live;
  logic ref_switch;
  logic ref_lost;
  logic epoch_tick;
  logic time_load;
  logic time_valid;
  logic preload;
  logic signed [LoopIntegW-1:0] preload_value;

  logic signed [FreqW-1:0] freq;
  logic jam;
  time_step_t jam_step;
  logic jammed;
  logic valid_clear;
  loop_state_e state;
  logic [1:0] acq_index;
  logic signed [LoopIntegW-1:0] integ;
  logic integ_sat;
  time_events_t events;

  int passed;
  int failed;
  longint unsigned cycle;
  logic [63:0] rng_state;
  int events_saturation;
  int events_holdover;
  int events_jam;

  cbm_dpll dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .soft_rst_i     (soft_rst),
      .cfg_i          (cfg),
      .update_i       (update),
      .ref_live_i     (ref_live),
      .ref_switch_i   (ref_switch),
      .ref_lost_i     (ref_lost),
      .epoch_tick_i   (epoch_tick),
      .time_load_i    (time_load),
      .time_valid_i   (time_valid),
      .preload_i      (preload),
      .preload_value_i(preload_value),
      .freq_o         (freq),
      .jam_o          (jam),
      .jam_step_o     (jam_step),
      .jammed_o       (jammed),
      .valid_clear_o  (valid_clear),
      .state_o        (state),
      .acq_index_o    (acq_index),
      .integ_o        (integ),
      .integ_sat_o    (integ_sat),
      .events_o       (events)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
      if (events.integ_saturation) events_saturation++;
      if (events.holdover_enter) events_holdover++;
      if (events.jam) events_jam++;
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // xorshift64, the same sequence in every simulator
  function automatic logic [63:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic real uniform();
    return (real'(next_random() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // gain word: mantissa bits 23:0, shift bits 29:24, value m * 2^(4 - shift) per ns
  function automatic logic [31:0] encode_gain(input real per_ns);
    real mantissa;
    for (int shift = 0; shift < 64; shift++) begin
      mantissa = per_ns * (2.0 ** (shift - 4));
      if (mantissa >= 8388608.0) begin
        return {
          2'b00,
          6'(shift),
          24'($rtoi(mantissa + 0.5) > 24'hFFFFFF ? 24'hFFFFFF : $rtoi(mantissa + 0.5))
        };
      end
    end
    return {2'b00, 6'd63, 24'($rtoi(per_ns * (2.0 ** 59) + 0.5))};
  endfunction

  function automatic real decode_gain(input logic [31:0] word);
    real value;
    value = real'(word[23:0]) * 16.0;
    for (int i = 0; i < int'(word[29:24]); i++) value = value / 2.0;
    return value;
  endfunction

  // bit-exact update terms, written from the loop equations
  function automatic logic signed [127:0] exact_term(input logic signed [PhaseErrW-1:0] error,
                                                     input logic [31:0] word);
    logic signed [127:0] value;
    value = (128'(error) * $signed({104'd0, word[23:0]})) <<< 12;
    value = value >>> word[29:24];
    if (value > (128'sd1 <<< 63)) value = 128'sd1 <<< 63;
    if (value < -((128'sd1 <<< 63) + 1)) value = -((128'sd1 <<< 63) + 1);
    return value;
  endfunction

  function automatic logic signed [127:0] clamp_integ(input logic signed [127:0] value);
    if (value > ((128'sd1 <<< 63) - 1)) return (128'sd1 <<< 63) - 1;
    if (value < -(128'sd1 <<< 63)) return -(128'sd1 <<< 63);
    return value;
  endfunction

  function automatic logic signed [127:0] clamp_freq(input logic signed [127:0] value);
    if (value > ((128'sd1 <<< 39) - 1)) return (128'sd1 <<< 39) - 1;
    if (value < -(128'sd1 <<< 39)) return -(128'sd1 <<< 39);
    return value;
  endfunction

  task automatic pulse_update(input logic signed [PhaseErrW-1:0] error, input bit jam_ok,
                              input time_step_t offset);
    @(negedge clk);
    update.valid = 1'b1;
    update.channel = '0;
    update.phase_err = error;
    update.jam_ok = jam_ok;
    update.offset = offset;
    @(negedge clk);
    update = '0;
  endtask

  // one loop update, back once its result is applied
  task automatic loop_update(input logic signed [PhaseErrW-1:0] error);
    pulse_update(error, 1'b0, '0);
    repeat (DpllLatency + 1) @(negedge clk);
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_loop();
    @(negedge clk);
    cfg.enable = 1'b1;
    pulse(soft_rst);
    idle(2);
    check(state == LoopAcquire && !jammed, "acquire after soft reset");
    pulse_update('0, 1'b1, '0);
    idle(6);
    check(jammed, "jam on an agreeing pair");
  endtask

  function automatic real to_ns(input logic signed [PhaseErrW-1:0] raw);
    return real'(raw) / 65536.0;
  endfunction

  // steady-state time error of the loop against its double-precision twin
  task automatic measure_bandwidth(input real bandwidth, input int settle, input int span,
                                   output real ratio);
    real omega;
    real kp;
    real ki;
    real model_x;
    real model_integ;
    real model_freq;
    real design_x;
    real sum_design;
    real sum_model;
    real rms_design;
    real rms_model;
    real noise;
    logic signed [PhaseErrW-1:0] quantized;

    omega = 2.0 * bandwidth / (Damping + 1.0 / (4.0 * Damping));
    kp = 2.0 * Damping * omega * EpochNs * 1.0e-9;
    ki = (omega * EpochNs * 1.0e-9) ** 2;

    // loop gains per ns of phase error, in frequency word units
    cfg.kp = encode_gain(kp * NominalNs * (2.0 ** 48) / EpochNs);
    cfg.ki = encode_gain(ki * NominalNs * (2.0 ** 48) / EpochNs);
    for (int i = 0; i < AcqSteps; i++) cfg.acq[i] = '0;
    start_loop();

    model_x = 0.0;
    model_integ = 0.0;
    design_x = 0.0;
    sum_design = 0.0;
    sum_model = 0.0;
    for (int k = 0; k < settle + span; k++) begin
      noise = NoiseNs * gaussian();

      quantized =
          PhaseErrW'($rtoi((design_x + noise) * 65536.0 + (design_x + noise >= 0.0 ? 0.5 : -0.5)));
      loop_update(quantized);
      design_x = design_x + (real'(freq) * (2.0 ** -48) / NominalNs - FreqStep) * EpochNs;

      model_integ = model_integ - decode_gain(cfg.ki) * (model_x + noise);
      model_freq = model_integ - decode_gain(cfg.kp) * (model_x + noise);
      model_x = model_x + (model_freq * (2.0 ** -48) / NominalNs - FreqStep) * EpochNs;

      if (k >= settle) begin
        sum_design += design_x * design_x;
        sum_model += model_x * model_x;
      end
    end
    rms_design = $sqrt(sum_design / span);
    rms_model = $sqrt(sum_model / span);
    ratio = rms_design / rms_model;
    $display(
        "dpll_target %5.2f Hz: kp %h ki %h rms %.3f ps model %.3f ps ratio %.4f limit %.2f-%.2f",
        bandwidth, cfg.kp, cfg.ki, rms_design * 1.0e3, rms_model * 1.0e3, ratio, 1.0 - TargetLimit,
        1.0 + TargetLimit);
    check(ratio <= 1.0 + TargetLimit && ratio >= 1.0 - TargetLimit, $sformatf(
          "rms time error at %0.2f Hz within %0.0f%% of the model", bandwidth, TargetLimit * 100));
  endtask

  task automatic run_target();
    real ratio;
    int  scale;
    scale = 1;
    void'($value$plusargs("span_scale=%d", scale));
    measure_bandwidth(10.0, 1000, 20000 / scale, ratio);
    measure_bandwidth(1.0, 8000, 50000 / scale, ratio);
    measure_bandwidth(0.1, 100000 / scale, 100000 / scale, ratio);
  endtask

  // exact arithmetic of each update against the loop equations
  task automatic exact_update(input logic signed [PhaseErrW-1:0] error, input logic [31:0] kp_word,
                              input logic [31:0] ki_word, input string what);
    logic signed [127:0] integ_before;
    logic signed [127:0] integ_after;
    logic signed [127:0] freq_after;
    integ_before = 128'(integ);
    integ_after  = clamp_integ(integ_before - exact_term(error, ki_word));
    freq_after   = clamp_freq((integ_after - exact_term(error, kp_word)) >>> 24);
    loop_update(error);
    check(128'(integ) == integ_after, $sformatf(
          "%s: integrator %0d, expected %0d", what, integ, integ_after));
    check(128'(freq) == freq_after, $sformatf(
          "%s: frequency word %0d, expected %0d", what, freq, freq_after));
  endtask

  task automatic run_functions();
    logic signed [LoopIntegW-1:0] preset;
    logic signed [127:0] avg_freq;
    logic signed [127:0] avg_drift;
    logic signed [127:0] hold;
    logic signed [127:0] previous;
    logic [3:0] avg_shift;
    time_step_t offset;
    int holdover_before;
    int saturation_before;
    int jam_before;

    // preload while idle
    cfg.enable = 1'b0;
    cfg.kp = encode_gain(2.0e6);
    cfg.ki = encode_gain(3.0e3);
    idle(3);
    check(state == LoopIdle, "idle while disabled");
    preset = 64'sh0000_1234_5678_9ABC;
    @(negedge clk);
    preload_value = preset;
    preload = 1'b1;
    @(negedge clk);
    preload = 1'b0;
    idle(2);
    check(integ == preset, "preload loads the integrator");
    check(freq == FreqW'(preset >>> 24), "preload sets the frequency word");

    // acquisition table: 3 updates, an empty step, 2 updates, 1 update, then tracking
    cfg.acq[0] = '{kp: encode_gain(9.0e6), ki: encode_gain(8.0e4), dwell: 16'd3};
    cfg.acq[1] = '{kp: encode_gain(1.0e9), ki: encode_gain(1.0e9), dwell: 16'd0};
    cfg.acq[2] = '{kp: encode_gain(4.0e6), ki: encode_gain(2.0e4), dwell: 16'd2};
    cfg.acq[3] = '{kp: encode_gain(3.0e6), ki: encode_gain(7.0e3), dwell: 16'd1};
    jam_before = events_jam;
    start_loop();
    check(events_jam == jam_before + 1, "jam event");
    check(integ == '0, "soft reset clears the integrator");
    for (int k = 0; k < 3; k++) begin
      check(state == LoopAcquire && acq_index == 0, "acquisition step 0");
      exact_update(PhaseErrW'(40'sd65536 * (k + 3)), cfg.acq[0].kp, cfg.acq[0].ki, "step 0");
    end
    idle(2);
    for (int k = 0; k < 2; k++) begin
      check(state == LoopAcquire && acq_index == 2, "empty step passed over");
      exact_update(-PhaseErrW'(40'sd30000 * (k + 1)), cfg.acq[2].kp, cfg.acq[2].ki, "step 2");
    end
    check(state == LoopAcquire && acq_index == 3, "acquisition step 3");
    exact_update(PhaseErrW'(40'sd1234567), cfg.acq[3].kp, cfg.acq[3].ki, "step 3");
    check(state == LoopTrack, "tracking after the table");
    for (int k = 0; k < 20; k++) begin
      exact_update(PhaseErrW'($signed(next_random()) >>> 40), cfg.kp, cfg.ki, "tracking");
    end

    // jam step is the negated offset
    for (int k = 0; k < 4; k++) begin
      logic signed [127:0] total;
      offset.sec  = (k == 0) ? 48'sd0 : SecW'($signed(next_random()) >>> 20);
      offset.ns   = (k == 1) ? '0 : NsW'(next_random() % 64'd1_000_000_000);
      offset.frac = (k >= 2) ? NsFracW'(next_random()) : '0;
      pulse(time_load);
      idle(2);
      check(state == LoopAcquire && !jammed, "software load returns to acquisition");
      pulse_update('0, 1'b1, offset);
      idle(2);
      total = ((128'(offset.sec) * 1_000_000_000 + 128'(offset.ns)) <<< 48) + 128'(offset.frac)
            + ((128'(jam_step.sec) * 1_000_000_000 + 128'(jam_step.ns)) <<< 48)
            + 128'(jam_step.frac);
      check(total == 0, "jam step cancels the offset");
      check(jam_step.ns < NsW'(1_000_000_000), "jam step normalized");
    end

    // integrator saturation is sticky until a preload
    cfg.acq[3].dwell = 16'd1;
    cfg.acq[0].dwell = 16'd0;
    cfg.acq[1].dwell = 16'd0;
    cfg.acq[2].dwell = 16'd0;
    cfg.kp = encode_gain(1.0);
    cfg.ki = {2'b00, 6'd0, 24'hFFFFFF};
    saturation_before = events_saturation;
    start_loop();
    exact_update(PhaseErrW'(40'sd1 <<< 38), cfg.acq[3].kp, cfg.acq[3].ki, "before saturation");
    for (int k = 0; k < 4; k++) begin
      exact_update(-(PhaseErrW'(40'sd1 <<< 38)), cfg.kp, cfg.ki, "saturating");
    end
    check(integ == {1'b0, {63{1'b1}}}, "integrator held at its limit");
    check(integ_sat, "saturation flag sticky");
    check(events_saturation > saturation_before, "saturation event");
    exact_update(PhaseErrW'(40'sd1 <<< 20), cfg.kp, cfg.ki, "leaving the limit");
    check(integ_sat, "saturation flag stays after leaving the limit");
    for (int k = 0; k < 4; k++) begin
      exact_update(PhaseErrW'(40'sd1 <<< 38), cfg.kp, cfg.ki, "saturating low");
    end
    check(integ == {1'b1, {63{1'b0}}}, "integrator held at its low limit");
    @(negedge clk);
    preload_value = '0;
    preload = 1'b1;
    @(negedge clk);
    preload = 1'b0;
    check(!integ_sat, "preload clears the saturation flag");

    // holdover runs on the averaged frequency and drift
    avg_shift = 4'd2;
    cfg.hold_avg_shift = avg_shift;
    cfg.kp = encode_gain(2.0e6);
    cfg.ki = encode_gain(5.0e4);
    start_loop();
    exact_update(PhaseErrW'(40'sd5000), cfg.acq[3].kp, cfg.acq[3].ki, "holdover seed");
    avg_freq  = 128'(integ);
    avg_drift = 0;
    for (int k = 0; k < 12; k++) begin
      previous = 128'(integ);
      exact_update(-PhaseErrW'(40'sd20000 + 40'sd3000 * k), cfg.kp, cfg.ki, "holdover history");
      avg_freq  = avg_freq + ((128'(integ) - avg_freq) >>> avg_shift);
      avg_drift = avg_drift + (((128'(integ) - previous) - avg_drift) >>> avg_shift);
    end
    holdover_before = events_holdover;
    @(negedge clk);
    ref_live = 1'b0;
    idle(3);
    check(state == LoopHoldover, "holdover when the reference is lost");
    check(events_holdover == holdover_before + 1, "holdover event");
    hold = avg_freq;
    check(freq == FreqW'(hold >>> 24), "holdover starts on the averaged frequency");
    for (int k = 0; k < 5; k++) begin
      pulse(epoch_tick);
      idle(2);
      hold = clamp_integ(hold + avg_drift);
      check(
          freq == FreqW'(hold >>> 24), $sformatf(
          "holdover frequency after %0d epochs: %0d, expected %0d", k + 1, freq, FreqW'(hold >>> 24)
          ));
    end
    @(negedge clk);
    ref_live = 1'b1;
    pulse_update('0, 1'b0, '0);
    idle(3);
    check(state == LoopTrack, "holdover left on a new reference's update");
    check(128'(integ) == hold, "integrator resumes from the holdover frequency");
    idle(DpllLatency);

    // holdover value held at the integrator's limit
    @(negedge clk);
    preload_value = {1'b0, {63{1'b1}}} - (64'sd1 <<< 40);
    preload = 1'b1;
    @(negedge clk);
    preload   = 1'b0;
    avg_freq  = 128'(preload_value);
    avg_drift = 0;
    for (int k = 0; k < 6; k++) begin
      previous = 128'(integ);
      exact_update(-(PhaseErrW'(40'sd1 <<< 30)), cfg.kp, cfg.ki, "toward the limit");
      avg_freq  = avg_freq + ((128'(integ) - avg_freq) >>> avg_shift);
      avg_drift = avg_drift + (((128'(integ) - previous) - avg_drift) >>> avg_shift);
    end
    @(negedge clk);
    ref_live = 1'b0;
    idle(3);
    hold = avg_freq;
    check(state == LoopHoldover && freq == FreqW'(hold >>> 24), "holdover from the limit");
    for (int k = 0; k < 3; k++) begin
      pulse(epoch_tick);
      idle(2);
      hold = clamp_integ(hold + avg_drift);
      check(freq == FreqW'(hold >>> 24), "holdover frequency held at the limit");
    end
    check(hold == (128'sd1 <<< 63) - 1, "holdover value reached the limit");
    @(negedge clk);
    ref_live = 1'b1;
    pulse_update('0, 1'b0, '0);
    idle(DpllLatency + 4);
    @(negedge clk);
    preload_value = '0;
    preload = 1'b1;
    @(negedge clk);
    preload = 1'b0;

    // the new word lands exactly 64 cycles after the update
    begin
      logic signed [FreqW-1:0] word_before;
      word_before = freq;
      pulse_update(PhaseErrW'(40'sd5_000_000), 1'b0, '0);
      repeat (DpllLatency - 1) @(negedge clk);
      check(freq == word_before, "word unchanged before the fixed latency");
      @(negedge clk);
      check(freq != word_before, "word changed at the fixed latency");
      idle(4);
    end

    // soft reset in the middle of an update drops it
    pulse_update(PhaseErrW'(40'sd7_000_000), 1'b0, '0);
    idle(20);
    pulse(soft_rst);
    idle(DpllLatency + 4);
    check(freq == '0 && integ == '0, "update dropped by the soft reset");
    pulse_update('0, 1'b1, '0);
    idle(6);
    check(jammed, "jam in the first update after the soft reset");

    // reset in mid-update, then an update in the first cycle after it
    pulse_update(PhaseErrW'(40'sd7_000_000), 1'b0, '0);
    idle(10);
    rst_n = 1'b0;
    idle(2);
    check(freq == '0 && !jam && state == LoopIdle, "outputs cleared in reset");
    rst_n = 1'b1;
    update = '0;
    update.valid = 1'b1;
    update.jam_ok = 1'b1;
    @(negedge clk);
    update = '0;
    idle(4);
    check(state == LoopAcquire && jammed, "update taken in the first cycle after reset");

    // soft reset
    @(negedge clk);
    soft_rst = 1'b1;
    @(posedge clk);
    #0.1 check(valid_clear, "soft reset clears time valid");
    @(negedge clk);
    soft_rst = 1'b0;
    idle(2);
    check(integ == '0 && !jammed && state == LoopAcquire, "soft reset clears the loop");
  endtask


  task automatic do_preload(input logic signed [LoopIntegW-1:0] value);
    @(negedge clk);
    preload_value = value;
    preload = 1'b1;
    @(negedge clk);
    preload = 1'b0;
  endtask

  // correction clamps at their limits, holdover at the low limit, and leaving the loop's states
  task automatic run_limits();
    logic [31:0] widest;
    logic signed [PhaseErrW-1:0] most_negative;
    logic signed [PhaseErrW-1:0] most_positive;
    logic signed [LoopIntegW-1:0] preset;
    logic signed [127:0] avg_freq;
    logic signed [127:0] avg_drift;
    logic signed [127:0] hold;
    logic signed [127:0] previous;
    logic [3:0] avg_shift;
    int saturation_before;

    widest = {2'b00, 6'd0, 24'hFFFFFF};
    most_negative = {1'b1, {(PhaseErrW - 1) {1'b0}}};
    most_positive = {1'b0, {(PhaseErrW - 1) {1'b1}}};
    for (int i = 0; i < AcqSteps; i++) cfg.acq[i] = '0;

    // integral term at both limits of its clamp
    cfg.kp = '0;
    cfg.ki = widest;
    start_loop();
    check(state == LoopTrack, "an empty table leads straight to tracking");
    saturation_before = events_saturation;
    exact_update(most_positive, cfg.kp, cfg.ki, "integral term at its high clamp");
    check(integ == {1'b1, {63{1'b0}}}, "integrator at its low limit exactly");
    check(!integ_sat && events_saturation == saturation_before,
          "reaching the limit exactly is no saturation");
    exact_update(most_negative, cfg.kp, cfg.ki, "integral term at its low clamp");
    check(integ == 64'sd1, "low clamp of the term is one below -2^63");
    exact_update(most_negative, cfg.kp, cfg.ki, "integral term past the high limit");
    check(integ == {1'b0, {63{1'b1}}} && integ_sat, "integrator clipped at its high limit");
    check(events_saturation == saturation_before + 1, "one saturation event");
    do_preload('0);
    check(!integ_sat, "preload clears the saturation flag");

    // frequency word at both limits of its clamp, the integrator unchanged
    cfg.kp = widest;
    cfg.ki = '0;
    preset = {1'b0, {63{1'b1}}} - 64'sd5;
    do_preload(preset);
    exact_update(most_negative, cfg.kp, cfg.ki, "frequency word past its high limit");
    check(freq == {1'b0, {(FreqW - 1) {1'b1}}} && integ == preset, "frequency word held high");
    preset = {1'b1, {63{1'b0}}} + 64'sd5;
    do_preload(preset);
    exact_update(most_positive, cfg.kp, cfg.ki, "frequency word past its low limit");
    check(freq == {1'b1, {(FreqW - 1) {1'b0}}} && integ == preset, "frequency word held low");
    do_preload('0);
    exact_update(most_positive, cfg.kp, cfg.ki, "frequency word at its low limit exactly");
    check(!integ_sat, "frequency clamp leaves the saturation flag");

    // a preload drops the update in progress
    cfg.kp = encode_gain(2.0e6);
    cfg.ki = encode_gain(5.0e4);
    pulse_update(PhaseErrW'(40'sd7_000_000), 1'b0, '0);
    idle(20);
    preset = 64'sh0000_0456_789A_BCDE;
    do_preload(preset);
    idle(DpllLatency + 4);
    check(integ == preset && freq == FreqW'(preset >>> 24), "update dropped by the preload");

    // holdover value held at the integrator's low limit
    avg_shift = 4'd2;
    cfg.hold_avg_shift = avg_shift;
    start_loop();
    exact_update('0, cfg.kp, cfg.ki, "seed of the averages");
    do_preload({1'b1, {63{1'b0}}} + (64'sd1 <<< 58));
    avg_freq  = 128'(integ);
    avg_drift = 0;
    for (int k = 0; k < 6; k++) begin
      previous = 128'(integ);
      exact_update(PhaseErrW'(40'sd1 <<< 30), cfg.kp, cfg.ki, "toward the low limit");
      avg_freq  = avg_freq + ((128'(integ) - avg_freq) >>> avg_shift);
      avg_drift = avg_drift + (((128'(integ) - previous) - avg_drift) >>> avg_shift);
    end
    @(negedge clk);
    ref_live = 1'b0;
    idle(3);
    hold = avg_freq;
    check(state == LoopHoldover && freq == FreqW'(hold >>> 24), "holdover toward the low limit");
    check(avg_drift < 0 && hold + 40 * avg_drift < -(128'sd1 <<< 63),
          "drift reaches the low limit within 40 epochs");
    for (int k = 0; k < 40; k++) begin
      pulse(epoch_tick);
      idle(2);
      hold = clamp_integ(hold + avg_drift);
      check(freq == FreqW'(hold >>> 24), "holdover frequency held at the low limit");
    end
    check(hold == -(128'sd1 <<< 63), "holdover value reached the low limit");

    // disabled in holdover, the word follows the integrator and not the holdover value
    preset = integ;
    @(negedge clk);
    cfg.enable = 1'b0;
    idle(3);
    check(state == LoopIdle && jammed, "disable leaves holdover for idle and keeps the jam");
    check(integ == preset && freq == FreqW'(preset >>> 24), "idle word follows the integrator");

    // a software load while disabled forgets the jam
    pulse(time_load);
    idle(2);
    check(state == LoopIdle && !jammed, "software load while disabled clears the jam");

    // enabled again, a jam in the first cycle, then tracking and disabled from tracking
    do_preload('0);
    @(negedge clk);
    ref_live = 1'b1;
    cfg.enable = 1'b1;
    update = '0;
    update.valid = 1'b1;
    update.jam_ok = 1'b1;
    @(negedge clk);
    update = '0;
    idle(8);
    check(jammed && state == LoopTrack, "jam taken in the cycle after the enable");
    exact_update(PhaseErrW'(40'sd5_000_000), cfg.kp, cfg.ki, "before the disable");
    check(freq != FreqW'(integ >>> 24), "proportional term seen in the word");
    preset = integ;
    @(negedge clk);
    cfg.enable = 1'b0;
    idle(3);
    check(state == LoopIdle && integ == preset && freq == FreqW'(preset >>> 24),
          "disable from tracking");
    pulse_update(PhaseErrW'(40'sd5_000_000), 1'b0, '0);
    idle(DpllLatency + 4);
    check(integ == preset, "no update taken while disabled");

    // a soft reset while disabled stays idle
    pulse(soft_rst);
    idle(2);
    check(state == LoopIdle && integ == '0 && freq == '0, "soft reset while disabled");

    // holdover from acquisition before any update, left to tracking by the next update
    cfg.acq[0] = '{kp: encode_gain(9.0e6), ki: encode_gain(8.0e4), dwell: 16'd4};
    start_loop();
    check(state == LoopAcquire && acq_index == 0, "acquisition step 0 after the jam");
    preset = 64'sh0000_0123_4567_89AB;
    do_preload(preset);
    @(negedge clk);
    ref_live = 1'b0;
    idle(3);
    check(state == LoopHoldover && freq == FreqW'(preset >>> 24),
          "holdover from acquisition holds the integrator");
    pulse(epoch_tick);
    idle(2);
    check(freq == FreqW'(preset >>> 24), "no drift before the first update");
    @(negedge clk);
    ref_live = 1'b1;
    exact_update('0, cfg.kp, cfg.ki, "leaving holdover");
    check(state == LoopTrack && integ == preset, "holdover left to tracking");
  endtask

  // the jam kept over a disable, and a software load that meets an update or a loss
  task automatic run_reenable();
    logic signed [PhaseErrW-1:0] error;
    logic signed [127:0] integ_after;
    logic signed [127:0] freq_after;
    int jam_before;
    int holdover_before;

    cfg.kp = encode_gain(2.0e6);
    cfg.ki = encode_gain(5.0e4);
    cfg.acq[0] = '{kp: encode_gain(9.0e6), ki: encode_gain(8.0e4), dwell: 16'd2};
    cfg.acq[1] = '{kp: encode_gain(4.0e6), ki: encode_gain(2.0e4), dwell: 16'd1};
    cfg.acq[2] = '0;
    cfg.acq[3] = '0;
    start_loop();
    for (int k = 0; k < 2; k++) begin
      exact_update(PhaseErrW'(40'sd65536 * (k + 3)), cfg.acq[0].kp, cfg.acq[0].ki, "step 0");
    end
    exact_update(-PhaseErrW'(40'sd30000), cfg.acq[1].kp, cfg.acq[1].ki, "step 1");
    idle(2);
    check(state == LoopTrack, "tracking after the table");
    exact_update(PhaseErrW'(40'sd4_000_000), cfg.kp, cfg.ki, "tracking");
    jam_before = events_jam;

    // disabled, the loop keeps its jam and takes no update
    @(negedge clk);
    cfg.enable = 1'b0;
    idle(3);
    check(state == LoopIdle && jammed, "disable from tracking keeps the jam");
    check(freq == FreqW'(integ >>> 24), "idle word follows the integrator");
    integ_after = 128'(integ);
    pulse_update(PhaseErrW'(40'sd5_000_000), 1'b0, '0);
    idle(DpllLatency + 4);
    check(128'(integ) == integ_after, "no update taken while disabled");

    // enabled again, acquisition restarts at step 0 without a new jam
    @(negedge clk);
    cfg.enable = 1'b1;
    idle(2);
    check(state == LoopAcquire && acq_index == 0 && jammed, $sformatf(
          "enable: state %s, step %0d, jammed %0d", state.name(), acq_index, jammed));
    for (int k = 0; k < 2; k++) begin
      exact_update(PhaseErrW'(40'sd70000 * (k + 1)), cfg.acq[0].kp, cfg.acq[0].ki,
                   "step 0 after the enable");
    end
    check(state == LoopAcquire && acq_index == 1, "step 1 after two updates");
    exact_update(PhaseErrW'(40'sd9000), cfg.acq[1].kp, cfg.acq[1].ki, "step 1 after the enable");
    idle(2);
    check(state == LoopTrack, "tracking again after the table");
    check(events_jam == jam_before, "no jam after the enable");

    // an update in the cycle of the enable is taken with the gains of step 0
    @(negedge clk);
    cfg.enable = 1'b0;
    idle(3);
    error = PhaseErrW'(40'sd123456);
    integ_after = clamp_integ(128'(integ) - exact_term(error, cfg.acq[0].ki));
    freq_after = clamp_freq((integ_after - exact_term(error, cfg.acq[0].kp)) >>> 24);
    @(negedge clk);
    cfg.enable = 1'b1;
    update = '0;
    update.valid = 1'b1;
    update.phase_err = error;
    @(negedge clk);
    update = '0;
    idle(DpllLatency + 1);
    check(128'(integ) == integ_after && 128'(freq) == freq_after, $sformatf(
          "update in the cycle of the enable: integrator %0d, expected %0d", integ, integ_after));
    check(state == LoopAcquire && acq_index == 0 && jammed, "step 0 counts the update");
    check(events_jam == jam_before, "no jam after the second enable");

    // a loss in the cycle of a software load leaves the loop waiting for the jam
    start_loop();
    check(state == LoopAcquire && jammed, "acquisition after a new jam");
    holdover_before = events_holdover;
    @(negedge clk);
    ref_live  = 1'b0;
    time_load = 1'b1;
    @(negedge clk);
    time_load = 1'b0;
    idle(2);
    check(state == LoopAcquire && !jammed && events_holdover == holdover_before, $sformatf(
          "loss with a load: state %s, jammed %0d", state.name(), jammed));
    @(negedge clk);
    ref_live = 1'b1;

    // the last acquisition update applied in the cycle of a software load
    for (int i = 0; i < AcqSteps - 1; i++) cfg.acq[i].dwell = '0;
    cfg.acq[AcqSteps-1] = '{kp: encode_gain(3.0e6), ki: encode_gain(7.0e3), dwell: 16'd1};
    start_loop();
    check(state == LoopAcquire && acq_index == 2'(AcqSteps - 1), "last step after the jam");
    error = PhaseErrW'(40'sd654321);
    integ_after = clamp_integ(128'(integ) - exact_term(error, cfg.acq[AcqSteps-1].ki));
    pulse_update(error, 1'b0, '0);
    repeat (DpllLatency - 1) @(negedge clk);
    time_load = 1'b1;
    @(negedge clk);
    time_load = 1'b0;
    idle(2);
    check(128'(integ) == integ_after, "the update is applied in the cycle of the load");
    check(state == LoopAcquire && acq_index == 0 && !jammed, $sformatf(
          "update with a load: state %s, step %0d, jammed %0d", state.name(), acq_index, jammed));
    jam_before = events_jam;
    pulse_update('0, 1'b1, '0);
    idle(6);
    check(jammed && events_jam == jam_before + 1, "jam on the next agreeing pair after the load");
  endtask

  initial begin
    string test;
    passed = 0;
    failed = 0;
    cycle = 0;
    events_saturation = 0;
    events_holdover = 0;
    events_jam = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15;
    cfg = '0;
    cfg.hold_avg_shift = 4'd4;
    update = '0;
    ref_live = 1'b1;
    ref_switch = 1'b0;
    ref_lost = 1'b0;
    epoch_tick = 1'b0;
    time_load = 1'b0;
    time_valid = 1'b0;
    preload = 1'b0;
    preload_value = '0;
    soft_rst = 1'b0;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    if (!$value$plusargs("test=%s", test)) test = "functions";
    if (test == "target") begin
      run_target();
    end else if (test == "limits") begin
      run_limits();
    end else if (test == "reenable") begin
      run_reenable();
    end else begin
      run_functions();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dpll bench failed");
    $finish;
  end

endmodule
