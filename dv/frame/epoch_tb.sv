module tb_epoch
  import cbm_pkg::*;
();

  localparam int NumChannels = 8;
  localparam int Latency = 4096;
  localparam longint Watchdog = 40000;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock #(
      .CountInReset(1'b0)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker u_check (.cycle_i(cycle));

  logic request = 1'b0;
  frame_event_t request_event = '0;
  toa_snapshot_t request_snapshot = '0;
  logic [JamCountW-1:0] request_jam = '0;
  chan_cfg_t cfg[NumChannels];
  logic record_valid;
  epoch_record_t record;
  logic [NumChannels-1:0] overrun;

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

  typedef struct {
    longint due;
    int channel;
    logic [95:0] timecode;
  } expected_t;
  expected_t expected[$];
  int overruns = 0;
  int overrun_expected = 0;
  longint burst_start;

  // one request; the channel's entry is busy if a record is still owed
  task automatic send(input int channel, input logic [95:0] timecode, input bit dropped);
    request_event = '0;
    request_event.complete = 1'b1;
    request_event.channel = channel_t'(channel);
    request_event.gen = gen_t'(channel);
    request_event.timecode = timecode;
    request_event.crc_ok = 1'b1;
    request_event.moments.m2 = 40'd1000000;
    request_event.moments.m4 = 64'd4100000000;
    request_event.moments.count = 14'd250;
    request_snapshot = '0;
    request_snapshot.window_valid = 1'b1;
    request_snapshot.stamp.increment = IncW'(64'd3 << 48);
    request_snapshot.stamp.time_stamp.sec = 48'(channel);
    request_snapshot.stamp.epoch_count = 32'(cycle);
    request <= 1'b1;
    if (dropped) begin
      overrun_expected++;
    end else begin
      expected.push_back('{cycle + 1 + Latency, channel, timecode});
    end
    @(posedge clk);
    request <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && |overrun) overruns++;
    if (rst_n && record_valid) begin
      expected_t e;
      int index;
      index = -1;
      for (int i = 0; i < expected.size(); i++) begin
        if (expected[i].due == cycle && index < 0) index = i;
      end
      u_check.check(index >= 0, $sformatf("unexpected record for channel %0d", record.channel));
      if (index >= 0) begin
        e = expected[index];
        expected.delete(index);
        u_check.check(int'(record.channel) == e.channel, "record channel");
        u_check.check(record.timecode == e.timecode, "record timecode");
        u_check.check(int'(record.gen) == e.channel, "record gen");
      end
    end
  end

  initial begin
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = '0;
      cfg[c].group_delay = GroupDelayW'(c * 1000);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // every channel completes within sixteen cycles, the worst queue wait
    burst_start = cycle;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      send(c, 96'(c + 100), 1'b0);
      @(posedge clk);
    end
    while (u_epoch.done_q != '1 && cycle < burst_start + Latency) @(posedge clk);
    u_check.check(u_epoch.done_q == '1, "burst served before its records are due");
    $display("burst of %0d requests served in %0d cycles", NumChannels, cycle - burst_start);

    // a second request while pending is dropped and the first record is kept
    @(posedge clk);
    send(3, 96'hDEAD, 1'b1);

    // a request in the cycle its channel's record leaves takes the freed entry
    while (cycle + 1 < expected[0].due - 1) @(posedge clk);
    send(int'(expected[0].channel), 96'hBEEF, 1'b0);

    while (expected.size() != 0 && cycle < Watchdog) @(posedge clk);
    repeat (4) @(posedge clk);
    u_check.check(cycle < Watchdog, "cycle watchdog");
    u_check.check(expected.size() == 0, $sformatf("%0d records missing", expected.size()));
    u_check.check(overruns == overrun_expected, $sformatf(
          "overruns %0d expected %0d", overruns, overrun_expected));
    u_check.report("epoch");
  end

endmodule
