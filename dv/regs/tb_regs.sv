module tb_regs
  import cbm_pkg::*;
  import cbm_tb_regs_pkg::*;
();

  timeunit 1ns; timeprecision 10ps;

`ifdef LARGE
  localparam int unsigned NumInputs = 2;
  localparam int unsigned NumChannels = 8;
`else
  localparam int unsigned NumInputs = 1;
  localparam int unsigned NumChannels = 2;
`endif
  localparam int unsigned FifoRecords = 8;
  localparam int unsigned WatchdogCycles = 400_000;

  `include "regmap.svh"

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;

  // the clock stays here, because the stimulus draws from the process random streams, which
  // are numbered in the order of the processes in this module
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  cbm_tb_checker u_check (.cycle_i(cycle));

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // configuration and pulses
  chz_cfg_t chz_cfg[NumInputs];
  chan_cfg_t chan_cfg[NumChannels];
  sel_cfg_t sel_cfg;
  dpll_cfg_t dpll_cfg;
  nco_cfg_t nco_cfg;
  tx_cfg_t tx_cfg;
  logic tx_reset;
  ram_req_t tx_ram_req;
  ram_rsp_t tx_ram_rsp;
  logic [2:0] tx_state = 3'b100;
  logic tx_saturation = 1'b0;
  logic epoch_tick = 1'b0;
  logic [NumInputs-1:0] chz_reset;
  logic [NumChannels-1:0] chan_reset;
  logic [NumChannels-1:0] chan_retune;
  logic dpll_reset;
  logic time_load;
  local_time_t time_load_value;
  logic integ_preload;
  logic [LoopIntegW-1:0] integ_preload_value;

  // coefficient RAM ports
  ram_req_t chz_ram_req[NumInputs];
  ram_rsp_t chz_ram_rsp[NumInputs];
  ram_req_t mf_ram_req;
  ram_rsp_t mf_ram_rsp;
  ram_req_t eq_est_req;
  ram_rsp_t eq_est_rsp;
  ram_req_t eq_table_req;
  ram_rsp_t eq_table_rsp;

  // equalizer control and state
  logic [NumChannels-1:0] eq_clear;
  eq_state_t eq_state[NumChannels];
  logic [EqSettleW-1:0] eq_settle_count[NumChannels];
  logic [NumChannels-1:0] eq_path = '0;

  // events and status
  chz_events_t chz_events[NumInputs];
  chan_events_t chan_events[NumChannels];
  demod_events_t demod_events[NumChannels];
  time_events_t time_events = '0;
  loop_state_e loop_state = LoopIdle;
  logic ref_valid = 1'b0;
  channel_t ref_channel = '0;
  logic time_valid = 1'b0;
  logic [NumChannels-1:0] car_lock = '0;
  logic [NumChannels-1:0] sym_lock = '0;
  logic [NumChannels-1:0] frame_lock = '0;
  local_time_t local_time;
  frame_t frame = '0;
  logic [FreqW-1:0] freq_word = '0;
  logic [LoopIntegW-1:0] integ = '0;
  logic [NumChannels-1:0] polarity = '0;
  logic signed [39:0] buildout = '0;
  logic [NumChannels-1:0] eligible = '0;
  logic [1:0] acq_index = '0;
  logic integ_sat = 1'b0;
  logic [IncW-1:0] increment = '0;
  logic [EpochCountW-1:0] epoch_count = '0;
  logic [JamCountW-1:0] jam_count = '0;
  logic time_loaded = 1'b0;
  logic irq;

  // record stream
  epoch_record_t record = '0;
  logic record_valid = 1'b0;
  tx_record_t tx_record = '0;
  logic tx_record_valid = 1'b0;
  logic [AxisDataW-1:0] tdata;
  logic tvalid;
  logic tready = 1'b0;
  logic tlast;
  logic record_drop;

  initial begin
    for (int n = 0; n < NumInputs; n++) chz_events[n] = '0;
    for (int c = 0; c < NumChannels; c++) chan_events[c] = '0;
    for (int c = 0; c < NumChannels; c++) demod_events[c] = '0;
    for (int c = 0; c < NumChannels; c++) eq_state[c] = '0;
    for (int c = 0; c < NumChannels; c++) eq_settle_count[c] = '0;
  end

  cbm_regs #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b000),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .chz_cfg_o(chz_cfg),
      .chan_cfg_o(chan_cfg),
      .sel_cfg_o(sel_cfg),
      .dpll_cfg_o(dpll_cfg),
      .nco_cfg_o(nco_cfg),
      .tx_cfg_o(tx_cfg),
      .epoch_tick_i(epoch_tick),
      .chz_reset_o(chz_reset),
      .chan_reset_o(chan_reset),
      .chan_retune_o(chan_retune),
      .dpll_reset_o(dpll_reset),
      .tx_reset_o(tx_reset),
      .time_load_o(time_load),
      .time_load_value_o(time_load_value),
      .integ_preload_o(integ_preload),
      .integ_preload_value_o(integ_preload_value),
      .chz_ram_req_o(chz_ram_req),
      .chz_ram_rsp_i(chz_ram_rsp),
      .mf_ram_req_o(mf_ram_req),
      .mf_ram_rsp_i(mf_ram_rsp),
      .tx_ram_req_o(tx_ram_req),
      .tx_ram_rsp_i(tx_ram_rsp),
      .eq_est_req_o(eq_est_req),
      .eq_est_rsp_i(eq_est_rsp),
      .eq_table_req_o(eq_table_req),
      .eq_table_rsp_i(eq_table_rsp),
      .eq_clear_o(eq_clear),
      .eq_state_i(eq_state),
      .eq_settle_count_i(eq_settle_count),
      .eq_path_i(eq_path),
      .chz_events_i(chz_events),
      .chan_events_i(chan_events),
      .demod_events_i(demod_events),
      .time_events_i(time_events),
      .record_drop_i(record_drop),
      .loop_state_i(loop_state),
      .ref_valid_i(ref_valid),
      .ref_channel_i(ref_channel),
      .time_valid_i(time_valid),
      .car_lock_i(car_lock),
      .sym_lock_i(sym_lock),
      .frame_lock_i(frame_lock),
      .local_time_i(local_time),
      .frame_i(frame),
      .freq_word_i(freq_word),
      .integ_i(integ),
      .polarity_i(polarity),
      .buildout_i(buildout),
      .eligible_i(eligible),
      .acq_index_i(acq_index),
      .integ_sat_i(integ_sat),
      .increment_i(increment),
      .epoch_count_i(epoch_count),
      .jam_count_i(jam_count),
      .time_loaded_i(time_loaded),
      .tx_state_i(tx_state),
      .tx_saturation_i(tx_saturation),
      .irq_o(irq)
  );

  cbm_record #(
      .Depth(FifoRecords)
  ) u_record (
      .clk_i(clk),
      .rst_ni(rst_n),
      .record_i(record),
      .record_valid_i(record_valid),
      .tx_record_i(tx_record),
      .tx_record_valid_i(tx_record_valid),
      .tdata_o(tdata),
      .tvalid_o(tvalid),
      .tready_i(tready),
      .tlast_o(tlast),
      .drop_o(record_drop)
  );

  // local time moves every cycle, with every part derived from one count
  always_comb begin
    local_time.ns   = NsW'(cycle * 3);
    local_time.sec  = SecW'(cycle) * 48'd5 + 48'h1234_0000_0000;
    local_time.frac = NsFracW'(cycle) * 48'd7 + 48'h0000_8000_0000;
  end

  // ram models
  logic [31:0] chz_mem[NumInputs][512];
  logic [31:0] mf_mem[256];
  bit ram_forbid = 1'b0;
  int unsigned ram_delay = 3;
  int unsigned ram_requests = 0;
  logic [RamAddrW-1:0] last_ram_addr;

  initial begin
    for (int n = 0; n < NumInputs; n++) chz_ram_rsp[n] = '0;
    mf_ram_rsp = '0;
  end

  for (genvar n = 0; n < NumInputs; n++) begin : g_chz_ram
    int unsigned wait_count = 0;
    always @(posedge clk) begin
      chz_ram_rsp[n] <= '0;
      if (chz_ram_req[n].req && !chz_ram_rsp[n].ack) begin
        if (wait_count == ram_delay) begin
          wait_count <= 0;
          ram_requests <= ram_requests + 1;
          last_ram_addr <= chz_ram_req[n].addr;
          chz_ram_rsp[n].ack <= 1'b1;
          chz_ram_rsp[n].err <= ram_forbid;
          if (!ram_forbid && chz_ram_req[n].we) begin
            chz_mem[n][chz_ram_req[n].addr[8:0]] <= chz_ram_req[n].wdata;
          end
          chz_ram_rsp[n].rdata <= ram_forbid ? 32'hDEAD_BEEF : chz_mem[n][chz_ram_req[n].addr[8:0]];
        end else begin
          wait_count <= wait_count + 1;
        end
      end else begin
        wait_count <= 0;
      end
    end
  end

  int unsigned mf_wait = 0;
  always @(posedge clk) begin
    mf_ram_rsp <= '0;
    if (mf_ram_req.req && !mf_ram_rsp.ack) begin
      if (mf_wait == ram_delay) begin
        mf_wait <= 0;
        ram_requests <= ram_requests + 1;
        last_ram_addr <= mf_ram_req.addr;
        mf_ram_rsp.ack <= 1'b1;
        mf_ram_rsp.err <= ram_forbid;
        if (!ram_forbid && mf_ram_req.we) mf_mem[mf_ram_req.addr[7:0]] <= mf_ram_req.wdata;
        mf_ram_rsp.rdata <= ram_forbid ? 32'hDEAD_BEEF : mf_mem[mf_ram_req.addr[7:0]];
      end else begin
        mf_wait <= mf_wait + 1;
      end
    end else begin
      mf_wait <= 0;
    end
  end

  // equalizer estimate and pulse table ports
  logic [31:0] est_mem[MaxChannels*64];
  logic [31:0] table_mem[MaxChannels*512];
  int unsigned est_wait = 0;
  int unsigned table_wait = 0;
  int unsigned est_requests = 0;
  int unsigned table_requests = 0;

  initial begin
    eq_est_rsp = '0;
    eq_table_rsp = '0;
  end

  always @(posedge clk) begin
    eq_est_rsp <= '0;
    if (eq_est_req.req && !eq_est_rsp.ack) begin
      if (est_wait == ram_delay) begin
        est_wait <= 0;
        est_requests <= est_requests + 1;
        last_ram_addr <= eq_est_req.addr;
        eq_est_rsp.ack <= 1'b1;
        eq_est_rsp.err <= ram_forbid;
        if (!ram_forbid && eq_est_req.we) est_mem[eq_est_req.addr[8:0]] <= eq_est_req.wdata;
        eq_est_rsp.rdata <= ram_forbid ? 32'hDEAD_BEEF : est_mem[eq_est_req.addr[8:0]];
      end else begin
        est_wait <= est_wait + 1;
      end
    end else begin
      est_wait <= 0;
    end
  end

  always @(posedge clk) begin
    eq_table_rsp <= '0;
    if (eq_table_req.req && !eq_table_rsp.ack) begin
      if (table_wait == ram_delay) begin
        table_wait <= 0;
        table_requests <= table_requests + 1;
        last_ram_addr <= eq_table_req.addr;
        eq_table_rsp.ack <= 1'b1;
        eq_table_rsp.err <= ram_forbid;
        if (!ram_forbid && eq_table_req.we) table_mem[eq_table_req.addr] <= eq_table_req.wdata;
        eq_table_rsp.rdata <= ram_forbid ? 32'hDEAD_BEEF : table_mem[eq_table_req.addr];
      end else begin
        table_wait <= table_wait + 1;
      end
    end else begin
      table_wait <= 0;
    end
  end

  // pulse table model, which refuses access unless the transmitter is idle
  logic [31:0] tx_mem[512];
  int unsigned pulse_wait = 0;
  int unsigned tx_ram_requests = 0;

  initial tx_ram_rsp = '0;

  always @(posedge clk) begin
    tx_ram_rsp <= '0;
    if (tx_ram_req.req && !tx_ram_rsp.ack) begin
      if (pulse_wait == ram_delay) begin
        pulse_wait <= 0;
        tx_ram_requests <= tx_ram_requests + 1;
        last_ram_addr <= tx_ram_req.addr;
        tx_ram_rsp.ack <= 1'b1;
        tx_ram_rsp.err <= !tx_state[2];
        if (tx_state[2] && tx_ram_req.we) tx_mem[tx_ram_req.addr[8:0]] <= tx_ram_req.wdata;
        tx_ram_rsp.rdata <= tx_state[2] ? tx_mem[tx_ram_req.addr[8:0]] : 32'hDEAD_BEEF;
      end else begin
        pulse_wait <= pulse_wait + 1;
      end
    end else begin
      pulse_wait <= 0;
    end
  end

  // pulse monitors
  int unsigned chz_reset_pulses[NumInputs];
  int unsigned chan_reset_pulses[NumChannels];
  int unsigned chan_retune_pulses[NumChannels];
  int unsigned dpll_reset_pulses = 0;
  int unsigned tx_reset_pulses = 0;
  int unsigned time_load_pulses = 0;
  int unsigned preload_pulses = 0;
  int unsigned retune_cycle = 0;
  int unsigned eq_clear_pulses[NumChannels];
  int unsigned eq_clear_cycle = 0;

  initial begin
    for (int n = 0; n < NumInputs; n++) chz_reset_pulses[n] = 0;
    for (int c = 0; c < NumChannels; c++) begin
      chan_reset_pulses[c]  = 0;
      chan_retune_pulses[c] = 0;
      eq_clear_pulses[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NumInputs; n++) if (chz_reset[n]) chz_reset_pulses[n]++;
      for (int c = 0; c < NumChannels; c++) begin
        if (chan_reset[c]) chan_reset_pulses[c]++;
        if (eq_clear[c]) begin
          eq_clear_pulses[c]++;
          eq_clear_cycle = cycle;
        end
        if (chan_retune[c]) begin
          chan_retune_pulses[c]++;
          retune_cycle = cycle;
        end
      end
      if (dpll_reset) dpll_reset_pulses++;
      if (tx_reset) tx_reset_pulses++;
      if (time_load) time_load_pulses++;
      if (integ_preload) preload_pulses++;
    end
  end

  // apb tasks
  // stimulus is driven at falling edges, so the next rising edge is the setup edge
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (!pready) $fatal(1, "no PREADY for 0x%04h", addr);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    u_check.check(!err, $sformatf("write 0x%04h gave PSLVERR", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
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
    bit err;
    apb(write, addr, 32'hA5A5_5A5A, strb, data, err);
    u_check.check(err, $sformatf(
          "%s: %s 0x%04h completed without PSLVERR", what, write ? "write" : "read", addr));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  localparam logic [15:0] AddrCommit = 16'h0008;
  localparam logic [15:0] AddrCfgView = 16'h000C;
  localparam logic [15:0] AddrSoftReset = 16'h0010;
  localparam logic [15:0] AddrIntStatus = 16'h0014;
  localparam logic [15:0] AddrIntEnable = 16'h0018;
  localparam logic [15:0] AddrNcoTimeNs = 16'h0A20;
  localparam logic [15:0] AddrRecDrop = 16'h0B00;

  function automatic logic [15:0] chan_addr(int unsigned c, logic [7:0] offset);
    return 16'h0400 + 16'(c) * 16'h80 + 16'(offset);
  endfunction

  // tests
  reg_entry_t map[$];

  task automatic test_reset_values();
    foreach (map[i]) begin
      for (int unsigned k = 0; k < window_count(map[i].window, NumInputs, NumChannels); k++) begin
        logic [15:0] addr;
        logic [31:0] data;
        addr = window_base(map[i].window, k) + 16'(map[i].offset);
        rd(addr, data);
        if (map[i].has_reset) begin
          u_check.check(data === map[i].reset, $sformatf(
                "reset of %s[%0d] read 0x%08h, expected 0x%08h", map[i].name, k, data, map[i].reset
                ));
        end
      end
    end
  endtask

  // every register behaves as its access type says
  task automatic test_access_types();
    chan_cfg_t cfg_before;
    nco_cfg_t  nco_before;
    sel_cfg_t  sel_before;
    dpll_cfg_t dpll_before;
    cfg_before  = chan_cfg[0];
    nco_before  = nco_cfg;
    sel_before  = sel_cfg;
    dpll_before = dpll_cfg;
    foreach (map[i]) begin
      for (int unsigned k = 0; k < window_count(map[i].window, NumInputs, NumChannels); k++) begin
        logic [15:0] addr;
        logic [31:0] data;
        logic [31:0] pattern;
        bit err;
        addr = window_base(map[i].window, k) + 16'(map[i].offset);
        pattern = $urandom();
        case (map[i].access)
          AccessRw, AccessSh: begin
            wr(addr, pattern);
            expect_read(addr, pattern & map[i].mask, {map[i].name, " write"});
            wr(addr, ~pattern);
            expect_read(addr, ~pattern & map[i].mask, {map[i].name, " write"});
            wr(addr, map[i].reset);
            expect_read(addr, map[i].reset, {map[i].name, " restore"});
          end
          AccessRo: begin
            apb(1'b1, addr, pattern, 4'hF, data, err);
            u_check.check(err, $sformatf(
                  "%s: write to a read-only register gave no PSLVERR", map[i].name));
            if (map[i].has_reset) expect_read(addr, map[i].reset, {map[i].name, " after write"});
          end
          AccessW1c, AccessWc: begin
            wr(addr, 32'hFFFF_FFFF);
            expect_read(addr, 32'h0, {map[i].name, " after clear"});
          end
          default: begin
            wr(addr, 32'h0);
            expect_read(addr, map[i].reset, {map[i].name, " after zero write"});
          end
        endcase
      end
    end
    u_check.check(chan_cfg[0] == cfg_before,
                  "shadow writes changed the channel configuration without a commit");
    u_check.check(nco_cfg == nco_before,
                  "shadow writes changed the time NCO configuration without a commit");
    u_check.check(sel_cfg == sel_before,
                  "shadow writes changed the selector configuration without a commit");
    u_check.check(dpll_cfg == dpll_before,
                  "shadow writes changed the loop configuration without a commit");
  endtask

  task automatic test_strobes();
    logic [31:0] data;
    bit err;
    wr(chan_addr(0, 8'h08), 32'h1122_3344);
    apb(1'b1, chan_addr(0, 8'h08), 32'hAABB_CCDD, 4'b0101, data, err);
    u_check.check(!err, "partial write gave PSLVERR");
    expect_read(chan_addr(0, 8'h08), 32'h11BB_33DD, "byte strobes");
    apb(1'b1, chan_addr(0, 8'h08), 32'h0, 4'b0000, data, err);
    expect_read(chan_addr(0, 8'h08), 32'h11BB_33DD, "empty strobe");
    wr(chan_addr(0, 8'h08), 32'h0);
  endtask

  task automatic test_errors();
    logic [15:0] unmapped[$];
    logic [31:0] data;
    bit err;
    int unsigned requests;
    unmapped = '{
        16'h0024,
        16'h00FC,
        16'h0110,
        16'h043C,
        16'h04BC,
        16'h0814,
        16'h091C,
        16'h094C,
        16'h096C,
        16'h0A14,
        16'h0A34,
        16'h0A58,
        16'h0B04,
        16'h0C38,
        16'h1000,
        16'h2044,
        16'h207C,
        16'h0468,
        16'h046C,
        16'h0478,
        16'h047C,
        16'h2814,
        16'h2818,
        16'h28C0,
        16'h28FC,
        16'h2400,
        16'h3800,
        16'h6000,
        16'hC000,
        16'hFFFC
    };
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], 4'h0, "unmapped");
      expect_error(1'b1, unmapped[i], 4'hF, "unmapped");
    end

    // partial writes never reach a coefficient RAM
    requests = ram_requests;
    expect_error(1'b1, 16'h2000, 4'b0011, "partial RAM write");
    expect_error(1'b1, 16'h4000, 4'b1110, "partial RAM write");
    expect_error(1'b1, 16'h2804, 4'b0111, "partial estimate write");
    expect_error(1'b1, 16'h8004, 4'b1011, "partial pulse table write");
    expect_error(1'b1, 16'h8000 + 16'(NumChannels - 1) * 16'h800 + 16'h7FC, 4'b0000,
                 "empty pulse table write");
    idle(10);
    u_check.check(ram_requests == requests && est_requests == 0 && table_requests == 0,
                  "a partial RAM write reached the RAM");

    // absent channels and channelizers read zero and ignore writes
    if (NumChannels < MaxChannels) begin
      apb(1'b1, chan_addr(NumChannels, 8'h04), 32'hFFFF_FFFF, 4'hF, data, err);
      u_check.check(!err, "write to an absent channel gave PSLVERR");
      expect_read(chan_addr(NumChannels, 8'h04), 32'h0, "absent channel");
      apb(1'b1, 16'h2000 + 16'(NumChannels) * 16'h80, 32'h1, 4'hF, data, err);
      u_check.check(!err, "write to an absent channel's coefficients gave PSLVERR");
      apb(1'b1, 16'h2800 + 16'(NumChannels) * 16'h100, 32'h1, 4'hF, data, err);
      u_check.check(!err, "write to an absent channel's estimate gave PSLVERR");
      expect_read(16'h2800 + 16'(NumChannels) * 16'h100 + 16'h4, 32'h0,
                  "absent channel's estimate");
      expect_read(16'h2800 + 16'(MaxChannels - 1) * 16'h100 + 16'h10, 32'h0,
                  "last absent channel's estimate state");
      expect_error(1'b0, 16'h2800 + 16'(NumChannels) * 16'h100 + 16'h14, 4'h0,
                   "absent channel's estimate word 5");
      expect_error(1'b1, 16'h2800 + 16'(NumChannels) * 16'h100 + 16'hFC, 4'hF,
                   "absent channel's estimate word 63");
      apb(1'b1, 16'h8000 + 16'(NumChannels) * 16'h800 + 16'h10, 32'h1, 4'hF, data, err);
      u_check.check(!err, "write to an absent channel's pulse table gave PSLVERR");
      expect_read(16'h8000 + 16'(NumChannels) * 16'h800 + 16'h10, 32'h0,
                  "absent channel's pulse table");
      expect_read(16'h8000 + 16'(MaxChannels - 1) * 16'h800 + 16'h7FC, 32'h0,
                  "last absent channel's pulse table");
      idle(10);
      u_check.check(ram_requests == requests && est_requests == 0 && table_requests == 0,
                    "an absent channel's window reached a RAM");
    end
    if (NumInputs < MaxInputs) begin
      expect_read(16'h0180, 32'h0, "absent channelizer");
      apb(1'b1, 16'h4800, 32'h1, 4'hF, data, err);
      u_check.check(!err, "write to an absent channelizer's coefficients gave PSLVERR");
      idle(10);
      u_check.check(ram_requests == requests, "an absent window reached a RAM");
    end
  endtask

  task automatic test_ram();
    logic [31:0] data;
    logic [31:0] expected[$];
    logic [15:0] addresses[$];
    int last_estimate;
    bit err;

    for (int n = 0; n < NumInputs; n++) begin
      for (int t = 0; t < 6; t++) begin
        int unsigned tap;
        tap = (t == 5) ? 511 : $urandom_range(0, 511);
        ram_delay = $urandom_range(0, 6);
        addresses.push_back(16'h4000 + 16'(n) * 16'h800 + 16'(tap) * 4);
        expected.push_back($urandom());
        wr(addresses[$], expected[$]);
        u_check.check(last_ram_addr == RamAddrW'(tap), $sformatf(
              "window RAM %0d tap %0d went to 0x%0h", n, tap, last_ram_addr));
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      for (int t = 0; t < MfUnique; t += 8) begin
        ram_delay = $urandom_range(0, 6);
        addresses.push_back(16'h2000 + 16'(c) * 16'h80 + 16'(t) * 4);
        expected.push_back($urandom());
        wr(addresses[$], expected[$]);
        u_check.check(last_ram_addr == RamAddrW'(c * 32 + t), $sformatf(
              "matched filter %0d tap %0d went to 0x%0h", c, t, last_ram_addr));
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      for (int t = 0; t < 3; t++) begin
        int unsigned word;
        word = (t == 0) ? 0 : ((t == 2) ? 4 : $urandom_range(1, 3));
        ram_delay = $urandom_range(0, 6);
        addresses.push_back(16'h2800 + 16'(c) * 16'h100 + 16'(word) * 4);
        expected.push_back($urandom());
        wr(addresses[$], expected[$]);
        u_check.check(last_ram_addr == RamAddrW'(c * 64 + word), $sformatf(
              "estimate %0d word %0d went to 0x%0h", c, word, last_ram_addr));
      end
    end
    last_estimate = addresses.size() - 1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int t = 0; t < 3; t++) begin
        int unsigned word;
        word = (t == 0) ? 0 : ((t == 2) ? 511 : $urandom_range(1, 510));
        ram_delay = $urandom_range(0, 6);
        addresses.push_back(16'h8000 + 16'(c) * 16'h800 + 16'(word) * 4);
        expected.push_back($urandom());
        wr(addresses[$], expected[$]);
        u_check.check(last_ram_addr == RamAddrW'(c * 512 + word), $sformatf(
              "pulse table %0d word %0d went to 0x%0h", c, word, last_ram_addr));
      end
    end
    foreach (addresses[i]) expect_read(addresses[i], expected[i], "coefficient read back");

    // a forbidden access ends in PSLVERR and changes nothing
    ram_forbid = 1'b1;
    apb(1'b1, addresses[0], 32'h0BAD_0BAD, 4'hF, data, err);
    u_check.check(err, "forbidden RAM write gave no PSLVERR");
    apb(1'b0, addresses[0], '0, 4'h0, data, err);
    u_check.check(err, "forbidden RAM read gave no PSLVERR");
    apb(1'b1, addresses[$], 32'h0BAD_0BAD, 4'hF, data, err);
    u_check.check(err, "forbidden pulse table write gave no PSLVERR");
    apb(1'b0, addresses[$], '0, 4'h0, data, err);
    u_check.check(err, "forbidden pulse table read gave no PSLVERR");
    apb(1'b1, addresses[last_estimate], 32'h0BAD_0BAD, 4'hF, data, err);
    u_check.check(err, "forbidden estimate write gave no PSLVERR");
    ram_forbid = 1'b0;
    expect_read(addresses[0], expected[0], "RAM after a forbidden write");
    expect_read(addresses[$], expected[$], "pulse table after a forbidden write");
    expect_read(addresses[last_estimate], expected[last_estimate], "estimate after a forbidden write");
    ram_delay = 3;
  endtask

  // equalizer control, search, status, clear and flags
  task automatic test_equalizer();
    logic [31:0] control;
    logic [31:0] search;
    logic [31:0] expected_status;
    int unsigned requests;
    int unsigned retunes;
    int unsigned last;
    chan_cfg_t cfg_before;
    last = NumChannels - 1;
    cfg_before = chan_cfg[last];

    // the reset configuration reaches every channel
    for (int c = 0; c < NumChannels; c++) begin
      u_check.check(!chan_cfg[c].eq_enable && !chan_cfg[c].eq_adapt &&
                    chan_cfg[c].eq_step_gain == 4'd12 && chan_cfg[c].eq_step_delay == 4'd13 &&
                    chan_cfg[c].eq_step_ref == 4'd7 && chan_cfg[c].eq_threshold == 16'd3120 &&
                    chan_cfg[c].eq_floor == 5'd10 && chan_cfg[c].eq_lost == 8'd16,
                    $sformatf("equalizer configuration of channel %0d at reset", c));
    end

    // shadowed with the channel, committed together with the settle threshold
    control = 32'h000A_5C03;
    search = 32'h3717_1234;
    wr(chan_addr(last, 8'h60), 32'hFFFF_FFFF);
    expect_read(chan_addr(last, 8'h60), 32'h000F_FF03, "CHAN_EQ_CTRL fields");
    wr(chan_addr(last, 8'h64), 32'hFFFF_FFFF);
    expect_read(chan_addr(last, 8'h64), 32'hFF1F_FFFF, "CHAN_EQ_SEARCH fields");
    wr(chan_addr(last, 8'h60), control);
    wr(chan_addr(last, 8'h64), search);
    wr(16'h082C, 32'hFFFF_1234);
    expect_read(16'h082C, 32'h0000_1234, "SEL_EQ_SETTLE holds 16 bits");
    retunes = chan_retune_pulses[last];
    u_check.check(chan_cfg[last] == cfg_before && sel_cfg.eq_settle == 16'd5000,
                  "equalizer configuration changed before the commit");
    wr(AddrCfgView, 32'h1);
    expect_read(chan_addr(last, 8'h60), 32'h0007_DC00, "CHAN_EQ_CTRL active before the commit");
    expect_read(chan_addr(last, 8'h64), 32'h100A_0C30,
                "CHAN_EQ_SEARCH active before the commit");
    wr(AddrCfgView, 32'h0);
    wr(AddrCommit, 32'h2);
    idle(1);
    u_check.check(chan_cfg[last].eq_enable && chan_cfg[last].eq_adapt &&
                  chan_cfg[last].eq_step_gain == 4'hC && chan_cfg[last].eq_step_delay == 4'h5 &&
                  chan_cfg[last].eq_step_ref == 4'hA, $sformatf(
                  "control committed as on %0d adapt %0d steps %0d %0d %0d",
                  chan_cfg[last].eq_enable, chan_cfg[last].eq_adapt,
                  chan_cfg[last].eq_step_gain, chan_cfg[last].eq_step_delay,
                  chan_cfg[last].eq_step_ref));
    u_check.check(chan_cfg[last].eq_threshold == 16'h1234 && chan_cfg[last].eq_floor == 5'd23 &&
                  chan_cfg[last].eq_lost == 8'h37, $sformatf(
                  "search committed as threshold 0x%04h floor %0d lost %0d",
                  chan_cfg[last].eq_threshold, chan_cfg[last].eq_floor, chan_cfg[last].eq_lost));
    u_check.check(sel_cfg.eq_settle == 16'h1234, "settle threshold not committed");
    wr(AddrCfgView, 32'h1);
    expect_read(chan_addr(last, 8'h60), control, "CHAN_EQ_CTRL active after the commit");
    expect_read(chan_addr(last, 8'h64), search, "CHAN_EQ_SEARCH active after the commit");
    wr(AddrCfgView, 32'h0);
    if (NumChannels > 1) begin
      u_check.check(!chan_cfg[0].eq_enable && chan_cfg[0].eq_threshold == 16'h0C30,
                    "equalizer configuration of channel 0 moved");
    end
    u_check.check(chan_retune_pulses[last] == retunes, "an equalizer commit retuned");

    // steps below 4 and a lost count of 0 are kept as written
    wr(chan_addr(last, 8'h60), 32'h0001_2300);
    wr(chan_addr(last, 8'h64), 32'h0000_0000);
    expect_read(chan_addr(last, 8'h60), 32'h0001_2300, "steps below 4 read back");
    expect_read(chan_addr(last, 8'h64), 32'h0000_0000, "zero search word reads back");
    wr(chan_addr(last, 8'h60), 32'h0007_DC00);
    wr(chan_addr(last, 8'h64), 32'h100A_0C30);
    wr(16'h082C, 32'h0000_1388);
    wr(AddrCommit, 32'h2);
    idle(1);
    u_check.check(chan_cfg[last] == cfg_before && sel_cfg.eq_settle == 16'd5000,
                  "equalizer configuration not restored");

    // live status, echo state included
    for (int pass = 0; pass < 4; pass++) begin
      for (int c = 0; c < NumChannels; c++) begin
        eq_state[c].on = (c + pass) % 2 == 0;
        eq_state[c].adapt = (c + pass) % 3 == 0;
        eq_state[c].settled = pass[0];
        eq_state[c].echo = echo_state_e'(2'(c + pass));
        eq_path[c] = (c + pass) % 4 < 2;
        eq_settle_count[c] = 16'(16'hA001 + c * 16'h111 + pass * 16'h1F1F);
      end
      idle(1);
      for (int c = 0; c < NumChannels; c++) begin
        expected_status = {eq_settle_count[c], 10'h0, 2'(eq_state[c].echo), eq_path[c],
                           eq_state[c].settled, eq_state[c].adapt, eq_state[c].on};
        expect_read(chan_addr(c, 8'h70), expected_status,
                    $sformatf("equalizer status of channel %0d, pass %0d", c, pass));
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      eq_state[c] = '0;
      eq_settle_count[c] = '0;
    end
    eq_path = '0;

    // a clear is one pulse on its own channel, and reads zero
    requests = est_requests;
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned pulses_before[NumChannels];
      for (int k = 0; k < NumChannels; k++) pulses_before[k] = eq_clear_pulses[k];
      wr(chan_addr(c, 8'h74), 32'h0000_0000);
      wr(chan_addr(c, 8'h74), 32'hFFFF_FFFE);
      for (int k = 0; k < NumChannels; k++) begin
        u_check.check(eq_clear_pulses[k] == pulses_before[k],
                      $sformatf("clear of channel %0d without bit 0 pulsed channel %0d", c, k));
      end
      wr(chan_addr(c, 8'h74), 32'h0000_0001);
      idle(2);
      for (int k = 0; k < NumChannels; k++) begin
        u_check.check(eq_clear_pulses[k] == pulses_before[k] + ((k == c) ? 1 : 0), $sformatf(
                      "clear of channel %0d gave %0d pulses on channel %0d",
                      c, eq_clear_pulses[k] - pulses_before[k], k));
      end
      expect_read(chan_addr(c, 8'h74), 32'h0, "equalizer clear reads zero");
    end
    u_check.check(est_requests == requests, "a clear reached the estimate port");

    // gain and delay flags are sticky, W1C each on its own, and raise the channel's error bit
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    for (int c = 0; c < NumChannels; c++) begin
      @(negedge clk);
      demod_events[c].eq_saturation = c % 2 == 0;
      demod_events[c].eq_limit = c % 3 != 1;
      @(negedge clk);
      demod_events[c] = '0;
    end
    idle(2);
    expected_status = '0;
    for (int c = 0; c < NumChannels; c++) begin
      expect_read(chan_addr(c, 8'h38), {28'h0, c % 3 != 1, c % 2 == 0, 2'b00},
                  $sformatf("equalizer flags of channel %0d", c));
      if (c % 2 == 0 || c % 3 != 1) expected_status[24+c] = 1'b1;
    end
    expect_read(AddrIntStatus, expected_status, "equalizer flag interrupts");
    wr(chan_addr(0, 8'h38), 32'h0000_0004);
    expect_read(chan_addr(0, 8'h38), 32'h0000_0008, "EQ_LIMIT kept by the clear of EQ_SAT");
    wr(chan_addr(0, 8'h38), 32'h0000_0003);
    expect_read(chan_addr(0, 8'h38), 32'h0000_0008, "EQ_LIMIT kept by other clears");
    fork
      wr(chan_addr(0, 8'h38), 32'h0000_0008);
      begin
        demod_events[0].eq_limit = 1'b1;
        @(negedge clk);
        demod_events[0] = '0;
      end
    join
    expect_read(chan_addr(0, 8'h38), 32'h0000_0008, "EQ_LIMIT set again in its clear cycle");
    for (int c = 0; c < NumChannels; c++) begin
      wr(chan_addr(c, 8'h38), 32'h0000_000C);
      expect_read(chan_addr(c, 8'h38), 32'h0, $sformatf("equalizer flags of channel %0d cleared", c));
    end

    // each flag raises irq through the enable of its channel's error bit
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrIntEnable, 32'h1 << (24 + last));
    idle(2);
    u_check.check(irq === 1'b0, "irq with no equalizer flag");
    for (int which = 0; which < 2; which++) begin
      @(negedge clk);
      if (which == 0) demod_events[last].eq_saturation = 1'b1;
      else demod_events[last].eq_limit = 1'b1;
      @(negedge clk);
      demod_events[last] = '0;
      idle(2);
      u_check.check(irq === 1'b1, $sformatf("irq not raised by %s", which ? "EQ_LIMIT" : "EQ_SAT"));
      wr(chan_addr(last, 8'h38), 32'h0000_000C);
      wr(AddrIntStatus, 32'hFFFF_FFFF);
      idle(2);
      u_check.check(irq === 1'b0, "irq after the flag and its interrupt bit are cleared");
    end
    wr(AddrIntEnable, 32'h0);
  endtask

  // shadow registers, commit, retune
  task automatic test_commit();
    // commit now applies in the cycle after the write
    wr(chan_addr(0, 8'h04), 32'h0001_0700);
    wr(chan_addr(0, 8'h08), 32'h1234_5678);
    wr(16'h0A08, 32'd500_000);
    wr(16'h0800, 32'h0001_2345);
    wr(16'h0904, 32'h0000_0777);
    wr(16'h0900, 32'h0000_0301);
    u_check.check(chan_cfg[0].bin == 5'd1, "bin changed before the commit");
    u_check.check(
        sel_cfg.outlier_thresh == 32'h000A_0000 && dpll_cfg.kp == 32'h0689_705F && !dpll_cfg.enable,
        "selector or loop configuration changed before the commit");
    fork
      wr(AddrCommit, 32'h2);
      begin
        @(negedge clk);
        u_check.check(chan_cfg[0].bin == 5'd1, "commit now landed at the write's own edge");
        @(negedge clk);
        u_check.check(chan_cfg[0].bin == 5'd7, "commit now did not land in the next cycle");
        u_check.check(chan_cfg[0].tune == 32'h1234_5678, "tune not committed");
        u_check.check(nco_cfg.epoch_period == 30'd500_000, "NCO epoch period not committed");
        u_check.check(sel_cfg.outlier_thresh == 32'h0001_2345, "selector threshold not committed");
        u_check.check(dpll_cfg.kp == 32'h777 && dpll_cfg.enable && dpll_cfg.hold_avg_shift == 4'd3,
                      "loop configuration not committed");
        u_check.check(chan_retune[0] === 1'b1, "no retune pulse with the new configuration");
      end
    join
    idle(2);
    u_check.check(chan_retune_pulses[0] == 1, "retune pulses on channel 0 != 1");
    if (NumChannels > 1) begin
      u_check.check(chan_retune_pulses[1] == 0, "retune on an unchanged channel");
    end

    // gains alone give no retune
    wr(chan_addr(0, 8'h18), 32'h0010_0020);
    wr(AddrCommit, 32'h2);
    idle(3);
    u_check.check(chan_cfg[0].tr_kp == 16'h0020 && chan_cfg[0].tr_ki == 16'h0010,
                  "gains not committed");
    u_check.check(chan_retune_pulses[0] == 1, "retune pulse for a gain change");

    // armed commit waits for the tick
    wr(chan_addr(0, 8'h04), 32'h0001_0900);
    wr(AddrCommit, 32'h1);
    expect_read(AddrCommit, 32'h1, "armed flag");
    idle(20);
    u_check.check(chan_cfg[0].bin == 5'd7, "armed commit landed without a tick");

    // a jam with no tick leaves the commit armed
    @(negedge clk);
    time_events.jam = 1'b1;
    @(negedge clk);
    time_events.jam = 1'b0;
    idle(20);
    u_check.check(chan_cfg[0].bin == 5'd7, "armed commit landed at a jam");
    expect_read(AddrCommit, 32'h1, "armed across a jam");
    wr(AddrIntStatus, 32'hFFFF_FFFF);

    @(negedge clk);
    epoch_tick = 1'b1;
    @(negedge clk);
    epoch_tick = 1'b0;
    @(negedge clk);
    u_check.check(chan_cfg[0].bin == 5'd9, "armed commit did not land at the tick");
    expect_read(AddrCommit, 32'h0, "armed flag after the commit");
    expect_read(AddrIntStatus, 32'h0000_0080, "commit interrupt");
    u_check.check(chan_retune_pulses[0] == 2, "no retune at the tick commit");

    // a shadow write in the commit cycle lands after the copy
    wr(chan_addr(0, 8'h08), 32'hAAAA_0001);
    wr(AddrCommit, 32'h1);
    fork
      wr(chan_addr(0, 8'h08), 32'hBBBB_0002);
      begin
        epoch_tick = 1'b1;
        @(negedge clk);
        epoch_tick = 1'b0;
      end
    join
    idle(2);
    u_check.check(chan_cfg[0].tune == 32'hAAAA_0001, $sformatf(
          "commit-cycle write: active tune 0x%08h, expected the older shadow", chan_cfg[0].tune));
    expect_read(chan_addr(0, 8'h08), 32'hBBBB_0002, "commit-cycle write kept in the shadow");
    wr(AddrCfgView, 32'h1);
    expect_read(chan_addr(0, 8'h08), 32'hAAAA_0001, "active view");
    wr(AddrCfgView, 32'h0);
    wr(AddrCommit, 32'h1);
    @(negedge clk);
    epoch_tick = 1'b1;
    @(negedge clk);
    epoch_tick = 1'b0;
    idle(2);
    u_check.check(chan_cfg[0].tune == 32'hBBBB_0002,
                  "commit-cycle write not applied at the next commit");

    // arming in the tick's cycle waits for the next tick
    wr(chan_addr(0, 8'h08), 32'hCCCC_0003);
    fork
      wr(AddrCommit, 32'h1);
      begin
        epoch_tick = 1'b1;
        @(negedge clk);
        epoch_tick = 1'b0;
      end
    join
    idle(2);
    u_check.check(chan_cfg[0].tune == 32'hBBBB_0002, "commit landed at a tick in the arming cycle");
    expect_read(AddrCommit, 32'h1, "still armed");
    wr(AddrCommit, 32'h2);
    idle(2);
    u_check.check(chan_cfg[0].tune == 32'hCCCC_0003, "commit now did not land");
    expect_read(AddrCommit, 32'h0, "commit now disarms");

    // enable acts at once
    wr(chan_addr(0, 8'h00), 32'h1);
    idle(1);
    u_check.check(chan_cfg[0].enable === 1'b1, "channel enable not immediate");
    wr(chan_addr(0, 8'h00), 32'h0);
    wr(16'h0100, 32'h0000_0A01);
    idle(1);
    u_check.check(chz_cfg[0].enable && !chz_cfg[0].dc_enable && chz_cfg[0].dc_shift == 5'd10,
                  "channelizer control not immediate");
    wr(16'h0100, 32'h0000_1002);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
  endtask

  task automatic test_soft_resets();
    int unsigned before_chz;
    int unsigned before_chan;
    int unsigned before_dpll;
    before_chz  = chz_reset_pulses[0];
    before_chan = chan_reset_pulses[NumChannels-1];
    before_dpll = dpll_reset_pulses;
    wr(AddrSoftReset, 32'h0001_0000 | (32'h1 << (8 + NumChannels - 1)) | 32'h1);
    idle(3);
    u_check.check(chz_reset_pulses[0] == before_chz + 1, "channelizer soft reset is not one pulse");
    u_check.check(chan_reset_pulses[NumChannels-1] == before_chan + 1,
                  "channel soft reset is not one pulse");
    u_check.check(dpll_reset_pulses == before_dpll + 1, "loop soft reset is not one pulse");
    if (NumChannels > 1) begin
      u_check.check(chan_reset_pulses[0] == 0, "soft reset reached another channel");
    end
  endtask

  // transmitter window: commit to the transmitter, state, flags, soft reset and pulse table
  task automatic test_transmitter();
    logic [31:0] data;
    logic [31:0] words[$];
    logic [15:0] addresses[$];
    bit err;
    int unsigned requests_before;

    // shadow copies reach the transmitter only at a commit
    wr(16'h0C00, 32'h1);
    wr(16'h0C04, 32'h89AB_CDEF);
    wr(16'h0C08, 32'h0000_03C8);
    wr(16'h0C0C, 32'h1234_5678);
    wr(16'h0C10, 32'hFEDC_BA98);
    wr(16'h0C14, 32'h0000_00F1);
    wr(16'h0C18, 32'h0000_00FA);
    wr(16'h0C1C, 32'h2468_ACE0);
    wr(16'h0C20, 32'h0000_5A5A);
    wr(16'h0C24, 32'h0003_0777);
    wr(16'h0C28, 32'h000A_BCDE);
    u_check.check(tx_cfg == cbm_regs_map_pkg::TxCfgReset, "transmit configuration moved before the commit");
    wr(AddrCommit, 32'h2);
    idle(2);
    u_check.check(tx_cfg.enable && tx_cfg.period == 42'h3C8_89AB_CDEF &&
                      tx_cfg.recip == 32'h1234_5678 && tx_cfg.offset == 40'hF1_FEDC_BA98 &&
                      tx_cfg.epoch_len == 14'd250 && tx_cfg.tune == 32'h2468_ACE0 &&
                      tx_cfg.gain == 16'h5A5A && tx_cfg.ref_id == 16'h0777 &&
                      tx_cfg.leap == 2'd3 && tx_cfg.status == 20'hABCDE,
                  "transmit configuration after the commit");

    // state follows the transmitter
    for (int v = 0; v < 8; v++) begin
      tx_state = 3'(v);
      expect_read(16'h0C30, 32'(v), "TX_STATE");
    end
    tx_state = 3'b100;
    apb(1'b1, 16'h0C30, 32'h0, 4'hF, data, err);
    u_check.check(err, "TX_STATE write without PSLVERR");

    // saturation is sticky, sets interrupt bit 11 and clears by writing one
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    expect_read(16'h0C34, 32'h0, "TX_FLAGS clear");
    @(negedge clk);
    tx_saturation = 1'b1;
    @(negedge clk);
    tx_saturation = 1'b0;
    expect_read(16'h0C34, 32'h1, "TX_FLAGS after a saturated sample");
    expect_read(AddrIntStatus, 32'h0000_0800, "transmit saturation interrupt");
    wr(16'h0C34, 32'h0);
    expect_read(16'h0C34, 32'h1, "TX_FLAGS kept by a zero write");
    wr(16'h0C34, 32'h1);
    expect_read(16'h0C34, 32'h0, "TX_FLAGS cleared");
    @(negedge clk);
    tx_saturation = 1'b1;
    @(negedge clk);
    tx_saturation = 1'b0;
    expect_read(16'h0C34, 32'h1, "TX_FLAGS set again");
    wr(16'h0C34, 32'h1);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    expect_read(AddrIntStatus, 32'h0, "interrupts clear after the transmitter test");

    // soft reset bit 17 is one pulse to the transmitter alone
    requests_before = tx_reset_pulses;
    wr(AddrSoftReset, 32'h0002_0000);
    idle(3);
    u_check.check(tx_reset_pulses == requests_before + 1, "transmitter soft reset is not one pulse");

    // pulse table words 0 to 511 through the RAM forwarding
    for (int t = 0; t < 6; t++) begin
      int unsigned word;
      // distinct words, so that no later write changes an earlier word's expected value
      do word = (t == 0) ? 0 : ((t == 5) ? 511 : $urandom_range(1, 510));
      while (16'h3000 + 16'(word) * 4 inside {addresses});
      ram_delay = $urandom_range(0, 6);
      addresses.push_back(16'h3000 + 16'(word) * 4);
      words.push_back($urandom());
      wr(addresses[$], words[$]);
      u_check.check(last_ram_addr == RamAddrW'(word), $sformatf(
            "pulse table word %0d went to 0x%0h", word, last_ram_addr));
    end
    foreach (addresses[i]) expect_read(addresses[i], words[i], "pulse table read back");

    // a table that is not idle refuses with PSLVERR and keeps its contents
    for (int v = 0; v < 4; v++) begin
      tx_state = 3'(v);
      apb(1'b1, addresses[0], 32'h0BAD_0BAD, 4'hF, data, err);
      u_check.check(err, $sformatf("pulse table write in state %0d without PSLVERR", v));
      apb(1'b0, addresses[0], '0, 4'h0, data, err);
      u_check.check(err && data == 32'h0, $sformatf("pulse table read in state %0d without PSLVERR", v));
    end
    tx_state = 3'b100;
    expect_read(addresses[0], words[0], "pulse table after refused writes");

    // no write mask, so a partial write is refused before the table
    requests_before = tx_ram_requests;
    expect_error(1'b1, addresses[1], 4'h3, "partial pulse table write");
    u_check.check(tx_ram_requests == requests_before, "partial pulse table write reached the table");
    expect_read(addresses[1], words[1], "pulse table after a partial write");
    ram_delay = 3;

    // disable again for the tests that follow
    wr(16'h0C00, 32'h0);
    wr(AddrCommit, 32'h2);
    idle(2);
    u_check.check(!tx_cfg.enable, "transmitter disabled by the commit");
  endtask

  task automatic pulse_chan_event(int unsigned c, int unsigned which);
    chan_events_t event_bits;
    event_bits = '0;
    event_bits[7-which] = 1'b1;
    chan_events[c] = event_bits;
    @(negedge clk);
    chan_events[c] = '0;
  endtask

  task automatic test_counters();
    logic [15:0] addr;
    for (int c = 0; c < NumChannels; c++) begin
      for (int k = 0; k < 8; k++) begin
        repeat (k + c + 1) pulse_chan_event(c, k);
      end
    end
    @(negedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      for (int k = 0; k < 8; k++) begin
        expect_read(chan_addr(c, 8'h40 + 8'(4 * k)), 32'(k + c + 1), $sformatf(
                    "counter %0d of channel %0d", k, c));
      end
    end

    // a clear in the cycle of an increment reads one
    addr = chan_addr(0, 8'h40);
    fork
      wr(addr, 32'h0);
      pulse_chan_event(0, 0);
    join
    expect_read(addr, 32'h1, "counter cleared during an increment");
    wr(addr, 32'h0);
    expect_read(addr, 32'h0, "counter cleared");

    // saturation
    chan_events[0] = 8'h80;
    repeat (70_000) @(negedge clk);
    chan_events[0] = '0;
    @(negedge clk);
    expect_read(addr, 32'h0000_FFFF, "saturated counter");
    wr(addr, 32'h0);

    // channelizer counters
    chz_events[0] = '{
        sample_invalid: 1'b1,
        overrange: 1'b1,
        saturation: 7'h04,
        overflow: 7'h40
    };
    repeat (5) @(negedge clk);
    chz_events[0] = '0;
    @(negedge clk);
    expect_read(16'h0108, 32'd5, "invalid sample count");
    expect_read(16'h010C, 32'd5, "overrange count");
    expect_read(16'h0104, 32'h0040_0401, "channelizer sticky flags");
    fork
      wr(16'h0104, 32'h0000_0400);
      begin
        chz_events[0] = '{
            sample_invalid: 1'b0,
            overrange: 1'b0,
            saturation: 7'h04,
            overflow: 7'h0
        };
        @(negedge clk);
        chz_events[0] = '0;
      end
    join
    expect_read(16'h0104, 32'h0040_0401, "sticky flag set again in its clear cycle");
    wr(16'h0104, 32'hFFFF_FFFF);
    expect_read(16'h0104, 32'h0, "sticky flags cleared");
    wr(16'h0108, 32'h0);
    wr(16'h010C, 32'h0);
    expect_read(16'h0108, 32'h0, "invalid count cleared");
  endtask

  // mixer and matched filter saturation: sticky per channel, W1C, and the error interrupt
  task automatic test_demod_flags();
    logic [31:0] expected_status;
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    expected_status = '0;
    for (int c = 0; c < NumChannels; c++) begin
      @(negedge clk);
      demod_events[c].mixer_saturation = (c % 2 == 0);
      demod_events[c].mf_saturation = (c % 3 == 0) || (c % 2 == 1);
      @(negedge clk);
      demod_events[c] = '0;
      expected_status[24+c] = 1'b1;
    end
    idle(2);
    for (int c = 0; c < NumChannels; c++) begin
      expect_read(chan_addr(c, 8'h38),
                  {30'h0, (c % 3 == 0) || (c % 2 == 1), c % 2 == 0},
                  $sformatf("saturation flags of channel %0d", c));
    end
    expect_read(AddrIntStatus, expected_status, "saturation interrupt bits");

    // a clear of one bit leaves the other, and an event in the clear cycle keeps its bit
    wr(chan_addr(0, 8'h38), 32'h0000_0001);
    expect_read(chan_addr(0, 8'h38), 32'h0000_0002, "mixer flag cleared alone");
    fork
      wr(chan_addr(0, 8'h38), 32'h0000_0002);
      begin
        demod_events[0].mf_saturation = 1'b1;
        @(negedge clk);
        demod_events[0] = '0;
      end
    join
    expect_read(chan_addr(0, 8'h38), 32'h0000_0002, "flag set again in its clear cycle");
    for (int c = 0; c < NumChannels; c++) begin
      wr(chan_addr(c, 8'h38), 32'hFFFF_FFFF);
      expect_read(chan_addr(c, 8'h38), 32'h0, $sformatf("flags of channel %0d cleared", c));
    end

    // the flag raises irq through the enable of its channel's error bit
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrIntEnable, 32'h1 << (24 + NumChannels - 1));
    idle(2);
    u_check.check(irq === 1'b0, "irq with no saturation");
    @(negedge clk);
    demod_events[NumChannels-1].mf_saturation = 1'b1;
    @(negedge clk);
    demod_events[NumChannels-1] = '0;
    idle(2);
    u_check.check(irq === 1'b1, "irq not raised by a matched filter saturation");
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrIntEnable, 32'h0);
    wr(chan_addr(NumChannels - 1, 8'h38), 32'hFFFF_FFFF);
  endtask

  task automatic test_interrupts();
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    expect_read(AddrIntStatus, 32'h0, "status clear");
    u_check.check(irq === 1'b0, "irq with nothing pending");

    @(negedge clk);
    time_events.ref_lost = 1'b1;
    chan_events[NumChannels-1].lock_loss = 1'b1;
    @(negedge clk);
    time_events.ref_lost = 1'b0;
    chan_events[NumChannels-1] = '0;
    idle(3);
    u_check.check(irq === 1'b0, "irq with the sources disabled");
    expect_read(AddrIntStatus, 32'h2 | (32'h1 << (16 + NumChannels - 1)), "status bits");
    wr(AddrIntEnable, 32'h0000_0002);
    idle(2);
    u_check.check(irq === 1'b1, "irq not raised for an enabled bit");

    // an event in the cycle of its clear keeps the bit
    fork
      wr(AddrIntStatus, 32'h0000_0002);
      begin
        time_events.ref_lost = 1'b1;
        @(negedge clk);
        time_events.ref_lost = 1'b0;
      end
    join
    expect_read(AddrIntStatus, 32'h2 | (32'h1 << (16 + NumChannels - 1)), "W1C meeting an event");
    wr(AddrIntStatus, 32'h0000_0002);
    expect_read(AddrIntStatus, 32'h1 << (16 + NumChannels - 1), "W1C of one bit");
    idle(2);
    u_check.check(irq === 1'b0, "irq not released after the clear");
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    wr(AddrIntEnable, 32'h0);
  endtask

  task automatic test_wide_reads();
    logic [31:0] ns;
    logic [31:0] sec_lo;
    logic [31:0] sec_hi;
    logic [31:0] frac_lo;
    logic [31:0] frac_hi;
    longint unsigned at;
    rd(AddrNcoTimeNs, ns);
    idle(7);
    rd(16'h0A24, sec_lo);
    rd(16'h0A28, sec_hi);
    rd(16'h0A2C, frac_lo);
    rd(16'h0A30, frac_hi);
    at = longint'(ns) / 3;
    u_check.check(
        {sec_hi[15:0], sec_lo} == 48'(at) * 48'd5 + 48'h1234_0000_0000 &&
          {frac_hi[15:0], frac_lo} == 48'(at) * 48'd7 + 48'h0000_8000_0000,
        "local time words are not from one cycle");

    freq_word = 40'h80_1234_5678;
    integ = 64'h0123_4567_89AB_CDEF;
    expect_read(16'h0950, 32'h1234_5678, "frequency low word");
    freq_word = 40'h00_0000_0000;
    expect_read(16'h0954, 32'hFFFF_FF80, "frequency high word latched and sign extended");
    expect_read(16'h0958, 32'h89AB_CDEF, "integrator low word");
    integ = '0;
    expect_read(16'h095C, 32'h0123_4567, "integrator high word latched");
  endtask

  // status words of the selector, loop and time NCO
  task automatic test_status();
    logic [NumChannels-1:0] pattern;
    logic [NumChannels-1:0] inverse;
    // a pattern and its inverse, so every bit is seen at both levels
    pattern = NumChannels'($urandom());
    repeat (2) begin
      inverse = ~pattern;
      polarity = pattern;
      eligible = inverse;
      for (int c = 0; c < NumChannels; c++) begin
        expect_read(chan_addr(c, 8'h34), 32'(pattern[c]) << 3, "polarity in the channel status");
      end
      expect_read(16'h0820, 32'(inverse), "eligible channels");
      pattern = inverse;
    end
    polarity = '0;
    eligible = '0;

    acq_index = 2'd2;
    integ_sat = 1'b1;
    expect_read(16'h0970, 32'h0000_0102, "acquisition step and saturation flag");
    acq_index = 2'd0;
    integ_sat = 1'b0;
    expect_read(16'h0970, 32'h0, "loop status cleared");

    // the high words come from the cycle of the low word's read
    buildout = -40'sd5;
    expect_read(16'h0824, 32'hFFFF_FFFB, "build-out low word");
    buildout = 40'sh12_3456_789A;
    expect_read(16'h0828, 32'hFFFF_FFFF, "build-out high word latched and sign extended");
    expect_read(16'h0824, 32'h3456_789A, "build-out low word");
    buildout = '0;
    expect_read(16'h0828, 32'h0000_0012, "build-out high word latched");

    increment = 52'h3_0000_0001_2345;
    expect_read(16'h0A60, 32'h0001_2345, "increment low word");
    increment = 52'hF_FFFF_0000_0000;
    expect_read(16'h0A64, 32'h0003_0000, "increment high word latched");
    increment = '0;

    epoch_count = 32'hDEAD_0042;
    jam_count = 8'hA7;
    expect_read(16'h0A68, 32'hDEAD_0042, "epoch count");
    expect_read(16'h0A6C, 32'h0000_00A7, "jam count");
    epoch_count = '0;
    jam_count = '0;

    // a time load applied by the NCO sets its interrupt bit, also in the cycle of a clear
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    @(negedge clk);
    time_loaded = 1'b1;
    @(negedge clk);
    time_loaded = 1'b0;
    expect_read(AddrIntStatus, 32'h0000_0400, "time load interrupt");
    fork
      wr(AddrIntStatus, 32'h0000_0400);
      begin
        time_loaded = 1'b1;
        @(negedge clk);
        time_loaded = 1'b0;
      end
    join
    expect_read(AddrIntStatus, 32'h0000_0400, "time load meeting its clear");
    wr(AddrIntStatus, 32'h0000_0400);
    expect_read(AddrIntStatus, 32'h0, "time load interrupt cleared");
  endtask

  task automatic test_loads();
    int unsigned loads;
    int unsigned preloads;
    loads = time_load_pulses;
    preloads = preload_pulses;
    wr(16'h0A40, 32'd123_456_789);
    wr(16'h0A44, 32'h89AB_CDEF);
    wr(16'h0A48, 32'h0000_4567);
    wr(16'h0A4C, 32'h1111_2222);
    wr(16'h0A50, 32'h0000_3333);
    u_check.check(time_load_pulses == loads, "time load without its bit");
    wr(16'h0A54, 32'h1);
    idle(2);
    u_check.check(time_load_pulses == loads + 1, "time load is not one pulse");
    u_check.check(
        time_load_value.sec == 48'h4567_89AB_CDEF && time_load_value.ns == 30'd123_456_789 &&
          time_load_value.frac == 48'h3333_1111_2222,
        "time load value");
    wr(16'h0960, 32'hDDDD_EEEE);
    wr(16'h0964, 32'h8000_0001);
    wr(16'h0968, 32'h1);
    idle(2);
    u_check.check(preload_pulses == preloads + 1, "preload is not one pulse");
    u_check.check(integ_preload_value == 64'h8000_0001_DDDD_EEEE, "preload value");
  endtask

  // record stream
  logic [RecordBeats*AxisDataW-1:0] expected_records[$];
  int unsigned model_level = 0;
  int unsigned expected_drops = 0;
  int unsigned received = 0;
  int unsigned beat = 0;
  logic [RecordBeats*AxisDataW-1:0] gathered;
  bit stream_check = 1'b1;
  bit tx_wait = 1'b0;
  logic [RecordBeats*AxisDataW-1:0] tx_wait_record;
  int unsigned tx_sent = 0;
  int unsigned tx_received = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_level <= 0;
      beat <= 0;
      tx_wait = 1'b0;
    end else if (stream_check) begin
      int unsigned level;
      bit tx_offer;
      logic [RecordBeats*AxisDataW-1:0] tx_bits;
      level = model_level;
      if (record_valid) begin
        if (level < FifoRecords) begin
          expected_records.push_back(pack_record(record));
          level++;
        end else begin
          expected_drops++;
        end
      end

      // a transmit record meeting a receive record enters in the next free cycle
      tx_offer = tx_wait || tx_record_valid;
      tx_bits = tx_wait ? tx_wait_record : pack_tx_record(tx_record);
      if (tx_record_valid) tx_sent++;
      if (tx_offer && !record_valid) begin
        if (level < FifoRecords) begin
          expected_records.push_back(tx_bits);
          level++;
        end else begin
          expected_drops++;
        end
      end
      tx_wait = tx_offer && record_valid;
      tx_wait_record = tx_bits;
      if (tvalid && tready) begin
        gathered[beat*AxisDataW+:AxisDataW] = tdata;
        if (beat < RecordBeats - 1) begin
          if (tlast !== 1'b0) u_check.fail($sformatf("TLAST on beat %0d", beat));
          beat <= beat + 1;
        end else begin
          if (tlast !== 1'b1) u_check.fail("no TLAST on the last beat");
          beat <= 0;
          level--;
          received++;
          if (expected_records.size() == 0) begin
            u_check.fail("record with none expected");
          end else begin
            logic [RecordBeats*AxisDataW-1:0] expected;
            expected = expected_records.pop_front();
            if (expected[RecordBeats*AxisDataW-1-:2] == 2'd1) tx_received++;
            u_check.check(gathered === expected, $sformatf(
                  "record %0d: got %h, expected %h", received, gathered, expected));
          end
        end
      end
      model_level <= level;
    end
  end

  // tready and tdata hold rules checked by the sink as well as by the block's assertions
  logic [AxisDataW-1:0] held_data;
  logic held_last;
  logic held = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      if (held && (!tvalid || tdata !== held_data || tlast !== held_last)) begin
        u_check.fail("stream changed while waiting for TREADY");
      end
      held <= tvalid && !tready;
      held_data <= tdata;
      held_last <= tlast;
    end
  end

  task automatic test_stream_random(int unsigned count, int unsigned ready_percent,
                                    int unsigned gap);
    int unsigned target;
    target = received + expected_drops + expected_records.size() + count;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          record = random_record();
          record_valid = 1'b1;
          @(negedge clk);
          record_valid = 1'b0;
          if (gap > 0) repeat ($urandom_range(0, gap)) @(negedge clk);
        end
      end
      begin
        while (received + expected_drops < target) begin
          tready = ($urandom_range(1, 100) <= ready_percent);
          @(negedge clk);
        end
        tready = 1'b0;
      end
    join
  endtask

  // receive and transmit records mixed, with transmit records often in the cycle of a
  // receive record and at least two cycles apart
  task automatic test_stream_mixed(int unsigned count, int unsigned ready_percent,
                                   int unsigned gap);
    int unsigned tx_before;
    bit producing;
    tx_before = tx_sent;
    producing = 1'b1;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          record = random_record();
          record_valid = 1'b1;
          tx_record = random_tx_record();
          tx_record_valid = ($urandom_range(0, 2) == 0);
          @(negedge clk);
          record_valid = 1'b0;
          tx_record = random_tx_record();
          tx_record_valid = !tx_record_valid && ($urandom_range(0, 1) == 0);
          @(negedge clk);
          tx_record_valid = 1'b0;
          if (gap > 0) repeat ($urandom_range(0, gap)) @(negedge clk);
        end
        producing = 1'b0;
      end
      begin
        while (producing || tx_wait || expected_records.size() > 0) begin
          tready = ($urandom_range(1, 100) <= ready_percent);
          @(negedge clk);
        end
        tready = 1'b0;
      end
    join
    u_check.check(tx_sent > tx_before, "no transmit record sent");
  endtask

  // a transmit record that waits behind a receive record is dropped when the FIFO fills
  task automatic test_stream_tx_full();
    logic [31:0] drops_before;
    int unsigned expected_before;
    rd(AddrRecDrop, drops_before);
    expected_before = expected_drops;
    tready = 1'b0;
    for (int i = 0; i < FifoRecords - 1; i++) begin
      tx_record = random_tx_record();
      tx_record_valid = 1'b1;
      @(negedge clk);
      tx_record_valid = 1'b0;
      @(negedge clk);
    end
    record = random_record();
    record_valid = 1'b1;
    tx_record = random_tx_record();
    tx_record_valid = 1'b1;
    @(negedge clk);
    record_valid = 1'b0;
    tx_record_valid = 1'b0;
    idle(3);
    u_check.check(expected_drops == expected_before + 1, "model disagrees on the transmit drop");
    expect_read(AddrRecDrop, drops_before + 1, "drop counter after a waiting transmit record");
    tready = 1'b1;
    repeat (RecordBeats * FifoRecords + 2) @(negedge clk);
    tready = 1'b0;
    u_check.check(expected_records.size() == 0, "records left after draining");
    wr(AddrRecDrop, 32'h0);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
  endtask

  task automatic test_stream_full();
    logic [31:0] drops_before;
    int unsigned expected_before;
    rd(AddrRecDrop, drops_before);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
    expected_before = expected_drops;
    tready = 1'b0;
    for (int i = 0; i < FifoRecords + 3; i++) begin
      record = random_record();
      record_valid = 1'b1;
      @(negedge clk);
    end
    record_valid = 1'b0;
    idle(3);
    u_check.check(expected_drops == expected_before + 3, "model disagrees on the drop count");
    expect_read(AddrRecDrop, drops_before + 3, "drop counter after a full FIFO");
    expect_read(AddrIntStatus, 32'h0000_0040, "drop interrupt");
    u_check.check(tvalid === 1'b1 && tlast === 1'b0, "full FIFO not offering its first beat");
    tready = 1'b1;
    repeat (RecordBeats * FifoRecords + 2) @(negedge clk);
    tready = 1'b0;
    u_check.check(expected_records.size() == 0, "records left after draining a full FIFO");
    u_check.check(tvalid === 1'b0, "stream still valid after draining");
    wr(AddrRecDrop, 32'h0);
    wr(AddrIntStatus, 32'hFFFF_FFFF);
  endtask

  // reset in mid-traffic
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    bit err;
    int unsigned received_before;

    // registers away from reset, records queued, a RAM access waiting
    wr(chan_addr(0, 8'h04), 32'h0000_1F00);
    wr(AddrIntEnable, 32'hFFFF_FFFF);
    tready = 1'b0;
    for (int i = 0; i < 4; i++) begin
      record = random_record();
      record_valid = 1'b1;
      @(negedge clk);
    end
    record_valid = 1'b0;
    ram_delay = 50;
    fork
      begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = 16'h4000;
        @(negedge clk);
        penable = 1'b1;
      end
    join
    idle(5);
    u_check.check(pready === 1'b0, "RAM access completed too early");

    // reset asserted between edges, held for a few cycles
    #0.5;
    rst_n = 1'b0;
    #0.1;
    u_check.check(pready === 1'b0 && tvalid === 1'b0 && irq === 1'b0,
                  "outputs not quiet at once in reset");
    psel = 1'b0;
    penable = 1'b0;
    tready = 1'b1;
    expected_records.delete();
    received_before = received;
    repeat (4) begin
      @(negedge clk);
      u_check.check(pready === 1'b0 && tvalid === 1'b0, "PREADY or TVALID high in reset");
    end
    ram_delay = 2;

    // release at a rising edge, as the reset synchronizer does, then act in the first cycle
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    fork
      apb(1'b0, 16'h0000, '0, 4'h0, data, err);
      begin
        record = random_record();
        record_valid = 1'b1;
        @(negedge clk);
        record_valid = 1'b0;
      end
    join
    u_check.check(!err && data == 32'h4342_4D01, "first access after reset");
    // pushed at the first edge out of reset, its beats leave at the next three edges
    repeat (2) @(negedge clk);
    u_check.check(received == received_before + 1 && expected_records.size() == 0,
                  "record pushed in the first cycle after reset not delivered three cycles later");
    expect_read(chan_addr(0, 8'h04), 32'h0001_0100, "register back at its reset value");
    expect_read(AddrIntEnable, 32'h0, "interrupt enable back at reset");
    u_check.check(chan_cfg[0].bin == 5'd1, "configuration output not reset");
    tready = 1'b0;
  endtask

  // one process per test keeps each compiled unit small
  int unsigned stage = 0;

  initial begin
    wait (stage == 1);
    test_reset_values();
    stage = 2;
  end

  initial begin
    wait (stage == 2);
    test_access_types();
    stage = 3;
  end

  initial begin
    wait (stage == 3);
    test_strobes();
    stage = 4;
  end

  initial begin
    wait (stage == 4);
    test_errors();
    stage = 5;
  end

  initial begin
    wait (stage == 5);
    test_ram();
    stage = 6;
  end

  initial begin
    wait (stage == 6);
    test_commit();
    stage = 7;
  end

  initial begin
    wait (stage == 7);
    test_soft_resets();
    stage = 8;
  end

  initial begin
    wait (stage == 8);
    test_counters();
    stage = 9;
  end

  initial begin
    wait (stage == 9);
    test_interrupts();
    test_demod_flags();
    test_equalizer();
    stage = 10;
  end

  initial begin
    wait (stage == 10);
    test_wide_reads();
    stage = 11;
  end

  initial begin
    wait (stage == 11);
    test_loads();
    test_status();
    stage = 12;
  end

  initial begin
    wait (stage == 12);
    test_stream_random(40, 100, 0);
    stage = 13;
  end

  initial begin
    wait (stage == 13);
    test_stream_random(60, 30, 3);
    stage = 14;
  end

  initial begin
    wait (stage == 14);
    test_stream_random(30, 70, 40);
    stage = 15;
  end

  initial begin
    wait (stage == 15);
    test_stream_full();
    stage = 16;
  end

  initial begin
    wait (stage == 16);
    test_transmitter();
    test_stream_mixed(50, 60, 2);
    test_stream_mixed(30, 100, 0);
    test_stream_tx_full();
    stage = 17;
  end

  initial begin
    wait (stage == 17);
    test_reset_mid_traffic();
    stage = 18;
  end

  initial begin
    rst_n = 1'b0;
    load_register_map(map);
    for (int n = 0; n < NumInputs; n++) begin
      for (int t = 0; t < 512; t++) chz_mem[n][t] = '0;
    end
    foreach (mf_mem[t]) mf_mem[t] = '0;
    foreach (est_mem[t]) est_mem[t] = '0;
    foreach (table_mem[t]) table_mem[t] = '0;

    repeat (3) @(negedge clk);
    u_check.check(pready === 1'b0 && tvalid === 1'b0, "PREADY or TVALID high in reset");
    rst_n = 1'b1;
    @(negedge clk);

    stage = 1;
    wait (stage == 18);
    idle(5);
    $display("transmit records: %0d sent, %0d received", tx_sent, tx_received);
    u_check.check(tx_received > 0, "no transmit record received");
    $display("register map: %0d registers from the header", map.size());
    u_check.report("register block");
  end

endmodule
