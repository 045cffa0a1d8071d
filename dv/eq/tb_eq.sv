module tb_eq
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
  import cbm_eq_model_pkg::*;
#(
    parameter int unsigned NumChannels = 2
) ();

  localparam longint Watchdog = 64'd4_000_000;
  localparam int unsigned DataSymbols = 16384;
  localparam int unsigned PulseSpan = 8;
  localparam int unsigned WordMask = (1 << EqTapW) - 1;

  localparam real BinRate = 1.0e9 / 3.0 / real'(FrameCycles);
  localparam int unsigned MfTaps = 33;
  localparam int unsigned MfCenter = 16;
  localparam int unsigned PulseSteps = 512;
  localparam real Pi = 3.14159265358979;

  // tolerances against the double-precision model, in interpolant LSBs
  localparam real TapTolerance = 1.0;
  localparam real OutputTolerance = 4.0;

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
  ram_req_t tap_req = '0;
  ram_rsp_t tap_rsp;
  interp_token_t eq_next;
  interp_token_t eq;
  eq_state_t state[NumChannels];
  logic [EqSettleW-1:0] settle_count[NumChannels];
  logic [NumChannels-1:0] path;
  logic [NumChannels-1:0] change;
  logic [NumChannels-1:0] saturation;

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
      .tap_req_i      (tap_req),
      .tap_rsp_o      (tap_rsp),
      .eq_next_o      (eq_next),
      .eq_o           (eq),
      .state_o        (state),
      .settle_count_o (settle_count),
      .path_o         (path),
      .change_o       (change),
      .saturation_o   (saturation)
  );

  // the same block without the channel resets of channel 0, for the isolation check
  ram_rsp_t twin_rsp;
  interp_token_t twin_eq_next;
  interp_token_t twin_eq;
  eq_state_t twin_state[NumChannels];
  logic [EqSettleW-1:0] twin_settle_count[NumChannels];
  logic [NumChannels-1:0] twin_path;
  logic [NumChannels-1:0] twin_change;
  logic [NumChannels-1:0] twin_saturation;

  always_comb begin
    twin_next = interp_next;
    twin = interp;
    if (interp_next.channel == '0) twin_next.channel_reset = 1'b0;
    if (interp.channel == '0) twin.channel_reset = 1'b0;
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
      .tap_req_i      (tap_req),
      .tap_rsp_o      (twin_rsp),
      .eq_next_o      (twin_eq_next),
      .eq_o           (twin_eq),
      .state_o        (twin_state),
      .settle_count_o (twin_settle_count),
      .path_o         (twin_path),
      .change_o       (twin_change),
      .saturation_o   (twin_saturation)
  );

  cbm_eq_model model[NumChannels];

  // signal of every channel: BPSK through a raised cosine, with one echo and noise
  real amplitude = 20000.0;
  real echo_gain = 0.2;
  real echo_phase = 60.0;
  real echo_symbols = 5.0;
  real noise_sigma = 300.0;

  // 5 MBd unless a case sets another rate, 4.17 samples a symbol at 5 MBd
  real symbol_rate = 5.0e6;
  logic [IntervalW-1:0] interval = IntervalW'(24'h2155_55);
  bit composite = 0;
  real composite_table[];
  logic [EqPulseW-1:0] composite_pulse[EqPulseTerms];
  logic [EqPulseW-1:0] composite_isi[EqIsiTerms];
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
  bit strobe_free = 0;

  function automatic real raised_cosine(real u);
    real beta;
    real x;
    beta = 0.25;
    if (u < 0.0) u = -u;
    if (u < 1.0e-9) return 1.0;
    x = 2.0 * beta * u;
    if (x > 1.0 - 1.0e-9 && x < 1.0 + 1.0e-9)
      return 3.14159265358979 / 4.0 * $sin(3.14159265358979 / (2.0 * beta)) /
          (3.14159265358979 / (2.0 * beta));
    return $sin(3.14159265358979 * u) / (3.14159265358979 * u) * $cos(3.14159265358979 * beta * u) /
        (1.0 - x * x);
  endfunction

  function automatic real rrc(real u, real roll_off);
    real a;
    a = roll_off;
    if (absolute(u) < 1.0e-9) return 1.0 - a + 4.0 * a / Pi;
    if (absolute(absolute(u) - 1.0 / (4.0 * a)) < 1.0e-9)
      return a / $sqrt(2.0) * ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * a)) +
                               (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * a)));
    return ($sin(Pi * u * (1.0 - a)) + 4.0 * a * u * $cos(Pi * u * (1.0 + a))) /
        (Pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u)));
  endfunction

  // recommended matched-filter word, the pulse scaled so its absolute sum is 2 in Q1.16
  function automatic int mf_word(int index, real samples_per_symbol);
    real scale;
    real value;
    scale = 0.0;
    for (int k = 0; k < MfTaps; k++)
    scale += absolute(rrc((real'(k) - real'(MfCenter)) / samples_per_symbol, 0.25));
    value = rrc((real'(index) - real'(MfCenter)) / samples_per_symbol, 0.25);
    return $rtoi(value / scale * 131071.0 + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  // transmit RRC through the matched filter, unscaled
  function automatic real composite_at(real t, real samples_per_symbol, int words[MfTaps]);
    real value;
    value = 0.0;
    for (int k = 0; k < MfTaps; k++) begin
      real u;
      u = t - (real'(k) - real'(MfCenter)) / samples_per_symbol;
      if (absolute(u) <= 8.0) value += real'(words[k]) * rrc(u, 0.25);
    end
    return value;
  endfunction

  function automatic logic [EqPulseW-1:0] pulse_word(real value);
    return EqPulseW'($rtoi($floor(value * 16384.0 + 0.5)));
  endfunction

  // symbol rate of every channel, with the composite pulse and its constants
  function automatic void set_rate(real rate, bit use_composite);
    real samples_per_symbol;
    real centre;
    int words[MfTaps];
    symbol_rate = rate;
    samples_per_symbol = BinRate / rate;
    interval = IntervalW'($rtoi(samples_per_symbol / 2.0 * 1048576.0 + 0.5));
    composite = use_composite;
    for (int k = 0; k < MfTaps; k++) words[k] = mf_word(k, samples_per_symbol);
    centre = composite_at(0.0, samples_per_symbol, words);
    for (int m = 1; m <= EqIsiTerms; m++)
    composite_isi[m-1] = pulse_word(composite_at(real'(m), samples_per_symbol, words) / centre);
    for (int m = -(int'(EqLookahead) - 1); m <= int'(EqLookahead); m++)
    composite_pulse[m+EqLookahead-1] = pulse_word(
        composite_at(0.5 - real'(m), samples_per_symbol, words) / centre);
    composite_table = new[2 * (PulseSpan + 1) * PulseSteps + 2];
    foreach (composite_table[i])
    composite_table[i] = composite_at(real'(i) / PulseSteps - real'(PulseSpan + 1),
                                      samples_per_symbol, words) / centre;
  endfunction

  function automatic real signal_pulse(real u);
    real position;
    int index;
    if (!composite) return raised_cosine(u);
    position = (u + real'(PulseSpan + 1)) * PulseSteps;
    index = $rtoi($floor(position));
    if (index < 0 || index + 1 >= composite_table.size()) return 0.0;
    return composite_table[index] + (position - real'(index)) *
        (composite_table[index+1] - composite_table[index]);
  endfunction

  function automatic int symbol(int channel, longint n);
    if (n < 0) return 0;
    return data[channel][n%DataSymbols];
  endfunction

  // the interpolant at a position, in samples, quantized as the interpolator's output
  function automatic demod_sample_t sample_at(int channel, real position);
    real symbol_samples;
    real t;
    real re;
    real im;
    real echo_re;
    real echo_im;
    demod_sample_t value;
    symbol_samples = 2.0 * real'(interval) / 1048576.0;
    t = (position - origin[channel]) / symbol_samples;
    echo_re = echo_gain * $cos(echo_phase * 3.14159265358979 / 180.0);
    echo_im = echo_gain * $sin(echo_phase * 3.14159265358979 / 180.0);
    re = noise_sigma * gauss(noise_state);
    im = noise_sigma * gauss(noise_state);
    for (longint n = longint'($floor(t)) - PulseSpan; n <= longint'($floor(t)) + PulseSpan; n++) begin
      real direct;
      real late;
      direct = real'(symbol(channel, n)) * signal_pulse(t - real'(n));
      late = real'(symbol(channel, n)) * signal_pulse(t - real'(n) - echo_symbols);
      re += amplitude * (direct + echo_re * late);
      im += amplitude * echo_im * late;
    end
    value.re = DemodW'(saturate_sample(re));
    value.im = DemodW'(saturate_sample(im));
    return value;
  endfunction

  function automatic int saturate_sample(real value);
    int limit;
    limit = (1 << (DemodW - 1)) - 1;
    if (value > real'(limit)) return limit;
    if (value < -real'(limit) - 1.0) return -limit - 1;
    return $rtoi($floor(value + 0.5));
  endfunction

  // first cycle of a channel's token, with the schedule of cbm_timing at every token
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
    end
    token.gen = gen[channel];
    last_strobe[channel] = 0;
    if (count[channel] == 0) begin
      logic [IntervalW:0] sum;
      sum = IntervalW'(mu[channel]) + interval;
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
  bit exact_only = 0;
  real worst_output = 0.0;
  int unsigned outputs_checked[NumChannels];
  int unsigned strobes_seen[NumChannels];
  int unsigned change_count[NumChannels];
  int unsigned saturation_count[NumChannels];
  int unsigned twin_change_count[NumChannels];
  int unsigned twin_saturation_count[NumChannels];
  bit settled_seen[NumChannels][2];
  int unsigned undelayed_tokens = 0;
  bit compare_twin = 0;
  interp_token_t eq_next_last;
  longint residual_from = -1;
  real residual_sum[NumChannels];
  int unsigned residual_count[NumChannels];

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

  task automatic check_output(int channel, eq_point_t expected);
    string what;
    what = $sformatf("channel %0d output", channel);
    u_check.check(eq.strobe == expected.valid, $sformatf(
                  "%s: strobe %0d, model %0d", what, eq.strobe, expected.valid));
    if (!(eq.strobe && expected.valid)) return;
    outputs_checked[channel]++;
    u_check.check(eq.on_time == expected.on_time, $sformatf(
                  "%s: on_time %0d, model %0d", what, eq.on_time, expected.on_time));
    u_check.check(64'(eq.position) == expected.tag, $sformatf(
                  "%s: position %h, model %h", what, eq.position, expected.tag));
    if (expected.exact) begin
      u_check.check(real'(eq.sample.re) == expected.re && real'(eq.sample.im) == expected.im,
                    $sformatf("%s: sample %0d %0d, model exactly %0d %0d", what, eq.sample.re,
                              eq.sample.im, $rtoi(expected.re), $rtoi(expected.im)));
    end else begin
      real error;
      error = absolute(real'(eq.sample.re) - expected.re);
      if (absolute(real'(eq.sample.im) - expected.im) > error)
        error = absolute(real'(eq.sample.im) - expected.im);
      if (error > worst_output) worst_output = error;
      u_check.check(!exact_only && error <= OutputTolerance, $sformatf(
                    "%s: sample %0d %0d, model %.2f %.2f", what, eq.sample.re, eq.sample.im,
                    expected.re, expected.im));
    end
  endtask

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  always @(negedge clk) begin
    int channel;
    int phase;
    if (active && tick >= active_from) begin
      channel = int'(interp.channel);
      phase = int'(tick % FrameCycles);

      // the stream keeps the interpolator's slot timing
      u_check.check(eq.slot == interp.slot && eq.channel == interp.channel &&
                        eq.channel_reset == interp.channel_reset && eq.gen == interp.gen,
                    $sformatf("header %b %0d %b %0d, input %b %0d %b %0d", eq.slot, eq.channel,
                              eq.channel_reset, eq.gen, interp.slot, interp.channel,
                              interp.channel_reset, interp.gen));
      if (tick > active_from)
        u_check.check(eq_next_last == eq, "eq_next_o is not eq_o a cycle early");

      if (interp.slot && channel < NumChannels) begin
        eq_point_t expected;
        model[channel].car_lock = car_lock[channel];
        model[channel].sym_lock = sym_lock[channel];
        model[channel].settle_thresh = int'(settle_thresh);
        if (interp.strobe) strobes_seen[channel]++;
        expected = model[channel].token(point_of(interp), interp.channel_reset);
        check_output(channel, expected);
        if (residual_from >= 0 && tick >= residual_from && expected.valid && expected.on_time) begin
          residual_sum[channel] += model[channel].error_re * model[channel].error_re +
              model[channel].error_im * model[channel].error_im;
          residual_count[channel]++;
        end
      end
      if (channel < NumChannels && !model[channel].equalized) begin
        undelayed_tokens++;
        u_check.check(eq == interp, $sformatf(
                      "channel %0d on the undelayed path: output %h, input %h", channel, eq, interp));
      end

      // status of every channel, twelve cycles after its token
      for (int c = 0; c < NumChannels; c++) begin
        if (change[c]) change_count[c]++;
        if (saturation[c]) saturation_count[c]++;
        if (twin_change[c]) twin_change_count[c]++;
        if (twin_saturation[c]) twin_saturation_count[c]++;
        if (phase == (2 * c + 12) % FrameCycles) check_status(c);
      end

      // channel 1 of the twin never sees channel 0's resets
      if (compare_twin) begin
        u_check.check(interp.channel != channel_t'(1) || twin_eq == eq, $sformatf(
                      "channel 1 output %h, %h without the reset of channel 0", eq, twin_eq));
        u_check.check(twin_state[1] == state[1] && twin_settle_count[1] == settle_count[1] &&
                          twin_path[1] == path[1] && twin_change[1] == change[1] &&
                          twin_saturation[1] == saturation[1],
                      "channel 1 status differs from the block without the reset of channel 0");
      end
    end
    eq_next_last = eq_next;
  end

  task automatic check_status(int c);
    cbm_eq_model m;
    m = model[c];
    u_check.check(int'(settle_count[c]) == int'(m.settle_count), $sformatf(
                  "channel %0d settle count %0d, model %0d", c, settle_count[c], m.settle_count));
    u_check.check(path[c] == m.equalized, $sformatf(
                  "channel %0d path %0d, model %0d", c, path[c], m.equalized));
    u_check.check(state[c].on == m.on && state[c].settled == m.settled(), $sformatf(
                  "channel %0d state on %0d settled %0d, model %0d %0d", c, state[c].on,
                  state[c].settled, m.on, m.settled()));
    u_check.check(state[c].adapt == m.adapting, $sformatf(
                  "channel %0d adapting %0d, model %0d", c, state[c].adapt, m.adapting));
    u_check.check(change_count[c] == m.changes, $sformatf(
                  "channel %0d: %0d change pulses, model %0d changes", c, change_count[c],
                  m.changes));
    u_check.check(saturation_count[c] == m.saturations, $sformatf(
                  "channel %0d: %0d saturation pulses, model %0d", c, saturation_count[c],
                  m.saturations));
    settled_seen[c][state[c].settled] = 1;
  endtask

  // control changes land in the middle of the frame, half a frame from the channel's tokens
  task automatic wait_mid(int c);
    do @(negedge clk); while (tick % FrameCycles != (2 * c + 8) % FrameCycles);
  endtask

  task automatic wait_symbols(int symbols);
    repeat ($rtoi(real'(symbols) * BinRate / symbol_rate * real'(FrameCycles))) @(negedge clk);
  endtask

  function automatic chan_cfg_t base_cfg();
    chan_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.interval = interval;
    value.eq_step = 4'd10;
    for (int m = 0; m < EqPulseTerms; m++) value.eq_pulse[m] = PulseReset[m];
    return value;
  endfunction

  function automatic void present(int c);
    model[c].cfg_on = cfg[c].eq_enable;
    model[c].cfg_adapt = cfg[c].eq_adapt;
    model[c].cfg_step = cfg[c].eq_step;
    for (int m = 0; m < EqPulseTerms; m++) model[c].cfg_pulse[m] = cfg[c].eq_pulse[m];
    for (int m = 0; m < EqIsiTerms; m++) model[c].cfg_isi[m] = cfg[c].eq_isi[m];
  endfunction

  // pulse constants of every channel, from the composite pulse or at their reset values
  task automatic set_constants(int c, bit use_composite);
    wait_mid(c);
    for (int m = 0; m < EqPulseTerms; m++)
    cfg[c].eq_pulse[m] = use_composite ? composite_pulse[m] : PulseReset[m];
    for (int m = 0; m < EqIsiTerms; m++) cfg[c].eq_isi[m] = use_composite ? composite_isi[m] : '0;
    present(c);
  endtask

  task automatic set_cfg(int c, bit on, bit adapt, int step);
    wait_mid(c);
    cfg[c].eq_enable = on;
    cfg[c].eq_adapt = adapt;
    cfg[c].eq_step = EqStepW'(step);
    present(c);
  endtask

  task automatic set_locks(int c, bit car, bit sym);
    wait_mid(c);
    car_lock[c] = car;
    sym_lock[c] = sym;
  endtask

  task automatic pulse_clear(int c);
    wait_mid(c);
    clear[c] = 1'b1;
    model[c].clear_pending = 1;
    @(negedge clk);
    clear[c] = 1'b0;
  endtask

  // one tap access, checked against the model's result at the same boundary
  task automatic access(int c, int unsigned word, bit write, logic [31:0] data,
                        output logic [31:0] rdata, output bit err, input bit at_mid = 1,
                        input real tolerance = 0.0);
    longint start;
    if (at_mid) wait_mid(c);
    tap_req.req = 1'b1;
    tap_req.we = write;
    tap_req.addr = RamAddrW'(c * 64 + word);
    tap_req.wdata = data;
    model[c].access_pending = 1;
    model[c].access_done = 0;
    model[c].access_write = write;
    model[c].access_word = word;
    model[c].access_data = data;
    start = tick;
    do @(negedge clk); while (!tap_rsp.ack && tick - start < 64);
    if ($test$plusargs("trace_access"))
      $display("%0d: channel %0d word %0d %s ack after %0d cycles", tick, c, word,
               write ? "write" : "read", tick - start);
    rdata = tap_rsp.rdata;
    err = tap_rsp.err;
    u_check.check(tap_rsp.ack && tick - start <= 32, $sformatf(
                  "channel %0d word %0d: ack after %0d cycles", c, word, tick - start));

    // req stays up through the edge that takes the ack, as the register block holds it, and
    // the model has taken the channel's token of the ack cycle by then
    @(posedge clk);
    tap_req <= '0;
    u_check.check(model[c].access_done, $sformatf(
                  "channel %0d word %0d: ack before the channel's boundary", c, word));
    u_check.check(err == model[c].access_err, $sformatf(
                  "channel %0d word %0d %s: err %0d, model %0d", c, word, write ? "write" : "read",
                  err, model[c].access_err));
    if (!write && !err) begin
      real value;
      real expected;
      value = real'($signed(rdata)) / real'(1 << EqTapFracW);
      expected = real'($signed(model[c].access_rdata)) / real'(1 << EqTapFracW);
      u_check.check(absolute(value - expected) <= tolerance && (rdata[31:EqTapW-1] == '0 ||
                    rdata[31:EqTapW-1] == '1), $sformatf(
                    "channel %0d word %0d: read %h, model %h", c, word, rdata,
                    model[c].access_rdata));
    end
  endtask

  task automatic read_taps(int c, real tolerance, output real worst);
    logic [31:0] rdata;
    bit err;
    worst = 0.0;
    for (int w = 0; w < 2 * EqTaps; w++) begin
      real error;
      access(c, w, 0, '0, rdata, err, 1, tolerance);
      error = absolute(real'($signed(rdata)) - real'($signed(model[c].access_rdata))) /
          real'(1 << EqTapFracW);
      if (error > worst) worst = error;
    end
  endtask

  task automatic write_tap(int c, int unsigned word, real value);
    logic [31:0] rdata;
    bit err;
    access(c, word, 1, 32'($rtoi(value * real'(1 << EqTapFracW))), rdata, err);
  endtask

  // block reset, released just after the last slot of a frame, with the schedules restarted
  task automatic start(input bit on = 0, input bit adapt = 0, input int step = 10);
    rst_n = 1'b0;
    active = 0;
    foreach (cfg[c]) begin
      cfg[c] = base_cfg();
      cfg[c].eq_enable = on;
      cfg[c].eq_adapt = adapt;
      cfg[c].eq_step = EqStepW'(step);
      if (composite) begin
        for (int m = 0; m < EqPulseTerms; m++) cfg[c].eq_pulse[m] = composite_pulse[m];
        for (int m = 0; m < EqIsiTerms; m++) cfg[c].eq_isi[m] = composite_isi[m];
      end
    end
    repeat (20) @(negedge clk);
    while (tick % FrameCycles != FrameCycles - 3) @(negedge clk);
    foreach (restart[c]) restart[c] = 1;
    while (tick % FrameCycles != FrameCycles - 1) @(negedge clk);
    foreach (model[c]) begin
      model[c] = new();
      present(c);
      model[c].block_reset();
      outputs_checked[c] = 0;
      strobes_seen[c] = 0;
      change_count[c] = 0;
      saturation_count[c] = 0;
      twin_change_count[c] = 0;
      twin_saturation_count[c] = 0;
      settled_seen[c] = '{0, 0};
      residual_sum[c] = 0.0;
      residual_count[c] = 0;
    end
    rst_n = 1'b1;
    active = 1;
    active_from = tick + 1;
  endtask

  `include "eq_cases.svh"

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("CASE=%s", name)) name = "zero_taps";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    noise_state = 32'h1234_5678 ^ seed;
    for (int c = 0; c < NumChannels; c++) begin
      for (int n = 0; n < DataSymbols; n++) data[c][n] = ($urandom % 2 == 0) ? 1 : -1;
      count[c] = 0;
      mu[c] = '0;
      next_on_time[c] = 1;
      origin[c] = -2.0;
      gen[c] = '0;
      reset_request[c] = 0;
      restart[c] = 0;
      last_strobe[c] = 0;
    end
    run_case(name);
    foreach (model[c])
    $display("channel %0d: %0d strobes, %0d outputs checked, %0d changes, %0d saturations",
             c, strobes_seen[c], outputs_checked[c], model[c].changes, model[c].saturations);
    $display("worst output error %.3f LSB", worst_output);
    u_check.report({"eq_unit_", name});
  end

endmodule
