`timescale 1ns / 1ps

module tb_sys;
  import cbm_pkg::*;
  import cbm_tx_format_pkg::*;
  import cbm_tx_model_pkg::*;
  import cbm_adc_model_pkg::*;
  import cbm_sys_tx_pkg::*;
  import cbm_sys_regs_pkg::*;

  localparam int unsigned NumInputs = 1;
  localparam int unsigned NumChannels = 2;
  localparam real NominalNs = 3.0;
  localparam logic [IncW-1:0] NominalInc = IncW'(3) << NsFracW;
  localparam logic [79:0] SubPerSecond = 80'(cbm_pkg::NsPerSecond) << NsFracW;
  localparam int unsigned MaxLoadLatency = 16;
  localparam int unsigned ResetSyncCycles = 2;
  // integrator bits below the frequency word
  localparam int unsigned IntegFreqShift = 24;

  // clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  longint release_cycle = 0;
  string test_case;
  longint unsigned watchdog_cycles = 2_000_000;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // reset as the checkers see it, low from the start and released with rst_n
  logic check_rst_n = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) check_rst_n <= 1'b1;
    else check_rst_n <= 1'b0;
  end

  // A simulator that starts flops at random values can hold the outputs at random until
  // the first edge inside the reset, because the reset reaches most flops through the
  // synchronizer, whose output may already start low. The checkers therefore take the
  // outputs from the second edge on.
  bit outputs_known = 1'b0;

  always @(posedge clk) outputs_known <= 1'b1;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // ports
  logic [NumInputs-1:0][AdcW-1:0] adc_data;
  logic [NumInputs-1:0] adc_valid;
  logic [NumInputs-1:0] adc_overrange;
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
  logic [AxisDataW-1:0] rec_tdata;
  logic rec_tvalid;
  logic rec_tready;
  logic rec_tlast;
  logic pps_strobe;
  logic [CodeW-1:0] pps_code;
  logic ref10m_strobe;
  logic [CodeW-1:0] ref10m_code;
  logic prog_strobe;
  logic [CodeW-1:0] prog_code;
  logic time_valid;
  logic irq;
  logic [DacW-1:0] dac_data;
  logic tx_on;

  cbm_top #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .adc_data_i(adc_data),
      .adc_valid_i(adc_valid),
      .adc_overrange_i(adc_overrange),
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
      .pps_strobe_o(pps_strobe),
      .pps_code_o(pps_code),
      .ref10m_strobe_o(ref10m_strobe),
      .ref10m_code_o(ref10m_code),
      .prog_strobe_o(prog_strobe),
      .prog_code_o(prog_code),
      .dac_data_o(dac_data),
      .tx_on_o(tx_on),
      .time_valid_o(time_valid),
      .irq_o(irq)
  );

  // agents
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
      .Seed(11)
  ) u_sink (
      .clk_i(clk),
      .rst_ni(check_rst_n),
      .tdata_i(rec_tdata),
      .tvalid_i(rec_tvalid & outputs_known),
      .tlast_i(rec_tlast),
      .tready_o(rec_tready)
  );

  // local time as the testbench expects it, in 2^-48 ns below the second
  logic [SecW-1:0] model_sec = '0;
  logic [79:0] model_sub = '0;
  logic [IncW-1:0] model_inc = NominalInc;
  bit model_running = 1'b0;
  local_time_t model_time;

  assign model_time.sec  = model_sec;
  assign model_time.ns   = model_sub[NsFracW+:NsW];
  assign model_time.frac = model_sub[NsFracW-1:0];

  always @(posedge clk) begin
    if (model_running) begin
      if (model_sub + 80'(model_inc) >= SubPerSecond) begin
        model_sub <= model_sub + 80'(model_inc) - SubPerSecond;
        model_sec <= model_sec + 1;
      end else begin
        model_sub <= model_sub + 80'(model_inc);
      end
    end
  end

  // moves the model by a signed number of cycles at the current increment
  task automatic shift_model(input int cycles);
    logic [79:0] step;
    step = 80'(model_inc) * 80'(cycles < 0 ? -cycles : cycles);
    @(negedge clk);
    if (cycles < 0) begin
      if (model_sub < step) begin
        model_sub = model_sub + SubPerSecond - step;
        model_sec = model_sec - 1;
      end else begin
        model_sub = model_sub - step;
      end
    end else begin
      if (model_sub + step >= SubPerSecond) begin
        model_sub = model_sub + step - SubPerSecond;
        model_sec = model_sec + 1;
      end else begin
        model_sub = model_sub + step;
      end
    end
  endtask

  cbm_pps_capture #(
      .Name("pps")
  ) u_pps (
      .clk_i(clk),
      .rst_ni(check_rst_n),
      .strobe_i(pps_strobe & outputs_known),
      .code_i(pps_code),
      .time_i(model_time)
  );

  cbm_pps_capture #(
      .Name("ref10m")
  ) u_ten (
      .clk_i(clk),
      .rst_ni(check_rst_n),
      .strobe_i(ref10m_strobe & outputs_known),
      .code_i(ref10m_code),
      .time_i(model_time)
  );

  cbm_pps_capture #(
      .Name("prog")
  ) u_prog (
      .clk_i(clk),
      .rst_ni(check_rst_n),
      .strobe_i(prog_strobe & outputs_known),
      .code_i(prog_code),
      .time_i(model_time)
  );

  // received signal
  cbm_tx_model tx;
  cbm_sys_carrier carrier[NumChannels];
  cbm_adc_model adc;
  bit signal_on = 1'b0;
  // the transmitter's DAC bus fed back into the ADC, 1.0 for a full-scale code
  real dac_loop_gain = 0.0;

  always @(posedge clk) begin
    adc_word_t word;
    if (signal_on) begin
      real value;
      value = tx.noise_sigma * tx.rng.normal();
      for (int c = 0; c < NumChannels; c++) value += carrier[c].sample(cycle);
      if (dac_loop_gain != 0.0) value += dac_loop_gain * (real'(dac_data) - 8192.0) / 8192.0;
      word = adc.convert(cycle, value);
      adc_data[0] <= word.data;
      adc_valid[0] <= word.valid;
      adc_overrange[0] <= word.overrange;
    end else begin
      adc_data[0] <= AdcW'(1 << (AdcW - 1));
      adc_valid[0] <= 1'b1;
      adc_overrange[0] <= 1'b0;
    end
  end

  // cleared by a case that enables the transmitter
  bit transmitter_off = 1'b1;

  // ports that must hold still in reset
  always @(posedge clk) begin
    if (outputs_known && !check_rst_n) begin
      if (pready !== 1'b0) begin
        failed++;
        $error("PREADY is %b during reset", pready);
      end
      if (irq !== 1'b0 || time_valid !== 1'b0) begin
        failed++;
        $error("irq %b or time_valid %b during reset", irq, time_valid);
      end
      if (tx_on !== 1'b0 || dac_data !== DacW'(1 << (DacW - 1))) begin
        failed++;
        $error("tx_on %b or DAC bus 0x%04h not idle during reset", tx_on, dac_data);
      end
    end else if (outputs_known && $isunknown({irq, time_valid, rec_tvalid, tx_on})) begin
      failed++;
      $error("irq, time_valid, rec_tvalid or tx_on unknown");
    end else if (outputs_known && transmitter_off &&
                 (tx_on !== 1'b0 || dac_data !== DacW'(1 << (DacW - 1)))) begin
      failed++;
      $error("tx_on %b or DAC bus 0x%04h not idle with the transmitter off", tx_on, dac_data);
    end
  end

  // strobe cycles
  longint last_pps_cycle = -1;
  // count of the edge that ended the setup phase of the latest completed write, sampled
  // like the strobes so that both sides of the commit comparison use one numbering
  longint last_write_setup_cycle = -1;
  always @(posedge clk) begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) begin
      last_write_setup_cycle <= cycle;
    end
  end
  longint last_ten_cycle = -1;
  longint last_prog_cycle = -1;

  always @(posedge clk) begin
    if (outputs_known) begin
      if (pps_strobe === 1'b1) last_pps_cycle <= cycle;
      if (ref10m_strobe === 1'b1) last_ten_cycle <= cycle;
      if (prog_strobe === 1'b1) last_prog_cycle <= cycle;
    end
  end

  // TIME_VALID rising
  longint time_valid_rise_cycle = -1;
  logic   time_valid_last = 1'b0;

  always @(posedge clk) begin
    if (outputs_known) begin
      if (time_valid === 1'b1 && time_valid_last !== 1'b1) time_valid_rise_cycle <= cycle;
      time_valid_last <= time_valid;
    end
  end

  `include "sys_helpers.svh"
  `include "sys_receiver.svh"
  `include "sys_loop.svh"
  `include "sys_cases.svh"
  `include "sys_time_cases.svh"
  `include "sys_select_cases.svh"
  `include "sys_select_order_cases.svh"
  `include "sys_tx_cases.svh"
  `include "sys_eq_cases.svh"
  `include "sys_nco_step_cases.svh"
  `include "sys_loop_time_cases.svh"

  initial begin
    // reset asserted before the first edge, so no state is ever unknown at an edge
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "outputs";
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    show_records = $test$plusargs("SHOW_RECORDS");
    tx  = new(64'd7);
    adc = new();
    for (int c = 0; c < NumChannels; c++) begin
      carrier[c] = new();
      carrier[c].amplitude = 0.0;
    end

    begin
      bit known;
      run_sys_eq_case(test_case, known);
      if (!known) run_sys_nco_case(test_case, known);
      if (!known) run_sys_loop_case(test_case, known);
      if (!known) run_case(test_case);
    end

    check(u_apb.timeout_count == 0, "no APB time-out");
    check(u_sink.error_count == 0, "no stream protocol fault");
    check(u_pps.error_count == 0, "no PPS fault");
    check(u_ten.error_count == 0, "no 10 MHz fault");
    check(u_prog.error_count == 0, "no programmable output fault");
    $display("case %s: %0d cycles simulated", test_case, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "case %s failed", test_case);
    $finish;
  end

  // cycle watchdog
  initial begin
    @(posedge clk);
    while (cycle < longint'(watchdog_cycles)) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: case %s still running after %0d cycles", test_case, watchdog_cycles);
  end

endmodule
