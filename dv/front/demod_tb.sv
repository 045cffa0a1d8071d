module tb_demod
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
#(
    parameter int NumChannels = 8
) ();

  localparam int Frames = 480;
  localparam int MixerLatency = 8;
  localparam int MfLatency = 7;
  localparam int HoldTokens = 3;
  localparam int ResetFrame = 150;
  localparam longint Watchdog = 20000;
  localparam real TwoPi = 6.283185307179586;
  localparam real SinAmplitude = 131071.0;
  localparam longint OutMax = 131071;
  localparam longint OutMin = -131072;

  // channel roles
  localparam int Quiet = 0;
  localparam int MixerOverdrive = 1;
  localparam int MfOverdrive = 2;
  localparam int Restarted = 3;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker #(.ErrorLimit(20)) u_check (.cycle_i(cycle));

  // seeded generator, shared by both simulators
  int unsigned rng = 32'h2545_F491;

  function automatic longint uniform(input longint low, input longint high);
    return low + longint'({next_rand(rng), next_rand(rng)} % 64'(high - low + 1));
  endfunction

  function automatic longint sat18(input longint value);
    if (value > OutMax) return OutMax;
    if (value < OutMin) return OutMin;
    return value;
  endfunction

  function automatic longint floor_shift(input longint value, input int shift);
    return value >>> shift;
  endfunction

  // $abs is not in every simulator
  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint abs_int(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // design under test
  token_t token;
  chan_cfg_t chan_cfg[NumChannels];
  logic [PhaseW-1:0] tune[NumChannels];
  carrier_corr_t corr[NumChannels];
  mf_token_t mixed;
  mf_token_t filtered;
  logic [NumChannels-1:0] mixer_saturation;
  logic [NumChannels-1:0] mf_saturation;
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) tune[c] = chan_cfg[c].tune;
  end

  cbm_mixer #(
      .NumChannels(NumChannels)
  ) u_mixer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .token_i     (token),
      .tune_i      (tune),
      .corr_i      (corr),
      .token_o     (mixed),
      .saturation_o(mixer_saturation)
  );

  cbm_mf #(
      .NumChannels(NumChannels)
  ) u_mf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .token_i     (mixed),
      .chan_cfg_i  (chan_cfg),
      .ram_req_i   (ram_req),
      .ram_rsp_o   (ram_rsp),
      .token_o     (filtered),
      .saturation_o(mf_saturation)
  );

  // coefficients
  longint coef[NumChannels][MfUnique];

  task automatic write_coef(input int c, input int k, input longint value);
    @(negedge clk);
    ram_req.req = 1'b1;
    ram_req.we = 1'b1;
    ram_req.addr = RamAddrW'(c * 32 + k);
    ram_req.wdata = ApbDataW'(value);
    @(negedge clk);
    ram_req = '0;
    u_check.check(ram_rsp.ack && !ram_rsp.err, $sformatf(
          "coefficient %0d of channel %0d written", k, c));
  endtask

  // mixer model state
  longint unsigned acc[NumChannels];
  int hold[NumChannels];
  int gen[NumChannels];

  typedef struct {
    longint cycle;
    int channel;
    bit data_valid;
    bit channel_reset;
    int gen;
    longint frame;
    longint re;
    longint im;
    longint tolerance;
    bit saturate_must;
    bit saturate_may;
  } mixer_expect_t;

  typedef struct {
    longint cycle;
    longint re;
    longint im;
    bit saturate;
  } mf_expect_t;

  mixer_expect_t mixer_queue[$];
  mf_expect_t mf_queue[$];

  // clipping of a value known only to within a tolerance
  function automatic bit clips_surely(input longint value, input longint tolerance);
    return (value - tolerance > OutMax) || (value + tolerance < OutMin);
  endfunction

  function automatic bit clips_maybe(input longint value, input longint tolerance);
    return (value + tolerance > OutMax) || (value - tolerance < OutMin);
  endfunction

  // one token into the mixer, with the model's expectation
  task automatic predict_mixer(input token_t t);
    mixer_expect_t e;
    int c;
    longint unsigned phase;
    longint unsigned phase_eval;
    longint signed freq;
    longint unsigned corr_phase;
    real theta;
    real cos_value;
    real sin_value;
    real x_re;
    real x_im;
    longint re_unsat;
    longint im_unsat;
    c = int'(t.channel);
    if (t.channel_reset) begin
      acc[c] = 0;
      hold[c] = HoldTokens;
    end
    freq = 0;
    corr_phase = 0;
    if (hold[c] == 0) begin
      freq = longint'(corr[c].freq);
      corr_phase = longint'(corr[c].phase);
    end else begin
      hold[c]--;
    end
    phase = (acc[c] + (corr_phase << 8)) & 64'hFFFF_FFFF;
    phase_eval = ((phase >> 12) << 12) + 2048;
    acc[c] = (acc[c] + longint'(chan_cfg[c].tune) + longint'(freq)) & 64'hFFFF_FFFF;

    theta = TwoPi * real'(phase_eval) / 4294967296.0;
    cos_value = SinAmplitude * $cos(theta);
    sin_value = SinAmplitude * $sin(theta);
    x_re = t.data_valid ? real'(t.sample.re) : 0.0;
    x_im = t.data_valid ? real'(t.sample.im) : 0.0;
    re_unsat = longint'($floor((x_re * cos_value + x_im * sin_value + 4194304.0) / 8388608.0));
    im_unsat = longint'($floor((x_im * cos_value - x_re * sin_value + 4194304.0) / 8388608.0));

    // the table is within 1.5 LSB of the sine, and the rounding may move one step
    e.tolerance = longint'($ceil(1.5 * (abs_real(x_re) + abs_real(x_im)) / 8388608.0)) + 1;
    e.cycle = cycle + MixerLatency;
    e.channel = c;
    e.data_valid = t.data_valid;
    e.channel_reset = t.channel_reset;
    e.gen = int'(t.gen);
    e.frame = longint'(t.frame);
    e.re = sat18(re_unsat);
    e.im = sat18(im_unsat);
    e.saturate_must = t.data_valid &&
        (clips_surely(re_unsat, e.tolerance) || clips_surely(im_unsat, e.tolerance));
    e.saturate_may = t.data_valid &&
        (clips_maybe(re_unsat, e.tolerance) || clips_maybe(im_unsat, e.tolerance));
    mixer_queue.push_back(e);
  endtask

  // matched filter model on the mixer's own output
  longint line_re[NumChannels][MfTaps];
  longint line_im[NumChannels][MfTaps];

  function automatic longint tap(input int c, input int k);
    return (k < MfUnique) ? coef[c][k] : coef[c][MfTaps-1-k];
  endfunction

  task automatic predict_mf(input mf_token_t t);
    mf_expect_t e;
    int c;
    longint sum_re;
    longint sum_im;
    c = int'(t.channel);
    if (t.channel_reset) begin
      for (int k = 0; k < MfTaps; k++) begin
        line_re[c][k] = 0;
        line_im[c][k] = 0;
      end
    end
    for (int k = MfTaps - 1; k > 0; k--) begin
      line_re[c][k] = line_re[c][k-1];
      line_im[c][k] = line_im[c][k-1];
    end
    line_re[c][0] = t.data_valid ? longint'(t.sample.re) : 0;
    line_im[c][0] = t.data_valid ? longint'(t.sample.im) : 0;
    sum_re = 0;
    sum_im = 0;
    for (int k = 0; k < MfTaps; k++) begin
      sum_re += tap(c, k) * line_re[c][k];
      sum_im += tap(c, k) * line_im[c][k];
    end
    sum_re = floor_shift(sum_re + 32768, 16);
    sum_im = floor_shift(sum_im + 32768, 16);
    e.cycle = cycle + MfLatency;
    e.re = t.data_valid ? sat18(sum_re) : 0;
    e.im = t.data_valid ? sat18(sum_im) : 0;
    e.saturate = t.data_valid && (sat18(sum_re) != sum_re || sat18(sum_im) != sum_im);
    mf_queue.push_back(e);
  endtask

  // stimulus per channel and frame
  int mixer_flags_seen[NumChannels];
  int mf_flags_seen[NumChannels];
  int mixer_flags_forced[NumChannels];
  int mf_flags_forced[NumChannels];
  int tokens_checked = 0;
  longint mixer_error_max = 0;

  function automatic token_t make_token(input int c, input longint frame);
    token_t t;
    longint amplitude;
    t = '0;
    t.slot = 1'b1;
    t.channel = channel_t'(c);
    t.frame = frame_t'(frame);
    t.data_valid = (next_rand(rng) % 16) != 0;
    t.channel_reset = (frame == 2) || (c == Restarted && frame == ResetFrame);
    if (t.channel_reset) gen[c]++;
    t.gen = gen_t'(gen[c]);
    amplitude = 64'd1 << 19;
    if (c >= 4) amplitude = 64'd1 << 21;
    if (c == MfOverdrive) begin
      // a steady input that the summing coefficients carry past full scale
      t.sample.re = BinSampleW'(2_000_000);
      t.sample.im = BinSampleW'(-1_000_000);
    end else if (c == MixerOverdrive && frame >= 200 && frame < 400) begin
      t.sample.re = (next_rand(rng) % 2) ? BinSampleW'(8_388_607) : BinSampleW'(-8_388_608);
      t.sample.im = (next_rand(rng) % 2) ? BinSampleW'(8_388_607) : BinSampleW'(-8_388_608);
    end else begin
      t.sample.re = BinSampleW'(uniform(-amplitude, amplitude - 1));
      t.sample.im = BinSampleW'(uniform(-amplitude, amplitude - 1));
    end
    return t;
  endfunction

  // drive a token every second cycle; corrections change between tokens
  bit running = 1'b0;
  longint start_cycle = 0;

  always @(negedge clk) begin
    int c;
    longint frame;
    token = '0;
    if (running) begin
      c = int'(((cycle - start_cycle) % 16) / 2);
      frame = (cycle - start_cycle) / 16;
      if ((cycle - start_cycle) % 2 == 0 && c < NumChannels && frame < Frames) begin
        token = make_token(c, frame);
        predict_mixer(token);
      end
      if ((cycle - start_cycle) % 2 == 1) begin
        for (int k = 0; k < NumChannels; k++) begin
          if (next_rand(rng) % 64 == 0) begin
            corr[k].freq = PhaseW'(uniform(-20000, 20000));
            corr[k].phase = CarrierPhaseW'(next_rand(rng));
          end
        end
      end
    end
  end

  // mixer output against the model, then into the filter model
  always @(posedge clk) begin
    mixer_expect_t e;
    longint got_re;
    longint got_im;
    longint error_re;
    longint error_im;
    if (rst_n && mixed.slot) begin
      if (mixer_queue.size() == 0) begin
        u_check.check(0, "mixer token without a token in");
      end else begin
        e = mixer_queue.pop_front();
        got_re = longint'(mixed.sample.re);
        got_im = longint'(mixed.sample.im);
        error_re = got_re - e.re;
        error_im = got_im - e.im;
        if (abs_int(error_re) > mixer_error_max) mixer_error_max = abs_int(error_re);
        if (abs_int(error_im) > mixer_error_max) mixer_error_max = abs_int(error_im);
        u_check.check(cycle == e.cycle, $sformatf("ch%0d mixer latency", e.channel));
        u_check.check(
            int'(mixed.channel) == e.channel && mixed.data_valid == e.data_valid &&
              mixed.channel_reset == e.channel_reset && int'(mixed.gen) == e.gen &&
              longint'(mixed.frame) == e.frame, $sformatf("ch%0d mixer header", e.channel));
        u_check.check(abs_int(error_re) <= e.tolerance && abs_int(error_im) <= e.tolerance,
                      $sformatf("ch%0d mixer sample %0d %0d, model %0d %0d within %0d", e.channel,
                                got_re, got_im, e.re, e.im, e.tolerance));
        if (!e.data_valid) u_check.check(got_re == 0 && got_im == 0, "mixer sample without data");
        u_check.check(mixer_saturation == (NumChannels'(mixer_saturation[e.channel]) << e.channel),
                      "mixer flag of another channel");
        if (e.saturate_must) begin
          u_check.check(mixer_saturation[e.channel], $sformatf(
                "ch%0d mixer flag missing", e.channel));
          mixer_flags_forced[e.channel]++;
        end
        if (!e.saturate_may) begin
          u_check.check(!mixer_saturation[e.channel], $sformatf(
                "ch%0d mixer flag raised", e.channel));
        end
        // a flag always marks a sample at a rail
        if (mixer_saturation[e.channel]) begin
          mixer_flags_seen[e.channel]++;
          u_check.check(
              got_re == OutMax || got_re == OutMin || got_im == OutMax || got_im == OutMin,
              $sformatf("ch%0d mixer flag off the rails", e.channel));
        end
        tokens_checked++;
      end
      predict_mf(mixed);
    end else if (rst_n) begin
      u_check.check(mixer_saturation == '0, "mixer flag outside a token");
    end
  end

  // filter output, bit-exact
  always @(posedge clk) begin
    mf_expect_t e;
    int c;
    if (rst_n && filtered.slot) begin
      c = int'(filtered.channel);
      if (mf_queue.size() == 0) begin
        u_check.check(0, "filter token without a token in");
      end else begin
        e = mf_queue.pop_front();
        u_check.check(cycle == e.cycle, $sformatf("ch%0d filter latency", c));
        u_check.check(longint'(filtered.sample.re) == e.re && longint'(filtered.sample.im) == e.im,
              $sformatf("ch%0d filter sample %0d %0d, model %0d %0d", c, filtered.sample.re,
                        filtered.sample.im, e.re, e.im));
        u_check.check(mf_saturation == (NumChannels'(e.saturate) << c), $sformatf(
              "ch%0d filter flag %0b, model %0b", c, mf_saturation, e.saturate));
        if (e.saturate) mf_flags_seen[c]++;
      end
    end else if (rst_n) begin
      u_check.check(mf_saturation == '0, "filter flag outside a token");
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (32'(seed) * 32'h9E37_79B9);
    token = '0;
    ram_req = '0;
    for (int c = 0; c < NumChannels; c++) begin
      chan_cfg[c] = '0;
      chan_cfg[c].tune = PhaseW'(next_rand(rng));
      corr[c] = '0;
      acc[c] = 0;
      hold[c] = 0;
      gen[c] = 0;
      mixer_flags_seen[c] = 0;
      mf_flags_seen[c] = 0;
      mixer_flags_forced[c] = 0;
      mf_flags_forced[c] = 0;
      for (int k = 0; k < MfTaps; k++) begin
        line_re[c][k] = 0;
        line_im[c][k] = 0;
      end
    end
    chan_cfg[MfOverdrive].tune = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // coefficients: small on the quiet channel, large on the overdriven filter, random elsewhere
    for (int c = 0; c < NumChannels; c++) begin
      for (int k = 0; k < MfUnique; k++) begin
        if (c == Quiet) coef[c][k] = uniform(-16384, 16383);
        else if (c == MfOverdrive) coef[c][k] = 131071;
        else coef[c][k] = uniform(-131072, 131071);
        write_coef(c, k, coef[c][k]);
      end
    end
    for (int c = 0; c < NumChannels; c++) chan_cfg[c].enable = 1'b1;

    @(negedge clk);
    start_cycle = cycle;
    running = 1'b1;
    while (cycle < start_cycle + longint'(Frames) * 16 + 64 && cycle < Watchdog) @(posedge clk);
    u_check.check(cycle < Watchdog, "cycle watchdog");
    u_check.check(mixer_queue.size() == 0 && mf_queue.size() == 0, "tokens still in flight");
    u_check.check(tokens_checked == Frames * NumChannels, $sformatf(
          "%0d tokens checked", tokens_checked));

    // every flag was seen where the input forces it, and never on the quiet channel
    u_check.check(mixer_flags_forced[MixerOverdrive] > 100, $sformatf(
          "%0d forced mixer saturations", mixer_flags_forced[MixerOverdrive]));
    u_check.check(mf_flags_seen[MfOverdrive] > 100, $sformatf(
          "%0d filter saturations on the overdriven filter", mf_flags_seen[MfOverdrive]));
    u_check.check(mixer_flags_seen[MfOverdrive] == 0,
                  "mixer flag on the overdriven filter's channel");
    u_check.check(mixer_flags_seen[Quiet] == 0 && mf_flags_seen[Quiet] == 0,
                  "flag on the quiet channel");
    $display("mixer error at most %0d LSB, %0d tokens", mixer_error_max, tokens_checked);
    for (int c = 0; c < NumChannels; c++) begin
      $display("ch%0d mixer flags %0d (%0d forced), filter flags %0d", c, mixer_flags_seen[c],
               mixer_flags_forced[c], mf_flags_seen[c]);
    end

    u_check.report("mixer and matched filter");
  end

endmodule
