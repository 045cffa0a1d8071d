package cbm_refmodel_pkg;

  import cbm_tx_format_pkg::*;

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
  localparam int unsigned FllBlock = 32;

  // matched-filter centre and prototype centre, from an adc sample to the position grid
  localparam real NominalDelayNs = (Decimation * MfCenter + (PrototypeTaps - 1) / 2.0 -
                                    (Decimation - 1)) * SamplePeriodNs;
  localparam real TimingDamping = 1.0;
  localparam real GardnerGain = 0.73;
  localparam real FreqLimit = 0.016;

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

  // channel settings in natural units; the testbench derives them from its register writes
  class cbm_refmodel_cfg;
    bit enable = 0;
    int unsigned input_sel = 0;
    int unsigned bin = 3;
    longint unsigned tune = 0;
    real interval = 4.1666666667;
    int unsigned epoch_len = 250;
    real mf_coef[MfTaps];
    real timing_bandwidth = 0.004;
    real carrier_bandwidth = 0.04;
    real fll_bandwidth = 0.002;
    bit fll_enable = 1;
    real car_lock_on = 0.6;
    real car_lock_off = 0.4;
    real sym_lock_on = 0.6;
    real sym_lock_off = 0.4;
    real sync_thresh = 19.2;
    bit normalize_soft = 1;
    int unsigned fly_window = 2;
    int unsigned miss_limit = 3;
    real group_delay_ns = NominalDelayNs;

    // matched filter taps for a symbol rate, unit gain at the symbol peak
    function void set_rrc(real samples_per_symbol, real roll_off);
      real energy;
      energy = 0.0;
      for (int i = 0; i < MfTaps; i++) begin
        mf_coef[i] = rrc((real'(i) - MfCenter) / samples_per_symbol, roll_off);
        energy += mf_coef[i] * mf_coef[i];
      end
      foreach (mf_coef[i]) mf_coef[i] = mf_coef[i] / $sqrt(energy);
      interval = samples_per_symbol / 2.0;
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
    longint detect_frame;
    longint complete_frame;
  } ref_record_t;

  // one demodulator channel fed with its bin, one sample per frame
  class cbm_refmodel_channel;
    int unsigned index;
    cbm_refmodel_cfg cfg;
    int unsigned gen = 0;
    longint first_sample = 0;

    // mixer and matched filter
    real mixer_cycles;
    real freq_corr;
    real phase_corr;
    complex_t mf_line[MfTaps];
    complex_t mf_out[4];
    longint sample_count;

    // timing loop
    real timing_kp;
    real timing_ki;
    real next_position;
    real timing_integ;
    bit next_on_time;
    complex_t last_on;
    complex_t last_mid;
    bit have_on;
    real amplitude;
    real energy_on;
    real energy_mid;
    bit sym_lock;

    // carrier loop and fll
    complex_t fll_last;
    complex_t fll_accum;
    int fll_count;
    real lock_metric;
    bit car_lock;

    // frame sync
    real soft_window[SyncSymbols];
    real positions[SyncSymbols];
    longint symbol_count;
    int run_count;
    bit frame_lock;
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

    ref_record_t records[$];
    longint unsigned detect_count;
    longint unsigned slip_count;
    longint unsigned crc_error_count;

    function new(int unsigned channel_index);
      index = channel_index;
      cfg   = new();
      reset();
    endfunction

    // second-order loop gains from the noise bandwidth, per symbol
    function void loop_gains();
      real theta;
      real denominator;
      theta = cfg.timing_bandwidth / (TimingDamping + 0.25 / TimingDamping);
      denominator = 1.0 + 2.0 * TimingDamping * theta + theta * theta;
      timing_kp = 4.0 * TimingDamping * theta / denominator / GardnerGain;
      timing_ki = 4.0 * theta * theta / denominator / GardnerGain;
    endfunction

    function void reset();
      mixer_cycles = 0.0;
      freq_corr = 0.0;
      phase_corr = 0.0;
      foreach (mf_line[i]) mf_line[i] = '{0.0, 0.0};
      foreach (mf_out[i]) mf_out[i] = '{0.0, 0.0};
      sample_count = 0;
      next_position = -1.0;
      timing_integ = 0.0;
      next_on_time = 1;
      have_on = 0;
      amplitude = 0.0;
      energy_on = 0.0;
      energy_mid = 0.0;
      sym_lock = 0;
      fll_last = '{0.0, 0.0};
      fll_accum = '{0.0, 0.0};
      fll_count = 0;
      lock_metric = 0.0;
      car_lock = 0;
      foreach (soft_window[i]) soft_window[i] = 0.0;
      foreach (positions[i]) positions[i] = 0.0;
      symbol_count = 0;
      run_count = 0;
      frame_lock = 0;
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
    endfunction

    function void channel_reset();
      reset();
      gen = (gen + 1) % 16;
    endfunction

    // one bin sample of frame m
    function void push(complex_t bin_sample, longint frame);
      complex_t mixed;
      complex_t acc;

      // mixer
      mixed = cscale(cmul(bin_sample, cexp(-2.0 * Pi * (mixer_cycles + phase_corr))), MixerGain);
      mixer_cycles = wrap_half(mixer_cycles + real'(cfg.tune) / 4294967296.0 + freq_corr);

      // matched filter, output index equals the frame
      for (int i = MfTaps - 1; i > 0; i--) mf_line[i] = mf_line[i-1];
      mf_line[0] = mixed;
      acc = '{0.0, 0.0};
      for (int i = 0; i < MfTaps; i++) acc = cadd(acc, cscale(mf_line[i], cfg.mf_coef[i]));
      for (int i = 3; i > 0; i--) mf_out[i] = mf_out[i-1];
      mf_out[0] = acc;
      sample_count++;
      if (cfg.fll_enable) fll_step(acc);
      if (sample_count < MfTaps + 4) return;

      // interpolants that the newest sample completes
      if (next_position < real'(frame) - 2.0) next_position = real'(frame) - 2.0;
      while (next_position < real'(frame) - 1.0) timing_step(frame);
    endfunction

    // frequency-locked aid on the squared matched-filter output
    function void fll_step(complex_t y);
      complex_t squared;
      squared   = cmul(y, y);
      fll_accum = cadd(fll_accum, cmul(squared, cconj(fll_last)));
      fll_last  = squared;
      fll_count++;
      if (fll_count == FllBlock) begin
        real error;
        if (!car_lock && cnorm(fll_accum) > 0.0) begin
          error = $atan2(fll_accum.im, fll_accum.re) / (4.0 * Pi);
          freq_corr += cfg.fll_bandwidth * FllBlock * error;
          if (freq_corr > FreqLimit) freq_corr = FreqLimit;
          if (freq_corr < -FreqLimit) freq_corr = -FreqLimit;
        end
        fll_accum = '{0.0, 0.0};
        fll_count = 0;
      end
    endfunction

    // cubic farrow interpolation between the two middle samples
    function complex_t interpolate(real mu);
      complex_t y[4];
      complex_t c0, c1, c2, c3;
      // y[0] is base-1, y[3] is base+2
      y[0] = mf_out[3];
      y[1] = mf_out[2];
      y[2] = mf_out[1];
      y[3] = mf_out[0];
      c0 = y[1];
      c1.re = -y[0].re / 3.0 - y[1].re / 2.0 + y[2].re - y[3].re / 6.0;
      c1.im = -y[0].im / 3.0 - y[1].im / 2.0 + y[2].im - y[3].im / 6.0;
      c2.re = y[0].re / 2.0 - y[1].re + y[2].re / 2.0;
      c2.im = y[0].im / 2.0 - y[1].im + y[2].im / 2.0;
      c3.re = -y[0].re / 6.0 + y[1].re / 2.0 - y[2].re / 2.0 + y[3].re / 6.0;
      c3.im = -y[0].im / 6.0 + y[1].im / 2.0 - y[2].im / 2.0 + y[3].im / 6.0;
      return cadd(c0, cscale(cadd(c1, cscale(cadd(c2, cscale(c3, mu)), mu)), mu));
    endfunction

    function void timing_step(longint frame);
      real position;
      real mu;
      complex_t y;
      real step;

      loop_gains();
      position = next_position;
      mu = position - $floor(position);
      y = interpolate(mu);
      step = cfg.interval;

      if (next_on_time) begin
        if (have_on) begin
          real error;
          real gain;
          error = (last_mid.re * (last_on.re - y.re) + last_mid.im * (last_on.im - y.im));
          gain  = (amplitude > 0.0) ? 1.0 / (amplitude * amplitude) : 0.0;
          error = error * gain;
          if (error > 1.0) error = 1.0;
          if (error < -1.0) error = -1.0;
          timing_integ += timing_ki * error * 2.0 * cfg.interval;
          step = cfg.interval + timing_kp * error * 2.0 * cfg.interval + timing_integ;
        end
        amplitude = (amplitude == 0.0) ? $sqrt(cnorm(y)) :
            amplitude + ($sqrt(cnorm(y)) - amplitude) / 64.0;
        energy_on += (cnorm(y) - energy_on) / 64.0;
        if (have_on && cmul(last_on, cconj(y)).re < 0.0)
          energy_mid += (cnorm(last_mid) - energy_mid) / 32.0;
        last_on = y;
        have_on = 1;
        symbol_step(y, position, frame);
      end else begin
        last_mid = y;
      end

      // symbol lock from the energy left at transition midpoints
      if (energy_on > 0.0) begin
        real ratio;
        ratio = 1.0 - energy_mid / energy_on;
        if (!sym_lock && ratio > cfg.sym_lock_on) sym_lock = 1;
        else if (sym_lock && ratio < cfg.sym_lock_off) sym_lock = 0;
      end

      next_on_time  = !next_on_time;
      next_position = position + step;
    endfunction

    // costas loop, lock detector and frame sync on one on-time interpolant
    function void symbol_step(complex_t y, real position, longint frame);
      real error;
      real normalized;
      real metric;
      real s;
      real omega;

      error = $atan(y.im / ((y.re == 0.0) ? 1.0e-30 : y.re)) / (2.0 * Pi);
      omega = cfg.carrier_bandwidth;
      phase_corr = wrap_half(phase_corr + 2.0 * omega * error);
      freq_corr += omega * omega * error / (2.0 * cfg.interval);

      normalized = cnorm(y);
      metric = (normalized > 0.0) ? (y.re * y.re - y.im * y.im) / normalized : 0.0;
      lock_metric += (metric - lock_metric) / 64.0;
      if (!car_lock && lock_metric > cfg.car_lock_on) car_lock = 1;
      else if (car_lock && lock_metric < cfg.car_lock_off) car_lock = 0;

      s = (amplitude > 0.0) ? y.re / amplitude : 0.0;
      moment2 += normalized;
      moment4 += normalized * normalized;
      moment_count++;
      frame_step(s, position, frame);
    endfunction

    function void frame_step(real s, real position, longint frame);
      real corr;
      bit  hit;
      bit  in_window;

      // soft symbols, newest last
      for (int i = 0; i < SyncSymbols - 1; i++) soft_window[i] = soft_window[i+1];
      soft_window[SyncSymbols-1] = s;
      symbol_count++;
      toa_step(position);

      if (collecting) begin
        fly_count++;
        frame_car_lock &= car_lock;
        frame_sym_lock &= sym_lock;
        collect_bits = {collect_bits[110:0], (s < 0.0) ^ polarity};
        collect_count++;
        if (collect_count == 112) begin
          collecting = 0;
          complete(frame);
        end
        return;
      end
      if (frame_lock) fly_count++;

      corr = 0.0;
      for (int j = 0; j < SyncSymbols; j++)
      corr += SyncWord[63-j] ? -soft_window[j] : soft_window[j];
      hit = symbol_count >= SyncSymbols && (corr >= 2.0 * cfg.sync_thresh || corr <= -2.0 * cfg.sync_thresh);
      in_window = !frame_lock || (fly_count >= longint'(cfg.epoch_len) - cfg.fly_window &&
                                  fly_count <= longint'(cfg.epoch_len) + cfg.fly_window);

      if (hit && in_window) begin
        bit inverted;
        inverted = corr < 0.0;
        pending = '{default: 0};
        pending.channel = index;
        pending.gen = gen;
        pending.slip = frame_lock && (inverted != polarity);
        if (pending.slip) slip_count++;
        polarity = inverted;
        pending.polarity = inverted;
        frame_lock = 1;
        misses = 0;
        fly_count = 0;
        pending.detect_frame = frame;
        toa_fit();
        frame_car_lock = car_lock;
        frame_sym_lock = sym_lock;
        collecting = 1;
        collect_count = 0;
        collect_bits = '0;
        detect_count++;
      end else if (frame_lock && fly_count == longint'(cfg.epoch_len) + cfg.fly_window) begin
        misses++;
        fly_count -= cfg.epoch_len;
        if (misses >= ((cfg.miss_limit == 0) ? 1 : cfg.miss_limit)) frame_lock = 0;
      end
    endfunction

    // sliding window of strobe positions; a restart fills it with copies of one position
    function void toa_step(real position);
      bit restart;
      restart = symbol_count == 1 || position - positions[SyncSymbols-1] < 0.0 ||
          position - positions[SyncSymbols-1] > MaxSpacing;
      if (restart) begin
        foreach (positions[k]) positions[k] = position;
        run_count = sym_lock ? 1 : 0;
      end else begin
        for (int k = 0; k < SyncSymbols - 1; k++) positions[k] = positions[k+1];
        positions[SyncSymbols-1] = position;
        if (!sym_lock) run_count = 0;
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
      if (!pending.crc_ok) crc_error_count++;
      pending.car_lock = frame_car_lock;
      pending.sym_lock = frame_sym_lock;
      pending.toa_valid &= pending.crc_ok;
      pending.frame_lock = frame_lock;
      pending.complete_frame = frame;
      m2 = (moment_count > 0) ? moment2 / moment_count : 0.0;
      m4 = (moment_count > 0) ? moment4 / moment_count : 0.0;
      signal = 2.0 * m2 * m2 - m4;
      signal = (signal > 0.0) ? $sqrt(signal) : 0.0;
      pending.esn0 = (m2 - signal > 0.0) ? signal / (m2 - signal) : 1.0e6;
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

    function new();
      design_prototype();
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
      y = x;
      if (dc_enable) begin
        y = x - dc;
        dc += y / real'(64'd1 << dc_shift);
      end
      history[sample_index%History] = y;
      sample_index++;
      if (sample_index % Decimation != 0) return 0;
      for (int r = 0; r < Bins; r++) begin
        real acc;
        acc = 0.0;
        for (int q = 0; q < PrototypeTaps / Bins; q++) begin
          longint n;
          n = sample_index - 1 - r - Bins * q;
          if (n >= 0) acc += prototype[r+Bins*q] * history[n%History];
        end
        branch[r] = acc;
      end
      return 1;
    endfunction

    // bin k of the newest frame, phase referred to absolute sample time
    function complex_t bin(int unsigned k);
      complex_t acc;
      longint   newest;
      acc = '{0.0, 0.0};
      newest = sample_index - 1;
      for (int r = 0; r < Bins; r++) begin
        longint slot;
        slot = (longint'(k) * (newest - r)) % Bins;
        acc  = cadd(acc, cscale(cexp(-2.0 * Pi * real'(slot) / Bins), branch[r]));
      end
      return acc;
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
    function void step(int value[]);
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
