module tb_refmodel;

  import cbm_tx_format_pkg::*;
  import cbm_tx_model_pkg::*;
  import cbm_adc_model_pkg::*;
  import cbm_refmodel_pkg::*;

  localparam int unsigned MaxChannels = 4;

  // the transmitter's pulse, the root-raised-cosine under a Hann taper over 8 symbols
  class tapered_carrier extends cbm_tx_carrier;
    function void prepare();
      real energy;
      symbol_ns = 1.0e9 / symbol_rate;
      pulse = new[2 * span * PulseSteps + 2];
      energy = 0.0;
      foreach (pulse[i]) begin
        real u;
        real taper;
        u = real'(i) / PulseSteps - real'(span);
        taper = $cos(cbm_tx_model_pkg::Pi * u / 8.0);
        pulse[i] = (u > -4.0 && u < 4.0) ? rrc(u, alpha) * taper * taper : 0.0;
        energy += pulse[i] * pulse[i];
      end
      energy = energy / PulseSteps;
      pulse_scale = 1.0 / $sqrt(energy);
      foreach (pulse[i]) pulse[i] = pulse[i] * pulse_scale;
      prepared = 1;
    endfunction
  endclass

  int unsigned passed = 0;
  int unsigned failed = 0;

  cbm_tx_model tx;
  cbm_tx_carrier carriers[MaxChannels];
  cbm_adc_model adc;
  cbm_refmodel model;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  initial begin
    int unsigned seed;
    real esn0_db;
    real symbol_rate;
    int unsigned epochs;
    int unsigned channels;
    int unsigned settle;
    int unsigned first_bin;
    longint lone_symbol;
    real offset;
    real bias_limit;
    real error_sum[MaxChannels];
    real error_square[MaxChannels];
    int unsigned error_count[MaxChannels];
    int unsigned record_count[MaxChannels];
    int unsigned matched[MaxChannels];
    longint cycles;
    real last_position;
    longint last_frame;
    real bin_sum[2];
    real mf_sum[2];
    real profile_sum[250];
    int unsigned profile_count[250];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 10.0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 2.5e6;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 6;
    if (!$value$plusargs("channels=%d", channels)) channels = 2;
    if (channels < 1 || channels > MaxChannels) $fatal(1, "channels must be 1 to %0d", MaxChannels);
    if (!$value$plusargs("settle=%d", settle)) settle = 0;
    if (!$value$plusargs("first_bin=%d", first_bin)) first_bin = 3;
    if (!$value$plusargs("offset=%f", offset)) offset = 180.0e3;

    // checks on the format helpers
    begin
      automatic byte unsigned text[] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      check(crc16_bytes(text) == 16'hAEE7, "crc-16/cms check value");
    end

    tx = new(seed);
    last_position = 0.0;
    last_frame = 0;
    bin_sum = '{0.0, 0.0};
    mf_sum = '{0.0, 0.0};
    foreach (profile_sum[k]) begin
      profile_sum[k] = 0.0;
      profile_count[k] = 0;
    end
    void'($value$plusargs("noise=%f", tx.noise_sigma));
    adc = new();
    model = new(1, channels);
    begin
      logic [17:0] words[512];
      real coef[];
      coef = new[512];
      $readmemh("dv/chz/cases/prototype.hex", words);
      foreach (words[n]) coef[n] = real'($signed(words[n]));
      model.chz[0].load_prototype(coef);
    end

    // bins 3, 7, 11 and 15 unless moved, offsets and ppm of alternating sign
    for (int c = 0; c < channels; c++) begin
      cbm_tx_rng rng;
      rng = new(seed * 7 + c);
      if ($test$plusargs("tapered")) begin
        tapered_carrier carrier;
        carrier = new();
        carriers[c] = carrier;
      end else carriers[c] = new();
      carriers[c].symbol_rate = symbol_rate;
      if (!$value$plusargs("ppm=%f", carriers[c].rate_ppm)) carriers[c].rate_ppm = 5.0;
      if (c % 2 == 1) carriers[c].rate_ppm = -carriers[c].rate_ppm;
      carriers[c].carrier_hz = (first_bin + 4 * c) * 333.333333333e6 / 32.0 + ((c % 2 == 0) ? offset : -offset);
      carriers[c].carrier_phase = 2.0 * cbm_tx_model_pkg::Pi * rng.uniform();
      carriers[c].master_offset_ns = -1.0e9 / symbol_rate * (20.0 + 100.0 * rng.uniform());
      carriers[c].first_symbol = 0;
      carriers[c].delay_ns = 100.0 * rng.uniform();
      void'($value$plusargs("delay=%f", carriers[c].delay_ns));
      void'($value$plusargs("master_offset=%f", carriers[c].master_offset_ns));
      if (!$value$plusargs("drift=%f", carriers[c].delay_drift_ppm)) carriers[c].delay_drift_ppm = 0.5;
      carriers[c].echo_delay_ns = 40.0;
      if (!$value$plusargs("echo=%f", carriers[c].echo_gain)) carriers[c].echo_gain = 0.1;
      carriers[c].start_n = 37;
      carriers[c].set_esn0(esn0_db, tx.noise_sigma);
      if ($test$plusargs("tapered")) begin
        tapered_carrier carrier;
        void'($cast(carrier, carriers[c]));
        carrier.prepare();
      end
      tx.add(carriers[c]);

      // one symbol alone: the frame from that symbol on less the same frame a symbol later
      if (c == 0 && $value$plusargs("lone_symbol=%d", lone_symbol)) begin
        cbm_tx_carrier later;
        if ($test$plusargs("tapered")) begin
          tapered_carrier carrier;
          carrier = new();
          later = carrier;
        end else later = new();
        later.symbol_rate = symbol_rate;
        later.rate_ppm = carriers[c].rate_ppm;
        later.carrier_hz = carriers[c].carrier_hz;
        later.carrier_phase = carriers[c].carrier_phase;
        later.master_offset_ns = carriers[c].master_offset_ns;
        later.delay_ns = carriers[c].delay_ns;
        later.delay_drift_ppm = carriers[c].delay_drift_ppm;
        later.echo_delay_ns = carriers[c].echo_delay_ns;
        later.echo_gain = carriers[c].echo_gain;
        later.start_n = carriers[c].start_n;
        later.amplitude = -carriers[c].amplitude;
        later.first_symbol = lone_symbol + 1;
        carriers[c].first_symbol = lone_symbol;
        if ($test$plusargs("tapered")) begin
          tapered_carrier carrier;
          void'($cast(carrier, later));
          carrier.prepare();
        end
        tx.add(later);
      end
      model.channels[c].cfg.bin = first_bin + 4 * c;
      model.channels[c].cfg.epoch_len = 250;
      model.channels[c].cfg.recommended(symbol_rate, 0.25);

      // the carrier loop would turn the phase within the pulse, through its gains or by a
      // quarter cycle at a negative lock level, which the largest off threshold never reaches
      if ($test$plusargs("lone_symbol")) begin
        model.channels[c].cfg.cr_kp = 16'h0000;
        model.channels[c].cfg.cr_ki = 16'h0000;
        model.channels[c].cfg.cr_kf = 16'h0000;
        model.channels[c].cfg.fll_enable = 0;
        model.channels[c].cfg.car_lock_off = 16'hFFFF;
      end
      error_sum[c] = 0.0;
      error_square[c] = 0.0;
      error_count[c] = 0;
      record_count[c] = 0;
      matched[c] = 0;
    end

    if ($test$plusargs("lone_symbol")) tx.noise_sigma = 0.0;
    cycles = longint'((epochs + 1) * 250.0 / symbol_rate * 1.0e9 / 3.0);
    for (int c = 0; c < channels; c++) model.channels[c].cfg.enable = 1;

    for (longint n = 0; n < cycles; n++) begin
      adc_word_t word;
      int value[];
      ref_record_t record;
      word = adc.convert(n, tx.sample(n));
      value = new[1];
      value[0] = cbm_adc_model::received(word);
      model.step(value);

      // energy centroids of the lone pulse in the bin and after the matched filter
      if ($test$plusargs("lone_symbol") && model.frame != last_frame) begin
        real weight;
        last_frame = model.frame;
        weight = cbm_refmodel_pkg::cnorm(model.chz[0].bin(first_bin));
        bin_sum[0] += weight;
        bin_sum[1] += weight * real'(model.frame - 1);
        weight = cbm_refmodel_pkg::cnorm(model.channels[0].history[0]);
        mf_sum[0] += weight;
        mf_sum[1] += weight * real'(model.frame - 1);
      end

      // timing error of every on-time strobe of channel 0, by symbol of its frame
      if ($test$plusargs("profile") && model.channels[0].positions[SyncSymbols-1] != last_position) begin
        real t;
        real symbol;
        longint epoch;
        tx_epoch_t info;
        last_position = model.channels[0].positions[SyncSymbols-1];
        t = model.channels[0].position_to_tb_ns(last_position) - model.channels[0].cfg.group_delay_ns;
        epoch = carriers[0].epoch_at_tb_ns(t + 200.0);
        info = carriers[0].epoch_info(epoch);
        symbol = (t - info.tb_ns) * symbol_rate * 1.0e-9;
        if (epoch > settle && symbol > -0.5 && symbol < 249.5) begin
          int k;
          k = int'($floor(symbol + 0.5));
          profile_sum[k] += (symbol - k) * 1.0e9 / symbol_rate;
          profile_count[k]++;
        end
      end
      while (model.pop(
          record
      )) begin
        longint epoch;
        tx_epoch_t info;
        real error;
        epoch = carriers[record.channel].epoch_at_tb_ns(record.toa_tb_ns + 200.0);
        info  = carriers[record.channel].epoch_info(epoch);
        error = record.toa_tb_ns - info.tb_ns;
        $display(
            "ch%0d epoch %0d crc_ok %0d tc %s locks %0d%0d%0d toa_valid %0d err %.3f ns esn0 %.1f dB soft %.1f",
            record.channel, epoch, record.crc_ok,
            record.timecode == info.timecode ? "match" : "DIFF", record.car_lock, record.sym_lock,
            record.frame_lock, record.toa_valid, error, 10.0 * $log10(record.esn0), record.soft_mean);
        if (record.crc_ok) begin
          check(record.timecode == info.timecode, $sformatf(
                "channel %0d epoch %0d: CRC passed on a wrong timecode", record.channel, epoch));
          if (record.timecode == info.timecode) matched[record.channel]++;
        end
        if (record.crc_ok && record.toa_valid)
          check(cbm_refmodel_pkg::absolute(error) < 100.0, $sformatf(
                "channel %0d epoch %0d: ToA off by %.1f ns", record.channel, epoch, error));
        record_count[record.channel]++;
        if (record.toa_valid && record.crc_ok && record_count[record.channel] > settle) begin
          error_sum[record.channel] += error;
          error_square[record.channel] += error * error;
          error_count[record.channel]++;
        end
      end
    end

    for (int c = 0; c < channels; c++) begin
      real mean;
      real rms;
      mean = error_count[c] > 0 ? error_sum[c] / error_count[c] : 0.0;
      rms  = error_count[c] > 0 ? $sqrt(error_square[c] / error_count[c] - mean * mean) : 0.0;
      $display("ch%0d matched %0d toa n %0d mean %.3f ns std %.4f ns", c, matched[c],
               error_count[c], mean, rms);
      if (!$test$plusargs("lone_symbol"))
        check(matched[c] + 4 >= epochs, $sformatf("channel %0d decoded %0d frames", c, matched[c]));

      // mean error against the transmitter in steady state, without the echo's delay
      if ($value$plusargs("bias_limit=%f", bias_limit)) begin
        check(error_count[c] + settle + 4 >= epochs,
              $sformatf("channel %0d: %0d ToA values after settling", c, error_count[c]));
        check(cbm_refmodel_pkg::absolute(mean) <= bias_limit,
              $sformatf("channel %0d (bin %0d): mean ToA error %.2f ns, limit %.1f ns", c,
                        first_bin + 4 * c, mean, bias_limit));
      end
    end

    // delays of the linear path to the bin and to the position grid, against the stated ones
    if ($test$plusargs("lone_symbol")) begin
      real scale;
      real center;
      real bin_delay;
      real mf_delay;
      real stated;
      scale = 1.0 + carriers[0].rate_ppm * 1.0e-6;
      center = (real'(lone_symbol) * 1.0e9 / symbol_rate - carriers[0].master_offset_ns +
                carriers[0].delay_ns * scale) / ((1.0 - carriers[0].delay_drift_ppm * 1.0e-6) * scale);
      bin_delay = 3.0 * real'(Decimation) * bin_sum[1] / bin_sum[0] - center;
      mf_delay = 3.0 * real'(Decimation) * mf_sum[1] / mf_sum[0] - center;
      stated = NominalDelayNs - real'(Decimation * MfCenter) * 3.0;
      $display("bin %0d: pulse at %.4f ns, delay %.4f ns to the bin (%.1f stated), %.4f ns to the grid (%.1f stated)",
               first_bin, center, bin_delay, stated, mf_delay, NominalDelayNs);
      check(cbm_refmodel_pkg::absolute(bin_delay - stated) <= 0.1,
            $sformatf("delay to the bin %.4f ns, stated %.1f ns", bin_delay, stated));
      check(cbm_refmodel_pkg::absolute(mf_delay - NominalDelayNs) <= 0.1,
            $sformatf("delay to the grid %.4f ns, stated %.1f ns", mf_delay, NominalDelayNs));
    end
    if ($test$plusargs("profile")) begin
      real sum[3];
      int unsigned count[3];
      foreach (sum[i]) begin
        sum[i] = 0.0;
        count[i] = 0;
      end
      for (int k = 0; k < 250; k++) begin
        int part;
        part = k < 64 ? 0 : k < 176 ? 1 : 2;
        sum[part] += profile_sum[k];
        count[part] += profile_count[k];
      end
      $display("strobe error: sync %.3f ns, timecode %.3f ns, fill %.3f ns (%0d %0d %0d strobes)",
               sum[0] / count[0], sum[1] / count[1], sum[2] / count[2], count[0], count[1], count[2]);
      for (int k = 0; k < 250; k += 10) begin
        real block;
        int unsigned strobes;
        block = 0.0;
        strobes = 0;
        for (int i = k; i < k + 10; i++) begin
          block += profile_sum[i];
          strobes += profile_count[i];
        end
        $display("strobe error of symbols %0d to %0d: %.3f ns", k, k + 9, block / strobes);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
