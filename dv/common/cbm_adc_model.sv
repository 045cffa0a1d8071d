package cbm_adc_model_pkg;

  localparam int unsigned AdcBits = 14;
  localparam int AdcMax = (1 << (AdcBits - 1)) - 1;
  localparam int AdcMin = -(1 << (AdcBits - 1));

  typedef struct packed {
    logic [AdcBits-1:0] data;
    logic valid;
    logic overrange;
  } adc_word_t;

  typedef struct {
    longint first;
    longint last;
  } drop_range_t;

  // input 1.0 is 2^13 codes, so the range is [-1, 1)
  class cbm_adc_model;
    real gain = 8192.0;
    drop_range_t drops[$];
    longint unsigned overrange_count = 0;
    longint unsigned dropped_count = 0;
    logic [31:0] filler = 32'h1234_5678;

    function void drop(longint first, longint last);
      drop_range_t range;
      range.first = first;
      range.last  = last;
      drops.push_back(range);
    endfunction

    function bit dropped(longint n);
      foreach (drops[i]) if (n >= drops[i].first && n <= drops[i].last) return 1;
      return 0;
    endfunction

    // two's complement code after rounding and clipping
    function int code(real x);
      real scaled;
      int  value;
      scaled = x * gain;
      if (scaled >= real'(AdcMax) + 0.5) return AdcMax;
      if (scaled < real'(AdcMin) - 0.5) return AdcMin;
      value = int'($floor(scaled + 0.5));
      if (value > AdcMax) value = AdcMax;
      if (value < AdcMin) value = AdcMin;
      return value;
    endfunction

    function bit clipped(real x);
      real scaled;
      scaled = x * gain;
      return scaled >= real'(AdcMax) + 0.5 || scaled < real'(AdcMin) - 0.5;
    endfunction

    // offset binary output; a dropped sample carries junk, which the block must ignore
    function adc_word_t convert(longint n, real x);
      adc_word_t word;
      int value;
      value = code(x);
      word.overrange = clipped(x);
      if (word.overrange) overrange_count++;
      word.valid = !dropped(n);
      if (word.valid) begin
        word.data = AdcBits'(value - AdcMin);
      end else begin
        dropped_count++;
        filler = {filler[30:0], filler[31] ^ filler[21] ^ filler[1] ^ filler[0]};
        word.data = filler[AdcBits-1:0];
      end
      return word;
    endfunction

    // the value the block's channelizer must see for this word, in codes
    static function int received(adc_word_t word);
      if (!word.valid) return 0;
      return int'(word.data) + AdcMin;
    endfunction
  endclass

endpackage
