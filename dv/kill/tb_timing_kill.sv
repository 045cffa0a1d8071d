module tb_timing_kill
  import cbm_pkg::*;
();

  localparam int NumChannels = 2;
  localparam int Slots = 8;
  localparam longint Interval = 64'h42AAAB;
  localparam int IdleOnTime = 17;
  localparam longint Watchdog = 400000;
  localparam longint CorrMax = (longint'(1) << 40) - 1;
  localparam longint CorrMin = -(longint'(1) << 40);
  localparam longint IntegLimit = longint'(1) << 28;
  localparam longint CorrValues[5] = '{CorrMin, CorrMax, -IntegLimit, IntegLimit, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  // the clock stays here, because the stimulus draws from the process random streams, which
  // are numbered in the order of the processes in this module
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cbm_tb_checker #(.ErrorLimit(20)) u_check (.cycle_i(cycle));

  chan_cfg_t cfg[NumChannels];
  mf_token_t mf;
  interp_token_t interp_next;
  interp_token_t interp;

  cbm_timing #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mf_i(mf),
      .car_lock_i('0),
      .interp_next_o(interp_next),
      .interp_o(interp),
      .eq_next_i(interp_next),
      .eq_i(interp),
      .sym_lock_o()
  );

  // per channel, from its latest reset token at the output
  bit seen_reset[NumChannels];
  bit next_on_time[NumChannels];
  int on_time_count[NumChannels];
  bit have_last[NumChannels];
  longint last_position[NumChannels];
  int strobes_checked = 0;
  int resets_seen = 0;

  // clamp run: full-scale gains, so every correction sits at a limit of corr or integ;
  // integral run: no proportional gain and an integral gain that reaches the integrator's
  // limit from an error of one LSB, with shift 14 on one channel and 16 on the other
  bit clamp_run = 1'b0;
  bit integ_run = 1'b0;
  longint intervals[NumChannels];
  int at_upper[NumChannels];
  int at_lower[NumChannels];
  int at_step_floor[NumChannels];

  function automatic longint step_of(int c, longint corr);
    longint step;
    step = intervals[c] + (corr >>> 20);
    if (step < (longint'(1) << 20)) step = longint'(1) << 20;
    if (step > 17 * (longint'(1) << 20)) step = 17 * (longint'(1) << 20);
    return step;
  endfunction

  task automatic check_clamped_step(input int c, input longint step);
    bit known;
    known = 1'b0;
    foreach (CorrValues[i]) begin
      if (!integ_run || (CorrValues[i] != CorrMin && CorrValues[i] != CorrMax))
        known |= step == step_of(c, CorrValues[i]);
    end
    u_check.check(known, $sformatf("ch%0d step %0d is no clamp value of corr or integ", c, step));
    if (step == step_of(c, integ_run ? IntegLimit : CorrMax)) at_upper[c]++;
    if (step == step_of(c, integ_run ? -IntegLimit : CorrMin)) at_lower[c]++;
    if (step == longint'(1) << 20) at_step_floor[c]++;
  endtask

  always @(posedge clk) begin
    if (rst_n && interp.slot && int'(interp.channel) < NumChannels) begin
      int c;
      c = int'(interp.channel);
      if (interp.channel_reset) begin
        u_check.check(!interp.sym_lock, $sformatf("ch%0d sym_lock set on the reset token", c));
        seen_reset[c] = 1'b1;
        next_on_time[c] = 1'b1;
        on_time_count[c] = 0;
        have_last[c] = 1'b0;
        resets_seen++;
      end
      if (seen_reset[c] && interp.strobe) begin
        longint position;
        position = (longint'(interp.position.frame) <<< MuW) + longint'(interp.position.frac);
        u_check.check(interp.on_time == next_on_time[c], $sformatf(
              "ch%0d strobe %0s after %0d on-time strobes since the reset, expected %0s", c,
              interp.on_time ? "on-time" : "mid", on_time_count[c],
              next_on_time[c] ? "on-time" : "mid"));
        if (clamp_run && have_last[c] && on_time_count[c] >= IdleOnTime + 2) begin
          check_clamped_step(c, position - last_position[c]);
        end

        // the loop stays idle up to its first ready strobe, so the step is the interval
        if (have_last[c] && on_time_count[c] < IdleOnTime) begin
          u_check.check(position - last_position[c] == intervals[c], $sformatf(
                "ch%0d strobe step %0d, interval %0d, %0d on-time strobes after the reset", c,
                position - last_position[c], intervals[c], on_time_count[c]));
          strobes_checked++;
        end
        if (interp.on_time) on_time_count[c]++;
        next_on_time[c] = !interp.on_time;
        last_position[c] = position;
        have_last[c] = 1'b1;
      end else if (!interp.strobe) begin
        u_check.check(!interp.on_time && interp.position.frac == '0 && interp.sample == '0,
                      $sformatf("ch%0d fields of a token without a strobe", c));
      end
    end
  end

  // misaligned run: no loop gain, and symbol edges on the on-time strobes from the reset on,
  // so the eye level stays negative
  bit misaligned_run = 1'b0;
  longint align_frame = 0;
  int lock_tokens = 0;

  always @(posedge clk) begin
    if (rst_n && interp.slot && interp.sym_lock) lock_tokens++;
  end

  // BPSK symbols at the interval's symbol rate, so the detector sees transitions
  function automatic longint symbol_sample(longint frame, int channel);
    longint symbol;
    symbol = ((frame - align_frame) * (longint'(1) << 20)) / (2 * intervals[channel]);
    return ((((symbol * 7 + channel * 3) >> 1) ^ (symbol * 13)) & 1) ? 60000 : -60000;
  endfunction

  task automatic run_frames(input int count, input longint first_frame,
                            input bit [NumChannels-1:0] resets, inout int gen[NumChannels]);
    for (int f = 0; f < count; f++) begin
      for (int s = 0; s < Slots; s++) begin
        bit reset_now;
        reset_now = (f == 0) && s < NumChannels && resets[s];
        if (reset_now) gen[s] = (gen[s] + 1) % 16;
        mf <= '0;
        mf.slot <= 1'b1;
        mf.channel <= channel_t'(s);
        mf.frame <= frame_t'(first_frame + f);
        mf.data_valid <= s < NumChannels;
        mf.channel_reset <= reset_now;
        mf.gen <= gen_t'(s < NumChannels ? gen[s] : 0);
        if (s < NumChannels) begin
          mf.sample.re <= DemodW'(symbol_sample(first_frame + f, s) + $signed($urandom % 2001) - 1000);
          mf.sample.im <= DemodW'($signed($urandom % 2001) - 1000);
        end
        @(posedge clk);
        mf.slot <= 1'b0;
        @(posedge clk);
      end
    end
  endtask

  initial begin
    int gen[NumChannels];
    longint frame;
    int resets_sent;

    integ_run = $test$plusargs("integ");
    misaligned_run = $test$plusargs("misaligned");
    clamp_run = $test$plusargs("clamp") || integ_run;
    mf = '0;
    for (int c = 0; c < NumChannels; c++) begin
      // the second channel's interval is short enough for the step to reach one sample
      intervals[c] = (clamp_run && !integ_run && c == 1) ? 64'h180000 : Interval;
      at_upper[c] = 0;
      at_lower[c] = 0;
      at_step_floor[c] = 0;
      cfg[c] = '0;
      cfg[c].enable = 1'b1;
      cfg[c].interval = IntervalW'(intervals[c]);
      cfg[c].tr_kp = misaligned_run ? 16'h0000 : integ_run ? 16'h0000 : (clamp_run ? 16'hFFFF : 16'h6C71);
      cfg[c].tr_ki = misaligned_run ? 16'h0000 : integ_run ? ((c == 0) ? 16'h77FF : 16'h87FF) : (clamp_run ? 16'hFFFF : 16'h27AC);
      cfg[c].cr_kp = 16'h6C71;
      cfg[c].cr_ki = 16'h27AC;
      cfg[c].sym_lock_on = 16'h0800;
      cfg[c].sym_lock_off = 16'h0400;
      cfg[c].car_lock_on = 16'h0800;
      cfg[c].car_lock_off = 16'h0400;
      gen[c] = 0;
      seen_reset[c] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // channels started by a reset token, then reset again while running
    frame = 100;
    if (misaligned_run) begin
      align_frame = frame - 2;
      run_frames(1200, frame, 2'b11, gen);
    end else begin
      run_frames(400, frame, 2'b11, gen);
      frame += 400;
      run_frames(300, frame, 2'b01, gen);
      frame += 300;
      run_frames(300, frame, 2'b10, gen);
      frame += 300;
      run_frames(200, frame, 2'b11, gen);
    end

    repeat (64) @(posedge clk);
    if (clamp_run) begin
      for (int c = 0; c < NumChannels; c++) begin
        $display("ch%0d steps at the upper and lower limit %0d and %0d, at one sample %0d", c,
                 at_upper[c], at_lower[c], at_step_floor[c]);
        u_check.check(at_upper[c] > 0 && at_lower[c] > 0, $sformatf(
              "ch%0d reached both limits", c));
      end
      if (!integ_run) u_check.check(at_step_floor[1] > 0, "ch1 step held at one sample");
    end
    if (misaligned_run) begin
      u_check.check(lock_tokens == 0, $sformatf(
            "symbol lock on %0d tokens with the eye closed", lock_tokens));
    end
    resets_sent = misaligned_run ? 2 : 6;
    u_check.check(resets_seen == resets_sent, $sformatf(
          "%0d reset tokens came out, %0d went in", resets_seen, resets_sent));
    u_check.check(strobes_checked > resets_sent * 2 * (IdleOnTime - 2), $sformatf(
          "only %0d strobe steps checked", strobes_checked));
    u_check.check(cycle < Watchdog, "cycle watchdog");
    u_check.report("timing reset", "timing reset checks: ", $sformatf(
                   ", %0d strobe steps", strobes_checked));
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "cycle watchdog");
  end

endmodule
