module tb_regs_top
  import cbm_pkg::*;
  import cbm_tb_regs_pkg::*;
();

  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned NumInputs = 1;
  localparam int unsigned NumChannels = 2;
  localparam int unsigned FifoRecords = 8;
  localparam int unsigned ResetSyncCycles = 2;
  localparam int unsigned WatchdogCycles = 200_000;

  `include "regmap.svh"

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrCommit = 16'h0008;
  localparam logic [15:0] AddrCfgView = 16'h000C;
  localparam logic [15:0] AddrIntStatus = 16'h0014;
  localparam logic [15:0] AddrIntEnable = 16'h0018;
  localparam logic [15:0] AddrChzCtrl = 16'h0100;
  localparam logic [15:0] AddrChanCtrl = 16'h0400;
  localparam logic [15:0] AddrChanRoute = 16'h0404;
  localparam logic [15:0] AddrChanTune = 16'h0408;
  localparam logic [15:0] AddrNcoLoadNs = 16'h0A40;
  localparam logic [15:0] AddrNcoLoadSecLo = 16'h0A44;
  localparam logic [15:0] AddrNcoLoad = 16'h0A54;
  localparam logic [15:0] AddrNcoIncrementLo = 16'h0A60;
  localparam logic [15:0] AddrNcoIncrementHi = 16'h0A64;
  localparam logic [15:0] AddrNcoJamCount = 16'h0A6C;
  localparam logic [15:0] AddrRecDrop = 16'h0B00;
  localparam logic [15:0] AddrMfCoef = 16'h2000;
  localparam logic [15:0] AddrWinCoef = 16'h4000;
  localparam logic [31:0] IntRecordDrop = 32'h0000_0040;
  localparam logic [31:0] IntCommit = 32'h0000_0080;
  localparam logic [31:0] IntTimeLoad = 32'h0000_0400;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  // the clock stays here, because the stimulus draws from the process random streams, which
  // are numbered in the order of the processes in this module
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  cbm_tb_checker u_check (.cycle_i(cycle));

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [AxisDataW-1:0] rec_tdata;
  logic rec_tvalid;
  logic rec_tready;
  logic rec_tlast;
  logic irq;
  logic [DacW-1:0] dac_data;
  logic tx_on;

  cbm_top_small dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_data_i(14'h2000),
      .adc_valid_i(1'b1),
      .adc_overrange_i(1'b0),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .rec_tdata_o(rec_tdata),
      .rec_tvalid_o(rec_tvalid),
      .rec_tready_i(rec_tready),
      .rec_tlast_o(rec_tlast),
      .pps_strobe_o(),
      .pps_code_o(),
      .ref10m_strobe_o(),
      .ref10m_code_o(),
      .prog_strobe_o(),
      .prog_code_o(),
      .dac_data_o(dac_data),
      .tx_on_o(tx_on),
      .time_valid_o(),
      .irq_o(irq)
  );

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

  cbm_axis_sink #(
      .Seed(5)
  ) u_sink (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tdata_i(rec_tdata),
      .tvalid_i(rec_tvalid),
      .tlast_i(rec_tlast),
      .tready_o(rec_tready)
  );

  // records reach the stream unit's input by force, because a decoded epoch takes far longer
  epoch_record_t inject_record = '0;
  logic inject_valid = 1'b0;

  initial begin
    force dut.u_top.u_record.record_i = inject_record;
    force dut.u_top.u_record.record_valid_i = inject_valid;
  end

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    u_apb.write_err(addr, data, 4'hF, err);
    u_check.check(!err, $sformatf("write 0x%04h gave PSLVERR", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    u_check.check(!err, $sformatf("read 0x%04h gave PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    u_check.check(data === expected, $sformatf(
          "%s: 0x%04h read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input logic [3:0] strb,
                              string what);
    logic [31:0] data;
    logic err;
    if (write) u_apb.write_err(addr, 32'h0001_0001, strb, err);
    else u_apb.read(addr, data, err);
    u_check.check(err === 1'b1, $sformatf(
          "%s: %s 0x%04h completed without PSLVERR", what, write ? "write" : "read", addr));
  endtask

  logic [RecordBeats*AxisDataW-1:0] sent[$];

  // a record is set up at the falling edge before the rising edge that takes it, so that a
  // record injected in the cycle after another's last one never meets the lowering of the
  // valid in the same time step, whose order the simulators take differently
  task automatic inject(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      inject_record = random_record();
      inject_valid  = 1'b1;
      @(posedge clk);
      sent.push_back(pack_record(inject_record));
    end
    inject_valid <= 1'b0;
  endtask

  task automatic compare_records(string what);
    u_check.check(u_sink.records.size() == sent.size(), $sformatf(
          "%s: %0d records received, %0d expected", what, u_sink.records.size(), sent.size()));
    while (u_sink.records.size() > 0 && sent.size() > 0) begin
      logic [RecordBeats*AxisDataW-1:0] got;
      logic [RecordBeats*AxisDataW-1:0] expected;
      got = u_sink.records.pop_front();
      expected = sent.pop_front();
      u_check.check(got === expected, $sformatf("%s: record %h, expected %h", what, got, expected));
      u_check.check(u_sink.record_beats.pop_front() == RecordBeats, $sformatf(
            "%s: record not of three beats", what));
    end
    sent.delete();
    u_sink.flush();
  endtask

  // cases
  reg_entry_t map[$];

  task automatic test_reset_and_access();
    foreach (map[i]) begin
      for (int unsigned k = 0; k < window_count(map[i].window, NumInputs, NumChannels); k++) begin
        logic [15:0] addr;
        logic [31:0] data;
        logic [31:0] pattern;
        logic err;
        addr = window_base(map[i].window, k) + 16'(map[i].offset);
        rd(addr, data);
        if (map[i].has_reset) begin
          u_check.check(data === map[i].reset, $sformatf(
                "reset of %s[%0d] read 0x%08h, expected 0x%08h", map[i].name, k, data, map[i].reset
                ));
        end
        pattern = $urandom();
        case (map[i].access)
          AccessRw, AccessSh: begin
            wr(addr, pattern);
            expect_read(addr, pattern & map[i].mask, {map[i].name, " write"});
            wr(addr, map[i].reset);
          end
          AccessRo: begin
            u_apb.write_err(addr, pattern, 4'hF, err);
            u_check.check(err === 1'b1, $sformatf(
                  "%s: write to a read-only register gave no PSLVERR", map[i].name));
          end
          AccessW1c, AccessWc: wr(addr, 32'hFFFF_FFFF);
          default: wr(addr, 32'h0);
        endcase
      end
    end

    // with the loop idle the increment in force is the nominal 3.0 ns
    expect_read(AddrNcoIncrementLo, 32'h0, "increment low word at nominal");
    expect_read(AddrNcoIncrementHi, 32'h0003_0000, "increment high word at nominal");
  endtask

  task automatic test_errors();
    logic [15:0] unmapped[$];
    logic [31:0] data;

    // defined coefficients before the channelizer is first enabled
    for (int t = 0; t < ProtoTaps; t++) wr(AddrWinCoef + 16'(4 * t), 32'h0);
    unmapped = '{
        16'h0024,
        16'h0110,
        16'h043C,
        16'h04BC,
        16'h0814,
        16'h094C,
        16'h0A14,
        16'h0B04,
        16'h0C38,
        16'h1000,
        16'h2044,
        16'h28C0,
        16'h3800,
        16'h6000,
        16'hC000
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], 4'h0, "unmapped");
      expect_error(1'b1, unmapped[i], 4'hF, "unmapped");
    end
    expect_error(1'b1, AddrWinCoef, 4'b0011, "partial coefficient write");
    expect_error(1'b1, AddrMfCoef, 4'b1000, "partial coefficient write");

    // coefficients can be written only while their unit is stopped
    wr(AddrWinCoef + 16'd20, 32'h0000_1234);
    wr(AddrMfCoef + 16'd8, 32'h0000_0567);
    expect_read(AddrWinCoef + 16'd20, 32'h0000_1234, "window coefficient");
    expect_read(AddrMfCoef + 16'd8, 32'h0000_0567, "matched-filter coefficient");
    wr(AddrChzCtrl, 32'h0000_1003);
    expect_error(1'b1, AddrWinCoef + 16'd20, 4'hF, "window coefficient while running");
    expect_error(1'b0, AddrWinCoef + 16'd20, 4'h0, "window coefficient read while running");
    wr(AddrChzCtrl, 32'h0000_1002);
    wr(AddrChanCtrl, 32'h1);
    expect_error(1'b1, AddrMfCoef + 16'd8, 4'hF, "matched-filter coefficient while running");
    wr(AddrChanCtrl, 32'h0);
    expect_read(AddrWinCoef + 16'd20, 32'h0000_1234, "window coefficient after a refused write");
    expect_read(AddrMfCoef + 16'd8, 32'h0000_0567,
                "matched-filter coefficient after a refused write");
    rd(AddrId, data);
    u_check.check(data == 32'h4342_4D01, "identifier after the error cases");
  endtask

  task automatic test_commit();
    logic [31:0] data;
    int unsigned waited;

    // armed, then a software time load just before a whole second, where the re-seeded
    // epoch tick comes first
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrChanTune, 32'h1357_9BDF);
    wr(AddrCommit, 32'h1);
    wr(AddrCfgView, 32'h1);
    wr(AddrNcoLoadNs, 32'd999_990_000);
    wr(AddrNcoLoadSecLo, 32'd5);
    wr(AddrNcoLoad, 32'h1);
    expect_read(AddrChanTune, 32'h0000_0000, "active tune right after the load");
    expect_read(AddrCommit, 32'h1, "armed across the load");
    waited = 0;
    do begin
      rd(AddrIntStatus, data);
      waited++;
    end while (!(data & IntCommit) && waited < 3000);
    u_check.check((data & IntCommit) != 0,
                  "armed commit did not land at the epoch tick after the load");
    u_check.check((data & IntTimeLoad) != 0,
                  "software time load not reported in the interrupt status");
    expect_read(AddrNcoJamCount, 32'd1, "jam count after one software load");
    expect_read(AddrCommit, 32'h0, "armed flag after the tick");
    expect_read(AddrChanTune, 32'h1357_9BDF, "active tune after the tick");
    wr(AddrCfgView, 32'h0);
    wr(AddrChanTune, 32'h0);
    wr(AddrCommit, 32'h2);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
  endtask

  task automatic test_stream();
    int unsigned drops;
    logic [31:0] data;

    // random backpressure
    u_sink.ready_percent = 35;
    for (int i = 0; i < 12; i++) begin
      // at most seven records outstanding, so none is dropped here
      while (sent.size() - u_sink.records.size() > 4) @(posedge clk);
      inject($urandom_range(1, 3));
      idle($urandom_range(0, 6));
    end
    while (u_sink.records.size() < sent.size()) @(posedge clk);
    idle(4);
    compare_records("backpressure");

    // a full FIFO drops whole records, counts them and interrupts
    wr(AddrIntEnable, IntRecordDrop);
    u_sink.ready_percent = 0;
    idle(2);
    inject(FifoRecords);
    @(negedge clk);
    inject_record = random_record();
    inject_valid  = 1'b1;
    idle(3);
    inject_valid <= 1'b0;
    idle(4);
    expect_read(AddrRecDrop, 32'd3, "drop counter");
    expect_read(AddrIntStatus, IntRecordDrop, "drop interrupt");
    u_check.check(irq === 1'b1, "no interrupt for a dropped record");
    u_sink.ready_percent = 100;
    while (u_sink.records.size() < sent.size()) @(posedge clk);
    idle(4);
    compare_records("full FIFO");
    u_check.check(rec_tvalid === 1'b0, "stream valid after the FIFO drained");
    wr(AddrRecDrop, 32'h0);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrIntEnable, 32'h0);
    idle(2);
    u_check.check(irq === 1'b0, "interrupt after the clear");
    rd(AddrRecDrop, data);
    drops = data;
    u_check.check(drops == 0, "drop counter not cleared");
  endtask

  // the block reset between edges, in the middle of an access and with records queued
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic err;

    wr(AddrChanRoute, 32'h0000_0500);
    wr(AddrIntEnable, 32'hFFFF_FFFF);
    u_sink.ready_percent = 0;
    inject(5);

    // a coefficient read driven on the ports between edges, cut by the reset
    @(negedge clk);
    force dut.psel_i = 1'b1;
    force dut.penable_i = 1'b0;
    force dut.pwrite_i = 1'b0;
    force dut.paddr_i = AddrWinCoef;
    @(negedge clk);
    force dut.penable_i = 1'b1;
    @(posedge clk);
    #0.6;
    u_check.check(pready === 1'b0, "coefficient read done before the reset");
    rst_n = 1'b0;
    #0.2;
    u_check.check(pready === 1'b0 && rec_tvalid === 1'b0 && irq === 1'b0,
                  "outputs not quiet at once in reset");
    u_check.check(tx_on === 1'b0 && dac_data === 14'h2000, "DAC bus not mid-scale in reset");
    sent.delete();
    repeat (3) begin
      @(posedge clk);
      u_check.check(pready === 1'b0 && rec_tvalid === 1'b0, "PREADY or TVALID high in reset");
    end
    release dut.psel_i;
    release dut.penable_i;
    release dut.pwrite_i;
    release dut.paddr_i;
    u_sink.flush();
    u_sink.ready_percent = 100;

    // release at an edge, then start an access and a record in the first cycle after the
    // synchronized release
    rst_n <= 1'b1;
    repeat (ResetSyncCycles) @(posedge clk);
    fork
      u_apb.read(AddrId, data, err);
      inject(1);
      begin
        @(negedge clk);
        u_check.check(dut.u_top.rst_n === 1'b1, "synchronized reset not released when expected");
      end
    join
    u_check.check(err === 1'b0 && data == 32'h4342_4D01, "access in the first cycle after reset");
    idle(3);
    compare_records("first cycle after reset");
    expect_read(AddrChanRoute, 32'h0001_0100, "register back at its reset value");
    expect_read(AddrIntEnable, 32'h0, "interrupt enable back at reset");
  endtask


  // an access whose setup phase falls before the synchronized release completes after it
  task automatic test_access_before_release();
    logic [31:0] data;
    logic err;
    int unsigned early_ready;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    early_ready = 0;
    fork
      u_apb.read(AddrId, data, err);
      begin
        while (dut.u_top.rst_n !== 1'b1) begin
          @(negedge clk);
          if (pready === 1'b1 && dut.u_top.rst_n !== 1'b1) early_ready++;
        end
      end
    join
    u_check.check(early_ready == 0, "PREADY before the synchronized release");
    u_check.check(err === 1'b0 && data == 32'h4342_4D01, "access started before the release");
    u_check.check(u_apb.timeout_count == 0, "access started before the release hung the bus");
  endtask

  // pulse table through the top: open while idle, refused while enabled, kept across it
  task automatic test_transmitter();
    logic [15:0] words[3];
    logic [31:0] values[3];
    logic [31:0] data;
    words = '{16'h3000, 16'h3044, 16'h37FC};
    values = '{32'h0123_4567, 32'h89AB_CDEF, 32'h5A5A_A5A5};
    expect_read(16'h0C30, 32'h4, "TX_STATE idle after reset");
    foreach (words[i]) wr(words[i], values[i]);
    foreach (words[i]) expect_read(words[i], values[i], "pulse table read back");
    expect_error(1'b1, words[1], 4'h1, "partial pulse table write");

    wr(16'h0C00, 32'h1);
    wr(AddrCommit, 32'h2);
    rd(16'h0C30, data);
    u_check.check(data[2] == 1'b0, $sformatf("TX_STATE 0x%0h idle while enabled", data));
    expect_error(1'b1, words[1], 4'hF, "pulse table write while enabled");
    expect_error(1'b0, words[1], 4'h0, "pulse table read while enabled");
    wr(16'h0010, 32'h0002_0000);
    u_check.check(tx_on === 1'b0 && dac_data === 14'h2000, "DAC bus idle with no frame latched");

    wr(16'h0C00, 32'h0);
    wr(AddrCommit, 32'h2);
    expect_read(16'h0C30, 32'h4, "TX_STATE idle after the disable");
    foreach (words[i]) expect_read(words[i], values[i], "pulse table kept across the refusals");
    expect_read(AddrIntStatus & 16'hFFFF, 32'h0000_0000 | (32'h1 << 7), "only the commit flagged");
    wr(AddrIntStatus, 32'hFFFF_FFFF);
  endtask

  `include "regs_eq_cases.svh"
  `include "regs_table_reset_cases.svh"

  int unsigned stage = 0;

  initial begin
    wait (stage == 1);
    test_reset_and_access();
    $display("%0d: test_reset_and_access done", cycle);
    stage = 2;
  end

  initial begin
    wait (stage == 2);
    test_errors();
    $display("%0d: test_errors done", cycle);
    stage = 3;
  end

  initial begin
    wait (stage == 3);
    test_commit();
    $display("%0d: test_commit done", cycle);
    test_transmitter();
    $display("%0d: test_transmitter done", cycle);
    stage = 4;
  end

  initial begin
    wait (stage == 4);
    test_stream();
    $display("%0d: test_stream done", cycle);
    stage = 5;
  end

  initial begin
    wait (stage == 5);
    test_reset_mid_traffic();
    $display("%0d: test_reset_mid_traffic done", cycle);
    test_access_before_release();
    $display("%0d: test_access_before_release done", cycle);
    stage = 6;
  end

  initial begin
    wait (stage == 6);
    test_equalizer();
    $display("%0d: test_equalizer done", cycle);
    stage = 7;
  end

  initial begin
    rst_n = 1'b0;
    load_register_map(map);
    repeat (3) @(posedge clk);
    u_check.check(pready === 1'b0 && rec_tvalid === 1'b0, "PREADY or TVALID high in reset");
    rst_n <= 1'b1;
    repeat (ResetSyncCycles + 1) @(posedge clk);
    if ($test$plusargs("table_reset")) begin
      test_table_reset();
      $display("%0d: test_table_reset done", cycle);
    end else begin
      stage = 1;
      wait (stage == 7);
    end
    idle(5);
    u_check.check(u_apb.timeout_count == 0, "APB time-out");
    u_check.check(u_sink.error_count == 0, "stream protocol fault");
    $display("register map: %0d registers from the header", map.size());
    $display("%0d cycles simulated", cycle);
    u_check.report("top-level register");
  end

endmodule
