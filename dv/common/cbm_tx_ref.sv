package cbm_tx_ref_pkg;

  import cbm_pkg::*;
  import cbm_tx_format_pkg::epoch_bits;

  localparam real Pi = 3.14159265358979323846;
  localparam real Frac48 = 281474976710656.0;
  localparam real Frac32 = 4294967296.0;
  localparam real Frac16 = 65536.0;
  localparam real HalfSpan = 4.0;
  localparam real UnitCode = 1024.0;
  localparam real GainOne = 16384.0;
  localparam int unsigned TableWords = 512;
  localparam int unsigned TablePoints = 128;

  // one latched frame, times in ns from the start of the base second
  typedef struct {
    tx_record_t record;
    real on_time_ns;
    real symbol_ns;
    int unsigned length;
    bit bits[];
  } tx_frame_t;

  function automatic real rrc(real u, real roll_off);
    real a;
    real denominator;
    a = roll_off;
    if (u < 0.0) u = -u;
    if (u < 1.0e-12) return 1.0 - a + 4.0 * a / Pi;
    if ((u - 1.0 / (4.0 * a)) < 1.0e-9 && (1.0 / (4.0 * a) - u) < 1.0e-9)
      return a / $sqrt(2.0) * ((1.0 + 2.0 / Pi) * $sin(Pi / (4.0 * a)) +
                               (1.0 - 2.0 / Pi) * $cos(Pi / (4.0 * a)));
    denominator = Pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u));
    return ($sin(Pi * u * (1.0 - a)) + 4.0 * a * u * $cos(Pi * u * (1.0 + a))) / denominator;
  endfunction

  // root-raised-cosine under a Hann taper over 8 symbols
  function automatic real pulse(real u, real roll_off);
    real taper;
    if (u <= -HalfSpan || u >= HalfSpan) return 0.0;
    taper = $cos(Pi * u / (2.0 * HalfSpan));
    return rrc(u, roll_off) * taper * taper;
  endfunction

  // corrected point q_j of the untruncated pulse
  function automatic real table_q(int j, real roll_off);
    real previous;
    real here;
    real next;
    previous = pulse(real'(j - 1) / TablePoints, roll_off);
    here = pulse(real'(j) / TablePoints, roll_off);
    next = pulse(real'(j + 1) / TablePoints, roll_off);
    return here - (next - 2.0 * here + previous) / 12.0;
  endfunction

  // whether word j's point and slope fit their fields
  function automatic bit table_fits(int j, real roll_off);
    longint point;
    longint slope;
    point = longint'($floor(table_q(j, roll_off) * 131072.0 + 0.5));
    slope = longint'($floor(table_q(j + 1, roll_off) * 262144.0 + 0.5)) - 2 * point;
    return point >= -262144 && point <= 262143 && slope >= -4096 && slope <= 4095;
  endfunction

  // table word j: point and slope from the corrected points of the untruncated pulse
  function automatic logic [31:0] table_word(int j, real roll_off);
    longint point;
    longint slope;
    point = longint'($floor(table_q(j, roll_off) * 131072.0 + 0.5));
    slope = longint'($floor(table_q(j + 1, roll_off) * 262144.0 + 0.5)) - 2 * point;
    return {point[18:0], slope[12:0]};
  endfunction

  function automatic real table_value(logic [31:0] word, real fraction);
    real point;
    real slope;
    point = real'($signed(word[31:13])) / 131072.0;
    slope = real'($signed(word[12:0])) / 262144.0;
    return point + slope * fraction;
  endfunction

  function automatic longint clamp_offset(longint offset, longint unsigned period);
    longint half;
    half = longint'(period) * 32768;
    if (offset >= half) return half - 1;
    if (offset <= -half) return -half + 1;
    return offset;
  endfunction

  function automatic int unsigned clamp_length(int unsigned length);
    if (length < MinEpochLen) return MinEpochLen;
    if (length > MaxEpochLen) return MaxEpochLen;
    return length;
  endfunction

  class cbm_tx_ref;
    real roll_off = 0.25;
    longint base_sec = 0;

    tx_frame_t frames[$];
    tx_record_t records[$];

    // the frame named by tick e+1, latched at tick e with the configuration of that cycle
    function void latch(epoch_tick_t tick, tx_cfg_t cfg, longint unsigned period,
                        logic [JamCountW-1:0] jam_count);
      tx_frame_t frame;
      longint next_ns;
      longint next_sec;
      longint number;
      longint on_sec;
      longint on_ns;
      longint on_frac;
      logic [TimecodeW-1:0] word;

      if (!cfg.enable) return;

      next_sec = longint'(tick.sec);
      next_ns = longint'(tick.ns) + longint'(period);
      number = longint'(tick.number) + 1;
      if (next_ns >= NsPerSecond) begin
        next_ns -= NsPerSecond;
        next_sec += 1;
        number = 0;
      end

      frame.record.timecode.sec = SecW'(next_sec);
      frame.record.timecode.index = EpochIndexW'(number % 1024);
      frame.record.timecode.ref_id = cfg.ref_id;
      frame.record.timecode.leap = cfg.leap;
      frame.record.timecode.status = {cfg.status[TcStatusW-1:1], number == 0};
      frame.record.jam_count = jam_count;

      // on-time point in 2^-16 ns, a second borrowed or carried
      on_frac = next_ns * 65536 + clamp_offset(longint'($signed(cfg.offset)), period);
      on_ns = on_frac >>> 16;
      on_frac = on_frac - on_ns * 65536;
      on_sec = next_sec;
      if (on_ns < 0) begin
        on_ns += NsPerSecond;
        on_sec -= 1;
      end else if (on_ns >= NsPerSecond) begin
        on_ns -= NsPerSecond;
        on_sec += 1;
      end
      frame.record.on_time.sec = SecW'(on_sec);
      frame.record.on_time.ns = NsW'(on_ns);
      frame.record.on_time.frac = ToaFracW'(on_frac);

      frame.on_time_ns = real'(on_sec - base_sec) * 1.0e9 + real'(on_ns) + real'(on_frac) / Frac16;
      frame.symbol_ns = real'(cfg.period) / Frac32;
      frame.length = clamp_length(cfg.epoch_len);
      word = {frame.record.timecode.sec, frame.record.timecode.index,
              frame.record.timecode.ref_id, frame.record.timecode.leap,
              frame.record.timecode.status};
      epoch_bits(word, frame.length, frame.bits);
      frames.push_back(frame);
      records.push_back(frame.record);
    endfunction

    // a time step or soft reset: every latched frame and its tails are dropped
    function void stop();
      frames.delete();
    endfunction

    function real frame_start(int f);
      return frames[f].on_time_ns - HalfSpan * frames[f].symbol_ns;
    endfunction

    function real frame_end(int f);
      return frames[f].on_time_ns + (real'(frames[f].length - 1) + HalfSpan) * frames[f].symbol_ns;
    endfunction

    // frames whose last pulse ended before t leave the model
    function void retire(real t);
      while (frames.size() > 0 && t >= frame_end(0)) void'(frames.pop_front());
    endfunction

    // s(t): every symbol of every frame on its own center
    function real baseband(real t);
      real sum;
      sum = 0.0;
      foreach (frames[f]) begin
        real u;
        int first;
        int last;
        u = (t - frames[f].on_time_ns) / frames[f].symbol_ns;
        if (u <= -HalfSpan || u >= real'(frames[f].length - 1) + HalfSpan) continue;
        first = int'($ceil(u - HalfSpan));
        last  = int'($floor(u + HalfSpan));
        if (first < 0) first = 0;
        if (last > int'(frames[f].length) - 1) last = int'(frames[f].length) - 1;
        for (int k = first; k <= last; k++) begin
          real value;
          value = pulse(u - real'(k), roll_off);
          sum += frames[f].bits[k] ? -value : value;
        end
      end
      return sum;
    endfunction

    // ideal DAC value before rounding, centered on zero
    function real sample(real t, logic [TxGainW-1:0] gain, logic [PhaseW-1:0] phase);
      return real'(gain) / GainOne * UnitCode * baseband(t) *
          $cos(2.0 * Pi * real'(phase) / Frac32);
    endfunction

    // DAC code as the specification rounds and saturates the ideal
    static function int code(real value);
      longint rounded;
      rounded = longint'($floor(value + 0.5));
      if (rounded > 8191) rounded = 8191;
      if (rounded < -8192) rounded = -8192;
      return int'(rounded) + 8192;
    endfunction
  endclass

endpackage
