package cbm_eq_model_pkg;

  import cbm_pkg::*;

  localparam int unsigned Rows = 2 * EqLags;
  localparam int unsigned TableWords = 2 * EqTablePoints;
  localparam int unsigned TableSteps = 1 << EqTableStepShift;
  localparam int unsigned DecisionDepth = 64;
  localparam int unsigned SettleMax = (1 << EqSettleW) - 1;
  localparam real GainScale = real'(1 << EqGainFracW);
  localparam real GainMax = real'((longint'(1) << (EqGainW - 1)) - 1) / GainScale;
  localparam real GainMin = -real'(longint'(1) << (EqGainW - 1)) / GainScale;
  localparam real DelayScale = real'(1 << EqDelayFracW);
  localparam real DelayLow = 1.0;
  localparam real DelayHigh = 12.5;
  localparam real AmpScale = real'(1 << EqAmpFracW);
  localparam real SampleMax = real'((1 << (DemodW - 1)) - 1);
  localparam real SampleMin = -real'(1 << (DemodW - 1));
  // ranges of the error, the block sums and the search sums, in LSBs with quarter-LSB steps
  localparam real ErrorMax = real'(1 << (DemodW + 1)) - 0.25;
  localparam real SumMax = real'(1 << (DemodW + 8)) - 0.25;
  localparam real SearchSumMax = 4294967296.0 - 0.25;
  // tap and row range
  localparam real TapMax = real'((1 << 23) - 1) / 64.0;
  localparam real TapMin = -real'(1 << 23) / 64.0;
  localparam real ValueScale = real'(1 << EqTableValueFracW);
  localparam real SlopeScale = real'(1 << EqTableSlopeFracW);

  localparam int EchoSearch = 0;
  localparam int EchoNoEcho = 1;
  localparam int EchoTrack = 2;
  localparam int EchoAtLimit = 3;

  localparam int RequestUpdate = 0;
  localparam int RequestSearch = 1;
  localparam int RequestForm = 2;

  localparam int SearchKeep = 0;
  localparam int SearchAdd = 1;
  localparam int SearchClear = 2;

  // one interpolant or output, with the caller's own position word in tag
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
    longint symbol;
  } eq_entry_t;

  typedef struct {
    real gain_re;
    real gain_im;
    real delay;
    real amp;
    int echo;
  } eq_model_estimate_t;

  typedef struct {
    int window_blocks;
    bit memory_valid;
    int memory_lag;
    int low_blocks;
  } eq_model_track_t;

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

  function automatic real limit_to(real value, real low, real high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // nearest with ties away from zero, as the window words are read
  function automatic longint round_away(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic logic [31:0] signed_word(real value, real scale, int unsigned width);
    longint code;
    longint high;
    code = round_away(value * scale);
    high = (longint'(1) << (width - 1)) - 1;
    if (code > high) code = high;
    if (code < -high - 1) code = -high - 1;
    return 32'(code);
  endfunction

  function automatic real row_offset(int row);
    int phase;
    int lag;
    phase = row / EqLags;
    lag = row % EqLags + EqLagMin;
    return real'(lag) + 0.5 * real'(phase);
  endfunction

  function automatic int search_row(int lag);
    return (lag % 2) * EqLags + lag / 2 - EqLagMin;
  endfunction

  // recommended pulse table: transmit root-raised cosine, bin response and the recommended
  // matched filter, 1 at the centre
  function automatic real pulse_rrc(real u, real roll_off);
    real a;
    real pi;
    pi = 3.14159265358979323846;
    a = roll_off;
    if (magnitude(u) < 1.0e-9) return 1.0 - a + 4.0 * a / pi;
    if (magnitude(magnitude(u) - 1.0 / (4.0 * a)) < 1.0e-9)
      return a / $sqrt(2.0) * ((1.0 + 2.0 / pi) * $sin(pi / (4.0 * a)) +
                               (1.0 - 2.0 / pi) * $cos(pi / (4.0 * a)));
    return ($sin(pi * u * (1.0 - a)) + 4.0 * a * u * $cos(pi * u * (1.0 + a))) /
        (pi * u * (1.0 - (4.0 * a * u) * (4.0 * a * u)));
  endfunction

  class cbm_eq_pulse;
    localparam int unsigned Decimation = 16;
    localparam int unsigned MfCenter = MfTaps / 2;
    localparam int unsigned BankTaps = 512;
    localparam int unsigned ChainTaps = Decimation * (MfTaps - 1) + BankTaps;
    localparam real BinRate = 1.0e9 / 3.0 / 16.0;
    localparam real TransmitSpan = 8.0;
    localparam real SlopeStep = 1.0e-5;

    static real bank[BankTaps];
    static logic [17:0] bank_words[BankTaps];
    static bit bank_loaded = 0;
    real roll_off;
    real weight[ChainTaps];
    real offset[ChainTaps];
    real scale;

    // prototype words of the channelizer, read once
    static function void load_bank(string path);
      real sum;
      if (bank_loaded) return;
      foreach (bank_words[i]) bank_words[i] = 'x;
      $readmemh(path, bank_words);
      sum = 0.0;
      foreach (bank_words[i]) begin
        if ($isunknown(bank_words[i])) $fatal(1, "prototype word %0d missing from %s", i, path);
        bank[i] = real'($signed(bank_words[i]));
        sum += bank[i];
      end
      foreach (bank[i]) bank[i] /= sum;
      bank_loaded = 1;
    endfunction

    function new(real symbol_rate, real rolloff, string path = "dv/chz/cases/prototype.hex");
      real samples_per_symbol;
      real taps[MfTaps];
      real absolute_sum;
      roll_off = rolloff;
      load_bank(path);
      samples_per_symbol = BinRate / symbol_rate;

      // matched-filter words, mirrored about the centre
      absolute_sum = 0.0;
      for (int k = 0; k < MfTaps; k++)
      absolute_sum += magnitude(pulse_rrc((real'(k) - MfCenter) / samples_per_symbol, roll_off));
      for (int k = 0; k <= MfCenter; k++) begin
        real value;
        int word;
        value = pulse_rrc((real'(k) - MfCenter) / samples_per_symbol, roll_off) / absolute_sum *
            131071.0;
        word = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
        taps[k] = real'(word) / 65536.0;
        taps[MfTaps-1-k] = taps[k];
      end

      // bank under every matched-filter tap
      foreach (weight[i]) weight[i] = 0.0;
      for (int k = 0; k < MfTaps; k++)
      for (int m = 0; m < BankTaps; m++) weight[Decimation*k+m] += taps[k] * bank[m];
      foreach (offset[i])
      offset[i] = (real'(i) - real'(ChainTaps - 1) / 2.0) / (real'(Decimation) * samples_per_symbol);
      scale = 1.0;
      scale = 1.0 / value(0.0);
    endfunction

    function real value(real t);
      real sum;
      sum = 0.0;
      foreach (weight[i]) begin
        real u;
        u = t - offset[i];
        if (magnitude(u) <= TransmitSpan) sum += weight[i] * pulse_rrc(u, roll_off);
      end
      return sum * scale;
    endfunction

    // slope per symbol by a central difference, the cut-off steps of the transmit pulse left out
    function real slope(real t);
      real sum;
      sum = 0.0;
      foreach (weight[i]) begin
        real u;
        u = t - offset[i];
        if (magnitude(u) <= TransmitSpan)
          sum += weight[i] * (pulse_rrc(u + SlopeStep, roll_off) -
                              pulse_rrc(u - SlopeStep, roll_off)) / (2.0 * SlopeStep);
      end
      return sum * scale;
    endfunction
  endclass

  function automatic logic [31:0] table_code(real value, int unsigned fraction, int unsigned width);
    longint code;
    longint high;
    code = longint'($floor(value * real'(longint'(1) << fraction) + 0.5));
    high = (longint'(1) << (width - 1)) - 1;
    if (code > high) code = high;
    if (code < -high - 1) code = -high - 1;
    return 32'(code);
  endfunction

  // words 2i and 2i + 1 of the pulse table window, sign-extended
  function automatic void recommended_table(real symbol_rate, real roll_off,
                                            output logic [31:0] words[TableWords]);
    cbm_eq_pulse pulse;
    pulse = new(symbol_rate, roll_off);
    for (int i = 0; i < EqTablePoints; i++) begin
      real t;
      t = real'(i) / real'(TableSteps);
      words[2*i] = table_code(pulse.value(t), EqTableValueFracW, EqTableValueW);
      words[2*i+1] = table_code(pulse.slope(t), EqTableSlopeFracW, EqTableSlopeW);
    end
  endfunction

  // an engine result as the channel takes it at a block boundary
  class cbm_eq_result;
    int gen;
    int kind;
    eq_model_estimate_t estimate;
    eq_model_track_t track;
    int search_action;
    real add_re[EqSearchLags];
    real add_im[EqSearchLags];
    real tap_re[Rows];
    real tap_im[Rows];
    real ref_row[Rows];
    bit track_start;
    bit gain_saturation;
    bit delay_limit;
    bit delay_moved;
  endclass

  class cbm_eq_model;
    // presented configuration and inputs, taken at the next boundary
    bit cfg_on = 0;
    bit cfg_adapt = 0;
    int unsigned cfg_step_gain = 12;
    int unsigned cfg_step_delay = 13;
    int unsigned cfg_step_ref = 7;
    int unsigned cfg_threshold = 16'h0C30;
    int unsigned cfg_floor = 8'h0A;
    int unsigned cfg_lost = 8'h10;
    int unsigned settle_thresh = EqSettleDefault;
    bit car_lock = 0;
    bit sym_lock = 0;

    // applied configuration
    bit on;
    bit adapt;
    bit adapt_off_due;
    int unsigned step_gain;
    int unsigned step_delay;
    int unsigned step_ref;
    int unsigned threshold;
    int unsigned floor_shift;
    int unsigned lost;
    bit adapting;
    bit car_prev;
    bit sym_prev;

    // requests waiting for the boundary
    bit clear_pending;
    bit table_change_pending;
    bit access_pending;
    bit access_write;
    int unsigned access_word;
    logic [31:0] access_data;
    bit access_done;
    bit access_err;
    logic [31:0] access_rdata;

    // pulse table, with one staging register shared by all channels as in the block
    logic [31:0] value_word[EqTablePoints];
    logic [31:0] slope_word[EqTablePoints];
    real table_value[EqTablePoints];
    real table_slope[EqTablePoints];
    static logic [31:0] staged_value = '0;

    // estimate, search and engine
    eq_model_estimate_t est;
    eq_model_track_t track;
    bit exact_word[EqEstWords];
    real search_re[EqSearchLags];
    real search_im[EqSearchLags];
    real tap_re[Rows];
    real tap_im[Rows];
    real ref_row[Rows];
    bit taps_zero;
    real acc_re[Rows];
    real acc_im[Rows];
    cbm_eq_result pending;
    int gen;
    bit form_due;
    int block_tokens;
    int block_outputs;
    bit block_boundary;

    // delay, hold and decisions
    bit equalized;
    eq_entry_t line[$];
    eq_point_t held[$];
    int decisions[DecisionDepth];
    longint ontime_count;
    bit update_next;
    bit reset_due;
    bit formed;
    eq_entry_t output_entry;
    real output_re;
    real output_im;
    real error_re;
    real error_im;
    int output_decision[EqLags];

    // status and event counts
    int unsigned settle_count;
    int unsigned changes;
    int unsigned saturations;
    int unsigned limits;
    int unsigned track_starts;
    int unsigned track_ends;
    int unsigned windows;
    int unsigned blocks;
    int unsigned requests;
    int unsigned takes;
    int unsigned stale;
    int unsigned clears;
    int unsigned moves;
    int unsigned holds;
    int unsigned dropped;
    int unsigned tokens;
    bit changed_last;
    bit trace;

    function new();
      trace = $test$plusargs("eq_model_trace");
      foreach (value_word[i]) begin
        value_word[i] = '0;
        slope_word[i] = '0;
        table_value[i] = 0.0;
        table_slope[i] = 0.0;
      end
      block_reset();
    endfunction

    // block reset: the table keeps its words and the presented configuration is taken whole
    function void block_reset();
      on = cfg_on;
      adapt = cfg_adapt;
      adapt_off_due = 0;
      step_gain = cfg_step_gain;
      step_delay = cfg_step_delay;
      step_ref = cfg_step_ref;
      threshold = cfg_threshold;
      floor_shift = cfg_floor;
      lost = cfg_lost;
      adapting = 0;
      car_prev = 0;
      sym_prev = 0;
      clear_pending = 0;
      table_change_pending = 0;
      access_pending = 0;
      access_done = 0;
      access_err = 0;
      access_rdata = '0;
      gen = 0;
      equalized = 0;
      pending = null;
      clear_estimate();
      clear_history();
      settle_count = 0;
      changes = 0;
      saturations = 0;
      limits = 0;
      track_starts = 0;
      track_ends = 0;
      windows = 0;
      blocks = 0;
      requests = 0;
      takes = 0;
      stale = 0;
      clears = 0;
      moves = 0;
      holds = 0;
      dropped = 0;
      tokens = 0;
      reset_due = 0;
      changed_last = 0;
      block_boundary = 0;
      error_re = 0.0;
      error_im = 0.0;
    endfunction

    function void clear_estimate();
      est = '{0.0, 0.0, 0.0, 0.0, EchoSearch};
      foreach (exact_word[w]) exact_word[w] = 1;
      track = '{0, 0, 0, 0};
      foreach (search_re[l]) begin
        search_re[l] = 0.0;
        search_im[l] = 0.0;
      end
      foreach (tap_re[r]) begin
        tap_re[r] = 0.0;
        tap_im[r] = 0.0;
        ref_row[r] = 0.0;
        acc_re[r] = 0.0;
        acc_im[r] = 0.0;
      end
      taps_zero = 1;
      form_due = 0;
      block_tokens = 0;
      block_outputs = 0;
    endfunction

    function void clear_history();
      line.delete();
      held.delete();
      foreach (decisions[i]) decisions[i] = 0;
      ontime_count = 0;
      update_next = 0;
      formed = 0;
    endfunction

    // a clear of any kind, which also starts a new block and makes a queued result stale
    function void clear();
      clear_estimate();
      gen++;
      clears++;
    endfunction

    // reset or retune of the channel; its token is a boundary that counts the change
    function void channel_reset();
      clear_estimate();
      clear_history();
      gen++;
      settle_count = 0;
      equalized = 0;
      adapt_off_due = 0;
      adapt = cfg_adapt;
      reset_due = 1;
    endfunction

    function bit settled();
      return on && settle_count >= settle_thresh;
    endfunction

    function int echo_state();
      return est.echo;
    endfunction

    static function int unsigned step_of(int unsigned step);
      return (step < EqStepMin) ? EqStepMin : step;
    endfunction

    // table rule: nearest point, ties away from zero, and its slope
    function void table_read(real t, output real value, output real slope);
      real position;
      int index;
      position = magnitude(t);
      index = int'($floor(position * real'(TableSteps) + 0.5));
      if (index >= EqTablePoints) begin
        value = 0.0;
        slope = 0.0;
        return;
      end
      value = table_value[index] + (position - real'(index) / real'(TableSteps)) *
          table_slope[index];
      slope = (t < 0.0) ? -table_slope[index] : table_slope[index];
    endfunction

    function real table_g(real t);
      real value;
      real slope;
      table_read(t, value, slope);
      return value;
    endfunction

    function void set_point(int unsigned point, logic [31:0] value, logic [31:0] slope);
      value_word[point] = 32'($signed(value[EqTableValueW-1:0]));
      slope_word[point] = 32'($signed(slope[EqTableSlopeW-1:0]));
      table_value[point] = real'($signed(value[EqTableValueW-1:0])) / ValueScale;
      table_slope[point] = real'($signed(slope[EqTableSlopeW-1:0])) / SlopeScale;
    endfunction

    // the whole table as written before the run, without a change
    function void load_table(logic [31:0] words[TableWords]);
      for (int i = 0; i < EqTablePoints; i++) set_point(i, words[2*i], words[2*i+1]);
    endfunction

    // pulse table access, refused while the applied ON is set
    function void table_access(int unsigned word, bit write, logic [31:0] data, output bit err,
                               output logic [31:0] rdata);
      rdata = '0;
      err = on || word >= TableWords;
      if (err) return;
      if (write) begin
        if (word % 2 == 0) staged_value = data;
        else set_point(word / 2, staged_value, data);
        table_change_pending = 1;
      end else begin
        rdata = (word % 2 == 0) ? value_word[word/2] : slope_word[word/2];
      end
    endfunction

    // estimate access, completed at the next token boundary
    function void request_access(int unsigned word, bit write, logic [31:0] data);
      access_pending = 1;
      access_done = 0;
      access_write = write;
      access_word = word;
      access_data = data;
    endfunction

    function logic [31:0] estimate_word(int unsigned word);
      case (word)
        0: return signed_word(est.gain_re, GainScale, EqGainW);
        1: return signed_word(est.gain_im, GainScale, EqGainW);
        2: begin
          longint code;
          code = round_away(est.delay * DelayScale);
          if (code < 0) code = 0;
          if (code > (longint'(1) << EqDelayW) - 1) code = (longint'(1) << EqDelayW) - 1;
          return 32'(code);
        end
        3: return signed_word(est.amp, AmpScale, EqAmpW);
        4: return 32'(est.echo);
        default: return '0;
      endcase
    endfunction

    function void write_estimate_word(int unsigned word, logic [31:0] data);
      if (word < EqEstWords) exact_word[word] = 1;
      case (word)
        0: est.gain_re = real'($signed(data)) / GainScale;
        1: est.gain_im = real'($signed(data)) / GainScale;
        2: est.delay = real'(data[EqDelayW-1:0]) / DelayScale;
        3: est.amp = real'($signed(data)) / AmpScale;
        4: est.echo = int'(data[1:0]);
        default: ;
      endcase
    endfunction

    function real held_gain(real value);
      return limit_to(value, GainMin, GainMax);
    endfunction

    // taps and reference rows of an estimate, by the table rule
    function void form(cbm_eq_result result);
      real delay;
      real gain_re;
      real gain_im;
      bit tracking;
      delay = limit_to(result.estimate.delay, DelayLow, DelayHigh);
      gain_re = held_gain(result.estimate.gain_re);
      gain_im = held_gain(result.estimate.gain_im);
      tracking = result.estimate.echo == EchoTrack || result.estimate.echo == EchoAtLimit;
      for (int r = 0; r < Rows; r++) begin
        real value;
        real slope;
        real t;
        t = row_offset(r);
        result.tap_re[r] = 0.0;
        result.tap_im[r] = 0.0;
        if (tracking && t - delay <= real'(EqWindow)) begin
          table_read(t - delay, value, slope);
          result.tap_re[r] = limit_to(gain_re * value, TapMin, TapMax);
          result.tap_im[r] = limit_to(gain_im * value, TapMin, TapMax);
        end
        table_read(t, value, slope);
        result.ref_row[r] = limit_to(result.estimate.amp * value, TapMin, TapMax);
      end
    endfunction

    // the engine's answer to the block that just ended, from its sums and the estimate now
    function cbm_eq_result engine(int kind);
      cbm_eq_result result;
      real sum_amp;
      result = new();
      result.gen = gen;
      result.kind = kind;
      result.estimate = est;
      result.track = track;
      result.search_action = SearchKeep;
      result.track_start = 0;
      result.gain_saturation = 0;
      result.delay_limit = 0;
      result.delay_moved = 0;
      foreach (result.add_re[l]) begin
        result.add_re[l] = 0.0;
        result.add_im[l] = 0.0;
      end
      if (kind == RequestForm) begin
        form(result);
        return result;
      end

      // amplitude at every block
      sum_amp = 0.0;
      for (int r = 0; r < Rows; r++) begin
        real value;
        real slope;
        table_read(row_offset(r), value, slope);
        sum_amp += value * acc_re[r];
      end
      result.estimate.amp = est.amp + sum_amp / (2.0 ** step_of(step_ref));

      if (kind == RequestSearch) search_step(result);
      else track_step(result);
      form(result);
      return result;
    endfunction

    // k = max(0, m - 13) for the highest set bit m over the parts of the sums in quarter LSBs,
    // a negative part counted as its complement
    static function int search_scale(real total_re[EqSearchLags], real total_im[EqSearchLags]);
      longint bits;
      int highest;
      bits = 0;
      for (int l = 0; l < EqSearchLags; l++) begin
        longint part_re;
        longint part_im;
        part_re = round_away(total_re[l] * 4.0);
        part_im = round_away(total_im[l] * 4.0);
        bits |= (part_re >= 0) ? part_re : -part_re - 1;
        bits |= (part_im >= 0) ? part_im : -part_im - 1;
      end
      highest = -1;
      for (int b = 0; b < 62; b++) if (bits[b]) highest = b;
      return (highest > 13) ? highest - 13 : 0;
    endfunction

    function void search_step(cbm_eq_result result);
      real total_re[EqSearchLags];
      real total_im[EqSearchLags];
      real power[EqSearchLags];
      real noise;
      int peak;
      bit detect;
      int scale_shift;
      int warm;
      for (int l = 0; l < EqSearchLags; l++) begin
        result.add_re[l] = acc_re[search_row(l+EqSearchLagFirst)];
        result.add_im[l] = acc_im[search_row(l+EqSearchLagFirst)];
      end
      // while searching, the first blocks of the count wait for the amplitude's transient
      warm = (est.echo == EchoSearch) ? int'(EqWarmBlocks) : 0;
      result.track.window_blocks = track.window_blocks + 1;
      if (track.window_blocks < warm) return;
      if (track.window_blocks < warm + int'(EqSearchBlocks) - 1) begin
        result.search_action = SearchAdd;
        return;
      end

      // window end: peak, noise and the two-window rule, on the sums scaled to 16 bits as the
      // block decides them, while the start gain takes the exact sum
      for (int l = 0; l < EqSearchLags; l++) begin
        total_re[l] = limit_to(search_re[l] + result.add_re[l], -SearchSumMax - 0.25,
                               SearchSumMax);
        total_im[l] = limit_to(search_im[l] + result.add_im[l], -SearchSumMax - 0.25,
                               SearchSumMax);
      end
      scale_shift = search_scale(total_re, total_im);
      for (int l = 0; l < EqSearchLags; l++) begin
        longint scaled_re;
        longint scaled_im;
        scaled_re = longint'($floor(total_re[l] * 4.0 / (2.0 ** scale_shift) + 0.5));
        scaled_im = longint'($floor(total_im[l] * 4.0 / (2.0 ** scale_shift) + 0.5));
        power[l] = real'(scaled_re * scaled_re + scaled_im * scaled_im);
      end
      peak = 0;
      for (int l = 1; l < EqSearchLags; l++) if (power[l] > power[peak]) peak = l;
      noise = 0.0;
      for (int l = 0; l < EqSearchLags; l++) if (l < peak - 1 || l > peak + 1) noise += power[l];
      detect = power[peak] * 4096.0 >= real'(threshold) * noise;
      if (trace)
        $display("eq model: window end, peak lag %0d, Q %.4g, noise %.4g, detect %0d, memory %0d %0d",
                 peak + int'(EqSearchLagFirst), power[peak], noise, detect, track.memory_valid,
                 track.memory_lag);
      result.search_action = SearchClear;
      result.track.window_blocks = 0;
      result.estimate.gain_re = 0.0;
      result.estimate.gain_im = 0.0;
      result.estimate.echo = EchoNoEcho;
      if (detect && track.memory_valid &&
          (peak + int'(EqSearchLagFirst) - track.memory_lag <= 1) &&
          (track.memory_lag - peak - int'(EqSearchLagFirst) <= 1)) begin
        real above;
        real below;
        real lag;
        above = (peak + 1 < EqSearchLags) ? power[peak+1] : 0.0;
        below = (peak > 0) ? power[peak-1] : 0.0;
        lag = real'(peak + int'(EqSearchLagFirst)) / 2.0;
        result.estimate.delay = limit_to((above > below) ? lag + 0.125 : lag - 0.125, DelayLow,
                                         DelayHigh);
        result.estimate.gain_re = held_gain(total_re[peak] / (2.0 ** EqStartGainShift));
        result.estimate.gain_im = held_gain(total_im[peak] / (2.0 ** EqStartGainShift));
        result.estimate.echo = EchoTrack;
        result.track.memory_valid = 0;
        result.track.memory_lag = 0;
        result.track.low_blocks = 0;
        result.track_start = 1;
      end else begin
        result.track.memory_valid = detect;
        result.track.memory_lag = detect ? peak + int'(EqSearchLagFirst) : 0;
      end
    endfunction

    function void track_step(cbm_eq_result result);
      real delay;
      real gain_re;
      real gain_im;
      real power;
      real sum_re;
      real sum_im;
      real slope_re;
      real slope_im;
      real next_re;
      real next_im;
      int unsigned shift_gain;
      int unsigned shift_delay;
      int exponent;
      bit low;
      delay = limit_to(est.delay, DelayLow, DelayHigh);
      gain_re = held_gain(est.gain_re);
      gain_im = held_gain(est.gain_im);
      power = gain_re * gain_re + gain_im * gain_im;
      low = power * (2.0 ** floor_shift) < est.amp * est.amp;
      shift_gain = step_of(step_gain);
      shift_delay = step_of(step_delay);

      // gradients over the lags that the taps use
      sum_re = 0.0;
      sum_im = 0.0;
      slope_re = 0.0;
      slope_im = 0.0;
      for (int r = 0; r < Rows; r++) begin
        real t;
        real value;
        real slope;
        t = row_offset(r) - delay;
        if (t <= real'(EqWindow)) begin
          table_read(t, value, slope);
          sum_re += value * acc_re[r];
          sum_im += value * acc_im[r];
          slope_re += slope * acc_re[r];
          slope_im += slope * acc_im[r];
        end
      end

      // gain, held part by part
      next_re = gain_re + sum_re / (2.0 ** shift_gain);
      next_im = gain_im + sum_im / (2.0 ** shift_gain);
      result.gain_saturation = next_re > GainMax || next_re < GainMin || next_im > GainMax ||
          next_im < GainMin;
      result.estimate.gain_re = held_gain(next_re);
      result.estimate.gain_im = held_gain(next_im);

      // delay, normalized by the power of two at or below |a|^2, frozen below the floor
      if (!low) begin
        real next_delay;
        exponent = 0;
        while (2.0 ** (exponent + 1) <= power) exponent++;
        next_delay = delay - (gain_re * slope_re + gain_im * slope_im) /
            (2.0 ** shift_delay) / (2.0 ** exponent);
        result.delay_moved = 1;
        result.delay_limit = next_delay < DelayLow || next_delay > DelayHigh;
        result.estimate.delay = limit_to(next_delay, DelayLow, DelayHigh);
        result.estimate.echo = result.delay_limit ? EchoAtLimit : EchoTrack;
      end

      result.track.low_blocks = low ? track.low_blocks + 1 : 0;
      if (result.track.low_blocks >= ((lost == 0) ? 1 : int'(lost))) begin
        result.estimate.gain_re = 0.0;
        result.estimate.gain_im = 0.0;
        result.estimate.echo = EchoNoEcho;
        result.track = '{0, 0, 0, 0};
        result.search_action = SearchClear;
      end
    endfunction

    // a word stays exact while it holds only written, cleared or start values
    function void take(cbm_eq_result result);
      est = result.estimate;
      track = result.track;
      if (result.kind != RequestForm) begin
        exact_word[3] = 0;
      end
      if (result.kind == RequestSearch && result.search_action == SearchClear) begin
        exact_word[0] = !result.track_start;
        exact_word[1] = !result.track_start;
        if (result.track_start) exact_word[2] = 1;
      end
      if (result.kind == RequestUpdate) begin
        exact_word[0] = result.search_action == SearchClear;
        exact_word[1] = result.search_action == SearchClear;
        if (result.delay_moved) exact_word[2] = 0;
      end
      case (result.search_action)
        SearchAdd:
        for (int l = 0; l < EqSearchLags; l++) begin
          search_re[l] = limit_to(search_re[l] + result.add_re[l], -SearchSumMax - 0.25,
                                  SearchSumMax);
          search_im[l] = limit_to(search_im[l] + result.add_im[l], -SearchSumMax - 0.25,
                                  SearchSumMax);
        end
        SearchClear:
        for (int l = 0; l < EqSearchLags; l++) begin
          search_re[l] = 0.0;
          search_im[l] = 0.0;
        end
        default: ;
      endcase
      taps_zero = 1;
      for (int r = 0; r < Rows; r++) begin
        tap_re[r] = result.tap_re[r];
        tap_im[r] = result.tap_im[r];
        ref_row[r] = result.ref_row[r];
        if (tap_re[r] != 0.0 || tap_im[r] != 0.0) taps_zero = 0;
      end
      if (result.gain_saturation) saturations++;
      if (result.delay_limit) limits++;
      if (result.kind == RequestSearch && result.search_action == SearchClear) windows++;
      if (result.kind == RequestUpdate && result.search_action == SearchClear) track_ends++;
      if (result.track_start) track_starts++;
      takes++;
    endfunction

    // at a block boundary the result due is taken first, and a deferred adapt-off lands after it
    function bit block_take();
      bit changed;
      changed = 0;
      blocks++;
      if (pending != null) begin
        if (pending.gen == gen) begin
          take(pending);
          if (pending.track_start) changed = 1;
        end else begin
          stale++;
        end
        pending = null;
      end
      if (adapt_off_due) begin
        adapt = 0;
        adapt_off_due = 0;
        adapting = 0;
        changed = 1;
      end
      return changed;
    endfunction

    // after the estimate access the block's request is queued and the sums start again
    function void block_request();
      if (adapting) begin
        pending = engine((est.echo == EchoTrack || est.echo == EchoAtLimit) ? RequestUpdate :
                             RequestSearch);
        requests++;
        form_due = 0;
      end else if (form_due) begin
        pending = engine(RequestForm);
        requests++;
        form_due = 0;
      end
      foreach (acc_re[r]) begin
        acc_re[r] = 0.0;
        acc_im[r] = 0.0;
      end
      block_tokens = 0;
      block_outputs = 0;
    endfunction

    // configuration, lock-loss clear and clear command, then at a block boundary the take,
    // then the estimate access, then the block's request
    function void boundary();
      bit changed;
      bit cleared;
      changed = reset_due;
      reset_due = 0;
      cleared = 0;
      block_boundary = 0;

      if (cfg_on != on) begin
        changed = 1;
        if (!cfg_on) cleared = 1;
      end
      on = cfg_on;
      if (step_gain != cfg_step_gain || step_delay != cfg_step_delay ||
          step_ref != cfg_step_ref || threshold != cfg_threshold || floor_shift != cfg_floor ||
          lost != cfg_lost)
        changed = 1;
      step_gain = cfg_step_gain;
      step_delay = cfg_step_delay;
      step_ref = cfg_step_ref;
      threshold = cfg_threshold;
      floor_shift = cfg_floor;
      lost = cfg_lost;
      if (cfg_adapt && !adapt) begin
        adapt = 1;
        changed = 1;
      end
      adapt_off_due = adapt && !cfg_adapt;
      if (on && !equalized) begin
        equalized = 1;
        moves++;
        clear_history();
      end

      if (on && ((car_prev && !car_lock) || (sym_prev && !sym_lock))) begin
        cleared = 1;
        changed = 1;
      end
      car_prev = car_lock;
      sym_prev = sym_lock;
      if (clear_pending) begin
        cleared = 1;
        changed = 1;
        clear_pending = 0;
      end
      if (cleared) clear();
      if (table_change_pending) begin
        changed = 1;
        table_change_pending = 0;
      end

      adapting = on && adapt && car_lock && sym_lock;
      block_boundary = !cleared && block_tokens >= EqBlockTokens &&
          block_outputs >= EqBlockSymbols;
      if (block_boundary && block_take()) changed = 1;

      if (access_pending) begin
        access_pending = 0;
        access_done = 1;
        access_rdata = '0;
        access_err = access_word >= EqEstWords || (access_write && on && adapt);
        if (!access_err && access_write) begin
          write_estimate_word(access_word, access_data);
          gen++;
          form_due = 1;
          changed = 1;
        end else if (!access_err) begin
          access_rdata = estimate_word(access_word);
        end
      end

      if (block_boundary) block_request();

      changed_last = changed;
      if (changed) begin
        settle_count = 0;
        changes++;
      end
    endfunction

    function int decision_of(longint symbol);
      if (symbol < 0 || symbol >= ontime_count || ontime_count - symbol > DecisionDepth) return 0;
      return decisions[symbol%DecisionDepth];
    endfunction

    // an interpolant enters the delay, and the output 2L interpolants older is formed
    function void compute(eq_point_t x);
      eq_entry_t entry;
      int phase;
      update_next = 1;
      formed = 0;
      entry.point = x;
      if (x.on_time) begin
        decisions[ontime_count%DecisionDepth] = (x.re >= 0.0) ? 1 : -1;
        ontime_count++;
      end
      entry.symbol = ontime_count - 1;
      line.push_back(entry);
      if (line.size() <= EqDelay) return;
      output_entry = line.pop_front();

      phase = output_entry.point.on_time ? 0 : 1;
      output_re = output_entry.point.re;
      output_im = output_entry.point.im;
      error_re = 0.0;
      error_im = 0.0;
      for (int j = 0; j < EqLags; j++) begin
        int d;
        int r;
        r = phase * EqLags + j;
        d = decision_of(output_entry.symbol - (j + EqLagMin));
        output_decision[j] = d;
        output_re -= tap_re[r] * real'(d);
        output_im -= tap_im[r] * real'(d);
        error_re -= ref_row[r] * real'(d);
      end
      error_re = limit_to(error_re + output_re, -ErrorMax - 0.25, ErrorMax);
      error_im = limit_to(output_im, -ErrorMax - 0.25, ErrorMax);
      output_re = limit_to(output_re, SampleMin, SampleMax);
      output_im = limit_to(output_im, SampleMin, SampleMax);
      output_entry.point.exact = taps_zero;
      formed = 1;
    endfunction

    // the formed output leaves, and its error enters the sums while the channel adapts
    function eq_point_t finish();
      eq_point_t y;
      int phase;
      update_next = 0;
      if (!formed) return no_point();
      formed = 0;
      y = output_entry.point;
      y.re = output_re;
      y.im = output_im;
      phase = y.on_time ? 0 : 1;
      if (adapting) begin
        for (int j = 0; j < EqLags; j++) begin
          int r;
          r = phase * EqLags + j;
          acc_re[r] = limit_to(acc_re[r] + error_re * real'(output_decision[j]), -SumMax - 0.25,
                               SumMax);
          acc_im[r] = limit_to(acc_im[r] + error_im * real'(output_decision[j]), -SumMax - 0.25,
                               SumMax);
        end
      end
      if (y.on_time) begin
        block_outputs++;
        if (settle_count < SettleMax) settle_count++;
      end
      return y;
    endfunction

    // one token of the channel, returning the point on the equalizer's output stream. On the
    // undelayed path every token is a boundary and the interpolant passes.
    function eq_point_t token(eq_point_t x, bit reset_token = 0);
      eq_point_t y;
      y = no_point();
      tokens++;
      block_boundary = 0;
      changed_last = 0;
      if (reset_token) channel_reset();
      if (!reset_due && update_next) begin
        y = finish();
        if (x.valid && held.size() == 0) begin
          held.push_back(x);
          holds++;
        end else if (x.valid) begin
          dropped++;
        end
        block_tokens++;
        return y;
      end
      boundary();
      block_tokens++;
      if (!equalized) return x;
      if (held.size() != 0) begin
        compute(held.pop_front());
        if (x.valid) begin
          held.push_back(x);
          holds++;
        end
      end else if (x.valid) begin
        compute(x);
      end
      return y;
    endfunction

    // power of the echo left on the equalized path over the echo's own, both phases, for a
    // true echo of the given gain (in LSB) and delay (in symbols) through the table's pulse
    function real residual_echo(real gain_re, real gain_im, real delay);
      real left;
      real echo;
      left = 0.0;
      echo = 0.0;
      for (int phase = 0; phase < 2; phase++) begin
        for (int lag = -24; lag <= 40; lag++) begin
          real value;
          real true_re;
          real true_im;
          real rest_re;
          real rest_im;
          value = table_g(real'(lag) + 0.5 * real'(phase) - delay);
          true_re = gain_re * value;
          true_im = gain_im * value;
          rest_re = true_re;
          rest_im = true_im;
          if (lag >= EqLagMin && lag <= EqLagMax) begin
            rest_re -= tap_re[phase*EqLags+lag-EqLagMin];
            rest_im -= tap_im[phase*EqLags+lag-EqLagMin];
          end
          left += rest_re * rest_re + rest_im * rest_im;
          echo += true_re * true_re + true_im * true_im;
        end
      end
      return (echo > 0.0) ? left / echo : 0.0;
    endfunction
  endclass

endpackage
