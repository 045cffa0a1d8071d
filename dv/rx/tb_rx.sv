`timescale 1ns / 1ps

module tb_rx #(
    parameter int unsigned NumInputs = 1,
    parameter int unsigned NumChannels = 2,
    parameter bit Twin = 1'b0
);

  import cbm_tx_model_pkg::cbm_tx_carrier;
  import cbm_tx_model_pkg::cbm_tx_model;
  import cbm_tx_model_pkg::tx_epoch_t;
  import cbm_adc_model_pkg::cbm_adc_model;
  import cbm_adc_model_pkg::adc_word_t;
  import cbm_refmodel_pkg::cbm_refmodel;
  import cbm_refmodel_pkg::ref_record_t;
  import cbm_rx_pkg::*;

  localparam int unsigned AdcW = 14;
  localparam int unsigned Duts = Twin ? 2 : 1;

  // testbench state
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint sample_count = 0;
  longint bus_sample = -1;
  longint model_start = -1;
  longint watchdog_cycles = 64'd50_000_000;
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_case;
  int unsigned seed;
  bit running = 1'b0;
  bit release_request = 1'b0;
  longint release_sample = -1;
  longint local_zero_sample[2] = '{-1, -1};

  always #1.5 clk = ~clk;

  // adc buses, one set per dut
  logic [NumInputs-1:0][AdcW-1:0] adc_data;
  logic [NumInputs-1:0] adc_valid;
  logic [NumInputs-1:0] adc_overrange;

  // bus agents
  logic psel[2];
  logic penable[2];
  logic pwrite[2];
  logic [15:0] paddr[2];
  logic [31:0] pwdata[2];
  logic [3:0] pstrb[2];
  logic [2:0] pprot[2];
  logic [31:0] prdata[2];
  logic pready[2];
  logic pslverr[2];
  logic [127:0] rec_tdata[2];
  logic rec_tvalid[2];
  logic rec_tready[2];
  logic rec_tlast[2];
  logic pps_strobe[2];
  logic [15:0] pps_code[2];
  logic ref10m_strobe[2];
  logic [15:0] ref10m_code[2];
  logic prog_strobe[2];
  logic [15:0] prog_code[2];
  logic time_valid[2];
  logic irq[2];

  for (genvar d = 0; d < 2; d++) begin : g_agent
    cbm_apb_master u_apb (
        .clk_i(clk),
        .rst_ni(rst_n),
        .psel_o(psel[d]),
        .penable_o(penable[d]),
        .pwrite_o(pwrite[d]),
        .paddr_o(paddr[d]),
        .pwdata_o(pwdata[d]),
        .pstrb_o(pstrb[d]),
        .pprot_o(pprot[d]),
        .prdata_i(prdata[d]),
        .pready_i(pready[d]),
        .pslverr_i(pslverr[d])
    );

    cbm_axis_sink #(
        .DataW(128),
        .MaxBeats(cbm_pkg::RecordBeats),
        .Seed(17 + d)
    ) u_sink (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tdata_i(rec_tdata[d]),
        .tvalid_i(rec_tvalid[d]),
        .tlast_i(rec_tlast[d]),
        .tready_o(rec_tready[d])
    );

    if (d < Duts) begin : g_dut
      cbm_top #(
          .NumInputs  (NumInputs),
          .NumChannels(NumChannels)
      ) u_dut (
          .clk_i(clk),
          .rst_ni(rst_n),
          .adc_data_i(adc_data),
          .adc_valid_i(adc_valid),
          .adc_overrange_i(adc_overrange),
          .psel_i(psel[d]),
          .penable_i(penable[d]),
          .pwrite_i(pwrite[d]),
          .paddr_i(paddr[d]),
          .pwdata_i(pwdata[d]),
          .pstrb_i(pstrb[d]),
          .pprot_i(pprot[d]),
          .prdata_o(prdata[d]),
          .pready_o(pready[d]),
          .pslverr_o(pslverr[d]),
          .rec_tdata_o(rec_tdata[d]),
          .rec_tvalid_o(rec_tvalid[d]),
          .rec_tready_i(rec_tready[d]),
          .rec_tlast_o(rec_tlast[d]),
          .pps_strobe_o(pps_strobe[d]),
          .pps_code_o(pps_code[d]),
          .ref10m_strobe_o(ref10m_strobe[d]),
          .ref10m_code_o(ref10m_code[d]),
          .prog_strobe_o(prog_strobe[d]),
          .prog_code_o(prog_code[d]),
          .time_valid_o(time_valid[d]),
          .irq_o(irq[d])
      );
    end else begin : g_absent
      assign prdata[d] = '0;
      assign pready[d] = 1'b1;
      assign pslverr[d] = 1'b0;
      assign rec_tdata[d] = '0;
      assign rec_tvalid[d] = 1'b0;
      assign rec_tlast[d] = 1'b0;
    end
  end

  // models
  cbm_tx_model tx[NumInputs];
  cbm_adc_model adc[NumInputs];
  cbm_refmodel model;
  rx_scenario scenario;
  rx_symbol_edit symbol_edits[$];

  // the second dut's record epochs follow these carriers where set
  cbm_tx_carrier twin_carrier_of[NumChannels];

  // results, keyed by channel and epoch
  rx_record_t rtl_records[2][NumChannels][longint];
  ref_record_t model_records[NumChannels][longint];

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endtask

  // signal path, one sample per cycle
  always @(posedge clk) begin
    if (running) begin
      int value[];
      value = new[NumInputs];
      for (int i = 0; i < NumInputs; i++) begin
        adc_word_t word;
        word = adc[i].convert(sample_count, tx[i].sample(sample_count) + edited(i, sample_count) +
                                           echoed(i, sample_count));
        adc_data[i] <= word.data;
        adc_valid[i] <= word.valid;
        adc_overrange[i] <= word.overrange;
        value[i] = cbm_adc_model::received(word);
      end
      if (model_start >= 0 && sample_count >= model_start) begin
        ref_record_t record;
        model.step(value);
        while (model.pop(record)) store_model(record);
      end
      if (release_request && !rst_n) begin
        rst_n <= 1'b1;
        release_sample = sample_count;
      end
      bus_sample <= sample_count;
      sample_count++;
      if (sample_count > watchdog_cycles) begin
        $fatal(1, "watchdog: %0d cycles without finishing the case", watchdog_cycles);
      end
    end
  end

  // record collection from each dut's stream; the first pps strobe marks local time zero.
  // the strobe seen at an edge belongs to the sample on the bus before it, which bus_sample
  // still holds there whatever the order of the blocks at that edge. a record arrives with
  // the handshake of its last beat, stamped here from the bus itself, because the sink may
  // queue the record after this block at the same edge
  longint record_end_sample[2][$];

  for (genvar d = 0; d < 2; d++) begin : g_collect
    always @(posedge clk) begin
      if (rst_n && pps_strobe[d] === 1'b1 && local_zero_sample[d] < 0)
        local_zero_sample[d] = bus_sample;
      if (rst_n && rec_tvalid[d] === 1'b1 && rec_tready[d] === 1'b1 && rec_tlast[d] === 1'b1)
        record_end_sample[d].push_back(bus_sample);
      while (g_agent[d].u_sink.records.size() > 0) begin
        rx_record_t record;
        logic [3*128-1:0] beats;
        beats = g_agent[d].u_sink.records.pop_front();
        record = decode_record(beats[255:0]);
        // beat 2 holds the upper status bits and the record type
        record.timecode[19:7] = beats[268:256];
        if (beats[383:382] !== 2'd0) begin
          failed++;
          $error("dut %0d: record of type %0d from a receive-only block", d, beats[383:382]);
        end
        if (record_end_sample[d].size() == 0) begin
          failed++;
          $error("dut %0d: record queued without a last-beat handshake", d);
          record.arrival_ns = real'(bus_sample) * ClockNs;
        end else begin
          record.arrival_ns = real'(record_end_sample[d].pop_front()) * ClockNs;
        end
        store_rtl(d, record);
      end
    end
  end

  function automatic real edited(int unsigned input_index, longint n);
    real value;
    value = 0.0;
    foreach (symbol_edits[k])
      if (symbol_edits[k].input_index == input_index) value += symbol_edits[k].sample(n);
    return value;
  endfunction

  // further echoes of a carrier beyond the one it carries itself
  typedef struct {
    cbm_tx_carrier carrier;
    int unsigned input_index;
    real gain;
    real delay_ns;
  } rx_extra_echo_t;
  rx_extra_echo_t extra_echoes[$];

  function automatic real echoed(int unsigned input_index, longint n);
    real value;
    value = 0.0;
    foreach (extra_echoes[k])
      if (extra_echoes[k].input_index == input_index && extra_echoes[k].gain != 0.0)
        value += extra_echoes[k].gain * extra_echoes[k].carrier.amplitude *
            extra_echoes[k].carrier.path(real'(n) * ClockNs - extra_echoes[k].delay_ns);
    return value;
  endfunction

  function automatic longint epoch_of(int unsigned dut, int unsigned channel, real arrival_ns);
    cbm_tx_carrier carrier;
    carrier = scenario.carrier_of[channel];
    if (dut == 1 && twin_carrier_of[channel] != null) carrier = twin_carrier_of[channel];
    if (carrier == null) return -64'sd1;
    return carrier.epoch_at_tb_ns(arrival_ns - RecordLeadSymbols * 1.0e9 / carrier.symbol_rate);
  endfunction

  function automatic void store_rtl(int unsigned dut, rx_record_t record);
    longint epoch;
    if (record.channel >= NumChannels) begin
      failed++;
      $error("record from channel %0d, beyond the build", record.channel);
      return;
    end
    epoch = epoch_of(dut, record.channel, record.arrival_ns);
    record.epoch = epoch;
    if (rtl_records[dut][record.channel].exists(epoch)) begin
      failed++;
      $error("dut %0d channel %0d: second record for epoch %0d", dut, record.channel, epoch);
      return;
    end
    rtl_records[dut][record.channel][epoch] = record;
    if (scenario.verbose) print_rtl(dut, record);
  endfunction

  function automatic void store_model(ref_record_t record);
    longint epoch;
    real arrival_ns;
    arrival_ns = real'(sample_count) * ClockNs;
    epoch = epoch_of(0, record.channel, arrival_ns);
    model_records[record.channel][epoch] = record;
    if (scenario.verbose) begin
      tx_epoch_t info;
      info = scenario.carrier_of[record.channel].epoch_info(epoch);
      $display(
          "model ch%0d epoch %0d crc %0d pol %0d slip %0d locks %0d%0d%0d toa_valid %0d err %.3f ns",
          record.channel, epoch, record.crc_ok, record.polarity, record.slip, record.car_lock,
          record.sym_lock, record.frame_lock, record.toa_valid, record.toa_tb_ns - info.tb_ns);
    end
  endfunction

  function automatic void print_rtl(int unsigned dut, rx_record_t record);
    $display(
        "rtl%0d ch%0d epoch %0d crc %0d pol %0d slip %0d locks %0d%0d%0d toa_valid %0d esn0 %0d",
        dut, record.channel, record.epoch, record.crc_ok, record.polarity, record.slip,
        record.car_lock, record.sym_lock, record.frame_lock, record.toa_valid, record.esn0);
  endfunction

  // configuration through the register map
  `include "rx_config.svh"

  // test cases
  `include "rx_cases.svh"
  `include "rx_cases_acq.svh"
  `include "rx_cases_lock.svh"
  `include "rx_cases_eq.svh"
  `include "rx_cases_eq_ctrl.svh"
  `include "rx_cases_onset.svh"

`ifdef ACQ_PROBE
  `include "rx_acq_probe.svh"
`endif

  // reset is asserted after time zero, so that every asynchronous reset sees its edge
  initial begin
    #1 rst_n = 1'b0;
  end

  initial begin
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "frames";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    scenario = new(seed, NumInputs, NumChannels);
    scenario.parse();
    for (int i = 0; i < NumInputs; i++) begin
      tx[i]  = new(64'(seed) * 101 + i);
      adc[i] = new();
    end
    model = new(NumInputs, NumChannels);
    adc_data = '0;
    adc_valid = '0;
    adc_overrange = '0;

    begin
      bit known;
      run_eq_case(test_case, known);
      if (!known) run_eq_ctrl_case(test_case, known);
      if (!known) run_onset_case(test_case, known);
      if (!known) run_case(test_case);
    end
    $display("%0d cycles simulated", sample_count);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("%0d checks failed", failed);
    $finish;
  end

endmodule
