module tb_framesync_edge
  import cbm_pkg::*;
  import cbm_tb_pkg::*;
  import cbm_tx_format_pkg::crc16_bits;
();

  localparam int NumChannels = 2;
  localparam int Latency = 7;
  localparam int Amplitude = 100;
  localparam int Power = 4 * Amplitude * Amplitude;
  localparam int MaxStrobes = 4096;
  localparam longint Watchdog = 64'd16 * 64'd20000;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock #(
      .WatchdogCycles(Watchdog)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker u_check (.cycle_i(cycle));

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

  // what the unit reported, by strobe number since the case began
  typedef struct {
    int strobe;
    bit detect;
    bit complete;
    bit frame_lock;
    bit polarity;
    bit slip;
    bit crc_ok;
    bit sync_miss;
    bit lock_loss;
  } seen_t;

  seen_t seen[$];
  longint token_cycle[MaxStrobes];
  int strobes;
  gen_t gen;
  int unsigned rng = 32'h3C6E_F372;

  always @(posedge clk) begin
    if (rst_n && (fs_event.detect || fs_event.complete || chan_events[0].sync_miss
                  || chan_events[0].frame_lock_loss)) begin
      seen_t s;
      s.strobe = -1;
      for (int k = 0; k < strobes; k++) begin
        if (token_cycle[k] + Latency == cycle) s.strobe = k;
      end
      s.detect = fs_event.detect;
      s.complete = fs_event.complete;
      s.frame_lock = fs_event.frame_lock;
      s.polarity = fs_event.polarity;
      s.slip = fs_event.slip;
      s.crc_ok = fs_event.crc_ok;
      s.sync_miss = chan_events[0].sync_miss;
      s.lock_loss = chan_events[0].frame_lock_loss;
      u_check.check(s.strobe >= 0, "event without a strobe of channel 0");
      seen.push_back(s);
    end
  end

  // one token of channel 0 per 16-cycle frame, every one with a strobe
  task automatic send(input bit value, input bit reset);
    @(negedge clk);
    sym = '0;
    sym.slot = 1'b1;
    sym.channel = '0;
    sym.strobe = 1'b1;
    sym.car_lock = 1'b1;
    sym.sym_lock = 1'b1;
    if (reset) gen = gen + 1'b1;
    sym.channel_reset = reset;
    sym.gen = gen;
    sym.soft_symbol = value ? -SoftW'(Amplitude) : SoftW'(Amplitude);
    sym.power = PowerW'(Power);
    token_cycle[strobes] = cycle;
    strobes++;
    @(negedge clk);
    sym = '0;
    repeat (14) @(negedge clk);
  endtask

  task automatic start_case(input logic [15:0] thresh, input int epoch_len, input int window,
                            input int miss_limit);
    repeat (16) @(negedge clk);
    seen.delete();
    strobes = 0;
    cfg[0].sync_thresh = thresh;
    cfg[0].epoch_len = EpochLenW'(epoch_len);
    cfg[0].fly_window = 8'(window);
    cfg[0].miss_limit = 4'(miss_limit);
  endtask

  // the first symbol carries the channel reset
  task automatic send_sync(input bit invert, input bit reset_first);
    for (int k = 0; k < SyncLen; k++) send(SyncWord[SyncLen-1-k] ^ invert, reset_first && k == 0);
  endtask

  // four symbols wrong leave C = 56 a
  task automatic send_weak_sync(input bit reset_first);
    for (int k = 0; k < SyncLen; k++) begin
      send(SyncWord[SyncLen-1-k] ^ (k % 16 == 5), reset_first && k == 0);
    end
  endtask

  task automatic send_frame(input bit invert, input bit bad_crc = 1'b0);
    logic [95:0] timecode;
    logic [15:0] crc;
    timecode = {next_rand(rng), next_rand(rng), next_rand(rng)};
    crc = crc16_bits(timecode) ^ (bad_crc ? 16'h0100 : 16'h0000);
    for (int k = 95; k >= 0; k--) send(timecode[k] ^ invert, 1'b0);
    for (int k = 15; k >= 0; k--) send(crc[k] ^ invert, 1'b0);
  endtask

  // fill never matches the whole sync word, and only a whole match reaches the threshold
  task automatic send_fill(input int count);
    for (int k = 0; k < count; k++) send(next_rand(rng) % 2, 1'b0);
  endtask

  function automatic int count_seen(input bit detect, input bit complete, input bit miss,
                                    input bit loss);
    int total;
    total = 0;
    foreach (seen[i]) begin
      if (detect && seen[i].detect) total++;
      if (complete && seen[i].complete) total++;
      if (miss && seen[i].sync_miss) total++;
      if (loss && seen[i].lock_loss) total++;
    end
    return total;
  endfunction

  function automatic int find_seen(input int strobe);
    foreach (seen[i]) if (seen[i].strobe == strobe) return i;
    return -1;
  endfunction

  // A noise-free sync word with power 4 a^2 per symbol gives C = 64 a and E = 256 a^2 at its
  // last symbol, so C^2 x 2^26 equals T^2 x E exactly at T = 0x8000.
  task automatic threshold_case(input logic [15:0] thresh, input bit invert, input bit expect_hit);
    int index;
    start_case(thresh, 300, 4, 3);
    send_sync(invert, 1'b1);
    send_frame(invert);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(SyncLen - 1);
    if (expect_hit) begin
      u_check.check(
          index >= 0 && seen[index].detect && !seen[index].frame_lock
            && seen[index].polarity == invert,
            $sformatf("threshold %h: candidate at the last sync symbol", thresh));
      u_check.check(count_seen(1, 0, 0, 0) == 1, $sformatf("threshold %h: one detection", thresh));
      index = find_seen(SyncLen + 111);
      u_check.check(
          index >= 0 && seen[index].complete && seen[index].crc_ok && seen[index].frame_lock,
          $sformatf("threshold %h: frame lock on the CRC", thresh));
      u_check.check(frame_lock[0], $sformatf("threshold %h: frame lock held", thresh));
    end else begin
      u_check.check(seen.size() == 0, $sformatf(
            "threshold %h: no event below the threshold", thresh));
      u_check.check(!frame_lock[0], $sformatf("threshold %h: no frame lock", thresh));
    end
  endtask

  // W = L opens the window from count 0 to 2L, and the collection of a frame leaves 113 to 2L
  task automatic window_case(input int epoch_len);
    int detect_at;
    int index;
    int misses_at[2];
    start_case(16'h8000, epoch_len, epoch_len, 2);

    // lock on a candidate
    send_sync(1'b0, 1'b1);
    send_frame(1'b0);
    u_check.check(frame_lock[0], "window: frame lock on the first frame");

    // a sync word right after the frame, ending at count 176, far before the nominal L
    detect_at = strobes + SyncLen - 1;
    send_sync(1'b0, 1'b0);
    send_frame(1'b0);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(detect_at);
    u_check.check(index >= 0 && seen[index].detect && seen[index].frame_lock, $sformatf(
          "window: hit at count 176 accepted with L = W = %0d", epoch_len));

    // a sync word ending exactly at count L + W, the last count of the window
    send_fill(2 * epoch_len - 112 - SyncLen);
    detect_at = strobes + SyncLen - 1;
    send_sync(1'b0, 1'b0);
    send_frame(1'b0);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(detect_at);
    u_check.check(index >= 0 && seen[index].detect && !seen[index].sync_miss,
                  "window: hit at count L + W accepted without a miss");

    // no more sync words, so misses at counts 2L and, after the count drops by L, at 2L again
    misses_at[0] = detect_at + 2 * epoch_len;
    misses_at[1] = misses_at[0] + epoch_len;
    send_fill(3 * epoch_len + 8 - 112);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(misses_at[0]);
    u_check.check(index >= 0 && seen[index].sync_miss && !seen[index].lock_loss, $sformatf(
          "window: first miss at strobe %0d", misses_at[0]));
    index = find_seen(misses_at[1]);
    u_check.check(index >= 0 && seen[index].sync_miss && seen[index].lock_loss, $sformatf(
          "window: second miss drops frame lock at strobe %0d", misses_at[1]));
    u_check.check(count_seen(0, 0, 1, 0) == 2, "window: exactly two misses");
    u_check.check(!frame_lock[0], "window: frame lock cleared");
    u_check.check(count_seen(1, 0, 0, 0) == 3 && count_seen(0, 1, 0, 0) == 3,
                  "window: three detections and three frames");
  endtask

  // A candidate whose CRC fails waits for a hit in its window, counts L - W to L + W after
  // it. The next sync word ends at count L + offset, inverted or not. Inside the window it
  // confirms the candidate. Equally strong but early, it is ignored and the candidate is
  // dropped at L + W. Late, it is a new candidate in hunt.
  task automatic confirm_case(input int offset, input bit invert);
    localparam int L = 300;
    localparam int W = 4;
    int first_end;
    int next_end;
    int index;
    start_case(16'h8000, L, W, 3);
    send_sync(1'b0, 1'b1);
    send_frame(1'b0, 1'b1);
    first_end = SyncLen - 1;
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(first_end + 112);
    u_check.check(index >= 0 && seen[index].complete && !seen[index].crc_ok
                  && !seen[index].frame_lock && !frame_lock[0],
                  $sformatf("confirm %0d: candidate fails its CRC without lock", offset));

    send_fill(L + offset - 112 - SyncLen);
    next_end = strobes + SyncLen - 1;
    u_check.check(next_end - first_end == L + offset, "confirm: placement");
    send_sync(invert, 1'b0);
    send_frame(invert);
    send_fill(8);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(next_end);
    if (offset >= -W && offset <= W) begin
      u_check.check(index >= 0 && seen[index].detect && seen[index].frame_lock
                    && seen[index].polarity == invert && !seen[index].slip, $sformatf(
                    "confirm %0d invert %0d: confirming detection in lock", offset, invert));
      index = find_seen(next_end + 112);
      u_check.check(index >= 0 && seen[index].complete && seen[index].crc_ok
                    && seen[index].frame_lock, $sformatf(
                    "confirm %0d: the confirming frame in lock", offset));
      u_check.check(frame_lock[0] && polarity[0] == invert, $sformatf(
                    "confirm %0d: frame lock held with the new polarity", offset));
    end else if (offset > W) begin
      u_check.check(index >= 0 && seen[index].detect && !seen[index].frame_lock, $sformatf(
                    "confirm %0d: a new candidate after the drop", offset));
      index = find_seen(next_end + 112);
      u_check.check(index >= 0 && seen[index].complete && seen[index].frame_lock, $sformatf(
                    "confirm %0d: lock on the new candidate's CRC", offset));
    end else begin
      u_check.check(index < 0, $sformatf("confirm %0d: an equal hit outside the window ignored",
                    offset));
      u_check.check(count_seen(1, 1, 0, 0) == 2 && !frame_lock[0], $sformatf(
                    "confirm %0d: candidate dropped without lock", offset));
    end
    u_check.check(count_seen(0, 0, 1, 1) == 0, $sformatf("confirm %0d: no miss counted", offset));
  endtask

  // a weak candidate that fails its CRC is replaced by a whole sync word at count 200, and
  // that candidate's own sync word one epoch later confirms it
  task automatic replace_case();
    localparam int L = 300;
    int first_end;
    int next_end;
    int index;
    start_case(16'h6000, L, 4, 3);
    send_weak_sync(1'b1);
    send_frame(1'b0, 1'b1);
    first_end = SyncLen - 1;
    send_fill(200 - 112 - SyncLen);
    next_end = strobes + SyncLen - 1;
    send_sync(1'b0, 1'b0);
    send_frame(1'b0, 1'b1);
    send_fill(L - 112 - SyncLen);
    send_sync(1'b1, 1'b0);
    send_frame(1'b1);
    repeat (Latency + 2) @(negedge clk);
    index = find_seen(next_end);
    u_check.check(next_end - first_end == 200 && index >= 0 && seen[index].detect
                  && !seen[index].frame_lock, "replace: stronger hit outside the window");
    index = find_seen(next_end + 112);
    u_check.check(index >= 0 && seen[index].complete && !seen[index].frame_lock,
                  "replace: its frame fails without lock");
    index = find_seen(next_end + L);
    u_check.check(index >= 0 && seen[index].detect && seen[index].frame_lock
                  && seen[index].polarity && !seen[index].slip,
                  "replace: confirmed one epoch later");
    u_check.check(count_seen(1, 0, 0, 0) == 3 && count_seen(0, 1, 0, 0) == 3 && frame_lock[0],
                  "replace: three detections, three frames and frame lock");
  endtask

  initial begin
    for (int c = 0; c < NumChannels; c++) cfg[c] = '0;
    sym = '0;
    gen = '0;
    strobes = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    threshold_case(16'h8000, 1'b0, 1'b1);
    threshold_case(16'h8001, 1'b0, 1'b0);
    threshold_case(16'h8000, 1'b1, 1'b1);
    threshold_case(16'h8001, 1'b1, 1'b0);
    window_case(250);
    window_case(255);
    confirm_case(0, 1'b0);
    confirm_case(-4, 1'b0);
    confirm_case(4, 1'b1);
    confirm_case(-5, 1'b0);
    confirm_case(5, 1'b0);
    replace_case();

    u_check.report("frame sync edge");
  end

endmodule
