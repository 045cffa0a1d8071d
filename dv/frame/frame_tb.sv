module tb_frame
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
  import cbm_tx_format_pkg::crc16_bits;
#(
    parameter int NumChannels = 8,
    parameter int Active = 5,
    parameter bit Impair = 1'b1,
    parameter int ResetSymbol = -1
) ();

  // scenarios exist for five channels; the first Active of them are driven
  localparam int Scenarios = 5;
  localparam int EpochLen = 250;
  localparam int Epochs = 9;
  localparam int Lead = 37;
  localparam int Latency = 4096;
  localparam int EventDelay = 7;
  localparam int DeliverFrames = 2;
  localparam int Amplitude = 600;
  localparam int Thresh = 16'h999A;
  localparam int FlyWindow = 3;
  localparam int MissLimit = 2;
  localparam int MaxSymbols = Lead + Epochs * EpochLen + 40;
  localparam longint Watchdog = 400000;
  localparam longint Inc = (64'd3 << 48) + 64'd12345678;
  localparam real NsPerUnit = 1.0 / 281474976710656.0;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle = 0;

  cbm_tb_clock u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o()
  );

  cbm_tb_checker u_check (.cycle_i(cycle));

  // seeded generator, shared by both simulators
  int unsigned rng = 32'h1234_5678;

  // per-channel streams
  bit            sym_bit           [Scenarios] [MaxSymbols];
  bit            sym_lockbit       [Scenarios] [MaxSymbols];
  bit            sym_invert        [Scenarios] [MaxSymbols];
  longint        sym_pos           [Scenarios] [MaxSymbols];
  int            sym_soft          [Scenarios] [MaxSymbols];
  int            sym_power         [Scenarios] [MaxSymbols];
  int            sync_end          [Scenarios] [    Epochs];
  logic   [95:0] tc_sent           [Scenarios] [    Epochs];
  logic   [15:0] crc_sent          [Scenarios] [    Epochs];
  int            num_symbols       [Scenarios];
  int            reset_symbol      [Scenarios];
  real           sps               [Scenarios];
  int            group_delay       [Scenarios];

  // scenario expectations
  bit            expect_detect     [Scenarios] [    Epochs];
  bit            expect_slip       [Scenarios] [    Epochs];
  bit            expect_confirm    [Scenarios] [    Epochs];
  bit            expect_crc_ok     [Scenarios] [    Epochs];
  int            expect_misses     [Scenarios];
  int            expect_losses     [Scenarios];
  int            expect_lock_losses[Scenarios];
  int            glitch_after      [Scenarios];
  int            false_end         [Scenarios];

  task automatic build_streams();
    logic [8:0] pn;
    int n;
    int extra;
    for (int c = 0; c < Scenarios; c++) begin
      n = 0;
      sps[c] = 4.3 + 0.9 * c + 0.000005 * c;
      group_delay[c] = (c % 2 == 0) ? 1234567 * (c + 1) : -765432 * c;
      // a large negative delay carries channel 0's ToA past the second boundary
      if (c == 0) group_delay[c] = -30000 * 65536;
      reset_symbol[c] = -1;
      glitch_after[c] = -1;
      false_end[c] = -1;
      expect_lock_losses[c] = 0;
      expect_misses[c] = 0;
      expect_losses[c] = 0;
      for (int k = 0; k < Lead; k++) begin
        sym_bit[c][n++] = next_rand(rng) % 2;
      end
      for (int e = 0; e < Epochs; e++) begin
        // flywheel edges: channel 2 at the window's late and early limits, channel 4 past it
        extra = 0;
        if (Impair && c == 2 && e == 7) extra = FlyWindow;
        if (Impair && c == 2 && e == 8) extra = -FlyWindow;
        if (Impair && c == 4 && e == 6) extra = FlyWindow + 1;
        if (extra > 0) begin
          for (int k = 0; k < extra; k++) sym_bit[c][n++] = next_rand(rng) % 2;
        end else begin
          n = n + extra;
        end
        tc_sent[c][e] = {48'(1000 + e), 10'(e), 16'(16'hA500 + c), 2'(0), 20'(e == 0)};
        tc_sent[c][e][47] = next_rand(rng) % 2;
        crc_sent[c][e] = crc16_bits(tc_sent[c][e]);
        for (int k = 0; k < 64; k++) sym_bit[c][n++] = SyncWord[63-k];
        sync_end[c][e] = n - 1;
        for (int k = 0; k < 96; k++) sym_bit[c][n++] = tc_sent[c][e][95-k];
        for (int k = 0; k < 16; k++) sym_bit[c][n++] = crc_sent[c][e][15-k];
        pn = 9'h1FF;
        for (int k = 176; k < EpochLen; k++) begin
          sym_bit[c][n++] = pn[8];
          pn = {pn[7:0], pn[8] ^ pn[4]};
        end
        expect_detect[c][e] = 1'b1;
        expect_slip[c][e]   = 1'b0;
        expect_confirm[c][e] = 1'b0;
        expect_crc_ok[c][e] = 1'b1;
      end
      num_symbols[c] = n;
      for (int k = 0; k < n; k++) begin
        sym_invert[c][k]  = 1'b0;
        sym_lockbit[c][k] = 1'b1;
      end
    end

    if (Impair) begin
      // channel 1: carrier slip in the fill of epoch 3
      for (int k = sync_end[1][3] + 150; k < num_symbols[1]; k++) sym_invert[1][k] = 1'b1;
      expect_slip[1][4] = 1'b1;

      // channel 2: sync words of epochs 2, 3 and 4 lost, lock drops after two misses
      for (int e = 2; e <= 4; e++) begin
        for (int k = sync_end[2][e] - 63; k <= sync_end[2][e] - 40; k++)
        sym_bit[2][k] = !sym_bit[2][k];
        expect_detect[2][e] = 1'b0;
      end
      expect_misses[2] = 2;
      expect_losses[2] = 1;

      // channel 2, in hunt: a weak copy of the sync word (8 of 64 symbols wrong) ends 100
      // symbols before the sync word of epoch 5, which must replace it as the candidate
      false_end[2] = sync_end[2][5] - 100;
      for (int k = 0; k < 64; k++) begin
        sym_bit[2][false_end[2]-63+k] = SyncWord[63-k] ^ (k % 8 == 3);
      end

      // channel 3: a timecode bit error in epoch 1 and a reset inside the sync word of epoch 4
      sym_bit[3][sync_end[3][1]+20] = !sym_bit[3][sync_end[3][1]+20];
      tc_sent[3][1][76] = !tc_sent[3][1][76];
      expect_crc_ok[3][1] = 1'b0;
      reset_symbol[3] = sync_end[3][4] - 53;
      expect_detect[3][4] = 1'b0;

      // channel 3: the first frame found in hunt after the reset fails its CRC, and the sync
      // word of epoch 6 in its window confirms it
      sym_bit[3][sync_end[3][5]+30] = !sym_bit[3][sync_end[3][5]+30];
      tc_sent[3][5][66] = !tc_sent[3][5][66];
      expect_crc_ok[3][5] = 1'b0;
      expect_confirm[3][6] = 1'b1;

      // channel 4: symbol lock drops inside the sync word of epoch 2
      for (int k = sync_end[4][2] - 30; k < sync_end[4][2] - 25; k++) sym_lockbit[4][k] = 1'b0;
      expect_lock_losses[4] = 1;

      // channel 4: epoch 6 arrives one symbol past the window and misses. Epoch 7 misses the
      // flywheel too, which drops lock one symbol before that sync word ends, so hunt finds it.
      expect_detect[4][6] = 1'b0;
      expect_misses[4] = 2;
      expect_losses[4] = 1;

      // channel 0: lock low only between two strobes in epoch 6, only on one strobe in epoch 7
      glitch_after[0] = sync_end[0][6] - 20;
      sym_lockbit[0][sync_end[0][7]-20] = 1'b0;
      expect_lock_losses[0] = 2;
    end
  endtask

  task automatic build_samples();
    real t;
    real y_re;
    real y_im;
    int  soft_value;
    for (int c = 0; c < Scenarios; c++) begin
      t = 40.0 + 1.37 * c;
      // channel 1 detects epoch 6 about 200 frames after channel 0 detects epoch 8
      if (c == 1)
        t = real'(sym_pos[0][sync_end[0][8]]) / 1048576.0 + 200.0 - sync_end[1][6] * sps[1];
      for (int k = 0; k < num_symbols[c]; k++) begin
        sym_pos[c][k] = longint'($floor(t * 1048576.0 + 0.5)) + longint'(gauss(rng) * 20000.0);
        t = t + sps[c];
        y_re = (sym_bit[c][k] ? -1.0 : 1.0) * Amplitude * (sym_invert[c][k] ? -1.0 : 1.0)
             + 100.0 * gauss(rng);
        y_im = 100.0 * gauss(rng);
        // channel 3 is noise free, so Es/N0 saturates
        if (Impair && c == 3)
          y_re = (sym_bit[c][k] ? -1.0 : 1.0) * Amplitude * (sym_invert[c][k] ? -1.0 : 1.0);
        if (Impair && c == 3) y_im = 0.0;
        soft_value = int'(y_re);
        if (soft_value > 2047) soft_value = 2047;
        if (soft_value < -2048) soft_value = -2048;
        sym_soft[c][k]  = soft_value;
        sym_power[c][k] = int'(y_re * y_re + y_im * y_im);
        // channel 4 has a heavy-tailed power of the usual mean, so 2 M2^2 < M4 and Es/N0
        // reads zero while the sync threshold still sees the signal level
        if (Impair && c == 4) sym_power[c][k] = (k % 10 == 0) ? 3600000 : 0;
      end
    end
  endtask

  // design under test
  symbol_token_t sym;
  chan_cfg_t cfg[NumChannels];
  frame_stamp_t stamp;
  frame_event_t fs_event;
  chan_events_t chan_events[NumChannels];
  logic [NumChannels-1:0] frame_lock;
  logic [NumChannels-1:0] polarity;
  logic request;
  frame_event_t request_event;
  toa_snapshot_t request_snapshot;
  logic [JamCountW-1:0] request_jam;
  logic record_valid;
  epoch_record_t record;
  logic [NumChannels-1:0] overrun;

  cbm_framesync #(
      .NumChannels(NumChannels)
  ) u_framesync (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sym_i(sym),
      .cfg_i(cfg),
      .event_o(fs_event),
      .chan_events_o(chan_events),
      .frame_lock_o(frame_lock),
      .polarity_o(polarity)
  );

  cbm_toa #(
      .NumChannels(NumChannels)
  ) u_toa (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sym_i(sym),
      .event_i(fs_event),
      .stamp_i(stamp),
      .request_o(request),
      .request_event_o(request_event),
      .request_snapshot_o(request_snapshot),
      .request_jam_count_o(request_jam)
  );

  cbm_epoch #(
      .NumChannels (NumChannels),
      .EpochLatency(Latency)
  ) u_epoch (
      .clk_i(clk),
      .rst_ni(rst_n),
      .request_i(request),
      .request_event_i(request_event),
      .request_snapshot_i(request_snapshot),
      .request_jam_count_i(request_jam),
      .cfg_i(cfg),
      .record_valid_o(record_valid),
      .record_o(record),
      .request_overrun_o(overrun)
  );

  // local time: integer 2^-48 ns from a start just below a second boundary
  localparam longint UnitsPerSecond = 64'd1000000000;
  logic [127:0] time_units;
  logic [JamCountW-1:0] jam_count = '0;
  longint jam_cycle = 120000;

  function automatic local_time_t to_local(input logic [127:0] time_in);
    local_time_t lt;
    logic [127:0] ns_total;
    ns_total = time_in >> 48;
    lt.sec = 48'(ns_total / UnitsPerSecond);
    lt.ns = 30'(ns_total % UnitsPerSecond);
    lt.frac = time_in[47:0];
    return lt;
  endfunction

  // stream state
  int next_sym[Scenarios];
  int gen[Scenarios];
  longint strobe_cycle[Scenarios];
  int strobe_index[Scenarios];
  int detect_index[Scenarios][$];
  longint detect_cycle[Scenarios][$];
  frame_stamp_t detect_stamp[Scenarios][$];
  int complete_seen[Scenarios];
  int misses_seen[Scenarios];
  int losses_seen[Scenarios];
  int slips_seen[Scenarios];
  int crc_errors_seen[Scenarios];
  int lock_losses_seen[Scenarios];
  bit lock_now[Scenarios];
  bit locked_model[Scenarios];
  int replaced_seen[Scenarios];
  longint m2_acc[Scenarios];
  longint m4_acc[Scenarios];
  int count_acc[Scenarios];
  logic [JamCountW-1:0] jam_at_symbol[Scenarios][MaxSymbols];

  typedef struct {
    longint due;
    int channel;
    int epoch;
    bit crc_ok;
    bit toa_ok;
    bit slip;
    bit frame_lock;
    real toa_ns_rel;
    frame_stamp_t stamp;
    moments_t moments;
    logic [95:0] timecode;
    int gen;
  } expected_record_t;
  expected_record_t records[$];
  int records_seen = 0;
  int overruns_seen = 0;
  int wraps_forward = 0;
  int wraps_back = 0;
  int esn0_saturated = 0;
  int esn0_zero = 0;

  int reset_hold = 0;
  int first_after_reset = 0;
  bit reset_done = 1'b0;

  // what the reset discards: frames in collection, queued records, moments and sync words
  // that began before it
  task automatic flush_after_reset();
    for (int c = 0; c < Scenarios; c++) begin
      detect_index[c].delete();
      detect_cycle[c].delete();
      detect_stamp[c].delete();
      locked_model[c] = 1'b0;
      m2_acc[c] = 0;
      m4_acc[c] = 0;
      count_acc[c] = 0;
      for (int e = 0; e < Epochs; e++) begin
        if (expect_detect[c][e] && sync_end[c][e] - 63 < next_sym[c]) expect_detect[c][e] = 1'b0;
      end
    end
    records.delete();
  endtask

  function automatic int epoch_of(input int c, input int k);
    for (int e = 0; e < Epochs; e++) if (sync_end[c][e] == k) return e;
    return -1;
  endfunction

  // least-squares intercept at the first of the last 64 strobes, in samples from the newest
  function automatic real fit_intercept(input int c, input int last);
    real sx, skx, x;
    sx  = 0.0;
    skx = 0.0;
    for (int k = 0; k < 64; k++) begin
      x = real'(sym_pos[c][last-63+k] - sym_pos[c][last]) / 1048576.0;
      sx += x;
      skx += k * x;
    end
    return (85344.0 * sx - 2016.0 * skx) / 1397760.0;
  endfunction

  always @(posedge clk) begin
    int phase;
    int c;
    int k;
    bit starting;
    bit releasing;
    phase = int'(cycle % 16);
    // the reset starts in the frame that delivers channel 0's symbol ResetSymbol, which then
    // arrives in the first cycle after the release
    starting = rst_n && reset_hold == 0 && !reset_done && phase == 0 && ResetSymbol >= 0
             && next_sym[0] == ResetSymbol
             && sym_pos[0][ResetSymbol] / 1048576 + DeliverFrames == cycle / 16;
    releasing = (reset_hold == 1);
    if ((rst_n && !starting) || releasing) cycle <= cycle + 1;

    // frame stamp at every frame step
    if (phase == 0) begin
      if (cycle >= jam_cycle && jam_count == 0) jam_count = 1;
      stamp.frame <= frame_t'(cycle / 16);
      stamp.time_stamp <= to_local(time_units);
      stamp.increment <= IncW'(Inc);
      stamp.epoch_count <= 32'(cycle / 16 / 97);
      stamp.jam_count <= jam_count;
    end
    time_units <= time_units + 128'(Inc);

    // block reset in mid-traffic for five cycles, with a token in the first cycle after it
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 3) flush_after_reset();
      if (reset_hold == 0) rst_n <= 1'b1;
    end
    if (starting) begin
      reset_done = 1'b1;
      reset_hold = 5;
      rst_n <= 1'b0;
      $display("block reset at cycle %0d", cycle);
    end

    // tokens
    sym <= '0;
    if ((rst_n || releasing) && !starting && reset_hold == 0 && phase % 2 == 0) begin
      c = phase / 2;
      sym.slot <= 1'b1;
      sym.channel <= channel_t'(c);
      if (c < Active) begin
        k = next_sym[c];
        sym.gen <= gen_t'(gen[c]);
        sym.car_lock <= 1'b1;
        sym.sym_lock <= lock_now[c];
        if (k < num_symbols[c] && sym_pos[c][k] / 1048576 + DeliverFrames == cycle / 16) begin
          if (releasing) first_after_reset++;
          sym.strobe <= 1'b1;
          sym.position <= position_t'(sym_pos[c][k]);
          sym.soft_symbol <= SoftW'(sym_soft[c][k]);
          sym.power <= PowerW'(sym_power[c][k]);
          sym.sym_lock <= sym_lockbit[c][k];
          lock_now[c] = sym_lockbit[c][k] && (k != glitch_after[c]);
          // an isolated drop holds only for its own strobe
          if (!sym_lockbit[c][k] && (k == 0 || sym_lockbit[c][k-1]) && sym_lockbit[c][k+1]) begin
            lock_now[c] = 1'b1;
          end
          if (k == reset_symbol[c]) begin
            locked_model[c] = 1'b0;
            sym.channel_reset <= 1'b1;
            sym.gen <= gen_t'(gen[c] + 1);
            gen[c] = gen[c] + 1;
            m2_acc[c] = 0;
            m4_acc[c] = 0;
            count_acc[c] = 0;
          end
          if (count_acc[c] < 16383) begin
            m2_acc[c] += sym_power[c][k];
            m4_acc[c] += longint'(sym_power[c][k]) * sym_power[c][k];
            count_acc[c]++;
          end
          jam_at_symbol[c][k] = jam_count;
          strobe_cycle[c] = cycle + 1;
          strobe_index[c] = k;
          next_sym[c] = k + 1;
        end
      end
    end
  end

  // frame events
  always @(posedge clk) begin
    int c;
    int e;
    int k;
    if (rst_n && fs_event.detect) begin
      c = int'(fs_event.channel);
      k = strobe_index[c];
      e = epoch_of(c, k);
      if (e >= 0 && expect_confirm[c][e]) locked_model[c] = 1'b1;
      u_check.check(cycle == strobe_cycle[c] + EventDelay, $sformatf("ch%0d detect latency", c));
      u_check.check(fs_event.frame_lock == locked_model[c], $sformatf(
            "ch%0d detect at symbol %0d frame_lock %0d", c, k, fs_event.frame_lock));
      // a stronger hit in hunt replaces the candidate whose frame is still collected
      if (detect_index[c].size() > 0 && k < detect_index[c][$] + 112) begin
        u_check.check(!locked_model[c] && detect_index[c][$] == false_end[c], $sformatf(
              "ch%0d detect at symbol %0d replaces the one at %0d", c, k, detect_index[c][$]));
        void'(detect_index[c].pop_back());
        void'(detect_cycle[c].pop_back());
        void'(detect_stamp[c].pop_back());
        replaced_seen[c]++;
      end
    end
    if (rst_n && fs_event.detect && strobe_index[int'(fs_event.channel)] ==
        false_end[int'(fs_event.channel)]) begin
      c = int'(fs_event.channel);
      detect_index[c].push_back(false_end[c]);
      detect_cycle[c].push_back(cycle);
      detect_stamp[c].push_back(stamp);
    end else if (rst_n && fs_event.detect) begin
      c = int'(fs_event.channel);
      k = strobe_index[c];
      e = epoch_of(c, k);
      u_check.check(e >= 0 && expect_detect[c][e], $sformatf("ch%0d detect at symbol %0d", c, k));
      if (e >= 0) begin
        u_check.check(fs_event.slip == expect_slip[c][e], $sformatf(
              "ch%0d epoch %0d slip flag", c, e));
        u_check.check(fs_event.polarity == sym_invert[c][k], $sformatf(
              "ch%0d epoch %0d polarity", c, e));
        expect_detect[c][e] = 1'b0;
      end
      detect_index[c].push_back(k);
      detect_cycle[c].push_back(cycle);
      detect_stamp[c].push_back(stamp);
    end
    if (rst_n && fs_event.complete) begin
      expected_record_t r;
      int d;
      c = int'(fs_event.channel);
      k = strobe_index[c];
      d = detect_index[c].pop_front();
      e = epoch_of(c, d);
      u_check.check(k == d + 112, $sformatf(
            "ch%0d complete at symbol %0d after detect %0d", c, k, d));
      u_check.check(cycle == strobe_cycle[c] + EventDelay, $sformatf("ch%0d complete latency", c));
      u_check.check(fs_event.timecode == tc_sent[c][e], $sformatf(
            "ch%0d epoch %0d timecode", c, e));
      u_check.check(fs_event.crc_ok == expect_crc_ok[c][e], $sformatf(
            "ch%0d epoch %0d crc_ok", c, e));
      u_check.check(fs_event.crc_rx == crc_sent[c][e], $sformatf("ch%0d epoch %0d crc_rx", c, e));
      if (expect_crc_ok[c][e]) locked_model[c] = 1'b1;
      u_check.check(fs_event.frame_lock == locked_model[c], $sformatf(
            "ch%0d epoch %0d complete frame_lock %0d", c, e, fs_event.frame_lock));
      u_check.check(
          fs_event.moments.m2 == M2W'(m2_acc[c]) && fs_event.moments.m4 == M4W'(m4_acc[c])
            && fs_event.moments.count == SymCountW'(count_acc[c]),
          $sformatf("ch%0d epoch %0d moments", c, e));
      m2_acc[c] = 0;
      m4_acc[c] = 0;
      count_acc[c] = 0;
      complete_seen[c]++;

      r.due = cycle + 1 + Latency;
      r.channel = c;
      r.epoch = e;
      r.crc_ok = expect_crc_ok[c][e];
      r.slip = expect_slip[c][e];
      r.frame_lock = locked_model[c];
      r.stamp = detect_stamp[c].pop_front();
      r.moments = fs_event.moments;
      r.timecode = tc_sent[c][e];
      r.gen = gen[c];
      r.toa_ok = r.crc_ok && jam_at_symbol[c][d-63] == jam_count;
      for (int j = d - 63; j <= d; j++) begin
        if (!sym_lockbit[c][j] || j == glitch_after[c]) r.toa_ok = 0;
      end
      r.toa_ns_rel = (real'(sym_pos[c][d] - (longint'(r.stamp.frame) << 20)) / 1048576.0
                      + fit_intercept(c, d)) * 16.0 * (real'(Inc) * NsPerUnit) -
          real'(group_delay[c]) / 65536.0;
      records.push_back(r);
      detect_cycle[c].pop_front();
    end
  end

  // channel events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Active; c++) begin
        if (chan_events[c].sync_miss) misses_seen[c]++;
        if (chan_events[c].frame_lock_loss) begin
          losses_seen[c]++;
          locked_model[c] = 1'b0;
        end
        if (chan_events[c].cycle_slip) slips_seen[c]++;
        if (chan_events[c].crc_error) crc_errors_seen[c]++;
        if (chan_events[c].lock_loss) lock_losses_seen[c]++;
      end
      if (overrun != '0) overruns_seen++;
    end
  end

  // records
  always @(posedge clk) begin
    if (rst_n && record_valid) begin
      expected_record_t r;
      real exp_total_ns;
      real got_ns;
      real err_lsb;
      real m2;
      real m4;
      real s;
      real q;
      int expected_esn0;
      records_seen++;
      if (records.size() == 0) begin
        u_check.check(0, "record without a request");
      end else begin
        r = records.pop_front();
        u_check.check(cycle == r.due, $sformatf(
              "ch%0d record at %0d, expected %0d", r.channel, cycle, r.due));
        u_check.check(int'(record.channel) == r.channel, "record channel");
        u_check.check(record.timecode == r.timecode, "record timecode");
        u_check.check(record.crc_ok == r.crc_ok, "record crc_ok");
        u_check.check(record.slip == r.slip, "record slip");
        u_check.check(record.frame_lock == r.frame_lock, "record frame_lock");
        u_check.check(int'(record.gen) == r.gen, $sformatf("ch%0d record gen", r.channel));
        u_check.check(record.epoch_count == r.stamp.epoch_count, "record epoch count");
        u_check.check(record.toa_valid == r.toa_ok, $sformatf(
              "ch%0d epoch %0d toa_valid %0d", r.channel, r.epoch, record.toa_valid));

        // ToA against a double-precision fit, in 2^-16 ns
        exp_total_ns = real'(r.stamp.time_stamp.ns) + real'(r.stamp.time_stamp.frac) * NsPerUnit
                     + r.toa_ns_rel;
        got_ns = real'(record.toa.ns) + real'(record.toa.frac) / 65536.0
               + (real'(record.toa.sec) - real'(r.stamp.time_stamp.sec)) * 1.0e9;
        err_lsb = (got_ns - exp_total_ns) * 65536.0;
        u_check.check(err_lsb < 1.0 && err_lsb > -1.0, $sformatf(
              "ch%0d epoch %0d toa error %f lsb", r.channel, r.epoch, err_lsb));
        u_check.check(record.toa.ns < 30'(1000000000), "toa ns below one second");
        if (record.toa.sec > r.stamp.time_stamp.sec) wraps_forward++;
        if (record.toa.sec < r.stamp.time_stamp.sec) wraps_back++;
        if (record.esn0 == '1) esn0_saturated++;
        if (record.esn0 == '0) esn0_zero++;

        // Es/N0 against the formula on the same moments
        m2 = real'(r.moments.m2) / real'(r.moments.count);
        m4 = real'(r.moments.m4) / real'(r.moments.count);
        if (2.0 * m2 * m2 - m4 <= 0.0) begin
          expected_esn0 = 0;
        end else begin
          s = $sqrt(2.0 * m2 * m2 - m4);
          q = (m2 - s <= 0.0) ? 65535.0 : 256.0 * s / (m2 - s);
          expected_esn0 = (q > 65535.0) ? 65535 : int'($floor(q + 0.5));
        end
        u_check.check(
            int'(record.esn0) - expected_esn0 <= 1 && expected_esn0 - int'(record.esn0) <= 1,
            $sformatf("ch%0d esn0 %0d expected %0d", r.channel, record.esn0, expected_esn0));
        $display("record ch%0d epoch %0d toa %0d.%09d+%0d/65536 err %f lsb esn0 %0d valid %0d",
                 r.channel, r.epoch, record.toa.sec, record.toa.ns, record.toa.frac, err_lsb,
                 record.esn0, record.toa_valid);
      end
    end
  end

  initial begin
    longint last_cycle;
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng = 32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9);
    build_streams();
    build_samples();
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = '0;
      cfg[c].epoch_len = EpochLenW'(EpochLen);
      cfg[c].sync_thresh = 16'(Thresh);
      cfg[c].fly_window = 8'(FlyWindow);
      cfg[c].miss_limit = 4'(MissLimit);
      cfg[c].group_delay = (c < Scenarios) ? GroupDelayW'(group_delay[c]) : '0;
    end
    for (int c = 0; c < Scenarios; c++) begin
      next_sym[c] = 0;
      gen[c] = 0;
      complete_seen[c] = 0;
      misses_seen[c] = 0;
      losses_seen[c] = 0;
      slips_seen[c] = 0;
      crc_errors_seen[c] = 0;
      lock_losses_seen[c] = 0;
      lock_now[c] = 1'b1;
      locked_model[c] = 1'b0;
      replaced_seen[c] = 0;
      m2_acc[c] = 0;
      m4_acc[c] = 0;
      count_acc[c] = 0;
    end
    // channel 0's epoch 8 stamp lands 5 us before a second boundary
    time_units = ((128'(1001) * 128'(UnitsPerSecond) - 128'(5000)) << 48)
               - 128'(16) * 128'(Inc) * 128'(sym_pos[0][sync_end[0][8]] / 1048576 + DeliverFrames);
    sym = '0;
    stamp = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    last_cycle = 0;
    for (int c = 0; c < Active; c++) begin
      longint end_cycle;
      end_cycle = (sym_pos[c][num_symbols[c]-1] / 1048576 + DeliverFrames + 2) * 16;
      if (end_cycle > last_cycle) last_cycle = end_cycle;
    end
    while (cycle < last_cycle + Latency + 40 && cycle < Watchdog) @(posedge clk);
    u_check.check(cycle < Watchdog, "cycle watchdog");

    for (int c = 0; c < Active; c++) begin
      for (int e = 0; e < Epochs; e++) begin
        u_check.check(!expect_detect[c][e], $sformatf(
              "ch%0d epoch %0d sync word not detected", c, e));
      end
      u_check.check(misses_seen[c] == expect_misses[c], $sformatf(
            "ch%0d misses %0d expected %0d", c, misses_seen[c], expect_misses[c]));
      u_check.check(losses_seen[c] == expect_losses[c], $sformatf(
            "ch%0d frame lock losses %0d", c, losses_seen[c]));
      u_check.check(slips_seen[c] == ((Impair && c == 1) ? 1 : 0), $sformatf(
            "ch%0d slips %0d", c, slips_seen[c]));
      u_check.check(crc_errors_seen[c] == ((Impair && c == 3) ? 2 : 0), $sformatf(
            "ch%0d crc errors %0d", c, crc_errors_seen[c]));
      u_check.check(replaced_seen[c] == ((Impair && c == 2) ? 1 : 0), $sformatf(
            "ch%0d candidates replaced %0d", c, replaced_seen[c]));
      u_check.check(frame_lock[c] == locked_model[c], $sformatf("ch%0d final frame lock", c));
      u_check.check(lock_losses_seen[c] == expect_lock_losses[c], $sformatf(
            "ch%0d lock losses %0d", c, lock_losses_seen[c]));
    end
    u_check.check(wraps_forward > 0 && wraps_back > 0, $sformatf(
          "second wraps %0d forward, %0d back", wraps_forward, wraps_back));
    if (Impair && Active == Scenarios) begin
      u_check.check(esn0_saturated > 0 && esn0_zero > 0, $sformatf(
            "Es/N0 %0d saturated, %0d zero", esn0_saturated, esn0_zero));
    end
    if (ResetSymbol >= 0)
      u_check.check(first_after_reset == 1, "strobe in the first cycle after reset");
    u_check.check(overruns_seen == 0, $sformatf("%0d request overruns", overruns_seen));
    u_check.check(records.size() == 0, $sformatf("%0d records not delivered", records.size()));
    u_check.check(records_seen > 6 * Active, $sformatf("only %0d records", records_seen));

    u_check.report("frame");
  end

endmodule
