module tb_carrier_kill
  import cbm_pkg::*;
();

  localparam int NumChannels = 2;
  localparam int Slots = 8;
  localparam int WarmStrobes = 16;
  localparam int DropStrobes = 1024;
  localparam int FirstTrial = 1;
  localparam int SeedStrobe = 32;
  localparam int Trials = 3;
  localparam int CorrLatency = 14;
  localparam longint Watchdog = 4000000;

  // near-lock case
  localparam int ResetFrame = 100;
  localparam longint SignalI = 16000;
  localparam longint SignalQ = 7000;
  localparam int StillStrobes = 128;
  localparam longint NoiseSpan = 4000;
  localparam int OnsetStrobe = FirstTrial + DropStrobes + 64;
  localparam int EarlyOnsetStrobe = 300;
  localparam int SaturateStrobes = 400;
  localparam int PassWithin = 8;
  localparam int PhaseStrobes = 32;
  localparam int Phases = 5;
  localparam int LockOffDelta[Phases] = '{0, 1, -1, -2, 2};
  localparam bit PhaseNear[Phases] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  bit near_lock_case;
  bit onset_case;
  bit saturate_case;
  int sat_phase = -1;
  bit sat_near[$][2];

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cbm_tb_checker #(.ErrorLimit(20)) u_check (.cycle_i(cycle));

  function automatic void check(input bit ok, input string what);
    u_check.check(ok, what);
  endfunction

  chan_cfg_t cfg[NumChannels];
  mf_token_t mf;
  interp_token_t interp_next;
  interp_token_t interp;
  symbol_token_t symbol;
  carrier_corr_t corr[NumChannels];
  logic [NumChannels-1:0] lock_loss;

  logic [NumChannels-1:0] car_lock;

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

  // ready on-time strobes of channel 0 since its reset token, and the frequency word after each
  int on_time_count = 0;
  bit counting = 1'b0;
  longint freq_after[$];
  longint phase_after[$];
  int lock_tokens = 0;

  always @(posedge clk) begin
    if (rst_n && interp.slot && interp.channel == '0) begin
      if (interp.channel_reset) begin
        counting = 1'b1;
        on_time_count = 0;
        freq_after.delete();
        phase_after.delete();
      end
      if (counting && interp.strobe && interp.on_time) begin
        on_time_count++;
        if (on_time_count > WarmStrobes) begin
          fork
            begin
              repeat (CorrLatency + 2) @(posedge clk);
              freq_after.push_back(longint'(corr[0].freq));
              phase_after.push_back(longint'(corr[0].phase));
            end
          join_none
        end
      end
    end
    if (rst_n && symbol.slot && symbol.car_lock) lock_tokens++;
  end

  // reference model of channel 0's carrier recovery
  function automatic longint sat(input longint v, input int width);
    longint high;
    high = (longint'(1) <<< (width - 1)) - 1;
    if (v > high) return high;
    if (v < -high - 1) return -high - 1;
    return v;
  endfunction

  function automatic longint norm(input longint v, input int exponent, input longint recip);
    return sat((v * recip * 4096 + (longint'(1) <<< (exponent + 7))) >>> (exponent + 8), 16);
  endfunction

  function automatic longint gain(input longint x, input logic [15:0] word, input int bias);
    int shift;
    shift = int'(word[15:11]) + bias;
    if (shift < 0) shift = 0;
    if (shift > 31) shift = 31;
    return sat((x * longint'(word[10:0])) <<< shift, 48);
  endfunction

  longint model_pf;
  longint model_lf;
  longint model_fl;
  longint model_f;
  longint model_d;
  longint model_ph;
  bit model_present;
  bit model_trial;
  longint model_prev_i;
  longint model_prev_q;
  int model_warm;
  int model_miss;
  bit model_car_lock;
  longint model_level;
  int ready_strobes = 0;
  int level_still = 0;
  int phase = -1;

  typedef struct {
    longint due;
    int strobe;
    int phase;
    bit hold;
    bit restart;
    bit retry;
    bit drop;
    bit seed;
    bit near;
    bit quarter;
    longint lock_off;
    longint floor;
    longint level;
    longint stored_level;
    longint f_walked;
    longint f_before;
    longint f_expected;
    longint ph_expected;
    longint f_full;
    longint f_half;
  } expected_t;

  expected_t expected[$];

  task automatic model_clear();
    model_pf = 0;
    model_lf = 0;
    model_fl = 0;
    model_f = 0;
    model_d = 0;
    model_ph = 0;
    model_present = 1'b0;
    model_trial = 1'b0;
    model_prev_i = 0;
    model_prev_q = 0;
    model_warm = 0;
    model_miss = 0;
    model_car_lock = 1'b0;
    model_level = 0;
    ready_strobes = 0;
    level_still = 0;
  endtask

  task automatic model_strobe(input longint i, input longint q, input chan_cfg_t c);
    longint top;
    int exponent;
    longint recip;
    bit ready;
    longint ep;
    longint ef;
    longint eb;
    longint cross_term;
    longint dot_term;
    longint level;
    bit unknown;
    bit step;
    bit held;
    bit pass;
    bit retry;
    bit restart;
    bit drop;
    bit hold;
    bit seed;
    bit near;
    bit quarter;
    longint aid_full;
    longint aid_half;
    longint base;
    expected_t e;

    // scale from the average before this strobe
    top = model_pf >> 4;
    exponent = 0;
    while ((top >> (exponent + 1)) != 0) exponent++;
    recip = (16384 + 33 + 2 * ((model_pf >> exponent) % 16))
        / (2 * (33 + 2 * ((model_pf >> exponent) % 16)));
    ready = (model_warm == 16);
    model_pf = (model_warm == 0) ? 16 * (i * i + q * q)
        : model_pf + i * i + q * q - (model_pf >> 4);
    if (model_warm < 16) model_warm++;

    if (ready) begin
      ep = norm(i * q, exponent, recip);
      cross_term = model_prev_i * q - model_prev_q * i;
      dot_term = model_prev_i * i + model_prev_q * q;
      ef = norm((dot_term < 0) ? -cross_term : cross_term, exponent, recip);
      eb = norm(i * i - q * q, exponent, recip);

      model_lf = model_lf + eb - (model_lf >>> 7);
      level = model_lf >>> 7;
      level_still = (level == model_level) ? level_still + 1 : 0;
      model_level = level;
      quarter = level < -(longint'(c.car_lock_off) >> 1);
      if (quarter) model_lf = 0;

      // presence, trials, the drop and the hold, all from the state before this strobe
      unknown = model_fl == 0;
      step = !unknown && 2 * top > 5 * (model_fl >> 8);
      held = !model_car_lock && !model_present;
      pass = !model_car_lock && (!model_present || model_trial) && step;
      retry = held && !pass && (unknown || model_miss == DropStrobes - 1);
      restart = pass || retry;
      drop = !model_car_lock && model_present && !pass && model_miss == DropStrobes - 1;
      hold = !model_car_lock && !restart && (!model_present || drop);
      seed = unknown && model_miss == SeedStrobe - 1;
      model_miss = (model_car_lock || restart || drop) ? 0 : model_miss + 1;
      if (seed) model_fl = 256 * top;
      else if (held && !restart) model_fl = model_fl + i * i + q * q - (model_fl >> 8);
      if (restart) model_trial = retry;
      model_present = model_car_lock || restart || (model_present && !drop);
      e.f_walked = model_f;
      if (restart) begin
        model_f  = 0;
        model_d  = 0;
        model_ph = 0;
      end
      e.f_before = model_f;

      near = level > (longint'(c.car_lock_off) >> 1);
      model_d = c.third_enable ? sat(model_d + gain(ep, c.cr_k3, 0), 48) : 0;
      aid_full = (c.fll_enable && !model_car_lock) ? gain(ef, c.cr_kf, 1) : 0;
      aid_half = (c.fll_enable && !model_car_lock) ? gain(ef, c.cr_kf, -1) : 0;
      base = model_f + gain(ep, c.cr_ki, 0) + model_d;
      model_f = sat(base + (near ? aid_half : aid_full), 48);
      model_ph = (model_ph + gain(ep, c.cr_kp, 0) + (quarter ? longint'(1) <<< 38 : 0))
          & ((longint'(1) <<< 40) - 1);
      if (hold) begin
        model_f  = 0;
        model_d  = 0;
        model_ph = 0;
      end

      if (!model_car_lock && level > longint'(c.car_lock_on)) model_car_lock = 1'b1;
      else if (model_car_lock && level < longint'(c.car_lock_off)) model_car_lock = 1'b0;

      ready_strobes++;
      e.due = cycle + CorrLatency + 2;
      e.strobe = ready_strobes;
      e.phase = phase;
      e.hold = hold;
      e.restart = restart;
      e.retry = retry;
      e.drop = drop;
      e.seed = seed;
      e.floor = model_fl;
      e.near = near;
      e.quarter = quarter;
      e.stored_level = model_lf >>> 7;
      e.lock_off = longint'(c.car_lock_off);
      e.level = level;
      e.f_expected = model_f;
      e.ph_expected = model_ph;
      e.f_full = sat(base + aid_full, 48);
      e.f_half = sat(base + aid_half, 48);
      expected.push_back(e);
      if (sat_phase >= 0 && !hold) sat_near.push_back('{sat_phase[0], near});
    end

    model_prev_i = i;
    model_prev_q = q;
  endtask

  // interpolants as driven: I constant, Q alternating in sign on the on-time points
  int premise_checked = 0;
  longint signal_frame = longint'(1) <<< 40;
  int onset_ready = 0;

  always @(posedge clk) begin
    if (rst_n && interp.slot && interp.channel == '0) begin
      if (interp.channel_reset) model_clear();
      if (interp.strobe && interp.on_time) begin
        if ((near_lock_case || onset_case) && model_warm == 16
            && longint'(interp.position.frame) >= signal_frame) begin
          int symbol_index;
          if (onset_ready == 0) onset_ready = ready_strobes + 1;
          symbol_index = (int'(interp.position.frame) - (ResetFrame - 2)) / 4;
          check(interp.position.frac == '0
                && (int'(interp.position.frame) - (ResetFrame - 2)) % 4 == 0
                && longint'(interp.sample.re) == SignalI
                && longint'(interp.sample.im) == (symbol_index % 2 == 0 ? SignalQ : -SignalQ),
                $sformatf("on-time interpolant (%0d, %0d) at frame %0d fraction %0d, not as driven",
                          interp.sample.re, interp.sample.im, interp.position.frame,
                          interp.position.frac));
          premise_checked++;
        end
        model_strobe(longint'(interp.sample.re), longint'(interp.sample.im), cfg[0]);
      end
    end
  end

  // frequency word and lock level after each ready strobe
  int phase_strobes[Phases];
  int phase_full[Phases];
  int phase_half[Phases];
  longint phase_lock_off[Phases];
  longint phase_level[Phases];
  longint phase_step[Phases][3];
  longint held_level;
  int held_after;
  longint last_freq = 0;
  int release_strobes[$];
  int retry_strobes[$];
  longint release_walked[$];
  int drop_strobes[$];
  int seed_strobes[$];
  int held_strobes = 0;
  int quarter_strobes = 0;

  always @(posedge clk) begin
    if (expected.size() != 0 && expected[0].due == cycle) begin
      expected_t e;
      longint freq;
      longint step;
      longint step_expected;
      longint step_full;
      longint step_half;
      longint rtl_level;

      e = expected.pop_front();
      freq = longint'($signed(corr[0].freq));
      rtl_level = longint'($signed(u_carrier.u_lock.lock_avg_q[0])) >>> 7;
      step = freq - last_freq;
      step_expected = (e.f_expected >>> 16) - (e.f_before >>> 16);
      step_full = (e.f_full >>> 16) - (e.f_before >>> 16);
      step_half = (e.f_half >>> 16) - (e.f_before >>> 16);

      check(rtl_level == e.stored_level, $sformatf("strobe %0d: lock level %0d, expected %0d",
                                                   e.strobe, rtl_level, e.stored_level));
      if (e.quarter && !e.hold) quarter_strobes++;
      check(longint'(u_carrier.u_lock.floor_q[0]) == e.floor, $sformatf(
            "strobe %0d: power floor %0d, expected %0d", e.strobe, u_carrier.u_lock.floor_q[0],
            e.floor));
      check(longint'(corr[0].phase) == (e.ph_expected >>> 16), $sformatf(
            "strobe %0d: phase %0d, expected %0d", e.strobe, corr[0].phase,
            e.ph_expected >>> 16));
      check(!e.hold || (freq == 0 && corr[0].phase == '0), $sformatf(
            "strobe %0d: held, but frequency %0d and phase %0d", e.strobe, freq, corr[0].phase));
      if (e.restart) begin
        release_strobes.push_back(e.strobe);
        release_walked.push_back(e.f_walked);
      end
      if (e.retry) retry_strobes.push_back(e.strobe);
      if (e.drop) drop_strobes.push_back(e.strobe);
      if (e.seed) seed_strobes.push_back(e.strobe);
      if (e.hold) held_strobes++;
      check(freq == (e.f_expected >>> 16), $sformatf(
            "strobe %0d (car_lock_off %0d, level %0d): frequency %0d, expected %0d with the %s aid",
            e.strobe, e.lock_off, e.level, freq, e.f_expected >>> 16,
            e.near ? "half-gain" : "double-gain"));

      if (e.phase >= 0 && !e.hold) begin
        phase_strobes[e.phase]++;
        phase_lock_off[e.phase] = e.lock_off;
        phase_level[e.phase] = e.level;
        phase_step[e.phase] = '{step, step_full, step_half};
        check(step_full != step_half, $sformatf(
              "strobe %0d: double and half gain give the same step %0d", e.strobe, step_full));
        check(e.level == held_level, $sformatf(
              "strobe %0d: lock level %0d moved from %0d", e.strobe, e.level, held_level));
        check(e.near == PhaseNear[e.phase], $sformatf(
              "strobe %0d: near %0d at car_lock_off %0d and level %0d", e.strobe, e.near,
              e.lock_off, e.level));
        // within an LSB, because the word drops the low 16 bits of F
        if (step >= step_full - 1 && step <= step_full + 1) phase_full[e.phase]++;
        if (step >= step_half - 1 && step <= step_half + 1) phase_half[e.phase]++;
        if (step != step_expected && phase_strobes[e.phase] <= 2)
          $display("strobe %0d: step %0d, expected %0d, double gain %0d, half gain %0d", e.strobe,
                   step, step_expected, step_full, step_half);
      end
      last_freq = freq;
    end
  end

  // one frame of slot tokens, noise on every channel but a fixed sample on channel 0 if given
  task automatic drive_frame(input longint frame, input longint reset_frame, input bit fixed_first,
                             input longint first_re, input longint first_im,
                             input longint first_span = 20000);
    for (int s = 0; s < Slots; s++) begin
      mf <= '0;
      mf.slot <= 1'b1;
      mf.channel <= channel_t'(s);
      mf.frame <= frame_t'(frame);
      mf.data_valid <= s < NumChannels;
      mf.channel_reset <= (frame == reset_frame) && s < NumChannels;
      mf.gen <= gen_t'(1);
      if (s == 0 && fixed_first) begin
        mf.sample.re <= DemodW'(first_re);
        mf.sample.im <= DemodW'(first_im);
      end else if (s == 0) begin
        mf.sample.re <= DemodW'($signed($urandom % (2 * first_span + 1)) - first_span);
        mf.sample.im <= DemodW'($signed($urandom % (2 * first_span + 1)) - first_span);
      end else begin
        mf.sample.re <= DemodW'($signed($urandom % 40001) - 20000);
        mf.sample.im <= DemodW'($signed($urandom % 40001) - 20000);
      end
      @(posedge clk);
      mf.slot <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic run_restart();
    longint frame;
    int last;
    int period;
    int trials_seen;

    // noise alone: a trial from the reset's first ready strobe, the floor seeded SeedStrobe
    // strobes into it, dropped after DropStrobes without lock, held for DropStrobes and
    // released for the next trial
    period = 2 * DropStrobes;
    frame = ResetFrame;
    while (ready_strobes < FirstTrial + (Trials - 1) * period + 8 && cycle < Watchdog) begin
      drive_frame(frame, ResetFrame, 1'b0, 0, 0);
      frame++;
    end
    repeat (CorrLatency + 8) @(posedge clk);

    last = freq_after.size();
    check(lock_tokens == 0, $sformatf("carrier lock on %0d tokens of noise", lock_tokens));
    check(last >= FirstTrial + (Trials - 1) * period, $sformatf("only %0d ready strobes", last));
    $write("releases at");
    foreach (release_strobes[k]) $write(" %0d", release_strobes[k]);
    $write(", drops at");
    foreach (drop_strobes[k]) $write(" %0d", drop_strobes[k]);
    $display("");
    check(release_strobes.size() == Trials && retry_strobes.size() == Trials, $sformatf(
          "%0d releases, %0d of them trials, expected %0d trials", release_strobes.size(),
          retry_strobes.size(), Trials));
    check(drop_strobes.size() == Trials - 1, $sformatf("%0d drops, expected %0d",
                                                       drop_strobes.size(), Trials - 1));
    check(seed_strobes.size() == 1 && seed_strobes[0] == FirstTrial + SeedStrobe, $sformatf(
          "%0d floor seeds, the first at %0d, expected one at %0d", seed_strobes.size(),
          seed_strobes.size() != 0 ? seed_strobes[0] : -1, FirstTrial + SeedStrobe));
    trials_seen = 0;
    for (int k = 0; k < Trials && k < release_strobes.size() && k < retry_strobes.size(); k++) begin
      check(retry_strobes[k] == FirstTrial + k * period && release_strobes[k] == retry_strobes[k],
            $sformatf("trial %0d at ready strobe %0d, expected %0d", k, retry_strobes[k],
                      FirstTrial + k * period));
      if (k < drop_strobes.size())
        check(drop_strobes[k] == FirstTrial + k * period + DropStrobes, $sformatf(
              "drop %0d at ready strobe %0d, expected %0d", k, drop_strobes[k],
              FirstTrial + k * period + DropStrobes));
      trials_seen++;
    end

    // held at zero outside the trial windows, the frequency moving inside them
    if (trials_seen == Trials && last >= FirstTrial + (Trials - 1) * period) begin
      int moved;
      int nonzero_held;
      int expected_held;
      moved = 0;
      nonzero_held = 0;
      expected_held = 0;
      for (int k = 1; k <= last; k++) begin
        int window;
        bit released;
        window = (k >= FirstTrial) ? (k - FirstTrial) % period : -1;
        released = window >= 0 && window < DropStrobes;
        if (!released) begin
          expected_held++;
          if (freq_after[k-1] != 0 || phase_after[k-1] != 0) nonzero_held++;
        end else if (window > 0 && freq_after[k-1] != freq_after[k-2]) begin
          moved++;
        end
      end
      $display("trial windows: frequency moved on %0d strobes, %0d nonzero of %0d held", moved,
               nonzero_held, expected_held);
      check(freq_after[FirstTrial-1] != 0, "frequency still zero after the first trial's release");
      check(freq_after[FirstTrial+DropStrobes-2] != 0,
            "frequency zero on the strobe before the first drop");
      check(moved > (Trials - 1) * DropStrobes / 2, $sformatf(
            "frequency moved on only %0d released strobes", moved));
      check(nonzero_held == 0, $sformatf("%0d nonzero corrections on held strobes",
                                         nonzero_held));
      check(held_strobes == expected_held, $sformatf("%0d held strobes, expected %0d",
                                                     held_strobes, expected_held));
    end
  endtask

  // weak noise from the reset up to a ready strobe count, ending on channel 0's token
  task automatic drive_noise_until(inout longint frame, input int strobes);
    while (cycle < Watchdog
           && !(ready_strobes >= strobes && (int'(frame) - (ResetFrame - 2)) % 4 == 0)) begin
      drive_frame(frame, ResetFrame, 1'b0, 0, 0, NoiseSpan);
      frame++;
    end
    signal_frame = frame;
  endtask

  // the signal, its quadrature part flipping every other on-time token
  task automatic drive_signal_frame(input longint frame);
    int offset;
    offset = int'(frame) - (ResetFrame - 2);
    if (offset % 4 != 0) drive_frame(frame, ResetFrame, 1'b1, SignalI, 0);
    else if ((offset / 4) % 2 == 0) drive_frame(frame, ResetFrame, 1'b1, SignalI, SignalQ);
    else drive_frame(frame, ResetFrame, 1'b1, SignalI, -SignalQ);
  endtask

  // weak noise from the reset, then the signal within the first trial window, after the seed
  task automatic run_onset();
    longint frame;
    int offset;
    int onset_pass;
    int walked;

    frame = ResetFrame;
    drive_noise_until(frame, EarlyOnsetStrobe);

    onset_pass = 0;
    while (cycle < Watchdog && !(onset_pass > 0 && ready_strobes > onset_pass + DropStrobes + 4)) begin
      offset = int'(frame) - (ResetFrame - 2);
      if (offset % 4 == 0 && onset_pass == 0 && release_strobes.size() > 1)
        onset_pass = release_strobes[1];
      drive_signal_frame(frame);
      frame++;
    end
    repeat (CorrLatency + 8) @(posedge clk);

    $write("signal from ready strobe %0d, releases at", onset_ready);
    foreach (release_strobes[k]) $write(" %0d", release_strobes[k]);
    $write(", drops at");
    foreach (drop_strobes[k]) $write(" %0d", drop_strobes[k]);
    $display("");
    check(premise_checked > 0, "no ready on-time interpolant");
    check(lock_tokens == 0, $sformatf("carrier lock on %0d tokens", lock_tokens));
    check(release_strobes.size() == 3 && drop_strobes.size() == 1, $sformatf(
          "%0d releases and %0d drops, expected 3 and 1", release_strobes.size(),
          drop_strobes.size()));
    check(retry_strobes.size() == 1 && retry_strobes[0] == FirstTrial, $sformatf(
          "%0d trials, the first at %0d, expected one at %0d", retry_strobes.size(),
          retry_strobes.size() != 0 ? retry_strobes[0] : -1, FirstTrial));
    check(seed_strobes.size() == 1 && seed_strobes[0] == FirstTrial + SeedStrobe
          && seed_strobes[0] < onset_ready, $sformatf(
          "%0d floor seeds, the first at %0d, expected one at %0d ahead of the signal",
          seed_strobes.size(), seed_strobes.size() != 0 ? seed_strobes[0] : -1,
          FirstTrial + SeedStrobe));
    if (release_strobes.size() == 3 && drop_strobes.size() == 1) begin
      walked = 0;
      for (int k = FirstTrial + 1; k < onset_ready; k++) if (freq_after[k-1] != 0) walked++;
      $display("frequency nonzero on %0d of the %0d trial strobes ahead of the signal", walked,
               onset_ready - FirstTrial - 1);
      check(release_strobes[0] == FirstTrial && walked > (onset_ready - FirstTrial - 1) / 2,
            $sformatf("first release at %0d, frequency nonzero on %0d strobes ahead of the signal",
                      release_strobes[0], walked));
      check(onset_pass >= onset_ready && onset_pass < onset_ready + PassWithin, $sformatf(
            "signal from strobe %0d passes at %0d", onset_ready, onset_pass));
      check(release_walked[1] != 0,
            "frequency zero ahead of the signal's pass, so its restart is not seen");
      check(freq_after[onset_pass-2] != 0 && freq_after[onset_pass-1] != freq_after[onset_pass-2],
            "frequency zero or unchanged around the signal's pass");
      check(drop_strobes[0] == onset_pass + DropStrobes
            && release_strobes[2] == onset_pass + DropStrobes + 1, $sformatf(
            "signal presence dropped at %0d and passed again at %0d after the pass at %0d",
            drop_strobes[0], release_strobes[2], onset_pass));
    end
  endtask

  // full-scale integral and aid gains on noise, so that F reaches both limits, first with the
  // aid's shift at its top and then at zero
  task automatic run_saturate();
    longint frame;
    int offset;
    int limit_high;
    int limit_low;
    int near_count[2];
    int far_count[2];

    frame = ResetFrame;
    sat_phase = 0;
    while (cycle < Watchdog && ready_strobes < FirstTrial + 2 * SaturateStrobes) begin
      offset = int'(frame) - (ResetFrame - 2);
      if (offset % 4 == 0 && sat_phase == 0 && ready_strobes >= FirstTrial + SaturateStrobes) begin
        sat_phase = 1;
        cfg[0].cr_kf <= 16'h07FF;
      end
      drive_frame(frame, ResetFrame, 1'b0, 0, 0);
      frame++;
    end
    repeat (CorrLatency + 8) @(posedge clk);

    limit_high = 0;
    limit_low = 0;
    foreach (freq_after[k]) begin
      if (freq_after[k] == longint'(32'sh7FFFFFFF)) limit_high++;
      if (freq_after[k] == -longint'(32'sh7FFFFFFF) - 1) limit_low++;
    end
    near_count = '{0, 0};
    far_count = '{0, 0};
    foreach (sat_near[k]) begin
      if (sat_near[k][1]) near_count[sat_near[k][0]]++;
      else far_count[sat_near[k][0]]++;
    end
    $display("frequency word at its upper limit after %0d strobes, at its lower after %0d",
             limit_high, limit_low);
    $display("aid shift 31: %0d strobes near lock, %0d far; shift 0: %0d near, %0d far",
             near_count[0], far_count[0], near_count[1], far_count[1]);
    check(lock_tokens == 0, $sformatf("carrier lock on %0d tokens", lock_tokens));
    check(freq_after.size() >= FirstTrial + 2 * SaturateStrobes, $sformatf("only %0d ready strobes",
                                                              freq_after.size()));
    check(limit_high > 0 && limit_low > 0, "the frequency word did not reach both limits");
    // car_lock_off of zero turns the phase at every negative level
    check(quarter_strobes > 0, "no strobe turned the phase a quarter cycle");
    check(far_count[0] > 0 && near_count[1] > 0, $sformatf(
          "no far strobe at shift 31 (%0d) or no near strobe at shift 0 (%0d)", far_count[0],
          near_count[1]));
  endtask

  task automatic run_near_lock();
    longint frame;
    int offset;
    int onset_pass;

    // weak noise first, past the drop of the first trial window, so that the signal steps
    // from a held channel
    frame = ResetFrame;
    drive_noise_until(frame, OnsetStrobe);

    onset_pass = 0;
    while (cycle < Watchdog) begin
      offset = int'(frame) - (ResetFrame - 2);

      // the settings change only between channel 0's on-time tokens
      if (offset % 4 == 0) begin
        if (onset_pass == 0 && release_strobes.size() > 1) onset_pass = release_strobes[1];
        if (phase < 0 && onset_ready > 0 && level_still >= StillStrobes) begin
          held_level = model_level;
          held_after = ready_strobes;
          phase = 0;
        end else if (phase >= 0 && phase_strobes[phase] >= PhaseStrobes
                     && expected.size() == 0) begin
          phase++;
        end
        if (phase >= Phases && onset_pass > 0 && ready_strobes > onset_pass + DropStrobes + 4)
          break;
        if (phase >= 0 && phase < Phases) cfg[0].car_lock_off <= LockThreshW'(2 * held_level + LockOffDelta[phase]);
      end

      drive_signal_frame(frame);
      frame++;
    end
    repeat (CorrLatency + 8) @(posedge clk);

    $display("lock level held at %0d after %0d ready strobes", held_level, held_after);
    check(held_level >= 2 && 2 * held_level + 2 < 65536, $sformatf(
          "lock level %0d leaves no room for the thresholds", held_level));
    check(premise_checked > 0, "no ready on-time interpolant");

    // the first trial and its drop, the signal's step and the pass after the next drop
    $write("signal from ready strobe %0d, releases at", onset_ready);
    foreach (release_strobes[k]) $write(" %0d", release_strobes[k]);
    $write(", drops at");
    foreach (drop_strobes[k]) $write(" %0d", drop_strobes[k]);
    $display("");
    check(release_strobes.size() == 3 && drop_strobes.size() == 2, $sformatf(
          "%0d releases and %0d drops, expected 3 and 2", release_strobes.size(),
          drop_strobes.size()));
    check(retry_strobes.size() == 1, $sformatf("%0d trials, expected 1", retry_strobes.size()));
    if (release_strobes.size() == 3 && drop_strobes.size() == 2) begin
      int early;
      early = 0;
      check(release_strobes[0] == FirstTrial && drop_strobes[0] == FirstTrial + DropStrobes,
            $sformatf("first trial from %0d to %0d", release_strobes[0], drop_strobes[0]));
      check(onset_pass >= onset_ready && onset_pass < onset_ready + PassWithin, $sformatf(
            "signal from strobe %0d passes at %0d", onset_ready, onset_pass));
      check(drop_strobes[1] == onset_pass + DropStrobes
            && release_strobes[2] == onset_pass + DropStrobes + 1, $sformatf(
            "signal presence dropped at %0d and passed again at %0d after the pass at %0d",
            drop_strobes[1], release_strobes[2], onset_pass));
      for (int k = drop_strobes[0]; k < onset_pass; k++)
        if (freq_after[k-1] != 0 || phase_after[k-1] != 0) early++;
      check(early == 0, $sformatf("%0d nonzero corrections between the drop and the signal's pass",
                                  early));
      check(freq_after[onset_pass-1] != 0, "frequency still zero after the signal's pass");
      check(freq_after[release_strobes[2]-2] == 0 && freq_after[release_strobes[2]-1] != 0,
            "no hold at the drop or no release at the pass after it");
    end
    check(lock_tokens == 0, $sformatf("carrier lock on %0d tokens", lock_tokens));
    for (int p = 0; p < Phases; p++) begin
      $write("car_lock_off %0d, half %0d, level %0d: %0d strobes, %0d at double gain, %0d at half",
             phase_lock_off[p], phase_lock_off[p] >> 1, phase_level[p], phase_strobes[p],
             phase_full[p], phase_half[p]);
      $display(", last step %0d against %0d at double gain and %0d at half", phase_step[p][0],
               phase_step[p][1], phase_step[p][2]);
      check(phase_strobes[p] >= PhaseStrobes, $sformatf(
            "car_lock_off step %0d ran %0d strobes", p, phase_strobes[p]));
      if (PhaseNear[p])
        check(phase_half[p] == phase_strobes[p], $sformatf(
              "car_lock_off %0d: %0d of %0d strobes at half gain", phase_lock_off[p],
              phase_half[p], phase_strobes[p]));
      else
        check(phase_full[p] == phase_strobes[p], $sformatf(
              "car_lock_off %0d: %0d of %0d strobes at double gain", phase_lock_off[p],
              phase_full[p], phase_strobes[p]));
    end
  endtask

  initial begin
    near_lock_case = $test$plusargs("near_lock");
    onset_case = $test$plusargs("onset");
    saturate_case = $test$plusargs("saturate");
    mf = '0;
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = '0;
      cfg[c].enable = 1'b1;
      cfg[c].interval = IntervalW'(64'h215555);
      cfg[c].tr_kp = 16'h6471;
      cfg[c].tr_ki = 16'h1FAC;
      cfg[c].cr_kp = 16'h6486;
      cfg[c].cr_ki = 16'h6768;
      cfg[c].cr_kf = 16'h7685;
      cfg[c].fll_enable = 1'b1;
      cfg[c].sym_lock_on = 16'h0800;
      cfg[c].sym_lock_off = 16'h0400;
      cfg[c].car_lock_on = 16'h0800;
      cfg[c].car_lock_off = 16'h0400;
    end

    // In the near-lock and onset cases channel 0's on-time interpolants fall exactly on
    // samples of constant power and I^2 - Q^2, so the lock level settles while the frequency
    // error stays large. Carrier lock is out of reach, so the aid runs on every released
    // strobe. The timing loop has no gain, so that noise leaves the strobes on the samples.
    if (near_lock_case || onset_case || saturate_case) begin
      cfg[0].interval = IntervalW'(64'h200000);
      cfg[0].car_lock_on = 16'hFFFF;
      cfg[0].tr_kp = '0;
      cfg[0].tr_ki = '0;
    end
    if (saturate_case) begin
      cfg[0].cr_ki = 16'hFFFF;
      cfg[0].cr_kf = 16'hFFFF;
      cfg[0].car_lock_off = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (near_lock_case) run_near_lock();
    else if (onset_case) run_onset();
    else if (saturate_case) run_saturate();
    else run_restart();

    $display("%0d strobes turned a quarter cycle", quarter_strobes);
    check(cycle < Watchdog, "cycle watchdog");
    if (near_lock_case) u_check.report("carrier near-lock");
    else if (onset_case) u_check.report("carrier onset");
    else if (saturate_case) u_check.report("carrier saturation");
    else u_check.report("carrier restart");
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "cycle watchdog");
  end

endmodule
