package cbm_eq_model_pkg;

  import cbm_pkg::EqTaps;
  import cbm_pkg::EqFirstTap;
  import cbm_pkg::EqLookahead;
  import cbm_pkg::EqDelay;
  import cbm_pkg::EqPulseTerms;
  import cbm_pkg::EqPulseFracW;
  import cbm_pkg::EqIsiTerms;
  import cbm_pkg::EqTapW;
  import cbm_pkg::EqTapFracW;
  import cbm_pkg::EqSettleW;
  import cbm_pkg::EqSettleDefault;

  localparam int unsigned EqWords = 2 * EqTaps;
  localparam int unsigned Regressors = EqFirstTap + EqTaps;
  localparam int unsigned DecisionDepth = 64;
  localparam real TapScale = real'(1 << EqTapFracW);
  localparam real TapMax = real'((longint'(1) << (EqTapW - 1)) - 1) / TapScale;
  localparam real TapMin = -real'(longint'(1) << (EqTapW - 1)) / TapScale;
  localparam int unsigned SettleMax = (1 << EqSettleW) - 1;

  // reset values of EQ_PULSE0 to EQ_PULSE2, q_-2 first
  localparam logic [15:0] PulseReset[EqPulseTerms] = '{
      16'h058B, 16'hF41F, 16'h2827, 16'h2827, 16'hF41F, 16'h058B};

  // one interpolant or output; tag carries the caller's own position word
  typedef struct {
    bit valid;
    bit on_time;
    real re;
    real im;
    real position;
    logic [63:0] tag;
    bit exact;
  } eq_point_t;

  typedef struct {
    eq_point_t point;
    longint ontime_index;
    int decision;
  } eq_entry_t;

  function automatic eq_point_t no_point();
    eq_point_t point;
    point.valid = 0;
    point.on_time = 0;
    point.re = 0.0;
    point.im = 0.0;
    point.position = 0.0;
    point.tag = '0;
    point.exact = 1;
    return point;
  endfunction

  class cbm_eq_model;
    // configuration as presented, taken at the next boundary
    bit cfg_on = 0;
    bit cfg_adapt = 0;
    int unsigned cfg_step = 10;
    logic [15:0] cfg_pulse[EqPulseTerms] = PulseReset;
    logic [15:0] cfg_isi[EqIsiTerms] = '{default: '0};
    int unsigned settle_thresh = EqSettleDefault;

    // lock inputs, sampled at the boundary
    bit car_lock = 0;
    bit sym_lock = 0;

    // applied configuration
    bit on;
    bit adapt;
    int unsigned step;
    logic [15:0] pulse_word[EqPulseTerms];
    real pulse[EqPulseTerms];
    logic [15:0] isi_word[EqIsiTerms];
    real isi[EqIsiTerms];
    bit adapting;
    bit car_prev;
    bit sym_prev;

    // requests waiting for the boundary
    bit clear_pending;
    bit access_pending;
    bit access_write;
    int unsigned access_word;
    logic [31:0] access_data;
    bit access_done;
    bit access_err;
    logic [31:0] access_rdata;

    // datapath state
    bit equalized;
    real tap_re[EqTaps];
    real tap_im[EqTaps];
    real amplitude;
    eq_entry_t line[$];
    eq_point_t held[$];
    int unsigned holds;
    int unsigned dropped;
    int decisions[DecisionDepth];
    longint ontime_count;
    real on_history[Regressors];
    real mid_history[Regressors];
    real regressor[EqTaps];
    real own_regressor;
    bit update_next;
    bit reset_due;
    bit formed;
    eq_entry_t output_entry;
    real output_re;
    real output_im;
    real reference;
    real error_re;
    real error_im;

    // status
    int unsigned settle_count;
    int unsigned changes;
    int unsigned saturations;
    int unsigned moves;

    function new();
      block_reset();
    endfunction

    // the configuration presented at the reset is taken without counting a change
    function void block_reset();
      void'(apply_config());
      adapting = 0;
      car_prev = 0;
      sym_prev = 0;
      clear_pending = 0;
      access_pending = 0;
      access_done = 0;
      access_err = 0;
      access_rdata = '0;
      equalized = 0;
      clear_state();
      settle_count = 0;
      changes = 0;
      saturations = 0;
      moves = 0;
      holds = 0;
      dropped = 0;
      reset_due = 0;
      error_re = 0.0;
      error_im = 0.0;
    endfunction

    function void clear_taps();
      foreach (tap_re[i]) begin
        tap_re[i] = 0.0;
        tap_im[i] = 0.0;
      end
    endfunction

    function void clear_history();
      line.delete();
      held.delete();
      foreach (decisions[i]) decisions[i] = 0;
      ontime_count = 0;
      foreach (on_history[i]) on_history[i] = 0.0;
      foreach (mid_history[i]) mid_history[i] = 0.0;
      foreach (regressor[i]) regressor[i] = 0.0;
      own_regressor = 0.0;
      update_next = 0;
      formed = 0;
    endfunction

    function void clear_state();
      clear_taps();
      clear_history();
      amplitude = 0.0;
    endfunction

    // reset or retune of the channel; its token is a boundary that counts the change
    function void channel_reset();
      clear_state();
      equalized = cfg_on;
      reset_due = 1;
    endfunction

    function int unsigned step_shift();
      return (step < 4) ? 4 : step;
    endfunction

    function bit settled();
      return on && settle_count >= settle_thresh;
    endfunction

    function bit apply_config();
      bit changed;
      changed = on != cfg_on || adapt != cfg_adapt || step != cfg_step;
      foreach (pulse_word[m]) if (pulse_word[m] != cfg_pulse[m]) changed = 1;
      foreach (isi_word[m]) if (isi_word[m] != cfg_isi[m]) changed = 1;
      on = cfg_on;
      adapt = cfg_adapt;
      step = cfg_step;
      foreach (pulse_word[m]) begin
        pulse_word[m] = cfg_pulse[m];
        pulse[m] = real'($signed(pulse_word[m])) / real'(1 << EqPulseFracW);
      end
      foreach (isi_word[m]) begin
        isi_word[m] = cfg_isi[m];
        isi[m] = real'($signed(isi_word[m])) / real'(1 << EqPulseFracW);
      end
      return changed;
    endfunction

    // tap word w: real part of c_(w/2+3) when w is even, else its imaginary part
    function real tap_value(int unsigned word);
      return (word % 2 == 0) ? tap_re[word/2] : tap_im[word/2];
    endfunction

    function logic [31:0] tap_word(int unsigned word);
      return 32'($rtoi($floor(tap_value(word) * TapScale + 0.5)));
    endfunction

    // several changes at one boundary restart the settle count once
    function void boundary();
      bit changed;
      changed = reset_due;
      reset_due = 0;
      if (apply_config()) changed = 1;
      if (on && !equalized) begin
        equalized = 1;
        moves++;
        clear_history();
      end

      // lock loss, then the clear command
      if (on && ((car_prev && !car_lock) || (sym_prev && !sym_lock))) begin
        clear_taps();
        changed = 1;
      end
      car_prev = car_lock;
      sym_prev = sym_lock;
      if (clear_pending) begin
        clear_taps();
        changed = 1;
        clear_pending = 0;
      end

      if (access_pending) begin
        access_pending = 0;
        access_done = 1;
        access_rdata = '0;
        access_err = access_word >= EqWords || (access_write && on && adapt);
        if (!access_err && access_write) begin
          real value;
          value = real'($signed(access_data[EqTapW-1:0])) / TapScale;
          if (access_word % 2 == 0) tap_re[access_word/2] = value;
          else tap_im[access_word/2] = value;
          changed = 1;
        end else if (!access_err) begin
          access_rdata = tap_word(access_word);
        end
      end

      adapting = on && adapt && car_lock && sym_lock;
      if (changed) begin
        settle_count = 0;
        changes++;
      end
    endfunction

    function int decision_of(longint index);
      if (index < 0 || index >= ontime_count || ontime_count - index > DecisionDepth) return 0;
      return decisions[index%DecisionDepth];
    endfunction

    // an interpolant enters the delay, and the output 2L interpolants older is formed
    function void compute(eq_point_t x);
      eq_entry_t entry;
      real s;
      update_next = 1;
      formed = 0;
      entry.point = x;
      entry.decision = 0;
      if (x.on_time) begin
        entry.decision = (x.re >= 0.0) ? 1 : -1;
        decisions[ontime_count%DecisionDepth] = entry.decision;
        ontime_count++;
      end
      entry.ontime_index = ontime_count - 1;
      line.push_back(entry);
      if (line.size() <= EqDelay) return;
      output_entry = line.pop_front();

      // regressor and reference of the output
      if (output_entry.point.on_time) begin
        longint n;
        n = output_entry.ontime_index;
        s = real'(output_entry.decision);
        reference = s;
        for (int m = 1; m <= int'(EqIsiTerms); m++) begin
          reference += isi[m-1] * real'(decision_of(n + m));
          if (m < EqIsiTerms) reference += isi[m-1] * real'(decision_of(n - m));
        end
      end else begin
        s = 0.0;
        for (int m = -(int'(EqLookahead) - 1); m <= int'(EqLookahead); m++)
        s += pulse[m+EqLookahead-1] * real'(decision_of(output_entry.ontime_index + m));
        reference = s;
      end
      // on-time and mid regressors keep separate histories, so after a dropped interpolant
      // c_i takes the output of the kind that point k-i has in the regular alternation
      for (int i = 0; i < EqTaps; i++) begin
        int unsigned delay;
        bit same_kind;
        delay = (i + EqFirstTap + 1) / 2;
        same_kind = (i + EqFirstTap) % 2 == 0;
        if (same_kind == output_entry.point.on_time) regressor[i] = on_history[delay-1];
        else regressor[i] = mid_history[delay-1];
      end
      if (output_entry.point.on_time) begin
        for (int i = Regressors - 1; i > 0; i--) on_history[i] = on_history[i-1];
        on_history[0] = s;
      end else begin
        for (int i = Regressors - 1; i > 0; i--) mid_history[i] = mid_history[i-1];
        mid_history[0] = s;
      end
      own_regressor = s;

      output_re = output_entry.point.re;
      output_im = output_entry.point.im;
      output_entry.point.exact = 1;
      if (on) foreach (tap_re[i]) if (tap_re[i] != 0.0 || tap_im[i] != 0.0) output_entry.point.exact = 0;
      if (on) begin
        for (int i = 0; i < EqTaps; i++) begin
          output_re -= tap_re[i] * regressor[i];
          output_im -= tap_im[i] * regressor[i];
        end
      end
      formed = 1;
    endfunction

    // the formed output leaves, A and the taps take its error
    function eq_point_t finish();
      eq_point_t y;
      real gain;
      update_next = 0;
      if (!formed) return no_point();
      formed = 0;
      y = output_entry.point;
      y.re = output_re;
      y.im = output_im;
      if (on) begin
        error_re = output_re - amplitude * reference;
        error_im = output_im;
        if (y.on_time) amplitude += (output_re * own_regressor - amplitude) / 64.0;
        if (adapting) begin
          bit hit;
          hit = 0;
          gain = 1.0 / real'(1 << step_shift());
          for (int i = 0; i < EqTaps; i++) begin
            real next_re;
            real next_im;
            next_re = tap_re[i] + gain * error_re * regressor[i];
            next_im = tap_im[i] + gain * error_im * regressor[i];
            hit |= out_of_range(next_re) || out_of_range(next_im);
            tap_re[i] = limit(next_re);
            tap_im[i] = limit(next_im);
          end
          if (hit) saturations++;
        end
      end
      if (y.on_time && settle_count < SettleMax) settle_count++;
      return y;
    endfunction

    function bit out_of_range(real value);
      return value > TapMax || value < TapMin;
    endfunction

    function real limit(real value);
      return (value > TapMax) ? TapMax : (value < TapMin) ? TapMin : value;
    endfunction

    // one token of the channel; returns the point on the equalizer's output stream. An
    // interpolant on the undelayed path enters no delay, so every token there is a boundary.
    // An interpolant in an update token waits in the one-entry hold, or is dropped when the
    // hold is full.
    function eq_point_t token(eq_point_t x, bit reset_token = 0);
      eq_point_t y;
      y = no_point();
      if (reset_token) channel_reset();
      if (!reset_due && update_next) begin
        y = finish();
        if (x.valid && held.size() == 0) begin
          held.push_back(x);
          holds++;
        end else if (x.valid) begin
          dropped++;
        end
        return y;
      end
      boundary();
      if (x.valid) held.push_back(x);
      if (held.size() == 0) return y;
      if (!equalized) return held.pop_front();
      compute(held.pop_front());
      return y;
    endfunction
  endclass

endpackage
