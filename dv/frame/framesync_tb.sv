module tb_framesync
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
  import cbm_tx_format_pkg::crc16_bits;
#(
    parameter int NumChannels = 8
) ();

  localparam int EpochLen = 300;
  localparam int Epochs = 40;
  localparam int Latency = 7;
  localparam int Symbols = Epochs * EpochLen;
  localparam longint Watchdog = 64'd16 * (Symbols + 200);
  localparam int SinceMax = 32767;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker #(.ErrorLimit(20)) u_check (.cycle_i(cycle));

  // seeded generator, shared by both simulators
  int unsigned rng = 32'h6A09_E667;

  // channel streams: sent bits, inversion and lock flags per symbol
  bit sent_bit[NumChannels][Symbols];
  bit inverted[NumChannels][Symbols];
  bit car_flag[NumChannels][Symbols];
  bit sym_flag[NumChannels][Symbols];
  bit reset_at[NumChannels][Symbols];
  real amplitude[NumChannels];
  real noise[NumChannels];
  int sent_frames[NumChannels];
  int lost_syncs[NumChannels];
  int whole_syncs[NumChannels];

  task automatic put_bits(input int c, inout int n, input logic [127:0] bits, input int count);
    for (int k = count - 1; k >= 0 && n < Symbols; k--) sent_bit[c][n++] = bits[k];
  endtask

  // per epoch: a sync word (sometimes lost, weakened or late), the timecode and CRC (sometimes
  // corrupted), and random fill, some with a weak copy of the sync word. Every eighth epoch
  // starts a run of three lost sync words, which drops lock, and the run's last epoch carries
  // a false sync word 100 symbols before the next one; the first frame after every second
  // run has a bad CRC. Other candidates after a run have a weakened sync word and a bad CRC
  // with a whole copy ending 150 symbols after it, or a bad CRC and the next sync word lost.
  task automatic build_streams();
    for (int c = 0; c < NumChannels; c++) begin
      int n;
      int starts[$];
      int kinds[$];
      n = 0;
      amplitude[c] = 40.0 * (1 + c % 4) + real'(next_rand(rng) % 100);
      noise[c] = amplitude[c] * (0.15 + 0.05 * real'(c % 3));
      // the last channel is noise free, and its false sync words are whole, so a hit of equal
      // strength meets the candidate and must not replace it
      if (c == NumChannels - 1) noise[c] = 0.0;
      for (int k = 0; k < 45; k++) sent_bit[c][n++] = next_rand(rng) % 2;
      for (int e = 0; n < Symbols; e++) begin
        logic [95:0] timecode;
        logic [15:0] crc;
        int start;
        int kind;
        kind = next_rand(rng) % 16;
        if (kind == 1 || kind == 3) kind = 5;
        if (e % 8 >= 3 && e % 8 <= 5) kind = (e % 8 == 5) ? 3 : 1;
        if (e % 16 == 6) kind = 0;
        if (e % 32 == 14) kind = 6;
        if (e % 32 == 30) kind = 0;
        if (e % 32 == 31) kind = 1;
        start = n;
        starts.push_back(start);
        kinds.push_back(kind);
        timecode = {next_rand(rng), next_rand(rng), next_rand(rng)};
        crc = crc16_bits(timecode);
        if (kind == 0 || kind == 6) crc = crc ^ 16'h0100;

        // the sync word, lost in kind 1 and weakened in kind 2
        for (int k = 0; k < 64 && n < Symbols; k++) begin
          sent_bit[c][n] = SyncWord[63-k];
          if ((kind == 1 || kind == 3) && k < 24) sent_bit[c][n] = !sent_bit[c][n];
          if (kind == 2 && k % 6 == 1) sent_bit[c][n] = !sent_bit[c][n];
          if (kind == 6 && k % 10 == 3) sent_bit[c][n] = !sent_bit[c][n];
          n++;
        end
        put_bits(c, n, 128'(timecode), 96);
        put_bits(c, n, 128'(crc), 16);

        // fill, with a weak false sync word in kind 3 ending 100 symbols before the next one
        while (n < start + EpochLen + ((kind == 4) ? 2 : 0) && n < Symbols) begin
          sent_bit[c][n++] = next_rand(rng) % 2;
        end
        if (kind == 3 && n + 64 <= Symbols) begin
          for (int k = 0; k < 64; k++) begin
            sent_bit[c][n-100+k] = SyncWord[63-k] ^ ((k % 10 == 5) && c != NumChannels - 1);
          end
        end
        if (kind == 6 && n + 64 <= Symbols) begin
          for (int k = 0; k < 64; k++) sent_bit[c][start+150+k] = SyncWord[63-k];
        end
        if (kind == 5 && n + 64 <= Symbols && n - 100 > start + 176) begin
          for (int k = 0; k < 64; k++) begin
            sent_bit[c][n-100+k] = SyncWord[63-k] ^ ((next_rand(rng) % 5) == 0);
          end
        end
      end

      // carrier slips, lock drops and a channel reset
      for (int k = 0; k < Symbols; k++) begin
        inverted[c][k] = (k > 0) ? inverted[c][k-1] : (c % 2 == 1);
        if (next_rand(rng) % 4000 == 0) inverted[c][k] = !inverted[c][k];
        car_flag[c][k] = (next_rand(rng) % 700) != 0;
        sym_flag[c][k] = (next_rand(rng) % 900) != 0;
        reset_at[c][k] = (k == 5000 + 731 * c);
      end

      // frames sent whole, and among them the sync words sent whole and clear of a slip or
      // of the channel reset
      sent_frames[c] = 0;
      lost_syncs[c] = 0;
      whole_syncs[c] = 0;
      foreach (starts[i]) begin
        bit whole;
        if (starts[i] + 176 > Symbols) continue;
        sent_frames[c]++;
        if (kinds[i] inside {1, 3}) lost_syncs[c]++;
        whole = !(kinds[i] inside {1, 2, 3, 6});
        for (int k = starts[i] - 64; k < starts[i] + 176; k++) begin
          if (k >= 0 && reset_at[c][k]) whole = 1'b0;
          if (k > starts[i] && k < starts[i] + 64 && inverted[c][k] != inverted[c][k-1])
            whole = 1'b0;
        end
        if (whole) whole_syncs[c]++;
      end
    end
  endtask

  // design under test
  symbol_token_t sym;
  chan_cfg_t cfg[NumChannels];
  frame_event_t fs_event;
  chan_events_t chan_events[NumChannels];
  logic [NumChannels-1:0] frame_lock;
  logic [NumChannels-1:0] polarity;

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

  // model of frame sync, from the rules of the specification
  typedef struct {
    int fill;
    longint level;
    int history[64];
    bit locked;
    bit waiting;
    bit polarity;
    bit collecting;
    longint candidate;
    bit slip;
    bit car_held;
    bit sym_held;
    bit car_prev;
    bit sym_prev;
    int since;
    int misses;
    int bit_index;
    logic [95:0] timecode;
    logic [15:0] crc;
    logic [15:0] crc_rx;
    longint m2;
    longint unsigned m4;
    int count;
  } model_t;

  typedef struct {
    longint cycle;
    frame_event_t event_bits;
    chan_events_t chan_bits;
    bit lock_after;
  } expect_t;

  model_t model[NumChannels];
  expect_t expected[$];
  int detects[NumChannels];
  int completes[NumChannels];
  int replaced[NumChannels];
  int candidate_failures[NumChannels];
  int locks_on_crc[NumChannels];
  int confirmations[NumChannels];
  int waiting_replaced[NumChannels];
  int dropped[NumChannels];
  int near_threshold = 0;
  int equal_kept = 0;

  function automatic logic [15:0] crc_step(input logic [15:0] crc, input bit data);
    return (crc[15] ^ data) ? ({crc[14:0], 1'b0} ^ 16'h8005) : {crc[14:0], 1'b0};
  endfunction

  task automatic model_token(input symbol_token_t t);
    expect_t e;
    int c;
    longint corr;
    longint magnitude;
    logic [63:0] lhs;
    logic [63:0] rhs;
    bit hit;
    bit negative;
    bit hard;
    bit detect;
    bit in_window;
    int low;
    int high;
    longint thresh;
    c = int'(t.channel);
    e.cycle = cycle + Latency;
    e.event_bits = '0;
    e.chan_bits = '0;
    e.event_bits.channel = t.channel;
    e.event_bits.gen = t.gen;

    if (t.channel_reset) model[c] = '{default: 0};
    e.chan_bits.lock_loss = (model[c].car_prev && !t.car_lock) || (model[c].sym_prev && !t.sym_lock);
    model[c].car_prev = t.car_lock;
    model[c].sym_prev = t.sym_lock;

    if (t.strobe) begin
      // history, level and moments
      for (int i = 63; i > 0; i--) model[c].history[i] = model[c].history[i-1];
      model[c].history[0] = int'(t.soft_symbol);
      if (model[c].fill < 64) begin
        model[c].fill++;
        model[c].level = model[c].level + longint'(t.power);
      end else begin
        model[c].level = model[c].level - model[c].level / 64 + longint'(t.power);
      end
      if (model[c].count != 16383) begin
        model[c].m2 += longint'(t.power);
        model[c].m4 += longint'(t.power) * longint'(t.power);
        model[c].count++;
      end

      // correlation and the threshold
      corr = 0;
      for (int i = 0; i < 64; i++) begin
        corr += SyncWord[i] ? -model[c].history[i] : model[c].history[i];
      end
      magnitude = (corr < 0) ? -corr : corr;
      negative = corr < 0;
      thresh = longint'(cfg[c].sync_thresh);
      lhs = 64'(corr * corr) << 26;
      rhs = 64'(thresh * thresh) * 64'(model[c].level);
      hit = model[c].fill == 64 && lhs >= rhs;
      if (model[c].fill == 64 && (lhs >> 4) <= rhs && (rhs >> 4) <= lhs) begin
        if ((lhs > rhs ? lhs - rhs : rhs - lhs) < rhs / 64) near_threshold++;
      end

      if (model[c].since < SinceMax) model[c].since++;
      low = (EpochLen > int'(cfg[c].fly_window)) ? EpochLen - int'(cfg[c].fly_window) : 0;
      high = EpochLen + int'(cfg[c].fly_window);

      in_window = model[c].since >= low && model[c].since <= high;
      detect = 1'b0;

      // candidate during its collection
      if (model[c].collecting && !model[c].locked && hit && magnitude == model[c].candidate) begin
        equal_kept++;
      end
      if (model[c].collecting && !model[c].locked && hit && magnitude > model[c].candidate) begin
        replaced[c]++;
        model[c].collecting = 0;
        detect = 1'b1;
      end

      if (model[c].collecting) begin
        model[c].car_held &= t.car_lock;
        model[c].sym_held &= t.sym_lock;
        hard = t.soft_symbol[SoftW-1] ^ model[c].polarity;
        if (model[c].bit_index < 96) begin
          model[c].timecode = {model[c].timecode[94:0], hard};
          model[c].crc = crc_step(model[c].crc, hard);
        end else begin
          model[c].crc_rx = {model[c].crc_rx[14:0], hard};
        end
        if (model[c].bit_index == 111) begin
          bit ok;
          ok = model[c].crc == model[c].crc_rx;
          if (!model[c].locked && ok) locks_on_crc[c]++;
          if (!model[c].locked && !ok) begin
            candidate_failures[c]++;
            model[c].waiting = 1;
          end
          model[c].locked = model[c].locked || ok;
          model[c].collecting = 0;
          e.event_bits.complete = 1'b1;
          e.event_bits.polarity = model[c].polarity;
          e.event_bits.slip = model[c].slip;
          e.event_bits.timecode = model[c].timecode;
          e.event_bits.crc_rx = model[c].crc_rx;
          e.event_bits.crc_ok = ok;
          e.event_bits.car_lock = model[c].car_held;
          e.event_bits.sym_lock = model[c].sym_held;
          e.event_bits.frame_lock = model[c].locked;
          e.event_bits.moments.m2 = M2W'(model[c].m2);
          e.event_bits.moments.m4 = M4W'(model[c].m4);
          e.event_bits.moments.count = SymCountW'(model[c].count);
          e.chan_bits.crc_error = !ok;
          model[c].m2 = 0;
          model[c].m4 = 0;
          model[c].count = 0;
          completes[c]++;
        end
        model[c].bit_index++;
      end else if (model[c].locked) begin
        // flywheel
        if (hit && in_window) begin
          detect = 1'b1;
        end else if (model[c].since >= high) begin
          e.chan_bits.sync_miss = 1'b1;
          model[c].since -= EpochLen;
          model[c].misses++;
          if (model[c].misses >= ((cfg[c].miss_limit == 0) ? 1 : int'(cfg[c].miss_limit))) begin
            model[c].locked = 0;
            model[c].misses = 0;
            e.chan_bits.frame_lock_loss = 1'b1;
          end
        end
      end else if (model[c].waiting) begin
        // candidate waiting for its confirmation
        if (hit && in_window) begin
          confirmations[c]++;
          model[c].waiting = 0;
          model[c].locked = 1;
          model[c].polarity = negative;
          detect = 1'b1;
        end else if (hit && magnitude > model[c].candidate) begin
          waiting_replaced[c]++;
          model[c].waiting = 0;
          detect = 1'b1;
        end else if (model[c].since >= high) begin
          dropped[c]++;
          model[c].waiting = 0;
        end
      end else if (hit) begin
        // hunt
        detect = 1'b1;
      end

      if (detect) begin
        model[c].slip = model[c].locked && (negative != model[c].polarity);
        model[c].polarity = negative;
        model[c].collecting = 1;
        model[c].candidate = magnitude;
        model[c].since = 0;
        model[c].misses = 0;
        model[c].bit_index = 0;
        model[c].crc = 16'hFFFF;
        model[c].crc_rx = '0;
        model[c].timecode = '0;
        model[c].car_held = t.car_lock;
        model[c].sym_held = t.sym_lock;
        e.event_bits.detect = 1'b1;
        e.event_bits.polarity = negative;
        e.event_bits.slip = model[c].slip;
        e.event_bits.car_lock = t.car_lock;
        e.event_bits.sym_lock = t.sym_lock;
        e.event_bits.frame_lock = model[c].locked;
        e.chan_bits.cycle_slip = model[c].slip;
        detects[c]++;
      end
    end
    e.lock_after = model[c].locked;
    expected.push_back(e);
  endtask

  // tokens: channel c in slot c of every 16-cycle frame, one symbol per token
  int next_sym[NumChannels];
  int gen[NumChannels];
  bit running = 1'b0;
  longint start_cycle = 0;

  always @(negedge clk) begin
    int c;
    int k;
    real y_re;
    real y_im;
    longint soft_value;
    longint power_value;
    sym = '0;
    if (running && (cycle - start_cycle) % 2 == 0) begin
      c = int'(((cycle - start_cycle) % 16) / 2);
      k = next_sym[c];
      if (c < NumChannels && k < Symbols) begin
        sym.slot = 1'b1;
        sym.channel = channel_t'(c);
        sym.car_lock = car_flag[c][k];
        sym.sym_lock = sym_flag[c][k];
        if (reset_at[c][k]) begin
          sym.channel_reset = 1'b1;
          gen[c]++;
        end
        sym.gen = gen_t'(gen[c]);
        // one token in nine carries no strobe
        if (next_rand(rng) % 9 != 0) begin
          y_re = ((sent_bit[c][k] ^ inverted[c][k]) ? -1.0 : 1.0) * amplitude[c] +
              noise[c] * gauss(rng);
          y_im = noise[c] * gauss(rng);
          soft_value = longint'($floor(y_re + 0.5));
          if (soft_value > 2047) soft_value = 2047;
          if (soft_value < -2048) soft_value = -2048;
          power_value = longint'($floor(y_re * y_re + y_im * y_im + 0.5));
          if (power_value > 16777215) power_value = 16777215;
          sym.strobe = 1'b1;
          sym.soft_symbol = SoftW'(soft_value);
          sym.power = PowerW'(power_value);
          next_sym[c] = k + 1;
        end
        model_token(sym);
      end
    end
  end

  // events against the model
  always @(posedge clk) begin
    expect_t e;
    bit match;
    if (rst_n && running) begin
      if (expected.size() > 0 && expected[0].cycle == cycle) begin
        int c;
        e = expected.pop_front();
        c = int'(e.event_bits.channel);
        if (e.event_bits.detect || e.event_bits.complete) begin
          match = fs_event == e.event_bits;
          u_check.check(match, $sformatf(
                "ch%0d event detect %0d complete %0d lock %0d crc_ok %0d, model %0d %0d %0d %0d",
                c, fs_event.detect, fs_event.complete, fs_event.frame_lock, fs_event.crc_ok,
                e.event_bits.detect, e.event_bits.complete, e.event_bits.frame_lock,
                e.event_bits.crc_ok));
        end else begin
          u_check.check(!fs_event.detect && !fs_event.complete, $sformatf(
                "ch%0d event detect %0d complete %0d where the model has none", c,
                fs_event.detect, fs_event.complete));
        end
        u_check.check(chan_events[c] == e.chan_bits, $sformatf(
              "ch%0d counter events %b, model %b", c, chan_events[c], e.chan_bits));
        u_check.check(frame_lock[c] == e.lock_after, $sformatf(
              "ch%0d frame lock %0d, model %0d", c, frame_lock[c], e.lock_after));
      end else begin
        u_check.check(!fs_event.detect && !fs_event.complete, "event without a token");
      end
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (32'(seed) * 32'h9E37_79B9);
    build_streams();
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = '0;
      cfg[c].epoch_len = EpochLenW'(EpochLen);
      cfg[c].fly_window = 8'(2 + c % 3);
      cfg[c].miss_limit = 4'(c % 4);
      model[c] = '{default: 0};
      next_sym[c] = 0;
      gen[c] = 0;
      detects[c] = 0;
      completes[c] = 0;
      replaced[c] = 0;
      candidate_failures[c] = 0;
      locks_on_crc[c] = 0;
      confirmations[c] = 0;
      waiting_replaced[c] = 0;
      dropped[c] = 0;
    end
    cfg[0].sync_thresh = 16'h999A;
    cfg[1].sync_thresh = 16'h999A;
    cfg[2].sync_thresh = 16'h8000;
    cfg[3].sync_thresh = 16'hB000;
    cfg[4].sync_thresh = 16'h999A;
    cfg[5].sync_thresh = 16'h7000;
    cfg[6].sync_thresh = 16'hA000;
    cfg[7].sync_thresh = 16'h999A;
    sym = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    start_cycle = cycle;
    running = 1'b1;
    while (expected.size() > 0 || cycle < start_cycle + 64) begin
      @(posedge clk);
      if (cycle > start_cycle + Watchdog) break;
    end
    repeat (Latency + 2) @(posedge clk);
    u_check.check(cycle <= start_cycle + Watchdog + Latency + 3, "cycle watchdog");

    // the stream must reach every rule
    for (int c = 0; c < NumChannels; c++) begin
      $display("ch%0d: %0d detections, %0d frames, %0d replaced, %0d failed candidates, %0d locks",
               c, detects[c], completes[c], replaced[c], candidate_failures[c], locks_on_crc[c]);
      $display("ch%0d: %0d confirmed, %0d replaced while waiting, %0d dropped", c,
               confirmations[c], waiting_replaced[c], dropped[c]);
      $display("ch%0d: %0d frames sent, %0d sync words lost, %0d whole", c, sent_frames[c],
               lost_syncs[c], whole_syncs[c]);
      // every whole sync word yields a frame, its own or that of an equal or stronger candidate
      u_check.check(completes[c] >= whole_syncs[c], $sformatf(
            "ch%0d: %0d frames, fewer than the %0d whole sync words", c, completes[c],
            whole_syncs[c]));
    end
    u_check.check(replaced.sum() > 0, "no candidate was replaced");
    u_check.check(candidate_failures.sum() > 0, "no candidate failed its CRC");
    u_check.check(locks_on_crc.sum() > NumChannels, "too few locks on a CRC");
    u_check.check(confirmations.sum() > 0, "no candidate was confirmed");
    u_check.check(waiting_replaced.sum() > 0, "no waiting candidate was replaced");
    u_check.check(dropped.sum() > 0, "no candidate was dropped");
    $display("%0d positions within 1/64 of the threshold", near_threshold);
    u_check.check(near_threshold > 0, "no position near the threshold");
    $display("%0d hits as strong as their candidate", equal_kept);
    u_check.check(equal_kept > 0, "no hit as strong as its candidate");

    u_check.report("frame sync rules");
  end

endmodule
