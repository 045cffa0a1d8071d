module tb_loops;
  import cbm_pkg::*;

  localparam int NumChannels = 8;
  localparam int RunFrames = 24000;
  localparam int ResetChannel = 6;
  localparam int ResetFrame = 8000;
  localparam int IdleChannel = 7;
  localparam int DriftChannel = 3;
  localparam int IsolatedChannel = 0;
  localparam real DriftHzPerS = 2.0e8;
  localparam real DriftPhaseLimitDeg = 1.0;
  localparam int LockLimit = 600;
  localparam int StatStart = 700;
  localparam real PhaseRmsLimitDeg = 10.0;
  localparam real TimingRmsLimit = 0.05;
  localparam real EsN0Db = 6.0;
  localparam int WatchdogCycles = RunFrames * 16 + 1000;
  localparam int TimingLatency = 11;
  localparam int CarrierLatency = 5;
  localparam int CorrLatency = 14;
  localparam real FreqErrorLimitHz = 3000.0;
  localparam real SoftRmsLow = 22.0;
  localparam real SoftRmsHigh = 32.0;
  localparam int TraceSymbols = 1500;
  localparam int FirstSymbols = 250;
  // the mixer reads the corrections this many cycles before its token reaches the loops,
  // and reads them as zero for the reset token and the next two tokens
  localparam int MixerToMf = 14;
  localparam int CorrHoldTokens = 3;

  // onset study: the channel is reset and hears noise alone before each onset
  localparam int StudyTimeout = 2500;
  localparam int StudySettle = 32;
  localparam real QuarterLevel = 0.125;

  logic clk;
  logic rst_n;
  chan_cfg_t cfg[NumChannels];
  mf_token_t mf;
  interp_token_t interp_next;
  interp_token_t interp;
  symbol_token_t symbol;
  carrier_corr_t corr[NumChannels];
  logic [NumChannels-1:0] lock_loss;

  logic [NumChannels-1:0] car_lock;
  logic [NumChannels-1:0] car_lock_other;

  cbm_timing #(
      .NumChannels(NumChannels)
  ) u_timing (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mf_i(mf),
      .car_lock_i(car_lock),
      .interp_next_o(interp_next),
      .interp_o(interp),
      .eq_next_i(interp_next),
      .eq_i(interp),
      .sym_lock_o()
  );

  cbm_carrier #(
      .NumChannels(NumChannels)
  ) u_carrier (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .interp_i(interp),
      .eq_i(interp),
      .eq_state_i('{default: '0}),
      .symbol_o(symbol),
      .corr_o(corr),
      .lock_loss_o(lock_loss),
      .car_lock_o(car_lock)
  );

  // a second pair whose other channels carry different data, for the isolation check
  int isolation_errors;
  int isolation_checked;
  mf_token_t mf_other;
  interp_token_t interp_next_other;
  interp_token_t interp_other;
  symbol_token_t symbol_other;
  carrier_corr_t corr_other[NumChannels];
  logic [NumChannels-1:0] lock_loss_other;

  always_comb begin
    mf_other = mf;
    if (mf.channel != channel_t'(IsolatedChannel)) begin
      mf_other.sample.re = ~mf.sample.im;
      mf_other.sample.im = mf.sample.re;
      mf_other.channel_reset = mf.channel_reset || (mf.slot && mf.frame % 1021 == 5);
    end
  end

  cbm_timing #(
      .NumChannels(NumChannels)
  ) u_timing_other (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mf_i(mf_other),
      .car_lock_i(car_lock_other),
      .interp_next_o(interp_next_other),
      .interp_o(interp_other),
      .eq_next_i(interp_next_other),
      .eq_i(interp_other),
      .sym_lock_o()
  );

  cbm_carrier #(
      .NumChannels(NumChannels)
  ) u_carrier_other (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .interp_i(interp_other),
      .eq_i(interp_other),
      .eq_state_i('{default: '0}),
      .symbol_o(symbol_other),
      .corr_o(corr_other),
      .lock_loss_o(lock_loss_other),
      .car_lock_o(car_lock_other)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      isolation_checked++;
      if ((interp.channel == channel_t'(IsolatedChannel) && interp != interp_other)
          || (symbol.channel == channel_t'(IsolatedChannel) && symbol != symbol_other)
          || corr[IsolatedChannel] != corr_other[IsolatedChannel]
          || lock_loss[IsolatedChannel] != lock_loss_other[IsolatedChannel])
        isolation_errors++;
    end
  end

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  loops_channel model[NumChannels];
  real rates[NumChannels] = '{1.25e6, 1.25e6, 2.5e6, 2.5e6, 5.0e6, 5.0e6, 2.5e6, 2.5e6};
  real ppms[NumChannels] = '{5.0, -5.0, 5.0, -5.0, 5.0, -5.0, 5.0, 0.0};
  real offsets[NumChannels] = '{
      200.0e3,
      -200.0e3,
      -200.0e3,
      200.0e3,
      200.0e3,
      -200.0e3,
      150.0e3,
      0.0
  };
  real alphas[NumChannels] = '{0.35, 0.25, 0.35, 0.25, 0.35, 0.25, 0.35, 0.35};

  // recommended settings per symbol rate
  function automatic logic [GainW-1:0] gain_word(int shift, int mant);
    return GainW'((shift << 11) | mant);
  endfunction

  function automatic chan_cfg_t channel_cfg(real rate, bit enable);
    chan_cfg_t c;
    int step;
    c = '0;
    c.enable = enable;
    c.interval = IntervalW'($rtoi($floor(1.0e9 / 3.0 / 16.0 / rate / 2.0 * 1048576.0 + 0.5)));
    step = (rate < 2.0e6) ? 1 : (rate < 4.0e6) ? 0 : -1;
    c.tr_kp = gain_word(13 + step, 1137);
    c.tr_ki = gain_word(4 + step, 1964);
    c.cr_kp = gain_word(12, 1158);
    c.cr_ki = gain_word((step > 0) ? 11 : 12, 1896);
    c.cr_kf = gain_word((step > 0) ? 13 : 14, 1669);
    c.cr_k3 = '0;
    c.fll_enable = 1'b1;
    c.third_enable = 1'b0;
    c.sym_lock_on = 16'd2048;
    c.sym_lock_off = 16'd1024;
    c.car_lock_on = 16'd2048;
    c.car_lock_off = 16'd1024;
    return c;
  endfunction

  // per-channel measurements
  int start_frame[NumChannels];
  int symbol_count[NumChannels];
  int lock_symbol[NumChannels];
  int loss_count[NumChannels];
  int loss_pulses[NumChannels];
  bit locked[NumChannels];
  int strobe_count[NumChannels];
  real phase_sum_sq[NumChannels];
  real timing_sum_sq[NumChannels];
  real timing_sum[NumChannels];
  real phase_sum[NumChannels];
  real freq_sum[NumChannels];
  int stat_count[NumChannels];
  int spacing_errors[NumChannels];
  real last_position[NumChannels];
  gen_t gen[NumChannels];
  bit reset_pending[NumChannels];
  carrier_corr_t corr_used[NumChannels];
  carrier_corr_t corr_used_last[NumChannels];
  carrier_corr_t corr_history[32][NumChannels];
  int hold_tokens[NumChannels];
  real sent_re[NumChannels][$];
  real sent_im[NumChannels][$];
  int sent_frame[NumChannels][$];
  mf_token_t mf_history[32];
  interp_token_t interp_history[32];
  longint soft_level[NumChannels];
  bit soft_warm[NumChannels];
  real soft_sum_sq[NumChannels];
  int soft_count[NumChannels];
  int soft_checked;
  int agree_first[NumChannels];
  int differ_first[NumChannels];
  int agree_late[NumChannels];
  int differ_late[NumChannels];
  int soft_errors;
  int latency_errors;
  int reset_pulses;
  int interp_errors;
  int dump_fd;
  int trace_fd;
  int interp_checked;
  int idle_strobes;
  int passed;
  int failed;
  int cycle;

  // onset study
  bit study;
  int study_onsets;
  int study_started;
  int study_done;
  int study_trace;
  real study_rate;
  real study_offset_low;
  real study_offset_high;
  real study_lead_low;
  real study_lead_high;
  longint unsigned study_rng;
  int onset_id[NumChannels];
  int onset_strobe[NumChannels];
  int pass_strobe[NumChannels];
  int car_strobe[NumChannels];
  int releases[NumChannels];
  int drops[NumChannels];
  int quadrature[NumChannels];
  bit study_restart[NumChannels];
  bit study_idle[NumChannels];
  int reset_cycle[NumChannels];
  int study_locked;
  int study_late;
  int study_stalled;
  real study_lock_sum;
  real study_lock_sum_sq;
  int study_lock_max;
  int study_car_count;
  real study_car_sum;
  real study_car_sum_sq;
  int study_car_max;
  real trace_timing[NumChannels];
  real trace_phase[NumChannels];
  int trace_ep[NumChannels];
  int trace_ef[NumChannels];
  int trace_level[NumChannels];
  int watchdog_cycles;

  // cubic lagrange through the four samples around the interpolant
  function automatic real lagrange(real xm1, real x0, real x1, real x2, real mu);
    return -mu * (mu - 1.0) * (mu - 2.0) / 6.0 * xm1 + (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0 * x0
        - (mu + 1.0) * mu * (mu - 2.0) / 2.0 * x1 + (mu + 1.0) * mu * (mu - 1.0) / 6.0 * x2;
  endfunction

  function automatic longint saturate(longint v, int width);
    longint top;
    top = (64'sd1 <<< (width - 1)) - 1;
    if (v > top) return top;
    if (v < -top - 1) return -top - 1;
    return v;
  endfunction

  // soft symbol and power of one on-time interpolant under the level rule
  task automatic expected_symbol(int c, longint re, longint im, output longint expected_soft,
                                 output longint expected_power);
    longint level;
    longint amp;
    longint scaled_re;
    longint scaled_im;
    int exponent;
    int index;
    amp = 0;
    exponent = 0;
    if (soft_warm[c]) begin
      level = soft_level[c] >>> 6;
      while (level > 1) begin
        level = level >>> 1;
        exponent++;
      end
      index = int'((soft_level[c] >>> (exponent + 2)) & 15);
      amp = longint'(448.0 / $sqrt((1.0 + exponent % 2) * (1.0 + (index + 0.5) / 16.0)));
    end
    scaled_re = saturate((re * amp) >>> (exponent / 2), 16);
    scaled_im = saturate((im * amp) >>> (exponent / 2), 16);
    expected_soft = saturate((scaled_re + 8) >>> 4, 12);
    expected_power = (scaled_re * scaled_re + scaled_im * scaled_im + 128) >>> 8;
    if (soft_warm[c]) soft_level[c] = soft_level[c] + re * re + im * im - (soft_level[c] >>> 6);
    else soft_level[c] = (re * re + im * im) <<< 6;
    soft_warm[c] = 1;
  endtask

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endtask

  function automatic real study_uniform();
    study_rng ^= study_rng >> 12;
    study_rng ^= study_rng << 25;
    study_rng ^= study_rng >> 27;
    return (real'((study_rng * 64'h2545_F491_4F6C_DD1D) >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // next onset of a study channel: a new offset and a noise lead drawn at random
  function automatic void study_draw(int c);
    real magnitude;
    magnitude = study_offset_low + (study_offset_high - study_offset_low) * study_uniform();
    model[c].offset_hz = (study_uniform() < 0.5) ? -magnitude : magnitude;
    model[c].lead_symbols = study_lead_low + (study_lead_high - study_lead_low) * study_uniform();
    model[c].ppm = (study_uniform() < 0.5) ? -5.0 : 5.0;
    model[c].samples_per_symbol = model[c].nominal_sps / (1.0 + model[c].ppm * 1.0e-6);
    onset_id[c] = study_started;
    study_started++;
    onset_strobe[c] = -1;
    pass_strobe[c] = -1;
    car_strobe[c] = -1;
    releases[c] = 0;
    drops[c] = 0;
    quadrature[c] = 0;
  endfunction

  // clear a channel's measurements at its reset
  function automatic void clear_channel(int c, int frame);
    sent_re[c].delete();
    sent_im[c].delete();
    sent_frame[c].delete();
    for (int k = 3; k > 0; k--) begin
      sent_re[c].push_back(0.0);
      sent_im[c].push_back(0.0);
      sent_frame[c].push_back(frame - k);
    end
    model[c].restart();
    start_frame[c] = frame;
    symbol_count[c] = 0;
    locked[c] = 0;
    lock_symbol[c] = -1;
    stat_count[c] = 0;
    phase_sum_sq[c] = 0.0;
    timing_sum_sq[c] = 0.0;
    timing_sum[c] = 0.0;
    freq_sum[c] = 0.0;
    last_position[c] = -1.0;
    agree_first[c] = 0;
    differ_first[c] = 0;
    agree_late[c] = 0;
    differ_late[c] = 0;
  endfunction

  // record of one onset, and the next onset or the channel's end
  function automatic void study_finish(int c);
    int lock_after;
    int car_after;
    lock_after = locked[c] ? lock_symbol[c] - onset_strobe[c] : -1;
    // from the pass, or from the onset when a false pass came ahead of it
    car_after = (car_strobe[c] < 0 || pass_strobe[c] < 0) ? -1
        : car_strobe[c] - ((pass_strobe[c] > onset_strobe[c]) ? pass_strobe[c] : onset_strobe[c]);
    $display("onset %0d channel %0d offset %0.0f Hz lead %0.1f: pass %0d, carrier lock %0d after pass, lock %0d after onset, releases %0d, drops %0d, quadrature %0d",
             onset_id[c], c, model[c].offset_hz, model[c].lead_symbols,
             (pass_strobe[c] >= 0) ? pass_strobe[c] - onset_strobe[c] : -1, car_after,
             lock_after, releases[c], drops[c], quadrature[c]);
    if (locked[c]) begin
      study_locked++;
      study_lock_sum += real'(lock_after);
      study_lock_sum_sq += real'(lock_after) * real'(lock_after);
      if (lock_after > study_lock_max) study_lock_max = lock_after;
    end
    if (!locked[c] || lock_after > LockLimit) study_late++;
    if (car_after >= 0) begin
      study_car_count++;
      study_car_sum += real'(car_after);
      study_car_sum_sq += real'(car_after) * real'(car_after);
      if (car_after > study_car_max) study_car_max = car_after;
    end
    if (car_after < 0 || car_after > LockLimit) study_stalled++;
    study_done++;
    if (study_started < study_onsets) study_restart[c] = 1'b1;
    else study_idle[c] = 1'b1;
  endfunction

  // token source, one slot per channel every 16 cycles
  always @(posedge clk) begin
    int  frame;
    int  slot_index;
    real out_re;
    real out_im;
    if (rst_n) begin
      frame = cycle / 16;
      slot_index = (cycle % 16) / 2;
      mf <= '0;
      if (cycle % 2 == 0) begin
        mf.slot <= 1'b1;
        mf.channel <= channel_t'(slot_index);
        mf.frame <= frame_t'(frame);
        mf.gen <= gen[slot_index];
        if ((!study && slot_index == ResetChannel && frame == ResetFrame)
            || study_restart[slot_index]) begin
          gen[slot_index] = gen[slot_index] + 1'b1;
          reset_pending[slot_index] = 1'b1;
          if (study) study_draw(slot_index);
          else model[slot_index].offset_hz = -180.0e3;
          study_restart[slot_index] = 1'b0;
          clear_channel(slot_index, frame);
          mf.gen <= gen[slot_index];
        end
        mf.channel_reset <= reset_pending[slot_index];
        if (reset_pending[slot_index]) begin
          hold_tokens[slot_index] = CorrHoldTokens;
          reset_cycle[slot_index] = cycle;
        end
        reset_pending[slot_index] = 1'b0;
        if (study ? !study_idle[slot_index] : slot_index != IdleChannel) begin
          if (hold_tokens[slot_index] > 0) begin
            corr_used[slot_index] = '0;
            hold_tokens[slot_index]--;
          end else begin
            corr_used[slot_index] = corr_history[(cycle-MixerToMf+1)%32][slot_index];
          end
          model[slot_index].next_sample(corr_used[slot_index].freq, corr_used[slot_index].phase,
                                        out_re, out_im);
          mf.data_valid <= 1'b1;
          mf.sample.re  <= loops_channel::quantize(out_re);
          mf.sample.im  <= loops_channel::quantize(out_im);
          sent_re[slot_index].push_back(real'(loops_channel::quantize(out_re)));
          sent_im[slot_index].push_back(real'(loops_channel::quantize(out_im)));
          sent_frame[slot_index].push_back(frame);
          if (sent_re[slot_index].size() > 8) begin
            void'(sent_re[slot_index].pop_front());
            void'(sent_im[slot_index].pop_front());
            void'(sent_frame[slot_index].pop_front());
          end
        end
      end else begin
        mf.slot <= 1'b0;
        mf.channel <= channel_t'(slot_index);
      end
      cycle <= cycle + 1;
    end
  end

  // fixed latencies of both units and of the correction registers
  always @(posedge clk) begin
    interp_token_t source;
    mf_token_t token;
    if (rst_n && cycle > 64) begin
      token = mf_history[(cycle-TimingLatency)%32];
      if (interp.slot != token.slot || (token.slot && (interp.channel != token.channel
          || interp.gen != token.gen || interp.position.frame != token.frame - 2)))
        latency_errors++;
      source = interp_history[(cycle-CarrierLatency)%32];
      if (symbol.slot != source.slot || symbol.channel != source.channel
          || symbol.strobe != (source.strobe && source.on_time)
          || symbol.position != source.position)
        latency_errors++;
      for (int c = 0; c < NumChannels; c++) begin
        if (corr[c] != corr_used_last[c]) begin
          source = interp_history[(cycle-CorrLatency)%32];
          if (!(source.slot && int'(source.channel) == c
                && ((source.strobe && source.on_time) || source.channel_reset)))
            latency_errors++;
        end
      end
      if (!study && cycle >= ResetFrame * 16 && cycle < ResetFrame * 16 + 64
          && lock_loss[ResetChannel])
        reset_pulses++;
      for (int c = 0; c < NumChannels; c++) begin
        if (study && lock_loss[c] && cycle >= reset_cycle[c] && cycle < reset_cycle[c] + 64)
          reset_pulses++;
      end
    end
    if (rst_n && cycle > CarrierLatency) begin
      source = interp_history[(cycle-CarrierLatency)%32];
      if (source.slot && int'(source.channel) < NumChannels) begin
        int c;
        longint expected_soft;
        longint expected_power;
        c = int'(source.channel);
        if (source.channel_reset) begin
          soft_level[c] = 0;
          soft_warm[c] = 0;
        end
        if (source.strobe && source.on_time) begin
          expected_symbol(c, longint'(source.sample.re), longint'(source.sample.im),
                          expected_soft, expected_power);
          soft_checked++;
          if (longint'(symbol.soft_symbol) != expected_soft || longint'(symbol.power) != expected_power) begin
            if (soft_errors < 5)
              $display("channel %0d soft symbol %0d power %0d, expected %0d and %0d", c,
                       symbol.soft_symbol, symbol.power, expected_soft, expected_power);
            soft_errors++;
          end
          if (locked[c]) begin
            soft_sum_sq[c] += real'(expected_soft) * real'(expected_soft);
            soft_count[c]++;
          end
        end else if (symbol.soft_symbol != '0 || symbol.power != '0) begin
          soft_errors++;
        end
      end
    end
    if (rst_n) begin
      mf_history[cycle%32] = mf;
      interp_history[cycle%32] = interp;
      corr_used_last = corr;
      corr_history[cycle%32] = corr;
    end
  end

  // timing and phase error of every on-time interpolant
  always @(posedge clk) begin
    int  c;
    real position;
    real symbol_phase;
    real timing_error;
    real phase_error;
    longint symbol_index;
    bit agree;
    if (rst_n && interp.slot) begin
      c = int'(interp.channel);
      if (c == IdleChannel && interp.strobe && !study) idle_strobes++;
      if (interp.strobe) strobe_count[c]++;
      if (interp.strobe && interp.gen == gen[c]) begin
        int  base;
        real mu;
        real expect_re;
        real expect_im;
        base = -1;
        for (int k = 1; k + 2 < sent_frame[c].size(); k++) begin
          if (sent_frame[c][k] == int'(interp.position.frame)) base = k;
        end
        if (base >= 0) begin
          mu = real'(interp.position.frac) / 1048576.0;
          expect_re = lagrange(sent_re[c][base-1], sent_re[c][base], sent_re[c][base+1],
                               sent_re[c][base+2], mu);
          expect_im = lagrange(sent_im[c][base-1], sent_im[c][base], sent_im[c][base+1],
                               sent_im[c][base+2], mu);
          if (expect_re > 131071.0) expect_re = 131071.0;
          if (expect_re < -131072.0) expect_re = -131072.0;
          if (expect_im > 131071.0) expect_im = 131071.0;
          if (expect_im < -131072.0) expect_im = -131072.0;
          interp_checked++;
          if (dump_fd != 0)
            $fwrite(
                dump_fd,
                "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                interp.position.frac,
                $rtoi(
                    sent_re[c][base-1]
                ),
                $rtoi(
                    sent_re[c][base]
                ),
                $rtoi(
                    sent_re[c][base+1]
                ),
                $rtoi(
                    sent_re[c][base+2]
                ),
                $rtoi(
                    sent_im[c][base-1]
                ),
                $rtoi(
                    sent_im[c][base]
                ),
                $rtoi(
                    sent_im[c][base+1]
                ),
                $rtoi(
                    sent_im[c][base+2]
                ),
                interp.sample.re,
                interp.sample.im
            );
          if (loops_channel::magnitude(
                  expect_re - real'(interp.sample.re)
              ) > 2.0 || loops_channel::magnitude(
                  expect_im - real'(interp.sample.im)
              ) > 2.0) begin
            interp_errors++;
            if (interp_errors < 10)
              $display(
                  "interpolant mismatch channel %0d frame %0d mu %f: %0d %0d expected %f %f",
                  c,
                  interp.position.frame,
                  mu,
                  interp.sample.re,
                  interp.sample.im,
                  expect_re,
                  expect_im
              );
          end
        end
      end
      if (interp.strobe && interp.on_time && interp.gen == gen[c]) begin
        position = real'(int'(interp.position.frame) - start_frame[c])
            + real'(interp.position.frac) / 1048576.0;
        symbol_phase = model[c].symbol_phase(position);
        timing_error = symbol_phase - $floor(symbol_phase + 0.5);
        phase_error = model[c].residual_phase(position);
        trace_timing[c] = timing_error;
        trace_phase[c] = phase_error;
        if (trace_fd != 0 && !study && symbol_count[c] < TraceSymbols)
          $fdisplay(trace_fd, "%0d %0d %0d %0d %0.5f %0.5f %0.1f %0d", c, symbol_count[c],
                    interp.sym_lock, u_carrier.u_lock.car_lock_q[c], timing_error, phase_error,
                    real'(corr[c].freq) / 4294967296.0 * loops_channel::SampleRate
                    - model[c].frequency_now(), u_carrier.u_lock.lock_avg_q[c] >>> 6);
        symbol_index = longint'($floor(symbol_phase + 0.5));
        if (locked[c] && symbol_index >= 0) begin
          agree = (interp.sample.re >= 0) == (model[c].symbol(int'(symbol_index)) > 0);
          if (symbol_count[c] < lock_symbol[c] + FirstSymbols) begin
            if (agree) agree_first[c]++;
            else differ_first[c]++;
          end
          if (symbol_count[c] >= StatStart) begin
            if (agree) agree_late[c]++;
            else differ_late[c]++;
          end
        end
        if (symbol_count[c] >= StatStart) begin
          phase_sum_sq[c] += phase_error * phase_error;
          phase_sum[c] += phase_error;
          timing_sum_sq[c] += timing_error * timing_error;
          timing_sum[c] += timing_error;
          freq_sum[c] += real'(corr[c].freq) / 4294967296.0 * loops_channel::SampleRate
              - model[c].frequency_now();
          stat_count[c]++;
          if (last_position[c] >= 0.0) begin
            if (loops_channel::magnitude(
                    position - last_position[c] - model[c].samples_per_symbol
                ) > 0.2 * model[c].samples_per_symbol)
              spacing_errors[c]++;
          end
        end
        last_position[c] = position;
      end
    end
  end

  // lock state and lock-loss pulses
  always @(posedge clk) begin
    int c;
    if (rst_n) begin
      for (int k = 0; k < NumChannels; k++) begin
        if (lock_loss[k] && locked[k]) loss_pulses[k]++;
      end
      if (symbol.slot && symbol.gen == gen[int'(symbol.channel)]) begin
        c = int'(symbol.channel);
        if (symbol.strobe) symbol_count[c]++;
        if (study && !study_idle[c] && symbol.strobe) begin
          real position;
          position = real'(int'(symbol.position.frame) - start_frame[c])
              + real'(symbol.position.frac) / 1048576.0;
          if (onset_strobe[c] < 0 && model[c].symbol_phase(position) >= 0.0)
            onset_strobe[c] = symbol_count[c];
          if (onset_strobe[c] >= 0 && car_strobe[c] < 0 && symbol.car_lock)
            car_strobe[c] = symbol_count[c];
        end
        if (symbol.car_lock && symbol.sym_lock) begin
          if (!locked[c]) begin
            locked[c] = 1;
            lock_symbol[c] = symbol_count[c];
          end
        end else if (locked[c] && !symbol.channel_reset) begin
          loss_count[c]++;
        end
        if (study && !study_idle[c] && !study_restart[c] && symbol.strobe && onset_strobe[c] >= 0
            && ((locked[c] && symbol_count[c] >= lock_symbol[c] + StudySettle)
                || symbol_count[c] >= onset_strobe[c] + StudyTimeout))
          study_finish(c);
      end
    end
  end

  // releases and drops of the study channels, and the trace of one onset's loop
  always @(posedge clk) begin
    int c;
    if (rst_n && study) begin
      if (u_carrier.u_lock.c8_update_q && u_carrier.u_lock.active_c[8]) begin
        c = int'(u_carrier.u_lock.index_c[8]);
        // a pass may come on the first symbol's precursor, ahead of the onset
        if (!study_idle[c] && pass_strobe[c] < 0 && u_carrier.u_lock.c8_release_q
            && !u_carrier.u_lock.c8_retry_q)
          pass_strobe[c] = symbol_count[c];
        if (onset_strobe[c] >= 0 && !study_idle[c]) begin
          if (u_carrier.u_lock.c8_release_q) releases[c]++;
          if (u_carrier.u_lock.c8_drop_q) drops[c]++;
          if (pass_strobe[c] >= 0 && car_strobe[c] < 0
              && real'(u_carrier.u_lock.c8_lock_level) < -QuarterLevel * 4096.0)
            quadrature[c]++;
        end
      end
      if (trace_fd != 0) begin
        if (u_carrier.u_loop.c7_update_q) begin
          c = int'(u_carrier.u_loop.index_c[7]);
          trace_ep[c] = int'(u_carrier.u_loop.c7_phase_error_q);
        end
        if (u_carrier.u_loop.c8_update_q) begin
          c = int'(u_carrier.u_loop.index_c[8]);
          trace_ef[c] = int'(u_carrier.u_loop.c8_freq_error_q);
          trace_level[c] = int'(u_carrier.u_loop.c8_lock_level);
        end
        if (u_carrier.u_loop.c10_update_q) begin
          c = int'(u_carrier.u_loop.index_c[10]);
          if (onset_id[c] == study_trace && !study_idle[c])
            $fdisplay(trace_fd,
                      "%0d %0d %0.2f %0.2f %0.2f %0.4f %0.4f %0.4f %0d %0.1f %0.1f %0.2f %0d %0d %0d %0d %0.3f",
                      c, symbol_count[c] - onset_strobe[c],
                      (real'(u_carrier.u_loop.freq_q[c]) / 281474976710656.0
                       * loops_channel::SampleRate - model[c].frequency_now()) / 1000.0,
                      trace_phase[c] * 180.0 / loops_channel::Pi,
                      real'($signed(u_carrier.u_loop.phase_q[c])) / 1099511627776.0 * 360.0,
                      real'(trace_ep[c]) / 4096.0, real'(trace_ef[c]) / 4096.0,
                      real'(trace_level[c]) / 4096.0, real'(trace_level[c]) / 4096.0 > QuarterLevel,
                      real'(u_carrier.u_loop.c10_fll_q) / 281474976710656.0
                      * loops_channel::SampleRate,
                      real'(u_carrier.u_loop.c10_integ_q) / 281474976710656.0
                      * loops_channel::SampleRate,
                      real'($signed(u_carrier.u_loop.c10_prop_q)) / 1099511627776.0 * 360.0,
                      u_carrier.u_lock.car_lock_q[c], u_carrier.u_lock.present_q[c],
                      u_carrier.u_lock.trial_q[c], u_carrier.u_lock.miss_q[c], trace_timing[c]);
        end
      end
    end
  end

  initial begin
    real esn0;
    int model_seed;
    string dump_name;
    real level;
    real gain_rate;
    if (!$value$plusargs("model_seed=%d", model_seed)) model_seed = 0;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = EsN0Db;
    if ($value$plusargs("level=%f", level)) loops_channel::output_scale = level;
    study = $value$plusargs("onsets=%d", study_onsets);
    if (study) begin
      if (!$value$plusargs("onset_rate=%f", study_rate)) study_rate = 5.0e6;
      if (!$value$plusargs("offset_low=%f", study_offset_low)) study_offset_low = 150.0e3;
      if (!$value$plusargs("offset_high=%f", study_offset_high)) study_offset_high = 200.0e3;
      if (!$value$plusargs("lead_low=%f", study_lead_low)) study_lead_low = 250.0;
      if (!$value$plusargs("lead_high=%f", study_lead_high)) study_lead_high = 550.0;
      if (!$value$plusargs("onset_trace=%d", study_trace)) study_trace = -1;
      study_rng = longint'(model_seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h0F0F_1357_2468_ACE1;
      for (int c = 0; c < NumChannels; c++) rates[c] = study_rate;
    end
    for (int c = 0; c < NumChannels; c++) begin
      model[c] =
          new(rates[c], ppms[c], offsets[c], alphas[c], esn0, longint'(c + 1 + 16 * model_seed));
      cfg[c] = channel_cfg(rates[c], study || c != IdleChannel);
      if (study || ($value$plusargs("gain_rate=%f", gain_rate) && gain_rate == rates[c])) begin
        int unsigned word;
        if ($value$plusargs("cr_kp=%h", word)) cfg[c].cr_kp = GainW'(word);
        if ($value$plusargs("cr_ki=%h", word)) cfg[c].cr_ki = GainW'(word);
        if ($value$plusargs("cr_kf=%h", word)) cfg[c].cr_kf = GainW'(word);
      end
      onset_id[c] = -1;
      if (study) begin
        study_idle[c] = study_started >= study_onsets;
        if (!study_idle[c]) begin
          study_draw(c);
          model[c].restart();
        end
      end
      if (c == DriftChannel && !study) begin
        model[c].drift_hz_per_s = DriftHzPerS;
        cfg[c].third_enable = !$test$plusargs("no_third");
        cfg[c].cr_k3 = gain_word(4, 1517);
      end
      start_frame[c] = 0;
      lock_symbol[c] = -1;
      last_position[c] = -1.0;
      gen[c] = '0;
      reset_pending[c] = 1'b1;
      corr_used[c] = '0;
      corr_used_last[c] = '0;
    end
    passed = 0;
    failed = 0;
    interp_errors = 0;
    soft_checked = 0;
    soft_errors = 0;
    dump_fd = 0;
    trace_fd = 0;
    if ($value$plusargs("trace=%s", dump_name)) begin
      trace_fd = $fopen(dump_name, "w");
      if (trace_fd == 0) $fatal(1, "cannot open %s", dump_name);
    end
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_fd = $fopen(dump_name, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_name);
    end
    latency_errors = 0;
    isolation_errors = 0;
    isolation_checked = 0;
    reset_pulses = 0;
    interp_checked = 0;
    idle_strobes = 0;

    cycle = 0;
    mf = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (study) begin
      wait (study_done >= study_onsets);
      repeat (40) @(posedge clk);
      study_summary();
    end else begin
      wait (cycle >= RunFrames * 16);
      repeat (40) @(posedge clk);
    end

    for (int c = 0; c < NumChannels && !study; c++) begin
      real phase_rms;
      real timing_rms;
      real freq_error;
      real phase_mean;
      real timing_mean;
      real soft_rms;
      if (c == IdleChannel) begin
        check(idle_strobes == 0 && strobe_count[c] == 0, "idle channel produced strobes");
        continue;
      end
      phase_rms = (stat_count[c] > 0) ?
          $sqrt(phase_sum_sq[c] / stat_count[c]) * 180.0 / 3.14159265 : 180.0;
      timing_rms = (stat_count[c] > 0) ? $sqrt(timing_sum_sq[c] / stat_count[c]) : 1.0;
      freq_error = (stat_count[c] > 0) ? freq_sum[c] / stat_count[c] : 1.0e6;
      timing_mean = (stat_count[c] > 0) ? timing_sum[c] / stat_count[c] : 1.0;
      phase_mean = (stat_count[c] > 0) ? phase_sum[c] / stat_count[c] * 180.0 / 3.14159265 : 180.0;
      $display(
          "channel %0d rate %0.2f MBd offset %0.0f Hz: frequency error %0.0f Hz, mean phase error %0.2f deg, lock at symbol %0d, %0d symbols measured, phase rms %0.2f deg, timing rms %0.4f symbol, timing mean %0.5f symbol, losses %0d, lock-loss pulses %0d, spacing errors %0d",
          c, rates[c] / 1.0e6, model[c].offset_hz, freq_error, phase_mean, lock_symbol[c],
          stat_count[c], phase_rms, timing_rms, timing_mean, loss_count[c], loss_pulses[c], spacing_errors[c]);
      check(locked[c] && lock_symbol[c] <= LockLimit, $sformatf(
            "channel %0d not locked within %0d symbols", c, LockLimit));
      check(stat_count[c] >= 300, $sformatf("channel %0d too few measured symbols", c));
      check(phase_rms < PhaseRmsLimitDeg, $sformatf("channel %0d phase rms %0.2f deg", c, phase_rms
            ));
      check(timing_rms < TimingRmsLimit, $sformatf("channel %0d timing rms %0.4f", c, timing_rms));
      check(loss_count[c] == 0 && loss_pulses[c] == 0, $sformatf(
            "channel %0d lost lock after acquiring it", c));
      check(spacing_errors[c] == 0, $sformatf("channel %0d strobe spacing errors", c));
      soft_rms = (soft_count[c] > 0) ? $sqrt(soft_sum_sq[c] / soft_count[c]) : 0.0;
      $display("channel %0d soft symbol rms %0.2f over %0d locked symbols", c, soft_rms,
               soft_count[c]);
      check(soft_rms > SoftRmsLow && soft_rms < SoftRmsHigh, $sformatf(
            "channel %0d soft symbol rms %0.2f", c, soft_rms));
      // the carrier phase is ambiguous by pi, so the smaller count is the error count
      $display("channel %0d decision errors %0d of the first %0d symbols after lock, %0d of %0d from symbol %0d",
               c, (agree_first[c] < differ_first[c]) ? agree_first[c] : differ_first[c],
               agree_first[c] + differ_first[c],
               (agree_late[c] < differ_late[c]) ? agree_late[c] : differ_late[c],
               agree_late[c] + differ_late[c], StatStart);
      if (c == DriftChannel)
        check(loops_channel::magnitude(phase_mean) < DriftPhaseLimitDeg, $sformatf(
              "channel %0d mean phase error %0.2f deg under drift", c, phase_mean));
      check(loops_channel::magnitude(freq_error) < FreqErrorLimitHz, $sformatf(
            "channel %0d mean frequency correction off by %0.0f Hz", c, freq_error));
    end
    $display("interpolants checked %0d, mismatches %0d", interp_checked, interp_errors);
    check(latency_errors == 0, $sformatf("%0d latency mismatches", latency_errors));
    check(isolation_checked > 0 && isolation_errors == 0, $sformatf(
          "%0d cycles where channel %0d depends on the other channels",
          isolation_errors,
          IsolatedChannel
          ));
    check(reset_pulses == 0, "lock loss reported for a channel reset");
    $display("soft symbols checked %0d, mismatches %0d", soft_checked, soft_errors);
    check(soft_checked > 10000 && soft_errors == 0, "soft symbol or power mismatches");
    check(interp_checked > 10000 && interp_errors == 0, "interpolant mismatches");
    if (study)
      check(study_late == 0, $sformatf("%0d of %0d onsets not locked within %0d symbols",
                                       study_late, study_done, LockLimit));
    if (dump_fd != 0) $fclose(dump_fd);
    if (trace_fd != 0) $fclose(trace_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "loop acquisition test failed");
    $finish;
  end

  // mean, spread and latest lock over the study's onsets
  task automatic study_summary();
    real lock_mean;
    real car_mean;
    lock_mean = (study_locked > 0) ? study_lock_sum / study_locked : 0.0;
    car_mean = (study_car_count > 0) ? study_car_sum / study_car_count : 0.0;
    $display("onsets %0d at %0.2f MBd: %0d locked, lock after onset mean %0.1f sd %0.1f latest %0d symbols",
             study_done, study_rate / 1.0e6, study_locked, lock_mean,
             $sqrt(study_lock_sum_sq / ((study_locked > 0) ? study_locked : 1) - lock_mean * lock_mean),
             study_lock_max);
    $display("carrier lock after pass mean %0.1f sd %0.1f latest %0d strobes, %0d later than %0d or never",
             car_mean,
             $sqrt(study_car_sum_sq / ((study_car_count > 0) ? study_car_count : 1) - car_mean * car_mean),
             study_car_max, study_stalled, LockLimit);
    $display("%0d onsets not locked within %0d symbols of onset", study_late, LockLimit);
  endtask

  initial begin
    int unsigned frames_per_onset;
    wait (rst_n);
    watchdog_cycles = WatchdogCycles;
    if (study) begin
      frames_per_onset = $rtoi((study_lead_high + StudyTimeout + 2 * StudySettle)
                               * loops_channel::SampleRate / study_rate) + 1;
      watchdog_cycles = (study_onsets / NumChannels + 2) * frames_per_onset * 16 + 1000;
    end
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
