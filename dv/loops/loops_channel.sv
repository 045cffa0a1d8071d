class loops_channel;

  localparam real Pi = 3.14159265358979323846;
  localparam real SampleRate = 1.0e9 / 3.0 / 16.0;
  localparam int MfTapCount = 33;
  localparam int MfCenter = 16;
  localparam int PulseSpan = 8;
  localparam real OutputScale = 16384.0;

  // matched-filter output per unit symbol, shared by every channel
  static real output_scale = OutputScale;

  real symbol_rate;
  real ppm;
  real offset_hz;
  real drift_hz_per_s;
  real alpha;
  real esn0_db;
  real start_delay;
  real start_phase;
  real lead_symbols;

  real samples_per_symbol;
  real nominal_sps;
  real noise_sigma;
  real mf_taps[MfTapCount];
  real mf_norm;
  real line_re[MfTapCount];
  real line_im[MfTapCount];
  int symbols[$];
  longint unsigned rng_state;
  longint sample_index;
  real mixer_phase;
  bit have_spare;
  real spare;
  real residual[64];

  function new(real symbol_rate, real ppm, real offset_hz, real alpha, real esn0_db,
               longint unsigned seed);
    this.symbol_rate = symbol_rate;
    this.ppm = ppm;
    this.offset_hz = offset_hz;
    this.drift_hz_per_s = 0.0;
    this.lead_symbols = 0.0;
    this.alpha = alpha;
    this.esn0_db = esn0_db;
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    nominal_sps = SampleRate / symbol_rate;
    samples_per_symbol = nominal_sps / (1.0 + ppm * 1.0e-6);
    noise_sigma = $sqrt(samples_per_symbol / $pow(10.0, esn0_db / 10.0));
    mf_norm = 0.0;
    for (int k = 0; k < MfTapCount; k++) begin
      mf_taps[k] = pulse(real'(k - MfCenter) / nominal_sps);
      mf_norm += mf_taps[k] * mf_taps[k];
    end
    restart();
  endfunction

  // restart at a channel reset: noise alone for lead_symbols, then the signal with a random
  // timing and carrier phase
  function void restart();
    symbols.delete();
    sample_index = 0;
    mixer_phase  = 0.0;
    have_spare   = 0;
    for (int k = 0; k < MfTapCount; k++) begin
      line_re[k] = 0.0;
      line_im[k] = 0.0;
    end
    start_delay = (lead_symbols + uniform()) * samples_per_symbol;
    start_phase = uniform() * 2.0 * Pi;
  endfunction

  static function real magnitude(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function longint unsigned next_random();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function real uniform();
    return (real'(next_random() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real gaussian();
    real u1;
    real u2;
    real radius;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = uniform();
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(2.0 * Pi * u2);
    have_spare = 1;
    return radius * $cos(2.0 * Pi * u2);
  endfunction

  function real pulse(real t);
    real x;
    if (magnitude(t) < 1.0e-9) return 1.0 - alpha + 4.0 * alpha / Pi;
    if (magnitude(magnitude(4.0 * alpha * t) - 1.0) < 1.0e-9)
      return alpha / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / Pi) * $sin(
          Pi / (4.0 * alpha)
      ) + (1.0 - 2.0 / Pi) * $cos(
          Pi / (4.0 * alpha)
      ));
    x = Pi * t;
    return ($sin(
        x * (1.0 - alpha)
    ) + 4.0 * alpha * t * $cos(
        x * (1.0 + alpha)
    )) / (x * (1.0 - (4.0 * alpha * t) * (4.0 * alpha * t)));
  endfunction

  function int symbol(int k);
    while (symbols.size() <= k) symbols.push_back((next_random() >> 63) ? -1 : 1);
    return symbols[k];
  endfunction

  // position in symbols since the first symbol centre, at a matched-filter position
  function real symbol_phase(real position);
    real tx_time;
    tx_time = position - real'(MfCenter) - start_delay;
    return tx_time / samples_per_symbol;
  endfunction

  // one matched-filter output sample, with the mixer using the corrections given
  function void next_sample(input logic signed [31:0] freq, input logic [23:0] phase,
                            output real out_re, output real out_im);
    real u;
    real sig_re;
    real sig_im;
    real carrier;
    real rx_re;
    real rx_im;
    real mix;
    real acc_re;
    real acc_im;
    int  first;

    u = (real'(sample_index) - start_delay) / samples_per_symbol;
    first = $rtoi($floor(u)) - PulseSpan;
    sig_re = 0.0;
    for (int k = first; k <= first + 2 * PulseSpan; k++) begin
      if (k >= 0) sig_re += real'(symbol(k)) * pulse(u - real'(k));
    end
    carrier = 2.0 * Pi * (offset_hz + 0.5 * drift_hz_per_s * real'(sample_index) / SampleRate)
        / SampleRate * real'(sample_index) + start_phase;
    rx_re = sig_re * $cos(carrier) + noise_sigma * gaussian() / $sqrt(2.0);
    rx_im = sig_re * $sin(carrier) + noise_sigma * gaussian() / $sqrt(2.0);

    mix = -2.0 * Pi * (mixer_phase + real'(phase) * 256.0) / 4294967296.0;
    mixer_phase += real'(freq);
    mixer_phase -= 4294967296.0 * $floor(mixer_phase / 4294967296.0);

    for (int k = MfTapCount - 1; k > 0; k--) begin
      line_re[k] = line_re[k-1];
      line_im[k] = line_im[k-1];
    end
    residual[sample_index%64] = carrier + mix;
    line_re[0] = rx_re * $cos(mix) - rx_im * $sin(mix);
    line_im[0] = rx_re * $sin(mix) + rx_im * $cos(mix);
    acc_re = 0.0;
    acc_im = 0.0;
    for (int k = 0; k < MfTapCount; k++) begin
      acc_re += mf_taps[k] * line_re[k];
      acc_im += mf_taps[k] * line_im[k];
    end
    out_re = acc_re / mf_norm;
    out_im = acc_im / mf_norm;
    sample_index++;
  endfunction

  // carrier frequency now
  function real frequency_now();
    return offset_hz + drift_hz_per_s * real'(sample_index) / SampleRate;
  endfunction

  // carrier phase left after the mixer at a matched-filter position, mod pi
  function real residual_phase(real position);
    longint index;
    real phase;
    index = longint'($floor(position + 0.5)) - MfCenter;
    if (index < 0 || index < sample_index - 60) return 0.0;
    phase = residual[index%64];
    phase -= Pi * $floor(phase / Pi + 0.5);
    return phase;
  endfunction

  static function logic signed [17:0] quantize(real v);
    real scaled;
    scaled = v * output_scale;
    if (scaled > 131071.0) return 18'sh1ffff;
    if (scaled < -131072.0) return 18'sh20000;
    return 18'($rtoi($floor(scaled + 0.5)));
  endfunction

endclass
