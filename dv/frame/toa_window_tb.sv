module tb_toa_window
  import cbm_pkg::*;
();

  localparam int NumChannels = 2;
  localparam longint BinSample = 64'd1 << 20;
  localparam longint PositionMod = 64'd1 << 52;
  localparam longint SumMod = 64'd1 << 48;
  localparam longint Spacing = 64'd8_734_638;
  localparam longint Watchdog = 64'd200_000;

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
  frame_event_t fs_event;
  frame_stamp_t stamp;
  logic request;
  frame_event_t request_event;
  toa_snapshot_t request_snapshot;
  logic [JamCountW-1:0] request_jam;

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

  // model of the window, from the rules of the specification
  longint window[64];
  logic [JamCountW-1:0] window_jam[64];
  int run;
  int since_restart;
  bit started;
  longint newest;
  int restarts;

  function automatic bit spacing_in_range(input longint position);
    longint spacing;
    spacing = (position - newest + PositionMod) % PositionMod;
    return spacing <= 32 * BinSample - 1;
  endfunction

  task automatic model_strobe(input longint position, input bit reset, input bit lock);
    if (reset || !started || !spacing_in_range(position)) begin
      for (int k = 0; k < 64; k++) begin
        window[k] = position;
        window_jam[k] = stamp.jam_count;
      end
      run = lock ? 1 : 0;
      since_restart = 0;
      restarts++;
    end else begin
      for (int k = 0; k < 63; k++) begin
        window[k] = window[k+1];
        window_jam[k] = window_jam[k+1];
      end
      window[63] = position;
      window_jam[63] = stamp.jam_count;
      since_restart++;
      if (!lock) run = 0;
      else if (run < 64) run++;
    end
    started = 1'b1;
    newest = position;
  endtask

  // one token of channel 0 per 16-cycle frame
  task automatic send(input longint position, input bit reset, input bit lock);
    @(negedge clk);
    sym = '0;
    sym.slot = 1'b1;
    sym.channel = '0;
    sym.strobe = 1'b1;
    sym.sym_lock = lock;
    sym.car_lock = 1'b1;
    sym.channel_reset = reset;
    sym.position = position_t'(position);
    model_strobe(position, reset, lock);
    @(negedge clk);
    sym = '0;
    repeat (14) @(negedge clk);
  endtask

  longint position;

  task automatic advance(input longint step, input int count);
    for (int k = 0; k < count; k++) begin
      position = (position + step) % PositionMod;
      send(position, 1'b0, 1'b1);
    end
  endtask

  // detect on the last strobe, the same as frame sync would, then complete on the next one
  task automatic detect_and_check(input string what);
    logic [47:0] sum0;
    logic [47:0] sum1;
    bit valid;
    longint last;
    frame_stamp_t detect_stamp;
    logic [JamCountW-1:0] first_jam;
    int copies;
    sum0 = '0;
    sum1 = '0;
    for (int k = 0; k < 64; k++) begin
      sum0 = sum0 + 48'(window[k]);
      sum1 = sum1 + 48'(window[k] * k);
    end
    valid = (run == 64);
    last = newest;
    first_jam = window_jam[0];
    copies = (since_restart >= 63) ? 0 : 63 - since_restart;

    @(negedge clk);
    fs_event = '0;
    fs_event.detect = 1'b1;
    fs_event.channel = '0;
    stamp.epoch_count = EpochCountW'(cycle);
    detect_stamp = stamp;
    @(negedge clk);
    fs_event = '0;

    position = (position + Spacing) % PositionMod;
    send(position, 1'b0, 1'b1);
    fs_event.complete = 1'b1;
    fs_event.channel = '0;
    stamp.jam_count = stamp.jam_count + 8'd3;
    @(negedge clk);
    fs_event = '0;
    u_check.check(request, $sformatf("%s: request in the cycle after the complete event", what));
    u_check.check(request_snapshot.sum0 == sum0 && request_snapshot.sum1 == 64'(sum1), $sformatf(
          "%s: sums %h %h, model %h %h", what, request_snapshot.sum0, request_snapshot.sum1,
          sum0, sum1));
    u_check.check({request_snapshot.newest.frame, request_snapshot.newest.frac} == 52'(last),
                  $sformatf("%s: newest position", what));
    u_check.check(request_snapshot.window_valid == valid, $sformatf(
          "%s: window_valid %0d, model %0d", what, request_snapshot.window_valid, valid));
    u_check.check(request_snapshot.stamp == detect_stamp, $sformatf(
          "%s: stamp of the detection", what));
    u_check.check(request_jam == stamp.jam_count, $sformatf(
          "%s: jam count at the complete event", what));
    // the jam count of a copied position is not specified, so only whole windows check it
    if (copies == 0) begin
      u_check.check(request_snapshot.first_jam_count == first_jam, $sformatf(
            "%s: jam count of the oldest strobe %0d, model %0d", what,
            request_snapshot.first_jam_count, first_jam));
    end
    repeat (2) @(negedge clk);
  endtask

  initial begin
    sym = '0;
    fs_event = '0;
    stamp = '0;
    stamp.jam_count = 8'd1;
    started = 1'b0;
    restarts = 0;
    run = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // a full window, with a jam inside it
    position = 64'd5 * BinSample + 64'd12345;
    send(position, 1'b1, 1'b1);
    advance(Spacing, 20);
    stamp.jam_count = 8'd2;
    advance(Spacing, 59);
    detect_and_check("full window");
    u_check.check(restarts == 1, "one restart at the channel reset");

    // a gap of 33 bin samples restarts the window
    advance(33 * BinSample, 1);
    u_check.check(restarts == 2, "restart on a gap of 33 bin samples");
    advance(Spacing, 9);
    detect_and_check("ten strobes after a gap");
    advance(Spacing, 52);
    detect_and_check("63 strobes after a gap");
    advance(Spacing, 63);
    detect_and_check("whole window after the gap");

    // the widest spacing below 32 bin samples, and a repeated position, keep the window
    advance(32 * BinSample - 1, 1);
    advance(0, 1);
    advance(Spacing, 4);
    u_check.check(restarts == 2, "no restart below 32 bin samples or on a repeated position");
    detect_and_check("wide and zero spacings");

    // just above 32 bin samples, and a step backwards, restart it
    advance(32 * BinSample + 1, 1);
    u_check.check(restarts == 3, "restart just above 32 bin samples");
    advance(Spacing, 70);
    advance(PositionMod - 1, 1);
    u_check.check(restarts == 4, "restart on a step backwards");
    advance(Spacing, 3);
    detect_and_check("three strobes after a step backwards");

    // lock dropped for one strobe clears the run but keeps the sums
    advance(Spacing, 70);
    position = (position + Spacing) % PositionMod;
    send(position, 1'b0, 1'b0);
    advance(Spacing, 20);
    detect_and_check("run cleared by a strobe without symbol lock");

    // the frame counter wraps inside the window
    advance(Spacing, 64);
    position = PositionMod - 20 * Spacing;
    send(position, 1'b0, 1'b1);
    advance(Spacing, 70);
    u_check.check(restarts == 5, "no restart at the wrap of the frame counter");
    detect_and_check("window across the wrap");

    $display("%0d restarts", restarts);
    u_check.report("toa window");
  end

endmodule
