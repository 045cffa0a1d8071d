`timescale 1ns / 1ps

// bus agents and the edge capture against small behavioral peers
module tb_agents;
  import cbm_pkg::*;

  localparam int unsigned NumWords = 16;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #1.5 clk = ~clk;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endtask

  // APB completer with wait states and an error window
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [ApbDataW-1:0] regs_q[NumWords];
  int unsigned wait_left;
  int unsigned completer_random = 7;

  cbm_apb_master u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      wait_left = 0;
      for (int i = 0; i < NumWords; i++) regs_q[i] <= '0;
    end else if (psel && !penable) begin
      completer_random = completer_random * 1103515245 + 12345;
      wait_left = (paddr[7:0] == 8'h40) ? 3 : (completer_random >> 16) % 3;
      pready  <= (wait_left == 0);
      pslverr <= (wait_left == 0) && paddr[15];
      prdata  <= (paddr[15] || pwrite) ? '0 : regs_q[paddr[5:2]];
    end else if (psel && penable && pready) begin
      if (pwrite && !paddr[15]) begin
        for (int b = 0; b < ApbDataW / 8; b++) begin
          if (pstrb[b]) regs_q[paddr[5:2]][b*8+:8] <= pwdata[b*8+:8];
        end
      end
      pready  <= 1'b0;
      pslverr <= 1'b0;
    end else if (psel && penable) begin
      wait_left--;
      pready  <= (wait_left == 0);
      pslverr <= (wait_left == 0) && paddr[15];
      prdata  <= (paddr[15] || pwrite) ? '0 : regs_q[paddr[5:2]];
    end
  end

  // stream source that keeps each beat until taken
  logic [AxisDataW-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic tready;
  int unsigned sent_beats = 0;
  int unsigned source_random = 99;
  logic [AxisDataW-1:0] beat_value;

  cbm_axis_sink #(
      .Seed(5)
  ) u_sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tdata_i(tdata),
      .tvalid_i(tvalid),
      .tlast_i(tlast),
      .tready_o(tready)
  );

  function automatic logic [AxisDataW-1:0] beat_data(int unsigned index);
    return {4{32'(index) * 32'h0101_0101 ^ 32'hA5A5_0000}};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata  <= '0;
      tlast  <= 1'b0;
      sent_beats = 0;
    end else begin
      if (tvalid && tready) sent_beats++;
      source_random = source_random * 1103515245 + 12345;
      if (!tvalid || tready) begin
        tvalid <= ((source_random >> 16) % 4) != 0;
        tdata  <= beat_data(sent_beats);
        tlast  <= (sent_beats % RecordBeats) == RecordBeats - 1;
      end
    end
  end

  // edge generator on an ideal local time
  local_time_t local_time;
  logic pps_strobe;
  logic [CodeW-1:0] pps_code;
  real increment_ns = 3.0;
  real period_ns = 100.0;
  real time_ns = 0.0;
  real next_edge_ns = 0.0;
  bit wrap_fault = 1'b0;

  cbm_pps_capture #(
      .Name("edge")
  ) u_capture (
      .clk_i(clk),
      .rst_ni(rst_n),
      .strobe_i(pps_strobe),
      .code_i(pps_code),
      .time_i(local_time)
  );

  // the strobe and its cycle's time leave on the same edge
  always @(posedge clk or negedge rst_n) begin
    real code;
    if (!rst_n) begin
      time_ns = 0.0;
      next_edge_ns = period_ns;
      pps_strobe <= 1'b0;
      pps_code   <= '0;
      local_time <= '0;
    end else begin
      local_time.sec  <= '0;
      local_time.ns   <= NsW'($rtoi($floor(time_ns)));
      local_time.frac <= NsFracW'(longint'((time_ns - $floor(time_ns)) * 2.0 ** 40)) << 8;
      if (next_edge_ns >= time_ns && next_edge_ns < time_ns + increment_ns) begin
        code = $floor((next_edge_ns - time_ns) * 65536.0 / 3.0);
        pps_strobe <= 1'b1;
        if (code > 65535.0) pps_code <= wrap_fault ? CodeW'($rtoi(code) - 65536) : 16'hFFFF;
        else pps_code <= CodeW'($rtoi(code));
        next_edge_ns += period_ns;
      end else begin
        pps_strobe <= 1'b0;
      end
      time_ns += increment_ns;
    end
  end

  initial begin
    logic [ApbDataW-1:0] data;
    logic err;
    int unsigned start_edges;
    int unsigned saturated;
    int unsigned errors;

    rst_n = 1'b0;
    u_sink.ready_percent = 40;
    u_capture.use_local_time = 1'b0;
    u_capture.period_ns = 100.0;
    u_capture.tolerance_ns = 3.0 / 65536.0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // access in the first cycle after reset
    u_apb.write(16'h0004, 32'h1234_5678);
    u_apb.read(16'h0004, data, err);
    check(data == 32'h1234_5678 && !err, "read back after the first write");

    u_apb.write(16'h0008, 32'hFFFF_FFFF);
    u_apb.write(16'h0008, 32'h0000_0000, 4'b0101);
    u_apb.read(16'h0008, data, err);
    check(data == 32'hFF00_FF00, "byte strobes");

    u_apb.read(16'h0040, data, err);
    check(u_apb.last_wait_cycles == 3, "three wait states counted");

    u_apb.write_err(16'h8000, 32'h1, 4'hF, err);
    check(err, "PSLVERR on a write");
    u_apb.read(16'h8004, data, err);
    check(err, "PSLVERR on a read");

    for (int i = 0; i < 40; i++) begin
      u_apb.write(16'(4 * (i % NumWords)), 32'(i * 7919));
    end
    for (int i = 24; i < 40; i++) begin
      u_apb.read(16'(4 * (i % NumWords)), data, err);
      check(data == 32'(i * 7919) && !err, $sformatf("word %0d", i % NumWords));
    end

    // stream under backpressure
    u_sink.wait_records(50);
    for (int r = 0; r < 50; r++) begin
      check(u_sink.record_beats[r] == RecordBeats, $sformatf("record %0d has three beats", r));
      check(u_sink.records[r] == {beat_data(3 * r + 2), beat_data(3 * r + 1), beat_data(3 * r)},
            $sformatf("record %0d data", r));
    end
    check(u_sink.stall_cycles > 0, "backpressure exercised");

    // edges at nominal on the clock count
    repeat (1000) @(posedge clk);
    check(u_capture.edge_count > 10, "edges captured");
    check(u_capture.saturated_count == 0, "no saturation at nominal");

    // a period just above the increment sweeps every offset, so each pass saturates once
    @(posedge clk);
    increment_ns = 3.0015;
    period_ns = 3.0029;
    next_edge_ns = time_ns + 10.0;
    repeat (3) @(posedge clk);
    u_capture.restart();
    u_capture.use_local_time = 1'b1;
    u_capture.period_ns = 3.0029;
    u_capture.tolerance_ns = 3.0 / 65536.0 + 0.0015;
    start_edges = u_capture.edge_count;
    repeat (8000) @(posedge clk);
    check(u_capture.edge_count - start_edges > 7000, "edges above nominal");
    check(u_capture.saturated_count >= 3, "saturated codes seen");
    check(u_capture.max_spacing_error_ns <= 0.0015 + 3.0 / 65536.0, "saturation error bound");

    // a wrapped code must be caught
    u_capture.report = 1'b0;
    wrap_fault = 1'b1;
    saturated = u_capture.saturated_count;
    errors = u_capture.error_count;
    repeat (6000) @(posedge clk);
    check(u_capture.error_count > errors, "wrapped code caught");
    check(u_capture.saturated_count == saturated, "no saturation while wrapping");
    wrap_fault = 1'b0;
    u_capture.error_count = errors;

    check(u_apb.timeout_count == 0, "no APB time-out");
    check(u_sink.error_count == 0, "no stream protocol fault");
    check(u_capture.error_count == 0, "no edge fault");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_agents failed");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
