package cbm_rx_pkg;

  import cbm_tx_model_pkg::cbm_tx_carrier;
  import cbm_tx_model_pkg::cbm_tx_rng;

  localparam real ClockNs = 3.0;
  localparam real SampleRate = 1.0e9 / ClockNs;
  localparam real BinRate = SampleRate / 16.0;
  localparam real BinSpacing = SampleRate / 32.0;
  localparam real TwoPi = 6.28318530717958647692;

  // a record completes at the last crc symbol, 176 symbols after the on-time point
  localparam real RecordLeadSymbols = 170.0;

  typedef struct {
    int unsigned channel;
    int unsigned gen;
    logic [95:0] timecode;
    logic [15:0] crc_rx;
    bit crc_ok;
    bit polarity;
    bit slip;
    bit car_lock;
    bit sym_lock;
    bit frame_lock;
    bit toa_valid;
    int unsigned esn0;
    longint unsigned toa_sec;
    int unsigned toa_ns;
    int unsigned toa_frac;
    longint unsigned epoch_count;
    logic [255:0] raw;
    real arrival_ns;
    longint epoch;
  } rx_record_t;

  // beat 0 (bits 127:0) carries the header and timecode, beat 1 the time of arrival
  function automatic rx_record_t decode_record(logic [255:0] raw);
    rx_record_t record;
    logic [127:0] header;
    logic [127:0] arrival;
    record = '{default: 0};
    record.raw = raw;
    header = raw[127:0];
    arrival = raw[255:128];
    record.channel = int'(header[2:0]);
    record.gen = int'(header[6:3]);
    record.crc_ok = header[7];
    record.polarity = header[8];
    record.slip = header[9];
    record.car_lock = header[10];
    record.sym_lock = header[11];
    record.frame_lock = header[12];
    record.esn0 = int'(header[28:13]);
    record.crc_rx = header[44:29];
    record.timecode = {
      header[127:80], header[79:70], header[69:54], header[53:52], 13'd0, header[51:45]
    };
    record.toa_frac = int'(arrival[15:0]);
    record.toa_ns = int'(arrival[45:16]);
    record.toa_sec = longint'(arrival[93:46]);
    record.epoch_count = longint'(arrival[125:94]);
    record.toa_valid = arrival[126];
    if (arrival[127] !== 1'b0) $error("record beat 1 bit 127 is %b", arrival[127]);
    return record;
  endfunction

  function automatic real toa_local_ns(rx_record_t record);
    return real'(record.toa_sec) * 1.0e9 + real'(record.toa_ns) + real'(record.toa_frac) / 65536.0;
  endfunction

  // on-time soft-symbol amplitude that a carrier gives through the bank's gain at dc, the
  // mixer's 2^-6, the matched filter and the soft symbol's 2^-6
  function automatic real expected_soft(cbm_tx_carrier carrier, real prototype_sum,
                                        cbm_refmodel_pkg::cbm_refmodel_cfg cfg);
    real samples_per_symbol;
    real filter_gain;
    samples_per_symbol = BinRate / carrier.symbol_rate;
    filter_gain = 0.0;
    for (int k = 0; k < 33; k++)
    filter_gain += cfg.tap(
        k
    ) * cbm_tx_carrier::rrc(
        (real'(k) - 16.0) / samples_per_symbol, carrier.alpha
    ) * carrier.pulse_scale;
    return carrier.amplitude * 8192.0 / 2.0 * prototype_sum / 8192.0 / 64.0 * filter_gain / 64.0;
  endfunction

  // a carrier with chosen symbols replaced, as the difference of the two waveforms added
  // to its input; the pulse is computed exactly where the carrier reads its table
  class rx_symbol_edit;
    cbm_tx_carrier carrier;
    int unsigned input_index;
    int wanted[longint];
    longint first = 0;
    longint last = -1;

    function new(cbm_tx_carrier target, int unsigned index);
      carrier = target;
      input_index = index;
    endfunction

    function void set(longint symbol, int value);
      if (symbol < carrier.first_symbol) return;
      wanted[symbol] = value;
      if (last < first) begin
        first = symbol;
        last = symbol;
      end else begin
        if (symbol < first) first = symbol;
        if (symbol > last) last = symbol;
      end
    endfunction

    function real path(real tb_ns);
      real u;
      real sum;
      real cycles;
      u = carrier.master_rel_ns(tb_ns) * carrier.symbol_rate / 1.0e9;
      if (u < real'(first) - real'(carrier.span) - 1.0 || u > real'(last) + real'(carrier.span) + 1.0)
        return 0.0;
      sum = 0.0;
      for (longint k = longint'($ceil(u - real'(carrier.span))); k <= longint'($floor(u + real'(carrier.span))); k++) begin
        if (wanted.exists(k))
          sum += real'(wanted[k] - carrier.symbol_value(k)) *
              cbm_tx_carrier::rrc(u - real'(k), carrier.alpha) * carrier.pulse_scale;
      end
      if (sum == 0.0) return 0.0;
      cycles = carrier.carrier_hz * tb_ns * 1.0e-9;
      cycles = cycles - $floor(cycles);
      return sum * $cos(TwoPi * cycles + carrier.carrier_phase);
    endfunction

    function real sample(longint n);
      real tb_ns;
      real value;
      if (last < first) return 0.0;
      tb_ns = real'(n) * ClockNs;
      value = path(tb_ns);
      if (carrier.echo_gain != 0.0) value += carrier.echo_gain * path(tb_ns - carrier.echo_delay_ns);
      return carrier.amplitude * value;
    endfunction
  endclass

  // carriers, channel plan and run length of one case
  class rx_scenario;
    int unsigned seed;
    int unsigned num_inputs;
    int unsigned num_channels;
    real esn0_db = 15.0;
    real symbol_rate = 2.5e6;
    real alpha = 0.25;
    int unsigned epoch_len = 250;
    int unsigned epochs = 8;
    int unsigned measure_epochs = 0;
    int unsigned drop_bursts = 0;
    real offset_hz = 200.0e3;
    real rate_ppm = 5.0;
    real echo_gain = 0.05;
    real echo_delay_ns = 40.0;
    real noise_sigma = 0.05;
    bit verbose = 0;
    string out_file = "";
    cbm_tx_carrier carriers[$];
    int unsigned carrier_input[$];
    cbm_tx_carrier carrier_of[];
    int unsigned bin_of[];
    int unsigned input_of[];
    cbm_tx_rng rng;

    function new(int unsigned run_seed, int unsigned inputs, int unsigned channels);
      seed = run_seed;
      num_inputs = inputs;
      num_channels = channels;
      carrier_of = new[channels];
      bin_of = new[channels];
      input_of = new[channels];
      rng = new(64'(run_seed) * 7919 + 3);
    endfunction

    function void parse();
      void'($value$plusargs("esn0=%f", esn0_db));
      void'($value$plusargs("rate=%f", symbol_rate));
      void'($value$plusargs("alpha=%f", alpha));
      void'($value$plusargs("epoch_len=%d", epoch_len));
      void'($value$plusargs("epochs=%d", epochs));
      void'($value$plusargs("measure=%d", measure_epochs));
      void'($value$plusargs("offset=%f", offset_hz));
      void'($value$plusargs("ppm=%f", rate_ppm));
      void'($value$plusargs("echo=%f", echo_gain));
      void'($value$plusargs("noise=%f", noise_sigma));
      void'($value$plusargs("drops=%d", drop_bursts));
      void'($value$plusargs("out=%s", out_file));
      verbose = $test$plusargs("verbose");
    endfunction

    function real symbol_ns();
      return 1.0e9 / symbol_rate;
    endfunction

    function real period_ns();
      return real'(epoch_len) * symbol_ns();
    endfunction

    function real samples_per_symbol();
      return BinRate / symbol_rate;
    endfunction

    // a carrier in a bin whose signal starts 0.5 to 2.5 epochs after earliest_ns
    function cbm_tx_carrier add_carrier(int unsigned input_index, int unsigned bin, real offset,
                                        real ppm, real earliest_ns, int unsigned ref_id);
      cbm_tx_carrier carrier;
      carrier = new();
      carrier.symbol_rate = symbol_rate;
      carrier.alpha = alpha;
      carrier.epoch_len = epoch_len;
      carrier.rate_ppm = ppm;
      carrier.carrier_hz = real'(bin) * BinSpacing + offset;
      carrier.carrier_phase = TwoPi * rng.uniform();
      carrier.delay_ns = 50.0 + 100.0 * rng.uniform();
      carrier.delay_drift_ppm = 0.2 * (rng.uniform() - 0.5);
      carrier.echo_delay_ns = echo_delay_ns;
      carrier.echo_gain = echo_gain;
      carrier.ref_id = ref_id;
      carrier.start_seconds = 64'd1_800_000_000 + rng.next64() % 1000;
      carrier.start_n = 64 + rng.next64() % 1000;

      // master epoch 0 lands 1.5 to 2.5 epochs after onset, so the signal starts mid-epoch
      carrier.master_offset_ns = -(1.5 + rng.uniform()) * period_ns() - earliest_ns;
      carrier.first_symbol = -longint'(epoch_len) - 1 + longint'(rng.next64() % epoch_len);
      carrier.set_esn0(esn0_db, noise_sigma);
      carrier.prepare();
      carriers.push_back(carrier);
      carrier_input.push_back(input_index);
      return carrier;
    endfunction

    function void map_channel(int unsigned channel, cbm_tx_carrier carrier,
                              int unsigned input_index, int unsigned bin);
      carrier_of[channel] = carrier;
      bin_of[channel] = bin;
      input_of[channel] = input_index;
    endfunction

    // testbench time of the centre of the first transmitted symbol
    function real onset_tb_ns(cbm_tx_carrier carrier);
      return carrier.on_time_tb_ns(0) + real'(carrier.first_symbol) * symbol_ns();
    endfunction
  endclass

endpackage
