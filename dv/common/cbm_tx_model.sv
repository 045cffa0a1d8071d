package cbm_tx_model_pkg;

  import cbm_tx_format_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real SamplePeriodNs = 3.0;
  localparam int unsigned PulseSteps = 256;
  localparam int unsigned RingSize = 256;
  localparam int unsigned MaxSpan = 8;
  localparam int unsigned MaxPulsePoints = 2 * MaxSpan * PulseSteps + 2;

  function automatic real absolute(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // splitmix64 with box-muller, so runs repeat from a seed on any simulator
  class cbm_tx_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      have_spare = 0;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // uniform in (0, 1)
    function real uniform();
      return (real'(next64() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real normal();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * Pi * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  typedef struct {
    longint epoch;
    longint unsigned seconds;
    int unsigned n;
    logic [TimecodeW-1:0] timecode;
    logic [15:0] crc;
    real master_ns;
    real tb_ns;
    bit inverted;
  } tx_epoch_t;

  // one master carrier as seen at the end of the cable
  class cbm_tx_carrier;
    real symbol_rate = 2.5e6;
    real alpha = 0.25;
    int unsigned span = 8;
    int unsigned epoch_len = 250;
    real rate_ppm = 0.0;
    real delay_ns = 0.0;
    real delay_drift_ppm = 0.0;
    real master_offset_ns = 0.0;
    real carrier_hz = 31.25e6;
    real carrier_phase = 0.0;
    real amplitude = 0.1;
    real echo_delay_ns = 0.0;
    real echo_gain = 0.0;
    longint unsigned start_seconds = 1_000_000;
    longint unsigned start_n = 0;
    int unsigned ref_id = 16'h00A5;
    int unsigned leap = 0;
    bit master_valid = 1;
    longint first_symbol = 0;
    longint flip_symbol = 64'h7FFF_FFFF_FFFF_FFFF;

    real pulse_scale = 1.0;
    protected real pulse[];
    protected real symbol_ns;
    protected int ring_value[RingSize];
    protected longint ring_tag[RingSize];
    protected longint bits_epoch;
    protected bit bits[];
    protected bit prepared = 0;

    // the pulse is read from a fixed copy, because reads of the dynamic array cost far more.
    // A subclass that rewrites the pulse after the first sample must clear table_ready.
    protected real pulse_table[MaxPulsePoints];
    protected bit table_ready = 0;

    function new();
      foreach (ring_tag[i]) ring_tag[i] = -64'sd1 << 62;
      bits_epoch = -64'sd1 << 62;
    endfunction

    function real period_ns();
      return real'(epoch_len) * 1.0e9 / symbol_rate;
    endfunction

    function longint unsigned epochs_per_second();
      return longint'(1.0e9 / period_ns() + 0.5);
    endfunction

    // unit-energy root-raised-cosine in symbol units, sampled every 1/PulseSteps symbol
    function void prepare();
      int unsigned points;
      real energy;
      symbol_ns = 1.0e9 / symbol_rate;
      points = 2 * span * PulseSteps + 2;
      pulse = new[points];
      energy = 0.0;
      for (int i = 0; i < points; i++) begin
        real u;
        u = real'(i) / PulseSteps - real'(span);
        pulse[i] = rrc(u, alpha);
        energy += pulse[i] * pulse[i];
      end
      energy = energy / PulseSteps;
      pulse_scale = 1.0 / $sqrt(energy);
      foreach (pulse[i]) pulse[i] = pulse[i] * pulse_scale;
      prepared = 1;
      table_ready = 0;
    endfunction

    function void copy_pulse();
      if (pulse.size() > MaxPulsePoints)
        $fatal(1, "pulse of %0d points exceeds the table of %0d", pulse.size(), MaxPulsePoints);
      foreach (pulse_table[i]) pulse_table[i] = (i < pulse.size()) ? pulse[i] : 0.0;
      table_ready = 1;
    endfunction

    static function real rrc(real u, real roll_off);
      real a;
      real denominator;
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
      denominator = Pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u));
      return ($sin(Pi * u * (1.0 - a)) + 4.0 * a * u * $cos(Pi * u * (1.0 + a))) / denominator;
    endfunction

    function longint floor_div(longint value, longint divisor);
      longint q;
      q = value / divisor;
      if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) q--;
      return q;
    endfunction

    function tx_epoch_t epoch_info(longint epoch);
      tx_epoch_t info;
      longint length;
      longint unsigned absolute;
      longint unsigned per_second;
      timecode_fields_t fields;
      per_second = epochs_per_second();
      absolute = longint'(start_n) + epoch;
      info.epoch = epoch;
      info.seconds = start_seconds + absolute / per_second;
      info.n = int'(absolute % per_second);
      fields.seconds = info.seconds;
      fields.n = info.n;
      fields.ref_id = ref_id;
      fields.leap = leap;
      fields.master_valid = master_valid;
      info.timecode = pack_timecode(fields);
      info.crc = crc16_bits(info.timecode);
      info.master_ns = real'(info.n) * period_ns();
      info.tb_ns = on_time_tb_ns(epoch);
      length = epoch_len;
      info.inverted = epoch * length >= flip_symbol;
      return info;
    endfunction

    // master time relative to the peak of symbol 0 of epoch 0
    function real master_rel_ns(real tb_ns);
      real delay;
      delay = delay_ns + delay_drift_ppm * 1.0e-6 * tb_ns;
      return (tb_ns - delay) * (1.0 + rate_ppm * 1.0e-6) + master_offset_ns;
    endfunction

    // testbench time at which the on-time point of an epoch reaches the ADC
    function real on_time_tb_ns(longint epoch);
      real master;
      real scale;
      master = real'(epoch) * period_ns();
      scale  = 1.0 + rate_ppm * 1.0e-6;
      return (master - master_offset_ns + delay_ns * scale) /
             ((1.0 - delay_drift_ppm * 1.0e-6) * scale);
    endfunction

    function longint epoch_at_tb_ns(real tb_ns);
      return longint'($floor(master_rel_ns(tb_ns) / period_ns()));
    endfunction

    function int symbol_value(longint k);
      longint epoch;
      longint length;
      int unsigned slot;
      int value;
      if (k < first_symbol) return 0;
      slot = k & (RingSize - 1);
      if (ring_tag[slot] == k) return ring_value[slot];
      epoch = floor_div(k, epoch_len);
      if (epoch != bits_epoch) begin
        tx_epoch_t info;
        info = epoch_info(epoch);
        epoch_bits(info.timecode, epoch_len, bits);
        bits_epoch = epoch;
      end
      length = epoch_len;
      value  = bits[k-epoch*length] ? -1 : 1;
      if (k >= flip_symbol) value = -value;
      ring_tag[slot]   = k;
      ring_value[slot] = value;
      return value;
    endfunction

    function real baseband(real u);
      longint first;
      longint last;
      real sum;
      first = longint'($ceil(u - real'(span)));
      last  = longint'($floor(u + real'(span)));
      sum   = 0.0;
      if (!table_ready) copy_pulse();
      for (longint k = first; k <= last; k++) begin
        int  value;
        real position;
        int  index;
        real weight;
        value = symbol_value(k);
        if (value == 0) continue;
        position = (u - real'(k) + real'(span)) * PulseSteps;
        index = int'($floor(position));
        weight = position - real'(index);
        sum += value * (pulse_table[index] + weight * (pulse_table[index+1] - pulse_table[index]));
      end
      return sum;
    endfunction

    function real path(real tb_ns);
      real u;
      real cycles;
      u = master_rel_ns(tb_ns) / symbol_ns;
      cycles = carrier_hz * tb_ns * 1.0e-9;
      cycles = cycles - $floor(cycles);
      return baseband(u) * $cos(2.0 * Pi * cycles + carrier_phase);
    endfunction

    function real sample (longint n);
      real tb_ns;
      real value;
      if (!prepared) prepare();
      tb_ns = real'(n) * SamplePeriodNs;
      value = path(tb_ns);
      if (echo_gain != 0.0) value += echo_gain * path(tb_ns - echo_delay_ns);
      return amplitude * value;
    endfunction

    // amplitude for a given es/n0 over real white noise of rms sigma per sample
    function void set_esn0(real esn0_db, real sigma);
      real ratio;
      real samples_per_symbol;
      ratio = 10.0 ** (esn0_db / 10.0);
      samples_per_symbol = 1.0e9 / (symbol_rate * SamplePeriodNs);
      amplitude = $sqrt(4.0 * sigma * sigma * ratio / samples_per_symbol);
    endfunction
  endclass

  // every carrier on one adc input plus white noise
  class cbm_tx_model;
    cbm_tx_carrier carriers[$];
    real noise_sigma = 0.05;
    cbm_tx_rng rng;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void add(cbm_tx_carrier carrier);
      carriers.push_back(carrier);
    endfunction

    function real sample (longint n);
      real value;
      value = noise_sigma * rng.normal();
      foreach (carriers[i]) value += carriers[i].sample(n);
      return value;
    endfunction
  endclass

endpackage
