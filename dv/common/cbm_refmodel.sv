package cbm_refmodel_pkg;

  import cbm_tx_format_pkg::*;
  import cbm_eq_model_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int unsigned Bins = 32;
  localparam int unsigned Decimation = 16;
  localparam int unsigned PrototypeTaps = 512;
  localparam int unsigned MfTaps = 33;
  localparam int unsigned MfCenter = 16;
  localparam int unsigned History = 1024;
  localparam int unsigned SyncSymbols = 64;
  localparam real MaxSpacing = 32.0;
  localparam real MixerGain = 1.0 / 64.0;
  localparam real SamplePeriodNs = 3.0;
  localparam int unsigned CorrDelay = 3;
  localparam int unsigned TimingDelay = 2;
  localparam real BinRate = 1.0e9 / SamplePeriodNs / Decimation;
  localparam int unsigned MfUnique = 17;

  // register units of the loops: timing in 2^-40 sample, frequency in 2^-48 and phase in
  // 2^-40 cycle, the integrator held to 2^-12 sample per step and the correction to one sample
  localparam real TimingUnit = 1099511627776.0;
  localparam real FreqUnit = 281474976710656.0;
  localparam real PhaseUnit = 1099511627776.0;
  localparam real IntegLimit = 1.0 / 4096.0;
  localparam real CorrLimit = 1.0;
  localparam int unsigned DropStrobes = 1024;
  localparam int unsigned SeedMiss = 31;
  localparam int unsigned SettleStrobes = 1024;
  localparam real FloorLength = 256.0;

  // matched-filter centre and prototype centre, from an adc sample to the position grid
  localparam real NominalDelayNs = (Decimation * MfCenter + (PrototypeTaps - 1) / 2.0 -
                                    (Decimation - 1)) * SamplePeriodNs;

  function automatic real absolute(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  typedef struct {
    real re;
    real im;
  } complex_t;

  function automatic complex_t cmul(complex_t a, complex_t b);
    complex_t c;
    c.re = a.re * b.re - a.im * b.im;
    c.im = a.re * b.im + a.im * b.re;
    return c;
  endfunction

  function automatic complex_t cconj(complex_t a);
    complex_t c;
    c.re = a.re;
    c.im = -a.im;
    return c;
  endfunction

  function automatic complex_t cexp(real angle);
    complex_t c;
    c.re = $cos(angle);
    c.im = $sin(angle);
    return c;
  endfunction

  function automatic complex_t cscale(complex_t a, real s);
    complex_t c;
    c.re = a.re * s;
    c.im = a.im * s;
    return c;
  endfunction

  function automatic complex_t cadd(complex_t a, complex_t b);
    complex_t c;
    c.re = a.re + b.re;
    c.im = a.im + b.im;
    return c;
  endfunction

  function automatic complex_t csub(complex_t a, complex_t b);
    complex_t c;
    c.re = a.re - b.re;
    c.im = a.im - b.im;
    return c;
  endfunction

  function automatic real cnorm(complex_t a);
    return a.re * a.re + a.im * a.im;
  endfunction

  // real part of the square, I^2 - Q^2
  function automatic real real_square(complex_t a);
    return a.re * a.re - a.im * a.im;
  endfunction

  function automatic real wrap_half(real cycles);
    return cycles - $floor(cycles + 0.5);
  endfunction

  function automatic real rrc(real u, real roll_off);
    real a;
    a = roll_off;
    if (absolute(u) < 1.0e-9) return 1.0 - a + 4.0 * a / Pi;
    if (absolute(absolute(u) - 1.0 / (4.0 * a)) < 1.0e-9)
      return a / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / Pi) * $sin(
          Pi / (4.0 * a)
      ) + (1.0 - 2.0 / Pi) * $cos(
          Pi / (4.0 * a)
      ));
    return ($sin(
        Pi * u * (1.0 - a)
    ) + 4.0 * a * u * $cos(
        Pi * u * (1.0 + a)
    )) / (Pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u)));
  endfunction

  // a gain word applied to a Q3.12 detector value, in the units of the register it feeds
  function automatic real gain(real value, logic [15:0] word, int boost);
    int shift;
    shift = int'(word[15:11]) + boost;
    if (shift > 31) shift = 31;
    if (shift < 0) shift = 0;
    return value * 4096.0 * real'(word[10:0]) * (2.0 ** shift);
  endfunction

  function automatic real clamp(real value, real low, real high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // reciprocal of the average's mantissa, indexed by its four bits below the leading one
  localparam int unsigned Reciprocal[16] = '{248, 234, 221, 210, 200, 191, 182, 174, 167, 161,
                                             155, 149, 144, 139, 134, 130};

  // reciprocal square root of the mantissa, for even and odd exponents
  localparam int unsigned RootReciprocal[2][16] = '{
      '{441, 428, 417, 406, 396, 386, 378, 370, 362, 355, 348, 342, 336, 330, 324, 319},
      '{312, 303, 295, 287, 280, 273, 267, 261, 256, 251, 246, 242, 237, 233, 229, 226}};

  // exponent of the leading one of an average, 0 below 1
  function automatic int octave(real average);
    int exponent;
    exponent = 0;
    if (average >= 1.0) begin
      exponent = int'($floor($ln(average) / $ln(2.0)));
      if (2.0 ** exponent > average) exponent--;
      else if (2.0 ** (exponent + 1) <= average) exponent++;
    end
    return exponent;
  endfunction

  function automatic int mantissa_index(real average, int exponent);
    return int'($floor(16.0 * average / (2.0 ** exponent))) % 16;
  endfunction

  // scale from a detector output to a Q3.12 value in units of the average power
  function automatic real norm_scale(real average);
    int exponent;
    exponent = octave(average);
    return real'(Reciprocal[mantissa_index(average, exponent)]) / (2.0 ** (exponent + 8));
  endfunction

  // soft-symbol scale, near 448 over the square root of the average power
  function automatic real soft_scale(real average);
    int exponent;
    exponent = octave(average);
    return real'(RootReciprocal[exponent%2][mantissa_index(average, exponent)]) /
        (2.0 ** (exponent / 2));
  endfunction

  // a detector output in Q3.12 units of the average power, rounded to nearest with halves up
  function automatic real normalize(real value, real scale);
    return clamp($floor(value * scale * 4096.0 + 0.5) / 4096.0, -8.0, 8.0 - 1.0 / 4096.0);
  endfunction

  // matched-filter word k (16 is the centre), the pulse scaled so its absolute sum is 2
  function automatic logic [17:0] mf_word(int unsigned index, real samples_per_symbol,
                                          real roll_off);
    real scale;
    real value;
    scale = 0.0;
    for (int k = 0; k < MfTaps; k++)
    scale += absolute(rrc((real'(k) - MfCenter) / samples_per_symbol, roll_off));
    value = rrc((real'(index) - MfCenter) / samples_per_symbol, roll_off);
    return 18'($rtoi(value / scale * 131071.0 + ((value >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // channel settings as the block's configuration fields
  class cbm_refmodel_cfg;
    bit enable = 0;
    int unsigned input_sel = 0;
    int unsigned bin = 3;
    longint unsigned tune = 0;
    logic [23:0] interval = 24'h42AAAB;
    int unsigned epoch_len = 250;
    logic [17:0] mf_words[MfUnique];
    logic [15:0] tr_kp = 16'h6C71;
    logic [15:0] tr_ki = 16'h27AC;
    logic [15:0] cr_kp = 16'h6486;
    logic [15:0] cr_ki = 16'h6768;
    logic [15:0] cr_kf = 16'h7685;
    logic [15:0] cr_k3 = 16'h0000;
    bit fll_enable = 1;
    bit third_enable = 0;
    logic [15:0] car_lock_on = 16'h0800;
    logic [15:0] car_lock_off = 16'h0400;
    logic [15:0] sym_lock_on = 16'h0800;
    logic [15:0] sym_lock_off = 16'h0400;
    logic [15:0] sync_thresh = 16'h999A;
    int unsigned fly_window = 4;
    int unsigned miss_limit = 3;
    real group_delay_ns = NominalDelayNs;
    bit eq_enable = 0;
    bit eq_adapt = 0;
    int unsigned eq_step_gain = 12;
    int unsigned eq_step_delay = 13;
    int unsigned eq_step_ref = 7;
    int unsigned eq_threshold = 16'h0C30;
    int unsigned eq_floor = 8'h0A;
    int unsigned eq_lost = 8'h10;
    logic [31:0] eq_table[TableWords] = '{default: '0};

    // the specification's recommended settings and matched filter for a symbol rate
    function void recommended(real symbol_rate, real roll_off);
      real samples_per_symbol;
      int  step;
      samples_per_symbol = BinRate / symbol_rate;
      step = (symbol_rate < 2.0e6) ? 1 : (symbol_rate < 4.0e6) ? 0 : -1;
      interval = 24'($rtoi(samples_per_symbol / 2.0 * 1048576.0 + 0.5));
      tr_kp = 16'h6C71 + 16'(step) * 16'h0800;
      tr_ki = 16'h27AC + 16'(step) * 16'h0800;
      cr_kp = 16'h6486;
      cr_ki = (step > 0) ? 16'h5F68 : 16'h6768;
      cr_kf = (step > 0) ? 16'h6E85 : 16'h7685;
      for (int k = 0; k < MfUnique; k++) mf_words[k] = mf_word(k, samples_per_symbol, roll_off);
    endfunction

    function real tap(int unsigned k);
      return real'($signed(mf_words[(k<=MfCenter)?k : MfTaps-1-k])) / 65536.0;
    endfunction

    // pulse table words for a symbol rate: the transmit pulse through the bin response and
    // the recommended matched filter, 1 at its centre
    function void recommended_eq(real symbol_rate, real roll_off);
      recommended_table(symbol_rate, roll_off, eq_table);
    endfunction
  endclass

  typedef struct {
    int unsigned channel;
    int unsigned gen;
    logic [TimecodeW-1:0] timecode;
    logic [15:0] crc_rx;
    bit crc_ok;
    bit polarity;
    bit slip;
    bit car_lock;
    bit sym_lock;
    bit frame_lock;
    real esn0;
    bit toa_valid;
    real toa_position;
    real toa_tb_ns;
    real soft_mean;
    real margin;
    longint detect_frame;
    longint complete_frame;
  } ref_record_t;

  typedef struct {
    real freq;
    real phase;
  } correction_t;

  // one demodulator channel fed with its bin, one token per frame
  class cbm_refmodel_channel;
    int unsigned index;
    cbm_refmodel_cfg cfg;
    int unsigned gen = 0;
    longint first_sample = 0;

    // mixer and matched filter
    real accumulator;
    correction_t corr_delay[CorrDelay];
    complex_t line[MfTaps];
    complex_t history[4];

    // equalizer, between the interpolator and the timing path
    cbm_eq_model eq;

    // timing schedule and loop
    int count;
    real mu;
    bit next_on_time;
    real timing_delay[TimingDelay];
    real timing_corr;
    int unsigned settle;
    real timing_integ;
    complex_t last_on;
    complex_t last_mid;
    real power_avg;
    real timing_power;
    real soft_avg;
    real timing_scale;
    int warm;
    real sym_level;
    bit sym_lock;

    // carrier loop, on the undelayed interpolants
    complex_t carrier_last_on;
    int carrier_warm;
    real freq;
    real phase;
    real drift;
    real car_level;
    bit car_lock;
    bit present;
    bit trial;
    int unsigned miss;
    real power_floor;
    int unsigned clears;

    // frame sync
    real soft_window[SyncSymbols];
    real level;
    real candidate_corr;
    real positions[SyncSymbols];
    longint symbol_count;
    int run_count;
    bit frame_lock;
    bit candidate;
    bit polarity;
    longint fly_count;
    int misses;
    bit frame_car_lock;
    bit frame_sym_lock;
    bit collecting;
    int collect_count;
    logic [111:0] collect_bits;
    ref_record_t pending;
    real moment2;
    real moment4;
    int moment_count;
    real soft_sum;
    real smallest_soft;

    ref_record_t records[$];

    function new(int unsigned channel_index);
      index = channel_index;
      cfg   = new();
      eq    = new();
      reset();
    endfunction

    function void reset();
      accumulator = 0.0;
      foreach (corr_delay[i]) corr_delay[i] = '{0.0, 0.0};
      foreach (line[i]) line[i] = '{0.0, 0.0};
      foreach (history[i]) history[i] = '{0.0, 0.0};
      count = 0;
      mu = 0.0;
      next_on_time = 1;
      foreach (timing_delay[i]) timing_delay[i] = 0.0;
      timing_corr = 0.0;
      settle = 0;
      timing_integ = 0.0;
      last_on = '{0.0, 0.0};
      last_mid = '{0.0, 0.0};
      power_avg = 0.0;
      timing_power = 0.0;
      soft_avg = 0.0;
      timing_scale = norm_scale(0.0);
      warm = 0;
      sym_level = 0.0;
      sym_lock = 0;
      carrier_last_on = '{0.0, 0.0};
      carrier_warm = 0;
      freq = 0.0;
      phase = 0.0;
      drift = 0.0;
      car_level = 0.0;
      car_lock = 0;
      present = 0;
      trial = 0;
      miss = 0;
      power_floor = 0.0;
      clears = 0;
      foreach (soft_window[i]) soft_window[i] = 0.0;
      level = 0.0;
      candidate_corr = 0.0;
      foreach (positions[i]) positions[i] = 0.0;
      symbol_count = 0;
      run_count = 0;
      frame_lock = 0;
      candidate = 0;
      polarity = 0;
      fly_count = 0;
      misses = 0;
      frame_car_lock = 0;
      frame_sym_lock = 0;
      collecting = 0;
      collect_count = 0;
      moment2 = 0.0;
      moment4 = 0.0;
      moment_count = 0;
      soft_sum = 0.0;
      smallest_soft = 1.0e30;
    endfunction

    function void channel_reset();
      reset();
      present_eq();
      eq.channel_reset();
      gen = (gen + 1) % 16;
    endfunction

    function void present_eq();
      eq.cfg_on = cfg.eq_enable;
      eq.cfg_adapt = cfg.eq_adapt;
      eq.cfg_step_gain = cfg.eq_step_gain;
      eq.cfg_step_delay = cfg.eq_step_delay;
      eq.cfg_step_ref = cfg.eq_step_ref;
      eq.cfg_threshold = cfg.eq_threshold;
      eq.cfg_floor = cfg.eq_floor;
      eq.cfg_lost = cfg.eq_lost;
      eq.car_lock = car_lock;
      eq.sym_lock = sym_lock;
    endfunction

    // the pulse table as written over the bus before the run
    function void load_eq_table();
      eq.load_table(cfg.eq_table);
    endfunction

    // one data token: bin sample of frame f
    function void push(complex_t bin_sample, longint frame);
      complex_t mixed;
      complex_t filtered;
      correction_t used;
      real step;
      eq_point_t interpolant;

      // mixer, with the carrier corrections of three tokens ago
      used = corr_delay[0];
      mixed = cscale(cmul(bin_sample, cexp(-2.0 * Pi * (accumulator + used.phase))), MixerGain);
      accumulator = wrap_half(accumulator + real'(cfg.tune) / 4294967296.0 + used.freq);

      // matched filter
      for (int i = MfTaps - 1; i > 0; i--) line[i] = line[i-1];
      line[0]  = mixed;
      filtered = '{0.0, 0.0};
      for (int i = 0; i < MfTaps; i++) filtered = cadd(filtered, cscale(line[i], cfg.tap(i)));
      for (int i = 3; i > 0; i--) history[i] = history[i-1];
      history[0] = filtered;

      // interpolation schedule, with the timing correction of two tokens ago
      step = clamp(real'(cfg.interval) / 1048576.0 + timing_delay[0], 1.0, 17.0);
      interpolant = no_point();
      if (count == 0) begin
        complex_t y;
        interpolant.position = real'(frame - 2) + mu;
        interpolant.on_time = next_on_time;
        interpolant.valid = 1;
        y = interpolate(interpolant.position - $floor(interpolant.position));
        interpolant.re = y.re;
        interpolant.im = y.im;
        count = int'($floor(mu + step)) - 1;
        mu = mu + step - $floor(mu + step);
        next_on_time = !next_on_time;
      end else begin
        count--;
      end

      // every data token is one of the equalizer's tokens, with or without an interpolant
      present_eq();
      strobe(interpolant, eq.token(interpolant), frame);

      for (int i = 0; i < TimingDelay - 1; i++) timing_delay[i] = timing_delay[i+1];
      timing_delay[TimingDelay-1] = timing_corr;
      for (int i = 0; i < CorrDelay - 1; i++) corr_delay[i] = corr_delay[i+1];
      corr_delay[CorrDelay-1] = '{freq, phase};
    endfunction

    // cubic lagrange between x(n-2) and x(n-1)
    function complex_t interpolate(real fraction);
      complex_t y;
      real a, b, c, d;
      real weight[4];
      weight[0] = -fraction * (fraction - 1.0) * (fraction - 2.0) / 6.0;
      weight[1] = (fraction + 1.0) * (fraction - 1.0) * (fraction - 2.0) / 2.0;
      weight[2] = -(fraction + 1.0) * fraction * (fraction - 2.0) / 2.0;
      weight[3] = (fraction + 1.0) * fraction * (fraction - 1.0) / 6.0;
      y = '{0.0, 0.0};
      for (int i = 0; i < 4; i++) y = cadd(y, cscale(history[3-i], weight[i]));
      return y;
    endfunction

    // the carrier path takes the undelayed interpolant, the timing path the equalizer's output,
    // which is the same point in the same token while the channel is on the undelayed path
    function void strobe(eq_point_t undelayed, eq_point_t equalized, longint frame);
      complex_t x;
      complex_t y;
      bit  carrier_on;
      bit  timing_on;
      real scale;
      real soft_gain;
      bit  car_lock_in;
      bit  sym_lock_in;
      real average;

      x = '{undelayed.re, undelayed.im};
      y = '{equalized.re, equalized.im};
      if (equalized.valid && !equalized.on_time) last_mid = y;
      carrier_on = undelayed.valid && undelayed.on_time;
      timing_on  = equalized.valid && equalized.on_time;
      if (!carrier_on && !timing_on) return;

      average = power_avg / 16.0;
      scale = norm_scale(average);
      car_lock_in = car_lock;
      sym_lock_in = sym_lock;

      // timing takes the previous strobe's scale, whose average does not yet hold last_on
      if (timing_on) begin
        if (warm == 16) timing_update(y, timing_scale);
        timing_scale = norm_scale(timing_power / 256.0);
      end
      if (carrier_on && carrier_warm == 16) carrier_update(x, scale, car_lock_in);

      // the first strobe after a reset gives a zero soft symbol
      if (timing_on) begin
        soft_gain = (warm == 0) ? 0.0 : soft_scale(soft_avg / 64.0);
        soft_avg = (warm == 0) ? 64.0 * cnorm(y) : soft_avg + cnorm(y) - soft_avg / 64.0;
      end

      if (carrier_on) begin
        power_avg = (carrier_warm == 0) ? 16.0 * cnorm(x) :
            power_avg + cnorm(x) - power_avg / 16.0;
        if (carrier_warm < 16) carrier_warm++;
        carrier_last_on = x;
      end

      // timing's own average spans 256 strobes under symbol lock
      if (timing_on) begin
        if (warm == 0) timing_power = 256.0 * cnorm(y);
        else if (sym_lock_in) timing_power = timing_power + cnorm(y) - timing_power / 256.0;
        else timing_power = timing_power + 16.0 * cnorm(y) - timing_power / 16.0;
        if (warm < 16) warm++;
        last_on = y;
        symbol_step(y, soft_gain, equalized.position, frame, car_lock_in, sym_lock_in);
      end
    endfunction

    // gardner detector, proportional-integral loop and the eye-opening lock detector
    function void timing_update(complex_t y, real scale);
      real error;
      int  boost;
      int  settling;
      error = normalize((last_on.re - y.re) * last_mid.re + (last_on.im - y.im) * last_mid.im,
                        scale);
      boost = sym_lock ? 0 : 1;
      settling = sym_lock && settle < SettleStrobes;
      timing_integ = clamp(timing_integ + gain(error, cfg.tr_ki, 5 * boost + settling) / 2.0 /
                           TimingUnit, -IntegLimit, IntegLimit);
      timing_corr = clamp(gain(error, cfg.tr_kp, 4 * boost + settling) / 2.0 / TimingUnit +
                          timing_integ, -CorrLimit, CorrLimit - 1.0 / TimingUnit);
      settle = !sym_lock ? 0 : settling ? settle + 1 : settle;
      if (cmul(last_on, cconj(y)).re < 0.0) begin
        real level;
        sym_level += normalize(
            (real_square(last_on) + real_square(y)) / 2.0 - real_square(last_mid), scale
        ) - sym_level / 64.0;
        level = sym_level / 64.0;
        // the on threshold drops by a quarter while the carrier is locked
        if (!sym_lock && level > real'(car_lock ? cfg.sym_lock_on - (cfg.sym_lock_on >> 2)
                                                : cfg.sym_lock_on) / 4096.0) sym_lock = 1;
        else if (sym_lock && level < real'(cfg.sym_lock_off) / 4096.0) sym_lock = 0;
      end
    endfunction

    // costas loop with the frequency-locked aid until carrier lock, held at zero while no
    // signal is present
    function void carrier_update(complex_t y, real scale, bit lock_before);
      real phase_error;
      real cross_product;
      real freq_error;
      real level;
      bit  near;
      bit  unknown;
      bit  step;
      bit  held;
      bit  pass;
      bit  retry;
      bit  released;
      bit  drop;
      bit  hold;
      bit  quarter;
      phase_error = normalize(y.re * y.im, scale);
      cross_product = carrier_last_on.re * y.im - carrier_last_on.im * y.re;
      freq_error = normalize((cmul(carrier_last_on, cconj(y)).re < 0.0) ? -cross_product :
                             cross_product, scale);

      // signal presence: the short power average against the floor, both before this strobe
      unknown = power_floor == 0.0;
      step = !unknown && 2.0 * (power_avg / 16.0) > 5.0 * (power_floor / FloorLength);
      held = !lock_before && !present;
      pass = !lock_before && (!present || trial) && step;
      retry = held && !pass && (unknown || miss == DropStrobes - 1);
      released = pass || retry;
      drop = !lock_before && present && !pass && miss == DropStrobes - 1;
      hold = !lock_before && !released && (!present || drop);

      // the floor is seeded once the short average has settled in the reset's trial, and
      // then learns only while held, where the loop sits at the bin's nominal frequency
      if (unknown && miss == SeedMiss) power_floor = FloorLength * (power_avg / 16.0);
      else if (held && !released)
        power_floor = power_floor + cnorm(y) - power_floor / FloorLength;
      miss = (lock_before || released || drop) ? 0 : miss + 1;
      if (released) trial = retry;
      present = lock_before || released || (present && !drop);
      if (released || drop) clears++;
      if (released) begin
        freq  = 0.0;
        phase = 0.0;
        drift = 0.0;
      end

      // the aid runs at twice its gain far from lock and at half once the lock level, already
      // updated, nears lock
      car_level += normalize(real_square(y), scale) - car_level / 128.0;
      level = car_level / 128.0;
      near = level > real'(cfg.car_lock_off >> 1) / 4096.0;

      // A level below minus half the off threshold puts the phase more than 45 degrees off the
      // axis on average, so the phase turns a quarter cycle and the lock average restarts from
      // zero, which gives noise no head start towards lock.
      quarter = level < -real'(cfg.car_lock_off >> 1) / 4096.0;

      drift = cfg.third_enable ? drift + gain(phase_error, cfg.cr_k3, 0) / FreqUnit : 0.0;
      freq += gain(phase_error, cfg.cr_ki, 0) / FreqUnit + drift;
      if (cfg.fll_enable && !lock_before)
        freq += gain(freq_error, cfg.cr_kf, near ? -1 : 1) / FreqUnit;
      phase = wrap_half(phase + gain(phase_error, cfg.cr_kp, 0) / PhaseUnit +
                        (quarter ? 0.25 : 0.0));
      if (quarter) car_level = 0.0;
      if (hold) begin
        freq  = 0.0;
        phase = 0.0;
        drift = 0.0;
      end

      if (!car_lock && level > real'(cfg.car_lock_on) / 4096.0) car_lock = 1;
      else if (car_lock && level < real'(cfg.car_lock_off) / 4096.0) car_lock = 0;
    endfunction

    // soft symbol and moments of one on-time strobe, then frame sync
    function void symbol_step(complex_t y, real soft_gain, real position, longint frame,
                              bit car_lock_in, bit sym_lock_in);
      complex_t scaled;
      real soft_value;
      real power;
      scaled.re = clamp(y.re * soft_gain, -32768.0, 32767.0);
      scaled.im = clamp(y.im * soft_gain, -32768.0, 32767.0);
      soft_value = clamp(scaled.re / 16.0, -2048.0, 2047.0);
      power = cnorm(scaled) / 256.0;
      moment2 += power;
      moment4 += power * power;
      moment_count++;
      soft_sum += absolute(soft_value);
      frame_step(soft_value, power, position, frame, car_lock_in, sym_lock_in);
    endfunction

    function void frame_step(real s, real power, real position, longint frame, bit car_lock_in,
                             bit sym_lock_in);
      real corr;
      real threshold;
      bit  hit;
      bit  in_window;

      // soft symbols, newest last, and the signal level
      for (int i = 0; i < SyncSymbols - 1; i++) soft_window[i] = soft_window[i+1];
      soft_window[SyncSymbols-1] = s;
      symbol_count++;
      if (symbol_count <= SyncSymbols) level += power;
      else level += power - level / SyncSymbols;
      toa_step(position, sym_lock_in);

      corr = 0.0;
      for (int j = 0; j < SyncSymbols; j++)
      corr += SyncWord[63-j] ? -soft_window[j] : soft_window[j];
      threshold = real'(cfg.sync_thresh) / 65536.0;
      hit = symbol_count >= SyncSymbols && corr * corr >= threshold * threshold * 64.0 * level;

      // a candidate gives way to a stronger hit, even on its last crc symbol
      if (collecting) begin
        if (candidate && hit && absolute(corr) > candidate_corr)
          detect(corr, frame, car_lock_in, sym_lock_in);
        else collect(s, frame, car_lock_in, sym_lock_in);
        return;
      end

      if (!frame_lock && !candidate) begin
        if (hit) detect(corr, frame, car_lock_in, sym_lock_in);
        return;
      end

      fly_count++;
      in_window = fly_count >= window_low() &&
          fly_count <= longint'(cfg.epoch_len) + longint'(cfg.fly_window);

      // waiting for confirmation one epoch after the candidate
      if (candidate) begin
        if (hit && in_window) begin
          detect(corr, frame, car_lock_in, sym_lock_in);
          candidate  = 0;
          frame_lock = 1;
        end else if (hit && absolute(corr) > candidate_corr) begin
          detect(corr, frame, car_lock_in, sym_lock_in);
        end else if (fly_count >= longint'(cfg.epoch_len) + longint'(cfg.fly_window)) begin
          candidate = 0;
        end
        return;
      end

      // flywheel in lock
      if (hit && in_window) begin
        detect(corr, frame, car_lock_in, sym_lock_in);
      end else if (fly_count == longint'(cfg.epoch_len) + longint'(cfg.fly_window)) begin
        misses++;
        fly_count -= longint'(cfg.epoch_len);
        if (misses >= ((cfg.miss_limit == 0) ? 1 : cfg.miss_limit)) frame_lock = 0;
      end
    endfunction

    function longint window_low();
      longint low;
      low = longint'(cfg.epoch_len) - longint'(cfg.fly_window);
      return (low < 0) ? 0 : low;
    endfunction

    // a detection in lock, or a candidate from hunt, which locks on its own passing crc or on a
    // confirming hit one epoch later
    function void detect(real corr, longint frame, bit car_lock_in, bit sym_lock_in);
      bit inverted;
      inverted = corr < 0.0;
      pending = '{default: 0};
      pending.channel = index;
      pending.gen = gen;
      pending.slip = frame_lock && (inverted != polarity);
      polarity = inverted;
      pending.polarity = inverted;
      candidate_corr = absolute(corr);
      candidate = !frame_lock;
      misses = 0;
      fly_count = 0;
      pending.detect_frame = frame;
      toa_fit();
      frame_car_lock = car_lock_in;
      frame_sym_lock = sym_lock_in;
      collecting = 1;
      collect_count = 0;
      collect_bits = '0;
      smallest_soft = 1.0e30;
    endfunction

    function void collect(real s, longint frame, bit car_lock_in, bit sym_lock_in);
      fly_count++;
      frame_car_lock &= car_lock_in;
      frame_sym_lock &= sym_lock_in;
      collect_bits = {collect_bits[110:0], (s < 0.0) ^ polarity};
      if (absolute(s) < smallest_soft) smallest_soft = absolute(s);
      collect_count++;
      if (collect_count == 112) begin
        collecting = 0;
        complete(frame);
      end
    endfunction

    // sliding window of strobe positions; a restart fills it with copies of one position
    function void toa_step(real position, bit locked);
      bit restart;
      restart = symbol_count == 1 || position - positions[SyncSymbols-1] < 0.0 ||
          position - positions[SyncSymbols-1] > MaxSpacing;
      if (restart) begin
        foreach (positions[k]) positions[k] = position;
        run_count = locked ? 1 : 0;
      end else begin
        for (int k = 0; k < SyncSymbols - 1; k++) positions[k] = positions[k+1];
        positions[SyncSymbols-1] = position;
        if (!locked) run_count = 0;
        else if (run_count < SyncSymbols) run_count++;
      end
    endfunction

    // least-squares line through the 64 sync strobes, intercept at the first
    function void toa_fit();
      real sum0;
      real sum1;
      real reference;
      reference = positions[SyncSymbols-1];
      sum0 = 0.0;
      sum1 = 0.0;
      for (int k = 0; k < SyncSymbols; k++) begin
        sum0 += positions[k] - reference;
        sum1 += real'(k) * (positions[k] - reference);
      end
      pending.toa_position = reference + (254.0 * sum0 - 6.0 * sum1) / 4160.0;
      pending.toa_valid = run_count == SyncSymbols;
      pending.toa_tb_ns = position_to_tb_ns(pending.toa_position) - cfg.group_delay_ns;
    endfunction

    // a position maps to the cycle in which the frame counter passes it, as the block's ToA does
    function real position_to_tb_ns(real position);
      return (real'(first_sample) + real'(Decimation) * position) * SamplePeriodNs;
    endfunction

    function void complete(longint frame);
      logic [15:0] crc;
      real m2;
      real m4;
      real signal;
      pending.timecode = collect_bits[111:16];
      pending.crc_rx = collect_bits[15:0];
      crc = crc16_bits(pending.timecode);
      pending.crc_ok = crc == pending.crc_rx;
      pending.car_lock = frame_car_lock;
      pending.sym_lock = frame_sym_lock;
      pending.toa_valid &= pending.crc_ok;
      if (candidate && pending.crc_ok) begin
        candidate  = 0;
        frame_lock = 1;
      end
      pending.frame_lock = frame_lock;
      pending.complete_frame = frame;
      m2 = (moment_count > 0) ? moment2 / moment_count : 0.0;
      m4 = (moment_count > 0) ? moment4 / moment_count : 0.0;
      signal = 2.0 * m2 * m2 - m4;
      signal = (signal > 0.0) ? $sqrt(signal) : 0.0;
      pending.esn0 = (m2 - signal > 0.0) ? signal / (m2 - signal) : 1.0e6;
      pending.soft_mean = (moment_count > 0) ? soft_sum / moment_count : 0.0;
      pending.margin = (pending.soft_mean > 0.0) ? smallest_soft / pending.soft_mean : 0.0;
      soft_sum = 0.0;
      moment2 = 0.0;
      moment4 = 0.0;
      moment_count = 0;
      records.push_back(pending);
    endfunction
  endclass

  // channelizer of one adc input, in double precision
  class cbm_refmodel_chz;
    real prototype[PrototypeTaps];
    real history[History];
    longint sample_index;
    real dc;
    bit dc_enable = 1;
    int unsigned dc_shift = 16;
    real branch[Bins];
    complex_t twiddle[Bins];

    function new();
      design_prototype();
      foreach (twiddle[m]) twiddle[m] = cexp(2.0 * Pi * real'(m) / Bins);
      reset();
    endfunction

    function void reset();
      foreach (history[i]) history[i] = 0.0;
      sample_index = 0;
      dc = 0.0;
    endfunction

    // kaiser-windowed sinc, used until the product coefficients are loaded
    function void design_prototype();
      real beta;
      real sum;
      real i0_beta;
      beta = 9.0;
      i0_beta = bessel_i0(beta);
      sum = 0.0;
      for (int n = 0; n < PrototypeTaps; n++) begin
        real t;
        real x;
        real window;
        t = real'(n) - (PrototypeTaps - 1) / 2.0;
        x = 2.0 * t / (PrototypeTaps - 1);
        window = bessel_i0(beta * $sqrt(1.0 - x * x)) / i0_beta;
        prototype[n] = window * ((t == 0.0) ? 1.0 : $sin(Pi * t / 32.0) / (Pi * t / 32.0));
        sum += prototype[n];
      end
      foreach (prototype[n]) prototype[n] = prototype[n] / sum;
    endfunction

    static function real bessel_i0(real x);
      real term;
      real sum;
      term = 1.0;
      sum  = 1.0;
      for (int k = 1; k < 40; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    function void load_prototype(real coef[]);
      foreach (prototype[n]) prototype[n] = coef[n];
    endfunction

    // returns 1 when a frame completes; branch sums then hold its 32 polyphase sums
    function bit push(real x);
      real y;
      int  newest;
      y = x;
      if (dc_enable) begin
        y = x - dc;
        dc += y / real'(64'd1 << dc_shift);
      end
      newest = int'(sample_index % History);
      history[newest] = y;
      sample_index++;
      if (sample_index % Decimation != 0) return 0;
      for (int r = 0; r < Bins; r++) begin
        real acc;
        acc = 0.0;
        for (int q = 0; q < PrototypeTaps / Bins; q++) begin
          int tap;
          int slot;
          tap  = r + Bins * q;
          slot = newest - tap;
          if (slot < 0) slot += History;
          if (longint'(tap) < sample_index) acc += prototype[tap] * history[slot];
        end
        branch[r] = acc;
      end
      return 1;
    endfunction

    // bin k of the newest frame m: (-1)^km 2^-13 sum c_j y[16m+15-j] exp(+i 2 pi j k / 32)
    function complex_t bin(int unsigned k);
      complex_t acc;
      longint   frame;
      acc   = '{0.0, 0.0};
      frame = sample_index / Decimation - 1;
      for (int r = 0; r < Bins; r++) acc = cadd(acc, cscale(twiddle[(r*k)%Bins], branch[r]));
      if ((longint'(k) * frame) % 2 == 1) acc = cscale(acc, -1.0);
      return cscale(acc, 1.0 / 8192.0);
    endfunction
  endclass

  class cbm_refmodel;
    int unsigned num_inputs;
    int unsigned num_channels;
    cbm_refmodel_chz chz[];
    cbm_refmodel_channel channels[];
    longint frame;

    function new(int unsigned inputs, int unsigned channel_count);
      num_inputs = inputs;
      num_channels = channel_count;
      chz = new[inputs];
      foreach (chz[i]) chz[i] = new();
      channels = new[channel_count];
      foreach (channels[c]) channels[c] = new(c);
      frame = 0;
    endfunction

    // sample index of the first step, so that positions convert to testbench time
    function void set_first_sample(longint index);
      foreach (channels[c]) channels[c].first_sample = index;
    endfunction

    // one cycle: the received adc value of every input, in codes
    function void step(const ref int value[]);
      bit done;
      done = 0;
      foreach (chz[i]) done = chz[i].push(real'(value[i]));
      if (!done) return;
      foreach (channels[c]) begin
        if (channels[c].cfg.enable)
          channels[c].push(chz[channels[c].cfg.input_sel].bin(channels[c].cfg.bin), frame);
      end
      frame++;
    endfunction

    function bit pop(output ref_record_t record);
      foreach (channels[c]) begin
        if (channels[c].records.size() > 0) begin
          record = channels[c].records.pop_front();
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

endpackage
