module tb_refmodel;

  import cbm_tx_format_pkg::*;
  import cbm_tx_model_pkg::*;
  import cbm_adc_model_pkg::*;
  import cbm_refmodel_pkg::*;

  localparam int unsigned MaxChannels = 4;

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
    real offset;
    real bias_limit;
    real error_sum[MaxChannels];
    real error_square[MaxChannels];
    int unsigned error_count[MaxChannels];
    int unsigned record_count[MaxChannels];
    int unsigned matched[MaxChannels];
    longint cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 10.0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 2.5e6;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 6;
    if (!$value$plusargs("channels=%d", channels)) channels = 2;
    if (channels < 1 || channels > MaxChannels) $fatal(1, "channels must be 1 to %0d", MaxChannels);
    if (!$value$plusargs("settle=%d", settle)) settle = 0;
    if (!$value$plusargs("offset=%f", offset)) offset = 180.0e3;

    // checks on the format helpers
    begin
      automatic byte unsigned text[] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      check(crc16_bytes(text) == 16'hAEE7, "crc-16/cms check value");
    end

    tx = new(seed);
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

    // bins 3, 7, 11 and 15, offsets and ppm of alternating sign
    for (int c = 0; c < channels; c++) begin
      cbm_tx_rng rng;
      rng = new(seed * 7 + c);
      carriers[c] = new();
      carriers[c].symbol_rate = symbol_rate;
      if (!$value$plusargs("ppm=%f", carriers[c].rate_ppm)) carriers[c].rate_ppm = 5.0;
      if (c % 2 == 1) carriers[c].rate_ppm = -carriers[c].rate_ppm;
      carriers[c].carrier_hz = (3 + 4 * c) * 333.333333333e6 / 32.0 + ((c % 2 == 0) ? offset : -offset);
      carriers[c].carrier_phase = 2.0 * cbm_tx_model_pkg::Pi * rng.uniform();
      carriers[c].master_offset_ns = -1.0e9 / symbol_rate * (20.0 + 100.0 * rng.uniform());
      carriers[c].first_symbol = 0;
      carriers[c].delay_ns = 100.0 * rng.uniform();
      carriers[c].delay_drift_ppm = 0.5;
      carriers[c].echo_delay_ns = 40.0;
      if (!$value$plusargs("echo=%f", carriers[c].echo_gain)) carriers[c].echo_gain = 0.1;
      carriers[c].start_n = 37;
      carriers[c].set_esn0(esn0_db, tx.noise_sigma);
      tx.add(carriers[c]);
      model.channels[c].cfg.bin = 3 + 4 * c;
      model.channels[c].cfg.epoch_len = 250;
      model.channels[c].cfg.recommended(symbol_rate, 0.25);
      error_sum[c] = 0.0;
      error_square[c] = 0.0;
      error_count[c] = 0;
      record_count[c] = 0;
      matched[c] = 0;
    end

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
      check(matched[c] >= epochs - 4, $sformatf("channel %0d decoded %0d frames", c, matched[c]));

      // mean error against the transmitter in steady state, without the echo's delay
      if ($value$plusargs("bias_limit=%f", bias_limit)) begin
        check(error_count[c] + settle + 4 >= epochs,
              $sformatf("channel %0d: %0d ToA values after settling", c, error_count[c]));
        check(cbm_refmodel_pkg::absolute(mean) <= bias_limit,
              $sformatf("channel %0d (bin %0d): mean ToA error %.2f ns, limit %.1f ns", c,
                        3 + 4 * c, mean, bias_limit));
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
