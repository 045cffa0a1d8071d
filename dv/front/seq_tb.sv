module tb_seq
  import cbm_pkg::*;
();

  localparam int Latency = 18;
  localparam int BinsDelay = cbm_chz_pkg::ChzOffsetCycles;
  localparam int RunCycles = 24000;
  localparam int Watchdog = 40000;
  localparam int IsolatedChannel = 3;
  localparam int IsolationEnd = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int StartDelay = 21;
  int   cycle = 0;
  logic active = 1'b0;

  always #1 clk = !clk;

  // stimulus
  bin_pair_t pairs[2];
  bin_pair_t pairs_small[1];
  seq_cfg_t cfg_a[8];
  seq_cfg_t cfg_b[8];
  seq_cfg_t cfg_s[2];
  logic [7:0] reset_a;
  logic [7:0] reset_b;
  logic [1:0] reset_s;
  token_t token_a;
  token_t token_b;
  token_t token_s;

  cbm_seq #(
      .NumInputs  (2),
      .NumChannels(8),
      .BinsDelay  (BinsDelay)
  ) u_seq_a (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bins_i(pairs),
      .cfg_i(cfg_a),
      .chan_reset_i(reset_a),
      .token_o(token_a)
  );

  cbm_seq #(
      .NumInputs  (2),
      .NumChannels(8),
      .BinsDelay  (BinsDelay)
  ) u_seq_b (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bins_i(pairs),
      .cfg_i(cfg_b),
      .chan_reset_i(reset_b),
      .token_o(token_b)
  );

  cbm_seq #(
      .NumInputs  (1),
      .NumChannels(2),
      .BinsDelay  (BinsDelay)
  ) u_seq_s (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bins_i(pairs_small),
      .cfg_i(cfg_s),
      .chan_reset_i(reset_s),
      .token_o(token_s)
  );

  seq_model #(
      .Name("large a"),
      .NumInputs(2),
      .NumChannels(8),
      .Latency(Latency)
  ) u_model_a (
      .clk_i(clk),
      .cycle_i(cycle),
      .active_i(active),
      .bins_i(pairs),
      .chan_cfg_i(cfg_a),
      .chan_reset_i(reset_a),
      .token_i(token_a)
  );

  seq_model #(
      .Name("large b"),
      .NumInputs(2),
      .NumChannels(8),
      .Latency(Latency)
  ) u_model_b (
      .clk_i(clk),
      .cycle_i(cycle),
      .active_i(active),
      .bins_i(pairs),
      .chan_cfg_i(cfg_b),
      .chan_reset_i(reset_b),
      .token_i(token_b)
  );

  seq_model #(
      .Name("small"),
      .NumInputs(1),
      .NumChannels(2),
      .Latency(Latency)
  ) u_model_s (
      .clk_i(clk),
      .cycle_i(cycle),
      .active_i(active),
      .bins_i(pairs_small),
      .chan_cfg_i(cfg_s),
      .chan_reset_i(reset_s),
      .token_i(token_s)
  );

  assign pairs_small[0] = pairs[0];

  // seeded generator, independent of the simulator's own
  int unsigned lcg_state = 1;

  function automatic int unsigned next_random();
    lcg_state = lcg_state * 32'd1664525 + 32'd1013904223;
    return lcg_state >> 8;
  endfunction

  // bin content names its input, frame and bin
  function automatic bin_sample_t encode(int input_index, frame_t frame, int bin);
    bin_sample_t value;
    value.re = {input_index[0], frame[17:0], bin[4:0]};
    value.im = 24'((frame * 32'd2654435761) ^ (bin * 40503) ^ (input_index * 977));
    return value;
  endfunction

  // channelizer order within a frame is fixed but not ascending
  function automatic int pair_bin(int position);
    return 2 * ((position * 5 + 3) % 16);
  endfunction

  // whole frames in which a channelizer is disabled, one input, the other, then both
  function automatic bit stopped(int input_index, frame_t at);
    if (at >= 900 && at < 1000) return input_index == 0;
    if (at >= 1100 && at < 1150) return input_index == 1;
    return at >= 1200 && at < 1210;
  endfunction

  // frames that one input cuts after seven pairs, then frames with a gap of two pairs
  function automatic bit cut(int input_index, frame_t at, int position);
    if (input_index != (at / 10) % 2 || at % 10 != 0) return 1'b0;
    if (at >= 1300 && at < 1340) return position >= 7;
    if (at >= 1340 && at < 1380) return position == 3 || position == 4;
    return 1'b0;
  endfunction

  // the channelizers follow the shared frame counter, which starts with the sequencer at
  // reset, and start delivering with the first whole frame after StartDelay
  task automatic drive_bins(int next_cycle);
    logic [FrameW+3:0] grid_position;
    frame_t frame;
    int position;
    grid_position = (FrameW + 4)'(next_cycle - BinsDelay);
    frame = grid_position[FrameW+3:4];
    position = int'(grid_position[3:0]);
    if (next_cycle - position < StartDelay) begin
      for (int i = 0; i < 2; i++) begin
        pairs[i] <= '0;
      end
    end else begin
      for (int i = 0; i < 2; i++) begin
        bin_pair_t pair;
        pair.valid = !stopped(i, frame) && !cut(i, frame, position);
        pair.frame = frame;
        pair.bin_even = BinW'(pair_bin(position));
        pair.sample_even = encode(i, frame, pair_bin(position));
        pair.sample_odd = encode(i, frame, pair_bin(position) + 1);
        pairs[i] <= pair;
      end
    end
  endtask

  function automatic seq_cfg_t route(logic enable, int input_index, int bin);
    seq_cfg_t cfg;
    cfg = '0;
    cfg.enable = enable;
    cfg.input_sel = InputW'(input_index);
    cfg.bin = BinW'(bin);
    return cfg;
  endfunction

  // retunes and resets at random cycles
  int next_event = 300;
  int event_count = 0;
  int isolation_events = 0;

  task automatic drive_events(int next_cycle);
    reset_a <= '0;
    reset_b <= '0;
    reset_s <= '0;
    if (next_cycle == next_event) begin
      int unsigned r;
      int channel;
      int bin;
      int input_index;
      r = next_random();
      event_count++;
      if (next_cycle < IsolationEnd) begin
        // disturb one channel of a only, the rest must match b bit for bit
        isolation_events++;
        bin = int'(r % 32);
        input_index = int'((r >> 5) % 2);
        if ((r >> 6) % 3 != 0) begin
          cfg_a[IsolatedChannel] <= route(1'b1, input_index, bin);
        end
        reset_a[IsolatedChannel] <= 1'b1;
      end else begin
        // walk every bin of both inputs through the channels
        channel = int'(r % 8);
        if (channel == IsolatedChannel) begin
          channel = 7;
        end
        bin = event_count % 32;
        input_index = (event_count / 32) % 2;
        if ((r >> 4) % 5 == 0) begin
          cfg_a[channel] <= route(1'b0, input_index, bin);
          cfg_b[channel] <= route(1'b0, input_index, bin);
        end else begin
          cfg_a[channel] <= route(1'b1, input_index, bin);
          cfg_b[channel] <= route(1'b1, input_index, bin);
        end
        reset_a[channel] <= 1'b1;
        reset_b[channel] <= 1'b1;
        if ((r >> 8) % 2 == 0) begin
          cfg_s[(r>>9)%2]   <= route(1'b1, 0, int'((r >> 10) % 32));
          reset_s[(r>>9)%2] <= 1'b1;
        end
      end
      next_event = next_cycle + 20 + int'((r >> 12) % 60);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($value$plusargs("start_delay=%d", StartDelay));
    lcg_state = seed;
    for (int c = 0; c < 8; c++) begin
      cfg_a[c] = route(c != 6, c % 2, (3 + 5 * c) % 32);
      cfg_b[c] = cfg_a[c];
    end
    cfg_s[0] = route(1'b1, 0, 7);
    cfg_s[1] = route(1'b1, 0, 30);
    reset_a  = '0;
    reset_b  = '0;
    reset_s  = '0;
    pairs[0] = '0;
    pairs[1] = '0;
    repeat (3) @(posedge clk);
    rst_n  <= 1'b1;
    active <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      drive_bins(cycle + 1);
      drive_events(cycle + 1);
      if (cycle == 2000) begin
        // enable the channel that started disabled
        cfg_a[6].enable <= 1'b1;
        cfg_b[6].enable <= 1'b1;
      end
    end
  end

  // isolation: channels with the same history match bit for bit
  int isolation_passed = 0;
  int isolation_failed = 0;

  always @(negedge clk) begin
    if (active && cycle > Latency + StartDelay) begin
      if (token_a.channel != channel_t'(IsolatedChannel)) begin
        if (token_a == token_b) begin
          isolation_passed++;
        end else begin
          isolation_failed++;
          if (isolation_failed <= 10) begin
            $error("cycle %0d: channel %0d differs between a and b", cycle, token_a.channel);
          end
        end
      end
    end
  end

  // the formal isolation property, run here on the same stimulus
  a_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
    (token_a.channel != channel_t'(IsolatedChannel)) |-> (token_a == token_b))
  else $error("isolation property failed");

  // summary
  initial begin
    int passed;
    int failed;
    wait (cycle == RunCycles);
    @(negedge clk);
    passed = u_model_a.passed + u_model_b.passed + u_model_s.passed + isolation_passed;
    failed = u_model_a.failed + u_model_b.failed + u_model_s.failed + isolation_failed;

    // every bin of both inputs left at the fixed latency
    for (int i = 0; i < 2; i++) begin
      if (u_model_a.bins_checked[i] == '1) begin
        passed++;
      end else begin
        failed++;
        $error("input %0d pairs never checked: %b", i, ~u_model_a.bins_checked[i]);
      end
    end
    if (isolation_events >= 10 && u_model_a.valid_tokens > 1000 && u_model_a.cut_tokens > 0) begin
      passed++;
    end else begin
      failed++;
      $error("too little traffic: %0d isolation events, %0d valid tokens, %0d from cut frames",
             isolation_events, u_model_a.valid_tokens, u_model_a.cut_tokens);
    end
    $display("%0d isolation events, %0d events, %0d valid tokens on a, %0d from cut frames",
             isolation_events, event_count, u_model_a.valid_tokens, u_model_a.cut_tokens);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sequencer test failed");
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", Watchdog);
  end

endmodule
