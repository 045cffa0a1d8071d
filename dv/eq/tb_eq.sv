module tb_eq
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
  import cbm_eq_model_pkg::*;
#(
    parameter int unsigned NumChannels = 2
) ();

  timeunit 1ns; timeprecision 1ps;

  localparam longint Watchdog = 64'd12_000_000;
  localparam int unsigned DataSymbols = 16384;
  localparam int unsigned SignalSpan = 17;
  localparam int unsigned PulseSteps = 128;
  localparam real BinRate = 1.0e9 / 3.0 / real'(FrameCycles);
  localparam real Pi = 3.14159265358979323846;
  localparam int unsigned StatusDelay = 10;


  localparam int unsigned StateWord = EqEstWords - 1;

  // tolerances against the double-precision model. An output carries taps of EqTapFracW
  // fraction bits (19 roundings of 2^-7 LSB) and is rounded to a whole LSB. The estimate is
  // held in the window formats and rounded at every update, which moves the taps by its
  // gain and delay differences through the pulse. The estimate limits allow 2^-1 LSB of gain,
  // 2^-10 symbol of delay and 1 LSB of amplitude, and the gain and amplitude also the last
  // update's share of the errors' quarter-LSB rounding, at most 0.125 LSB on 33 outputs a
  // phase through rows whose g sums to 3.5 in magnitude, which is 16 LSB times the step.
  localparam real OutputTolerance = 2.0;

  // the table rule steps by up to 3.9e-4 of g where the nearest point changes, and by up to
  // 1.2e-3 summed over a phase's rows, and the block and the model can read the rows on either
  // side of a step when their delays differ by a rounding, so an output may also differ by
  // that part of the gain
  localparam real TableStep = 1.2e-3;
  localparam real GainTolerance = 0.5;
  localparam real DelayTolerance = 1.0 / 1024.0;
  localparam real AmpTolerance = 1.0;
  localparam real RoundingShare = 16.0;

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

  cbm_tb_checker #(.ErrorLimit(40)) u_check (.cycle_i(cycle));

  chan_cfg_t cfg[NumChannels];
  logic [EqSettleW-1:0] settle_thresh = EqSettleW'(EqSettleDefault);
  logic [NumChannels-1:0] clear = '0;
  logic [NumChannels-1:0] car_lock = '0;
  logic [NumChannels-1:0] sym_lock = '0;
  interp_token_t interp_next = '0;
  interp_token_t interp = '0;
  interp_token_t twin_next;
  interp_token_t twin;
  ram_req_t est_req = '0;
  ram_rsp_t est_rsp;
  ram_req_t table_req = '0;
  ram_rsp_t table_rsp;
  interp_token_t eq_next;
  interp_token_t eq;
  eq_state_t state[NumChannels];
  logic [EqSettleW-1:0] settle_count[NumChannels];
  logic [NumChannels-1:0] path;
  logic [NumChannels-1:0] change;
  logic [NumChannels-1:0] saturation;
  logic [NumChannels-1:0] limit;

  cbm_eq #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .settle_thresh_i(settle_thresh),
      .clear_i        (clear),
      .car_lock_i     (car_lock),
      .sym_lock_i     (sym_lock),
      .interp_next_i  (interp_next),
      .interp_i       (interp),
      .est_req_i      (est_req),
      .est_rsp_o      (est_rsp),
      .table_req_i    (table_req),
      .table_rsp_o    (table_rsp),
      .eq_next_o      (eq_next),
      .eq_o           (eq),
      .state_o        (state),
      .settle_count_o (settle_count),
      .path_o         (path),
      .change_o       (change),
      .saturation_o   (saturation),
      .limit_o        (limit)
  );

  // the same block without the channel resets of channel 0, for the isolation check
  ram_req_t idle_req = '0;
  ram_rsp_t twin_est_rsp;
  ram_rsp_t twin_table_rsp;
  interp_token_t twin_eq_next;
  interp_token_t twin_eq;
  eq_state_t twin_state[NumChannels];
  logic [EqSettleW-1:0] twin_settle_count[NumChannels];
  logic [NumChannels-1:0] twin_path;
  logic [NumChannels-1:0] twin_change;
  logic [NumChannels-1:0] twin_saturation;
  logic [NumChannels-1:0] twin_limit;
  ram_req_t twin_table_req;

  always_comb begin
    twin_next = interp_next;
    twin = interp;
    if (interp_next.channel == '0) twin_next.channel_reset = 1'b0;
    if (interp.channel == '0) twin.channel_reset = 1'b0;
    twin_table_req = table_req;
  end

  cbm_eq #(
      .NumChannels(NumChannels)
  ) twin_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .settle_thresh_i(settle_thresh),
      .clear_i        (clear),
      .car_lock_i     (car_lock),
      .sym_lock_i     (sym_lock),
      .interp_next_i  (twin_next),
      .interp_i       (twin),
      .est_req_i      (idle_req),
      .est_rsp_o      (twin_est_rsp),
      .table_req_i    (twin_table_req),
      .table_rsp_o    (twin_table_rsp),
      .eq_next_o      (twin_eq_next),
      .eq_o           (twin_eq),
      .state_o        (twin_state),
      .settle_count_o (twin_settle_count),
      .path_o         (twin_path),
      .change_o       (twin_change),
      .saturation_o   (twin_saturation),
      .limit_o        (twin_limit)
  );

  cbm_eq_model model[NumChannels];

  // received signal of every channel: decisions through the composite pulse, one echo, noise
  real amplitude[NumChannels];
  real echo_re[NumChannels];
  real echo_im[NumChannels];
  real echo_delay[NumChannels];
  real noise_sigma[NumChannels];
  logic [IntervalW-1:0] interval[NumChannels];
  int unsigned jitter[NumChannels];
  real symbol_rate = 5.0e6;
  real roll_off = 0.25;
  real pulse_points[];
  logic [31:0] table_words[TableWords];
  bit table_loaded = 0;
  int unsigned noise_state = 32'h1234_5678;
  int data[NumChannels][DataSymbols];

  // interpolator schedule of every channel
  int count[NumChannels];
  logic [MuW-1:0] mu[NumChannels];
  bit next_on_time[NumChannels];
  real origin[NumChannels];
  gen_t gen[NumChannels];
  bit reset_request[NumChannels];
  bit restart[NumChannels];
  bit last_strobe[NumChannels];

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // composite pulse of the rate, its table words and every channel's half-symbol interval
  function automatic void set_rate(real rate, real rolloff = 0.25);
    cbm_eq_pulse pulse;
    symbol_rate = rate;
    roll_off = rolloff;
    pulse = new(rate, rolloff);
    pulse_points = new[2 * SignalSpan * PulseSteps + 2];
    foreach (pulse_points[i])
    pulse_points[i] = pulse.value(real'(i) / real'(PulseSteps) - real'(SignalSpan));
    recommended_table(rate, rolloff, table_words);
    foreach (interval[c])
    interval[c] = IntervalW'($rtoi(BinRate / rate / 2.0 * 1048576.0 + 0.5));
    table_loaded = 0;
  endfunction

  function automatic real pulse_at(real u);
    real position;
    int index;
    position = (u + real'(SignalSpan)) * real'(PulseSteps);
    index = $rtoi($floor(position));
    if (index < 0 || index + 1 >= pulse_points.size()) return 0.0;
    return pulse_points[index] + (position - real'(index)) *
        (pulse_points[index+1] - pulse_points[index]);
  endfunction

  function automatic int symbol(int channel, longint n);
    if (n < 0) return 0;
    return data[channel][n%DataSymbols];
  endfunction

  function automatic int saturate_sample(real value);
    int high;
    high = (1 << (DemodW - 1)) - 1;
    if (value > real'(high)) return high;
    if (value < -real'(high) - 1.0) return -high - 1;
    return $rtoi($floor(value + 0.5));
  endfunction

  // the interpolant at a position in samples, quantized as the interpolator's output
  function automatic demod_sample_t sample_at(int channel, real position);
    real symbol_samples;
    real t;
    real re;
    real im;
    demod_sample_t value;
    longint first;
    longint last;
    symbol_samples = 2.0 * real'(interval[channel]) / 1048576.0;
    t = (position - origin[channel]) / symbol_samples;
    re = noise_sigma[channel] * gauss(noise_state);
    im = noise_sigma[channel] * gauss(noise_state);
    first = longint'($floor(t - echo_delay[channel])) - SignalSpan;
    last = longint'($floor(t)) + SignalSpan;
    for (longint n = first; n <= last; n++) begin
      real direct;
      real late;
      direct = real'(symbol(channel, n)) * pulse_at(t - real'(n));
      late = real'(symbol(channel, n)) * pulse_at(t - real'(n) - echo_delay[channel]);
      re += amplitude[channel] * (direct + echo_re[channel] * late);
      im += amplitude[channel] * echo_im[channel] * late;
    end
    value.re = DemodW'(saturate_sample(re));
    value.im = DemodW'(saturate_sample(im));
    return value;
  endfunction

  // first cycle of a channel's token, with the schedule of the interpolator at every token
  function automatic interp_token_t make_token(longint at);
    interp_token_t token;
    int channel;
    longint frame;
    token = '0;
    channel = int'((at % FrameCycles) / SlotCycles);
    frame = at / FrameCycles;
    token.slot = 1'b1;
    token.channel = channel_t'(channel);
    token.position.frame = frame_t'(frame - 2);
    if (channel >= NumChannels) return token;
    if (restart[channel]) begin
      restart[channel] = 0;
      count[channel] = 0;
      mu[channel] = '0;
      next_on_time[channel] = 1;
      origin[channel] = real'(frame - 2);
    end
    if (reset_request[channel] && !last_strobe[channel]) begin
      reset_request[channel] = 0;
      gen[channel]++;
      token.channel_reset = 1'b1;
      count[channel] = 0;
      mu[channel] = '0;
      next_on_time[channel] = 1;
      origin[channel] = real'(frame - 2);
    end
    token.gen = gen[channel];
    token.sym_lock = sym_lock[channel];
    last_strobe[channel] = 0;
    if (count[channel] == 0) begin
      logic [IntervalW:0] sum;
      sum = IntervalW'(mu[channel]) + interval[channel];

      // a steady interval below two samples never leaves an idle token, so a jittered one
      // varies the token kinds as the timing loop's correction does
      if (jitter[channel] != 0)
        sum = sum + (IntervalW + 1)'($urandom % (2 * jitter[channel] + 1)) -
            (IntervalW + 1)'(jitter[channel]);
      token.strobe = 1'b1;
      token.on_time = next_on_time[channel];
      token.position.frac = mu[channel];
      token.sample = sample_at(channel, real'(frame - 2) + real'(mu[channel]) / 1048576.0);
      count[channel] = int'(sum >> MuW) - 1;
      mu[channel] = sum[MuW-1:0];
      next_on_time[channel] = !next_on_time[channel];
      last_strobe[channel] = 1;
    end else begin
      count[channel]--;
    end
    return token;
  endfunction

  // tokens as registers would give them, the second cycle repeating the first one's header
  longint tick = 0;
  always @(posedge clk) begin
    interp_token_t token;
    if (tick % SlotCycles == 0) token = make_token(tick + 2);
    else begin
      token = interp_next;
      token.slot = 1'b0;
      token.channel_reset = 1'b0;
      token.strobe = 1'b0;
      token.on_time = 1'b0;
      token.position.frac = '0;
      token.sample = '0;
    end
    interp_next <= token;
    interp <= interp_next;
    tick <= tick + 1;
  end

  // model run and output checks, in the middle of every cycle
  bit active = 0;
  longint active_from = 0;
  longint release_tick = 0;
  real worst_output = 0.0;
  real worst_estimate[EqEstWords];
  int unsigned outputs_checked[NumChannels];
  int unsigned exact_checked[NumChannels];
  int unsigned strobes_seen[NumChannels];
  int unsigned change_count[NumChannels];
  int unsigned saturation_count[NumChannels];
  int unsigned limit_count[NumChannels];
  int change_offset[NumChannels];
  bit status_hold[NumChannels];
  bit settled_seen[NumChannels][2];
  bit echo_seen[NumChannels][4];
  int unsigned undelayed_tokens = 0;
  int unsigned status_checks = 0;
  bit compare_twin = 0;
  interp_token_t eq_next_last;
  longint token_tick[NumChannels];
  int unsigned block_count[NumChannels];

  function automatic eq_point_t point_of(interp_token_t token);
    eq_point_t point;
    point = no_point();
    point.valid = token.strobe;
    point.on_time = token.on_time;
    point.re = real'(token.sample.re);
    point.im = real'(token.sample.im);
    point.position = real'(token.position.frame) + real'(token.position.frac) / 1048576.0;
    point.tag = 64'(token.position);
    return point;
  endfunction

  function automatic void present(int c);
    model[c].cfg_on = cfg[c].eq_enable;
    model[c].cfg_adapt = cfg[c].eq_adapt;
    model[c].cfg_step_gain = cfg[c].eq_step_gain;
    model[c].cfg_step_delay = cfg[c].eq_step_delay;
    model[c].cfg_step_ref = cfg[c].eq_step_ref;
    model[c].cfg_threshold = cfg[c].eq_threshold;
    model[c].cfg_floor = cfg[c].eq_floor;
    model[c].cfg_lost = cfg[c].eq_lost;
    model[c].car_lock = car_lock[c];
    model[c].sym_lock = sym_lock[c];
    model[c].settle_thresh = int'(settle_thresh);
  endfunction

  // table step share
  real table_share = TableStep;

  // outputs moved by held taps
  localparam real HeldMargin = 8.0;
  bit count_held = 0;
  int unsigned held_moved[NumChannels][2];

  function automatic void count_held_change(int c, eq_point_t expected);
    real moved_re;
    real moved_im;
    int phase;
    moved_re = 0.0;
    moved_im = 0.0;
    phase = expected.on_time ? 0 : 1;
    for (int j = 0; j < EqLags; j++) begin
      int r;
      real t;
      r = phase * EqLags + j;
      t = row_offset(r) - model[c].est.delay;
      if (t > real'(EqWindow)) continue;
      moved_re += (model[c].tap_re[r] - model[c].est.gain_re * model[c].table_g(t)) *
          real'(model[c].output_decision[j]);
      moved_im += (model[c].tap_im[r] - model[c].est.gain_im * model[c].table_g(t)) *
          real'(model[c].output_decision[j]);
    end
    if (expected.re > SampleMin && expected.re < SampleMax &&
        absolute(limit_to(expected.re + moved_re, SampleMin, SampleMax) - expected.re) >=
        HeldMargin)
      held_moved[c][0]++;
    if (expected.im > SampleMin && expected.im < SampleMax &&
        absolute(limit_to(expected.im + moved_im, SampleMin, SampleMax) - expected.im) >=
        HeldMargin)
      held_moved[c][1]++;
  endfunction

  task automatic check_output(int channel, eq_point_t expected);
    string what;
    what = $sformatf("channel %0d output", channel);
    u_check.check(eq.strobe == expected.valid, $sformatf(
                  "%s: strobe %0d, model %0d", what, eq.strobe, expected.valid));
    if (!eq.strobe)
      u_check.check(eq.sample == '0 && !eq.on_time, $sformatf(
                    "%s: a token without a strobe carries %h", what, eq.sample));
    if (!(eq.strobe && expected.valid)) return;
    outputs_checked[channel]++;
    u_check.check(eq.on_time == expected.on_time, $sformatf(
                  "%s: on_time %0d, model %0d", what, eq.on_time, expected.on_time));
    u_check.check(64'(eq.position) == expected.tag, $sformatf(
                  "%s: position %h, model %h", what, eq.position, expected.tag));
    if (expected.exact) begin
      exact_checked[channel]++;
      u_check.check(real'(eq.sample.re) == expected.re && real'(eq.sample.im) == expected.im,
                    $sformatf("%s: sample %0d %0d, model exactly %0d %0d", what, eq.sample.re,
                              eq.sample.im, $rtoi(expected.re), $rtoi(expected.im)));
    end else begin
      real error;
      real tolerance;
      tolerance = OutputTolerance + table_share * $sqrt(
          model[channel].est.gain_re ** 2 + model[channel].est.gain_im ** 2);
      error = absolute(real'(eq.sample.re) - expected.re);
      if (absolute(real'(eq.sample.im) - expected.im) > error)
        error = absolute(real'(eq.sample.im) - expected.im);
      if (error > worst_output) worst_output = error;
      u_check.check(error <= tolerance, $sformatf(
                    "%s: sample %0d %0d, model %.2f %.2f", what, eq.sample.re, eq.sample.im,
                    expected.re, expected.im));
    end
  endtask

  always @(negedge clk) begin
    int channel;
    if (active && tick >= active_from) begin
      channel = int'(interp.channel);

      // the stream keeps the interpolator's slot timing
      u_check.check(eq.slot == interp.slot && eq.channel == interp.channel &&
                        eq.channel_reset == interp.channel_reset && eq.gen == interp.gen &&
                        eq.sym_lock == interp.sym_lock,
                    $sformatf("header %b %0d %b %0d %b, input %b %0d %b %0d %b", eq.slot,
                              eq.channel, eq.channel_reset, eq.gen, eq.sym_lock, interp.slot,
                              interp.channel, interp.channel_reset, interp.gen, interp.sym_lock));
      if (tick > active_from)
        u_check.check(eq_next_last == eq, "eq_next_o is not eq_o a cycle early");

      if (interp.slot && channel < NumChannels) begin
        eq_point_t expected;
        present(channel);
        if (interp.strobe) strobes_seen[channel]++;
        expected = model[channel].token(point_of(interp), interp.channel_reset);
        if (model[channel].block_boundary) block_count[channel]++;
        token_tick[channel] = tick;
        if (model[channel].equalized) begin
          check_output(channel, expected);
          if (count_held && expected.valid && eq.strobe) count_held_change(channel, expected);
        end else begin
          undelayed_tokens++;
          u_check.check(eq == interp, $sformatf(
                        "channel %0d on the undelayed path: output %h, input %h", channel, eq,
                        interp));
        end
      end else if (interp.slot) begin
        u_check.check(eq == interp, $sformatf(
                      "slot of channel %0d beyond the build: output %h, input %h", channel, eq,
                      interp));
      end

      // status of every channel, a fixed delay after its token
      for (int c = 0; c < NumChannels; c++) begin
        if (change[c]) change_count[c]++;
        if (saturation[c]) saturation_count[c]++;
        if (limit[c]) limit_count[c]++;
        if (tick == token_tick[c] + StatusDelay && !status_hold[c]) check_status(c);
      end

      // channel 1 of the twin never sees channel 0's resets
      if (compare_twin) begin
        u_check.check(interp.channel != channel_t'(1) || twin_eq == eq, $sformatf(
                      "channel 1 output %h, %h without the reset of channel 0", eq, twin_eq));
        u_check.check(twin_state[1] == state[1] && twin_settle_count[1] == settle_count[1] &&
                          twin_path[1] == path[1] && twin_change[1] == change[1] &&
                          twin_saturation[1] == saturation[1] && twin_limit[1] == limit[1],
                      "channel 1 status differs from the block without the reset of channel 0");
      end
    end
    eq_next_last = eq_next;
  end

  task automatic check_status(int c);
    cbm_eq_model m;
    m = model[c];
    status_checks++;
    u_check.check(int'(settle_count[c]) == int'(m.settle_count), $sformatf(
                  "channel %0d settle count %0d, model %0d", c, settle_count[c], m.settle_count));
    u_check.check(path[c] == m.equalized, $sformatf(
                  "channel %0d path %0d, model %0d", c, path[c], m.equalized));
    u_check.check(state[c].on == m.on && state[c].settled == m.settled(), $sformatf(
                  "channel %0d state on %0d settled %0d, model %0d %0d", c, state[c].on,
                  state[c].settled, m.on, m.settled()));
    u_check.check(state[c].adapt == m.adapting, $sformatf(
                  "channel %0d adapting %0d, model %0d", c, state[c].adapt, m.adapting));
    u_check.check(int'(state[c].echo) == m.est.echo, $sformatf(
                  "channel %0d echo state %0d, model %0d", c, state[c].echo, m.est.echo));
    u_check.check(int'(change_count[c]) + change_offset[c] == int'(m.changes), $sformatf(
                  "channel %0d: %0d change pulses, model %0d changes", c,
                  int'(change_count[c]) + change_offset[c], m.changes));
    u_check.check(saturation_count[c] == m.saturations, $sformatf(
                  "channel %0d: %0d saturation pulses, model %0d", c, saturation_count[c],
                  m.saturations));
    u_check.check(limit_count[c] == m.limits, $sformatf(
                  "channel %0d: %0d limit pulses, model %0d", c, limit_count[c], m.limits));
    settled_seen[c][state[c].settled] = 1;
    echo_seen[c][state[c].echo] = 1;
  endtask

  // control changes land in the middle of the frame, half a frame from the channel's tokens
  task automatic wait_mid(int c);
    do @(negedge clk); while (tick % FrameCycles != (2 * c + 10) % FrameCycles);
  endtask

  task automatic wait_symbols(int symbols);
    repeat ($rtoi(real'(symbols) * BinRate / symbol_rate * real'(FrameCycles))) @(negedge clk);
  endtask

  task automatic wait_tokens(int c, int tokens);
    int unsigned target;
    target = model[c].tokens + tokens;
    while (model[c].tokens < target) @(negedge clk);
  endtask

  // until the next boundary of channel c is a block boundary, so that a request raised in the
  // middle of the frame lands on it
  task automatic wait_block_due(int c);
    do @(negedge clk);
    while (!(model[c].block_outputs >= EqBlockSymbols &&
             model[c].block_tokens >= EqBlockTokens &&
             tick % FrameCycles == (2 * c + 9) % FrameCycles));
  endtask

  // until the model's token of channel c has been a block boundary
  task automatic wait_block(int c, int blocks = 1);
    int unsigned target;
    target = block_count[c] + blocks;
    while (block_count[c] < target) @(negedge clk);
  endtask

  function automatic chan_cfg_t base_cfg(int c);
    chan_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.interval = interval[c];
    value.eq_step_gain = EqStepW'(12);
    value.eq_step_delay = EqStepW'(13);
    value.eq_step_ref = EqStepW'(7);
    value.eq_threshold = EqThreshW'(16'h0C30);
    value.eq_floor = EqFloorW'(8'h0A);
    value.eq_lost = EqLostW'(8'h10);
    return value;
  endfunction

  task automatic set_cfg(int c, bit on, bit adapt);
    wait_mid(c);
    cfg[c].eq_enable = on;
    cfg[c].eq_adapt = adapt;
  endtask

  task automatic set_steps(int c, int gain, int delay, int reference);
    wait_mid(c);
    cfg[c].eq_step_gain = EqStepW'(gain);
    cfg[c].eq_step_delay = EqStepW'(delay);
    cfg[c].eq_step_ref = EqStepW'(reference);
  endtask

  task automatic set_search(int c, int threshold, int floor_shift, int lost);
    wait_mid(c);
    cfg[c].eq_threshold = EqThreshW'(threshold);
    cfg[c].eq_floor = EqFloorW'(floor_shift);
    cfg[c].eq_lost = EqLostW'(lost);
  endtask

  task automatic set_locks(int c, bit car, bit sym);
    wait_mid(c);
    car_lock[c] = car;
    sym_lock[c] = sym;
  endtask

  task automatic pulse_clear(int c, bit at_mid = 1);
    if (at_mid) wait_mid(c);
    clear[c] = 1'b1;
    model[c].clear_pending = 1;
    @(negedge clk);
    clear[c] = 1'b0;
  endtask

  function automatic real word_value(int unsigned word, logic [31:0] data);
    case (word)
      0, 1: return real'($signed(data)) / real'(1 << EqGainFracW);
      2: return real'(data[EqDelayW-1:0]) / real'(1 << EqDelayFracW);
      3: return real'($signed(data)) / real'(1 << EqAmpFracW);
      default: return real'(data);
    endcase
  endfunction

  function automatic real word_tolerance(int c, int unsigned word);
    case (word)
      0, 1: return GainTolerance + RoundingShare / 2.0 ** cbm_eq_model::step_of(cfg[c].eq_step_gain);
      2: return DelayTolerance;
      3: return AmpTolerance + RoundingShare / 2.0 ** cbm_eq_model::step_of(cfg[c].eq_step_ref);
      default: return 0.0;
    endcase
  endfunction

  // one estimate access, checked against the model's result at the same boundary. A word
  // that the model holds as written or cleared must read back exactly.
  task automatic est_access(int c, int unsigned word, bit write, logic [31:0] data,
                            output logic [31:0] rdata, output bit err, input bit at_mid = 1);
    longint start;
    bit exact;
    if (at_mid) wait_mid(c);
    est_req.req = 1'b1;
    est_req.we = write;
    est_req.addr = RamAddrW'(c * 64 + word);
    est_req.wdata = data;
    model[c].request_access(word, write, data);
    start = tick;
    do @(negedge clk); while (!est_rsp.ack && tick - start < 80);
    rdata = est_rsp.rdata;
    err = est_rsp.err;
    // the first access after the block reset may take 41 cycles, two tokens otherwise
    u_check.check(est_rsp.ack && tick - start <= ((start - release_tick <= 1) ? 41 : 2 * FrameCycles),
                  $sformatf("channel %0d estimate word %0d: ack after %0d cycles", c, word,
                            tick - start));

    // req stays up through the edge that takes the ack and is low for a cycle after it, as the
    // register block drives it
    @(posedge clk);
    est_req <= '0;
    repeat (2) @(negedge clk);
    u_check.check(model[c].access_done, $sformatf(
                  "channel %0d estimate word %0d: ack before the channel's boundary", c, word));
    u_check.check(err == model[c].access_err, $sformatf(
                  "channel %0d estimate word %0d %s: err %0d, model %0d", c, word,
                  write ? "write" : "read", err, model[c].access_err));
    if (!write && !err && !model[c].access_err) begin
      real difference;
      exact = word >= StateWord || model[c].exact_word[word];
      difference = absolute(word_value(word, rdata) - word_value(word, model[c].access_rdata));
      if (!exact && difference > worst_estimate[word]) worst_estimate[word] = difference;
      u_check.check((word == 2) ? rdata[31:EqDelayW] == '0 : (word == StateWord) ? rdata[31:2] == '0 :
                    (rdata[31:EqGainW-1] == '0 || rdata[31:EqGainW-1] == '1), $sformatf(
                    "channel %0d estimate word %0d: %h is not in the window's format", c, word,
                    rdata));
      u_check.check(exact ? rdata == model[c].access_rdata : difference <= word_tolerance(c, word),
                    $sformatf("channel %0d estimate word %0d: read %h, model %h%s", c, word,
                              rdata, model[c].access_rdata, exact ? " exactly" : ""));
    end
  endtask

  task automatic read_estimate(int c);
    logic [31:0] rdata;
    bit err;
    for (int w = 0; w < EqEstWords; w++) est_access(c, w, 0, '0, rdata, err);
  endtask

  task automatic write_word(int c, int unsigned word, logic [31:0] data, bit refused = 0);
    logic [31:0] rdata;
    bit err;
    est_access(c, word, 1, data, rdata, err);
    u_check.check(err == refused, $sformatf(
                  "channel %0d estimate word %0d write: err %0d, expected %0d", c, word, err,
                  refused));
  endtask

  // an estimate as the window holds it, in interpolant LSBs and symbols
  task automatic restore(int c, real gain_re, real gain_im, real delay, real amp, int echo);
    write_word(c, 0, 32'($rtoi(gain_re * 1024.0)));
    write_word(c, 1, 32'($rtoi(gain_im * 1024.0)));
    write_word(c, 2, 32'($rtoi(delay * 65536.0)));
    write_word(c, 3, 32'($rtoi(amp * 1024.0)));
    write_word(c, StateWord, 32'(echo));
  endtask

  // one pulse table access, refused while the channel's applied ON is set
  task automatic table_access(int c, int unsigned word, bit write, logic [31:0] data,
                              output logic [31:0] rdata, output bit err);
    longint start;
    longint wait_cycles;
    bit acked;
    bit twin_acked;
    logic [31:0] model_rdata;
    bit model_err;
    table_req.req = 1'b1;
    table_req.we = write;
    table_req.addr = RamAddrW'(c * 512 + word);
    table_req.wdata = data;
    start = tick;
    acked = 0;
    twin_acked = 0;

    // the twin block shares the request, which stays up until both have answered
    do begin
      @(negedge clk);
      if (table_rsp.ack && !acked) begin
        acked = 1;
        rdata = table_rsp.rdata;
        err = table_rsp.err;
        wait_cycles = tick - start;
      end
      if (twin_table_rsp.ack) twin_acked = 1;
    end while (!(acked && twin_acked) && tick - start < 400);
    u_check.check(acked && wait_cycles <= 256 && twin_acked, $sformatf(
                  "channel %0d table word %0d: ack after %0d cycles", c, word, wait_cycles));
    @(posedge clk);
    table_req <= '0;
    repeat (2) @(negedge clk);
    model[c].table_access(word, write, data, model_err, model_rdata);
    u_check.check(err == model_err, $sformatf(
                  "channel %0d table word %0d %s: err %0d, model %0d", c, word,
                  write ? "write" : "read", err, model_err));
    if (!write && !err && !model_err)
      u_check.check(rdata == model_rdata, $sformatf(
                    "channel %0d table word %0d: read %h, model %h", c, word, rdata, model_rdata));
  endtask

  // every channel's table while its equalizer is off. The count of change pulses is taken
  // from the model afterwards, because a load spans many boundaries.
  task automatic load_tables();
    logic [31:0] rdata;
    bit err;
    for (int c = 0; c < NumChannels; c++) status_hold[c] = 1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int w = 0; w < TableWords; w++) begin
        table_access(c, w, 1, table_words[w], rdata, err);
        u_check.check(!err, $sformatf("channel %0d table word %0d refused", c, w));
      end
      for (int w = 0; w < TableWords; w += 37) table_access(c, w, 0, '0, rdata, err);
    end
    repeat (3 * FrameCycles) @(negedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      change_offset[c] = int'(model[c].changes) - int'(change_count[c]);
      status_hold[c] = 0;
    end
    table_loaded = 1;
  endtask

  function automatic void clear_counts(int c);
    outputs_checked[c] = 0;
    exact_checked[c] = 0;
    strobes_seen[c] = 0;
    change_count[c] = 0;
    saturation_count[c] = 0;
    limit_count[c] = 0;
    change_offset[c] = 0;
    status_hold[c] = 0;
    settled_seen[c] = '{0, 0};
    echo_seen[c] = '{0, 0, 0, 0};
    token_tick[c] = -100;
    block_count[c] = 0;
  endfunction

  // block reset, released just after the last slot of a frame, with the schedules restarted.
  // The tables are written with the equalizers off after the first reset and kept afterwards.
  task automatic start(input bit on = 0, input bit adapt = 0);
    rst_n = 1'b0;
    active = 0;
    foreach (cfg[c]) begin
      cfg[c] = base_cfg(c);
      cfg[c].eq_enable = table_loaded ? on : 1'b0;
      cfg[c].eq_adapt = adapt;
    end
    est_req = '0;
    table_req = '0;
    repeat (20) @(negedge clk);
    while (tick % FrameCycles != FrameCycles - 3) @(negedge clk);
    foreach (restart[c]) restart[c] = 1;
    while (tick % FrameCycles != FrameCycles - 1) @(negedge clk);
    foreach (model[c]) begin
      model[c] = new();
      present(c);
      model[c].block_reset();
      if (table_loaded) model[c].load_table(table_words);
      clear_counts(c);
    end
    rst_n = 1'b1;
    release_tick = tick;
    active = 1;
    active_from = tick + 1;
    if (!table_loaded) begin
      load_tables();
      foreach (cfg[c]) if (on) set_cfg(c, 1, adapt);
    end
  endtask

  function automatic void set_echo(int c, real gain, real phase_degrees, real delay);
    echo_re[c] = gain * $cos(phase_degrees * Pi / 180.0);
    echo_im[c] = gain * $sin(phase_degrees * Pi / 180.0);
    echo_delay[c] = delay;
  endfunction

  // true echo of channel c in interpolant LSBs, for the model's residual
  function automatic real residual_db(int c);
    real ratio;
    ratio = model[c].residual_echo(amplitude[c] * echo_re[c], amplitude[c] * echo_im[c],
                                   echo_delay[c]);
    return (ratio > 0.0) ? 10.0 * $log10(ratio) : -300.0;
  endfunction

  `include "eq_cases.svh"

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("CASE=%s", name)) name = "zero";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    noise_state = 32'h1234_5678 ^ seed;
    foreach (worst_estimate[w]) worst_estimate[w] = 0.0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < DataSymbols; n++) data[c][n] = ($urandom % 2 == 0) ? 1 : -1;
      amplitude[c] = 20000.0;
      jitter[c] = 0;
      set_echo(c, 0.0, 0.0, 3.0);
      noise_sigma[c] = 300.0;
      count[c] = 0;
      mu[c] = '0;
      next_on_time[c] = 1;
      origin[c] = -2.0;
      gen[c] = '0;
      reset_request[c] = 0;
      restart[c] = 0;
      last_strobe[c] = 0;
      cfg[c] = '0;
    end
    set_rate(5.0e6);
    run_case(name);
    foreach (model[c]) begin
      $display("channel %0d: %0d strobes, %0d outputs checked (%0d exactly), %0d blocks", c,
               strobes_seen[c], outputs_checked[c], exact_checked[c], model[c].blocks);
      $display("channel %0d: %0d requests, %0d taken, %0d stale, %0d changes, %0d track starts",
               c, model[c].requests, model[c].takes, model[c].stale, model[c].changes,
               model[c].track_starts);
      $display("channel %0d: %0d saturations, %0d limits, echo state %0d", c,
               model[c].saturations, model[c].limits, model[c].est.echo);
    end
    $display("worst output error %.3f LSB, estimate %.4f %.4f LSB %.6f symbol %.4f LSB",
             worst_output, worst_estimate[0], worst_estimate[1], worst_estimate[2],
             worst_estimate[3]);
    u_check.check(status_checks > 0, "no status check ran");
    u_check.report({"eq_unit_", name});
  end

endmodule
