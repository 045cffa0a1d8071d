  // diagnostic, not a check: reads and writes the block's internal state by hierarchical reference
  localparam int unsigned ProbeEvents = 64;
  localparam real ProbeLoopScale = 281474976710656.0;

  bit probe_seen_onset[NumChannels];
  real probe_onset_ns[NumChannels];
  real probe_f_onset[2][NumChannels];
  real probe_f_min[2][NumChannels];
  real probe_f_max[2][NumChannels];
  bit probe_car[2][NumChannels];
  bit probe_sym[2][NumChannels];
  string probe_log[2][NumChannels][$];
  int unsigned probe_restarts[2][NumChannels];
  int unsigned probe_clears[NumChannels];

  // frequency integrator at onset
  string onset_freq = "";
  bit onset_freq_done[NumChannels];

  initial begin
    void'($value$plusargs("onset_freq=%s", onset_freq));
    if (onset_freq != "" && onset_freq != "zero" && onset_freq != "carrier")
      $fatal(1, "onset_freq must be zero or carrier, not %s", onset_freq);
  end

  // the block's integrator is written in the carrier unit's second stage, while it holds the channel
  always @(posedge clk) begin
    if (onset_freq != "" && running && rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        real value_hz;
        if (scenario.carrier_of[c] == null || onset_freq_done[c] || probe_onset_ns[c] == 0.0) continue;
        if (real'(sample_count) * ClockNs < probe_onset_ns[c]) continue;
        if (!(g_agent[0].g_dut.u_dut.u_carrier.token_q[2].slot
              && int'(g_agent[0].g_dut.u_dut.u_carrier.token_q[2].channel) == c)) continue;
        value_hz = (onset_freq == "carrier")
            ? scenario.carrier_of[c].carrier_hz - real'(scenario.bin_of[c]) * BinSpacing : 0.0;
        g_agent[0].g_dut.u_dut.u_carrier.u_loop.freq_q[c] = 48'(longint'(value_hz / BinRate * ProbeLoopScale));
        model.channels[c].freq = value_hz / BinRate;
        onset_freq_done[c] = 1'b1;
        $display("PROBE ch%0d onset_freq %.1f kHz at symbol %.1f", c, value_hz / 1.0e3,
                 probe_symbol(c, real'(sample_count) * ClockNs));
      end
    end
  end

  function automatic real probe_symbol(int unsigned c, real tb_ns);
    return (tb_ns - probe_onset_ns[c]) / scenario.symbol_ns();
  endfunction

  function automatic void probe_event(int unsigned s, int unsigned c, string text);
    if (probe_log[s][c].size() < ProbeEvents) probe_log[s][c].push_back(text);
  endfunction

  // lock flags and integrator, index 0 the block and 1 the model
  always @(posedge clk) begin
    if (running && rst_n) begin
      real now;
      now = real'(sample_count) * ClockNs;
      for (int c = 0; c < NumChannels; c++) begin
        bit car[2];
        bit sym[2];
        real f[2];
        bit restart[2];
        if (scenario.carrier_of[c] == null) continue;
        if (!probe_seen_onset[c] && probe_onset_ns[c] == 0.0)
          probe_onset_ns[c] = scenario.onset_tb_ns(scenario.carrier_of[c]);

        car[0] = g_agent[0].g_dut.u_dut.u_carrier.u_lock.car_lock_q[c];
        sym[0] = g_agent[0].g_dut.u_dut.u_timing.u_lock.sym_lock_q[c];
        f[0] = real'($signed(g_agent[0].g_dut.u_dut.u_carrier.u_loop.freq_q[c])) / ProbeLoopScale * BinRate;
        car[1] = model.channels[c].car_lock;
        sym[1] = model.channels[c].sym_lock;
        f[1] = model.channels[c].freq * BinRate;

        // a release or drop, each of which returns the loop to zero
        restart[0] = (g_agent[0].g_dut.u_dut.u_carrier.u_lock.c8_release_q
                      || g_agent[0].g_dut.u_dut.u_carrier.u_lock.c8_drop_q)
            && int'(g_agent[0].g_dut.u_dut.u_carrier.token_q[8].channel) == c;
        restart[1] = model.channels[c].clears != probe_clears[c];
        probe_clears[c] = model.channels[c].clears;

        for (int s = 0; s < 2; s++) begin
          if (!probe_seen_onset[c]) begin
            if (f[s] < probe_f_min[s][c]) probe_f_min[s][c] = f[s];
            if (f[s] > probe_f_max[s][c]) probe_f_max[s][c] = f[s];
          end
          if (restart[s]) begin
            probe_restarts[s][c]++;
            probe_event(s, c, $sformatf("restart@%.0f", probe_symbol(c, now)));
          end
          if (car[s] != probe_car[s][c])
            probe_event(s, c, $sformatf("car%0d@%.0f(F=%.1fk)", car[s], probe_symbol(c, now), f[s] / 1.0e3));
          if (sym[s] != probe_sym[s][c])
            probe_event(s, c, $sformatf("sym%0d@%.0f", sym[s], probe_symbol(c, now)));
          probe_car[s][c] = car[s];
          probe_sym[s][c] = sym[s];
        end

        if (!probe_seen_onset[c] && now >= probe_onset_ns[c]) begin
          probe_seen_onset[c] = 1'b1;
          for (int s = 0; s < 2; s++) begin
            probe_f_onset[s][c] = f[s];
            probe_event(s, c, $sformatf("onset(F=%.1fk,restarts=%0d,range=%.1fk..%.1fk)", f[s] / 1.0e3,
                                        probe_restarts[s][c], probe_f_min[s][c] / 1.0e3,
                                        probe_f_max[s][c] / 1.0e3));
          end
        end
      end
    end
  end

  // the record keeps 7 of the 20 status bits, so the block's errors in the other 13 are not seen
  localparam logic [111:0] ProbeRecorded = ~(112'(13'h1fff) << 23);

  // bit errors against the sent timecode and CRC, with the first and last bit in error
  function automatic string probe_errors(int unsigned c, longint e, logic [95:0] timecode,
                                         logic [15:0] crc_rx, bit crc_ok, logic [111:0] seen);
    logic [111:0] sent;
    logic [111:0] diff;
    int first;
    int last;
    sent = {scenario.carrier_of[c].epoch_info(e).timecode,
            cbm_tx_format_pkg::crc16_bits(scenario.carrier_of[c].epoch_info(e).timecode)};
    diff = (sent ^ {timecode, crc_rx}) & seen;
    first = -1;
    last = -1;
    for (int k = 111; k >= 0; k--) begin
      if (diff[k]) begin
        if (first < 0) first = 111 - k;
        last = 111 - k;
      end
    end
    if (diff == seen) return "[inv]";
    if (diff == '0) return crc_ok ? "[0]" : "[unseen]";
    return $sformatf("[%0d@%0d..%0d]", $countones(diff), first, last);
  endfunction

  function automatic string probe_frame(longint e, bit crc_ok, bit car_lock, bit sym_lock,
                                        bit frame_lock, string errors);
    return $sformatf(" e%0d:crc%0d/%0d%0d%0d%s", e, crc_ok, car_lock, sym_lock, frame_lock, errors);
  endfunction

  // one line per channel and source, read by the acquisition study script
  final begin
    for (int c = 0; c < NumChannels; c++) begin
      string line;
      longint from;
      longint deadline;
      cbm_tx_carrier carrier;
      if (scenario.carrier_of[c] == null) continue;
      carrier = scenario.carrier_of[c];
      from = first_epoch(c) - 1;
      deadline = acquisition_deadline(c);

      // the on-time point is the centre of the first sync symbol
      $display("PROBE ch%0d carrier %.0f Hz onset %.1f us first_epoch %0d sync_start %.1f sync_end %.1f deadline %0d release_to_onset %.0f",
               c, carrier.carrier_hz, probe_onset_ns[c] / 1.0e3, from + 1,
               probe_symbol(c, carrier.on_time_tb_ns(from + 1)) - 0.5,
               probe_symbol(c, carrier.on_time_tb_ns(from + 1)) - 0.5 + real'(cbm_refmodel_pkg::SyncSymbols),
               deadline, (probe_onset_ns[c] - real'(release_sample) * ClockNs) / scenario.symbol_ns());

      for (int s = 0; s < 2; s++) begin
        line = "";
        for (int k = 0; k < probe_log[s][c].size(); k++) line = {line, " ", probe_log[s][c][k]};
        $display("PROBE ch%0d %s events:%s", c, s == 0 ? "block" : "model", line);
      end

      line = "";
      for (longint e = from; e <= deadline + 4; e++) begin
        if (rtl_records[0][c].exists(e))
          line = {line, probe_frame(e, rtl_records[0][c][e].crc_ok, rtl_records[0][c][e].car_lock,
                                    rtl_records[0][c][e].sym_lock, rtl_records[0][c][e].frame_lock,
                                    probe_errors(c, e, rtl_records[0][c][e].timecode,
                                                 rtl_records[0][c][e].crc_rx,
                                                 rtl_records[0][c][e].crc_ok, ProbeRecorded))};
        else line = {line, $sformatf(" e%0d:-", e)};
      end
      $display("PROBE ch%0d block frames:%s", c, line);

      line = "";
      for (longint e = from; e <= deadline + 4; e++) begin
        if (model_records[c].exists(e))
          line = {line, probe_frame(e, model_records[c][e].crc_ok, model_records[c][e].car_lock,
                                    model_records[c][e].sym_lock, model_records[c][e].frame_lock,
                                    probe_errors(c, e, model_records[c][e].timecode,
                                                 model_records[c][e].crc_rx,
                                                 model_records[c][e].crc_ok, '1))};
        else line = {line, $sformatf(" e%0d:-", e)};
      end
      $display("PROBE ch%0d model frames:%s", c, line);
    end
  end
