`timescale 1ns / 1ps

module tb_twoway;
  import cbm_pkg::*;
  import cbm_tx_format_pkg::epoch_bits;
  import cbm_adc_model_pkg::*;
  import cbm_sys_regs_pkg::*;
  import cbm_tx_ref_pkg::cbm_tx_ref;
  import cbm_tx_ref_pkg::tx_frame_t;
  import cbm_refmodel_pkg::cbm_refmodel;
  import cbm_refmodel_pkg::cbm_refmodel_cfg;
  import cbm_refmodel_pkg::ref_record_t;
  import cbm_cable_pkg::*;

  localparam int unsigned Blocks = 2;
  localparam int unsigned BlockA = 0;
  localparam int unsigned BlockB = 1;
  localparam real NominalNs = 3.0;
  localparam real SymbolRate = 2.5e6;
  localparam real SymbolNs = 400.0;
  localparam int unsigned EpochLen = 250;
  localparam longint unsigned PeriodNs = 100_000;
  localparam longint unsigned EpochsPerSecond = 10_000;
  localparam real RollOff = 0.25;
  localparam real BinHz = 333.333333333e6 / 32.0;
  localparam longint unsigned BaseSec = 64'd1_700_000_000;
  localparam real FracToaScale = 65536.0;
  localparam real Frac48 = 281474976710656.0;

  // pin delays of the specification
  localparam int unsigned TxPinCycles = 108;
  localparam real TxPinNs = TxPinCycles * NominalNs;
  localparam real RxDelayNs = 1489.5;

  // transmitter registers not in the system package
  localparam logic [15:0] RegTxOffsetLo = 16'h0C10;
  localparam logic [15:0] RegTxOffsetHi = 16'h0C14;
  localparam logic [15:0] RegTxTune = 16'h0C1C;
  localparam logic [15:0] RegTxGain = 16'h0C20;
  localparam logic [15:0] RegTxTcStatus = 16'h0C28;
  localparam logic [31:0] TxGainOne = 32'h0000_4000;
  localparam int unsigned ChanEqCtrl = 'h60;
  localparam int unsigned ChanEqStatus = 'h70;
  localparam logic [15:0] RegEqTableBase = 16'h8000;
  localparam int unsigned EqTableWords = 512;
  localparam logic [31:0] EqRun = 32'h0007_DC03;
  // epochs after B's jam within which both equalizers must track the echo and be settled
  localparam int unsigned EqSettleEpochs = 80;
  localparam int unsigned IntJam = 3;

  // carrier bins and reference IDs
  localparam int unsigned TxBin[Blocks] = '{3, 5};
  localparam logic [15:0] RefId[Blocks] = '{16'h0A01, 16'h0B02};

  // epochs of A's loaded time before the start of the second, at which B can first jam
  localparam int unsigned LeadEpochs = 10;

  // clock and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ports of both blocks
  logic [Blocks-1:0][AdcW-1:0] adc_data;
  logic [Blocks-1:0] adc_valid;
  logic [Blocks-1:0] adc_overrange;
  logic [Blocks-1:0] psel;
  logic [Blocks-1:0] penable;
  logic [Blocks-1:0] pwrite;
  logic [Blocks-1:0][ApbAddrW-1:0] paddr;
  logic [Blocks-1:0][ApbDataW-1:0] pwdata;
  logic [Blocks-1:0][ApbDataW/8-1:0] pstrb;
  logic [Blocks-1:0][2:0] pprot;
  logic [Blocks-1:0][ApbDataW-1:0] prdata;
  logic [Blocks-1:0] pready;
  logic [Blocks-1:0] pslverr;
  logic [Blocks-1:0][AxisDataW-1:0] rec_tdata;
  logic [Blocks-1:0] rec_tvalid;
  logic [Blocks-1:0] rec_tready;
  logic [Blocks-1:0] rec_tlast;
  logic [Blocks-1:0][DacW-1:0] dac_data;
  logic [Blocks-1:0] tx_on;
  logic [Blocks-1:0] time_valid;
  logic [Blocks-1:0] irq;

  for (genvar b = 0; b < Blocks; b++) begin : gen_block
    logic pps_strobe;
    logic [CodeW-1:0] pps_code;
    logic ref10m_strobe;
    logic [CodeW-1:0] ref10m_code;
    logic prog_strobe;
    logic [CodeW-1:0] prog_code;

    cbm_top_small u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .adc_data_i(adc_data[b]),
        .adc_valid_i(adc_valid[b]),
        .adc_overrange_i(adc_overrange[b]),
        .psel_i(psel[b]),
        .penable_i(penable[b]),
        .pwrite_i(pwrite[b]),
        .paddr_i(paddr[b]),
        .pwdata_i(pwdata[b]),
        .pstrb_i(pstrb[b]),
        .pprot_i(pprot[b]),
        .prdata_o(prdata[b]),
        .pready_o(pready[b]),
        .pslverr_o(pslverr[b]),
        .rec_tdata_o(rec_tdata[b]),
        .rec_tvalid_o(rec_tvalid[b]),
        .rec_tready_i(rec_tready[b]),
        .rec_tlast_o(rec_tlast[b]),
        .pps_strobe_o(pps_strobe),
        .pps_code_o(pps_code),
        .ref10m_strobe_o(ref10m_strobe),
        .ref10m_code_o(ref10m_code),
        .prog_strobe_o(prog_strobe),
        .prog_code_o(prog_code),
        .dac_data_o(dac_data[b]),
        .tx_on_o(tx_on[b]),
        .time_valid_o(time_valid[b]),
        .irq_o(irq[b])
    );

    cbm_apb_master u_apb (
        .clk_i(clk),
        .rst_ni(rst_n),
        .psel_o(psel[b]),
        .penable_o(penable[b]),
        .pwrite_o(pwrite[b]),
        .paddr_o(paddr[b]),
        .pwdata_o(pwdata[b]),
        .pstrb_o(pstrb[b]),
        .pprot_o(pprot[b]),
        .prdata_i(prdata[b]),
        .pready_i(pready[b]),
        .pslverr_i(pslverr[b])
    );

    cbm_axis_sink #(
        .Seed(17 + b)
    ) u_sink (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tdata_i(rec_tdata[b]),
        .tvalid_i(rec_tvalid[b]),
        .tlast_i(rec_tlast[b]),
        .tready_o(rec_tready[b])
    );
  end

  // register access

  task automatic reg_write(input int unsigned b, input logic [15:0] addr, input logic [31:0] data);
    logic err;
    if (b == BlockA) gen_block[0].u_apb.write_err(addr, data, 4'hF, err);
    else gen_block[1].u_apb.write_err(addr, data, 4'hF, err);
    check(!err, $sformatf("block %0d: write 0x%04h completes without PSLVERR", b, addr));
  endtask

  task automatic reg_read(input int unsigned b, input logic [15:0] addr, output logic [31:0] data);
    logic err;
    if (b == BlockA) gen_block[0].u_apb.read(addr, data, err);
    else gen_block[1].u_apb.read(addr, data, err);
    check(!err, $sformatf("block %0d: read 0x%04h completes without PSLVERR", b, addr));
  endtask

  task automatic commit_now(input int unsigned b);
    reg_write(b, RegCommit, CommitNow);
  endtask

  // run settings
  string test_case;
  int unsigned seed;
  real esn0_db;
  real cable_ns;
  real echo_gain;
  real echo_ns;
  real leak_level;
  real noise_sigma;
  real far_level;
  real ppm;
  int unsigned settle_epochs;
  int unsigned measure_epochs;
  string out_name;
  bit check_freq;
  bit two_way;
  bit equalize;

  // signal path
  cbm_cable cable_rtl[Blocks];
  cbm_cable cable_model[Blocks];
  cbm_adc_model adc;
  cbm_tx_model_pkg::cbm_tx_rng rng;
  cbm_tx_ref tx_model[Blocks];
  cbm_refmodel rx_model[Blocks];
  bit running = 1'b0;
  bit model_on = 1'b0;
  longint feed_start = -1;
  longint unsigned model_overrange = 0;

  // A's local time against the cycle count: L_A(m) = la_ns + (m - la_cycle) x 3 ns, in ns
  // from the base second
  real la_ns = 0.0;
  longint la_cycle = 0;
  bit la_known = 1'b0;

  // B's offset from A, read in one cycle of both blocks, for B's model clock
  real theta_ns[$];
  longint theta_cycle[$];
  real theta_slope = 0.0;

  function automatic real local_a(real m);
    return la_ns + (m - real'(la_cycle)) * NominalNs;
  endfunction

  function automatic real theta_at(real m);
    if (theta_ns.size() == 0) return 0.0;
    return theta_ns[$] + (m - real'(theta_cycle[$])) * theta_slope;
  endfunction

  // B's offset at a past cycle, between the two truth reads around it
  function automatic real theta_between(real m);
    for (int i = 1; i < theta_ns.size(); i++) begin
      if (real'(theta_cycle[i]) >= m) begin
        return theta_ns[i-1] + (theta_ns[i] - theta_ns[i-1]) * (m - real'(theta_cycle[i-1])) /
            real'(theta_cycle[i] - theta_cycle[i-1]);
      end
    end
    return theta_at(m);
  endfunction

  function automatic real local_of(int unsigned b, real m);
    return b == BlockA ? local_a(m) : local_a(m) + theta_at(m);
  endfunction

  function automatic logic [31:0] tune_word(int unsigned b);
    return 32'(TxBin[b]) << 27;
  endfunction

  // the double-precision transmitter's DAC value, unrounded and centered on zero
  function automatic real model_dac(int unsigned b, longint m);
    logic [PhaseW-1:0] phase;
    real tau;
    if (!model_on || !la_known) return 0.0;
    tau = local_of(b, real'(m)) - TxPinNs;
    tx_model[b].retire(tau);
    if (tx_model[b].frames.size() == 0) return 0.0;
    phase = PhaseW'(64'(tune_word(b)) * 64'(m - 8));
    return tx_model[b].sample(tau, 16'h4000, phase);
  endfunction

  // both chains see the same noise, cable and leakage; the DAC codes are on the pins in cycle m
  // and the ADC value is on the far pins, sampled at the end of the same cycle
  always @(negedge clk) begin
    if (!running) begin
      for (int b = 0; b < Blocks; b++) begin
        adc_data[b] = AdcW'(1 << (AdcW - 1));
        adc_valid[b] = 1'b1;
        adc_overrange[b] = 1'b0;
      end
    end else begin
      real rtl_out[Blocks];
      real model_out[Blocks];
      real rtl_far[Blocks];
      real model_far[Blocks];
      real noise[Blocks];

      // the model receivers number their samples from this cycle
      if (feed_start < 0) begin
        feed_start = cycle;
        for (int b = 0; b < Blocks; b++) rx_model[b].set_first_sample(cycle);
      end
      for (int b = 0; b < Blocks; b++) begin
        rtl_out[b] = (real'(dac_data[b]) - 8192.0) / 1024.0;
        model_out[b] = model_dac(b, cycle) / 1024.0;
        noise[b] = noise_sigma * rng.normal();
      end
      if (two_way) begin
        for (int b = 0; b < Blocks; b++) begin
          rtl_far[b] = far_level * cable_rtl[b].step(rtl_out[1-b]);
          model_far[b] = far_level * cable_model[b].step(model_out[1-b]);
        end
      end else begin
        rtl_far[BlockA] = far_level * cable_rtl[BlockA].step(rtl_out[BlockA]);
        model_far[BlockA] = far_level * cable_model[BlockA].step(model_out[BlockA]);
        rtl_far[BlockB] = 0.0;
        model_far[BlockB] = 0.0;
      end

      for (int b = 0; b < Blocks; b++) begin
        adc_word_t word;
        real rtl_in;
        real model_in;
        int value[];
        rtl_in = rtl_far[b] + noise[b];
        model_in = model_far[b] + noise[b];
        if (two_way) begin
          rtl_in += leak_level * rtl_out[b];
          model_in += leak_level * model_out[b];
        end
        word = adc.convert(cycle, rtl_in);
        adc_data[b] = word.data;
        adc_valid[b] = word.valid;
        adc_overrange[b] = word.overrange;
        if (adc.clipped(model_in)) model_overrange++;
        value = new[1];
        value[0] = adc.code(model_in);
        rx_model[b].step(value);
      end
    end
  end

  // stamps, keyed by the global epoch number counted from the base second

  real t1[longint];
  real t2[longint];
  real t3[longint];
  real t4[longint];
  real t2_model_cycle[longint];
  real t4_model[longint];
  real theta_truth[longint];
  logic [TimecodeW-1:0] sent_timecode[Blocks][longint];
  bit rx_settled[Blocks][longint];
  int unsigned bad_records = 0;
  int unsigned crc_failures[Blocks] = '{0, 0};
  int unsigned model_crc_failures[Blocks] = '{0, 0};
  int unsigned timecode_mismatches = 0;
  int unsigned tx_records[Blocks] = '{0, 0};
  longint first_measured = -1;
  bit b_jammed = 1'b0;

  function automatic real toa_ns(logic [SecW-1:0] sec, logic [NsW-1:0] ns, logic [15:0] frac);
    return real'(longint'(sec) - longint'(BaseSec)) * 1.0e9 + real'(ns) + real'(frac) / FracToaScale;
  endfunction

  function automatic longint epoch_of(real t);
    return longint'($floor(t / real'(PeriodNs) + 0.5));
  endfunction

  // the epoch that a timecode names, checked against the stamp that carries it
  function automatic bit timecode_matches(logic [TimecodeW-1:0] timecode, longint key);
    longint unsigned sec;
    longint unsigned n;
    sec = BaseSec + longint'($floor(real'(key) / real'(EpochsPerSecond)));
    n = longint'(key) - longint'(sec - BaseSec) * longint'(EpochsPerSecond);
    return timecode[95:48] == 48'(sec) && timecode[47:38] == 10'(n % 1024);
  endfunction

  function automatic void take_record(int unsigned b, logic [3*AxisDataW-1:0] record);
    logic [AxisDataW-1:0] beat0;
    logic [AxisDataW-1:0] beat1;
    logic [AxisDataW-1:0] beat2;
    logic [TimecodeW-1:0] timecode;
    real t;
    longint key;
    bit bits[];
    beat0 = record[AxisDataW-1:0];
    beat1 = record[2*AxisDataW-1:AxisDataW];
    beat2 = record[3*AxisDataW-1:2*AxisDataW];
    timecode = {beat0[127:80], beat0[79:70], beat0[69:54], beat0[53:52], beat2[12:0], beat0[51:45]};
    t = toa_ns(beat1[93:46], beat1[45:16], beat1[15:0]);
    key = epoch_of(t);

    if (beat2[127:126] == 2'd1) begin
      tx_frame_t frame;
      tx_records[b]++;
      if (!timecode_matches(timecode, key) || timecode[37:22] != RefId[b]) begin
        bad_records++;
        $error("block %0d: transmit record at %.3f ns carries timecode 0x%024h", b, t, timecode);
        return;
      end
      sent_timecode[b][key] = timecode;
      if (b == BlockA) t1[key] = t;
      else t3[key] = t;

      // the model sends the same frame
      frame.record.timecode = timecode;
      frame.record.on_time.sec = beat1[93:46];
      frame.record.on_time.ns = beat1[45:16];
      frame.record.on_time.frac = beat1[15:0];
      frame.record.jam_count = beat1[101:94];
      frame.on_time_ns = t;
      frame.symbol_ns = SymbolNs;
      frame.length = EpochLen;
      epoch_bits(timecode, EpochLen, bits);
      frame.bits = bits;
      tx_model[b].frames.push_back(frame);
    end else if (beat2[127:126] == 2'd0) begin
      int unsigned channel;
      channel = beat0[2:0];
      if (channel != 0) return;
      if (two_way && b == BlockB && !b_jammed) return;
      if (!beat0[7]) begin
        crc_failures[b]++;
        return;
      end
      if (!beat1[126]) return;
      if (!timecode_matches(timecode, key)) begin
        timecode_mismatches++;
        $display("block %0d: ToA %.3f ns of epoch %0d, timecode 0x%024h names another", b, t, key,
                 timecode);
        return;
      end
      if (two_way && b == BlockB) t2[key] = t;
      else t4[key] = t;
      rx_settled[b][key] = beat2[18];
      // decoded timecode against the far end's transmit record
      if (sent_timecode[two_way ? 1 - b : b].exists(key) &&
          sent_timecode[two_way ? 1 - b : b][key] != timecode) begin
        timecode_mismatches++;
        $display("block %0d: timecode 0x%024h decoded, 0x%024h sent in epoch %0d", b, timecode,
                 sent_timecode[two_way ? 1 - b : b][key], key);
      end
    end else begin
      bad_records++;
      $error("block %0d: record type %0d", b, beat2[127:126]);
    end
  endfunction

  always @(posedge clk) begin
    while (gen_block[0].u_sink.records.size() > 0) take_record(0, gen_block[0].u_sink.records.pop_front());
    while (gen_block[1].u_sink.records.size() > 0) take_record(1, gen_block[1].u_sink.records.pop_front());
  end

  // model receivers' stamps, converted from cycles to local time
  always @(posedge clk) begin
    for (int b = 0; b < Blocks; b++) begin
      ref_record_t record;
      while (rx_model[b] != null && rx_model[b].pop(record)) begin
        real t;
        longint key;
        if (record.channel != 0) continue;
        if (two_way && b == BlockB && !b_jammed) continue;
        if (!record.crc_ok) begin
          model_crc_failures[b]++;
          continue;
        end
        if (!record.toa_valid) continue;
        t = local_of(b, record.toa_tb_ns / NominalNs);
        key = epoch_of(t);
        if (!timecode_matches(record.timecode, key)) continue;
        if (two_way && b == BlockB) t2_model_cycle[key] = record.toa_tb_ns / NominalNs;
        else t4_model[key] = t;
      end
    end
  end

  // set-up

  function automatic logic [31:0] gain_word(real gain);
    int shift;
    real mantissa;
    shift = 0;
    while (shift < 63 && gain * (2.0 ** (shift + 1 - 4)) < 16777215.0) shift++;
    mantissa = gain * (2.0 ** (shift - 4));
    check(mantissa <= 16777215.0, $sformatf("loop gain %.3e fits a gain word", gain));
    return (32'(shift) << 24) | (32'(longint'(mantissa)) & 32'h00FF_FFFF);
  endfunction

  task automatic load_window(input int unsigned b);
    logic [17:0] prototype[512];
    $readmemh("dv/chz/cases/prototype.hex", prototype);
    for (int tap = 0; tap < 512; tap++) reg_write(b, win_coef_reg(0, tap), 32'(signed'(prototype[tap])));
    reg_write(b, chz_reg(0, ChzCtrl), 32'h0000_1003);
  endtask

  task automatic configure_channel(input int unsigned b, input int unsigned bin);
    cbm_refmodel_cfg cfg;
    cfg = rx_model[b].channels[0].cfg;
    cfg.recommended(SymbolRate, RollOff);
    cfg.bin = bin;
    cfg.tune = 0;
    cfg.epoch_len = EpochLen;
    cfg.group_delay_ns = 0.0;
    for (int k = 0; k < cbm_refmodel_pkg::MfUnique; k++)
      reg_write(b, mf_coef_reg(0, k), 32'($signed(cfg.mf_words[k])));
    reg_write(b, chan_reg(0, ChanRoute), 32'h0100_0000 | 32'(bin) << 8 | 32'(cfg.fll_enable) << 16);
    reg_write(b, chan_reg(0, ChanTune), 32'h0);
    reg_write(b, chan_reg(0, ChanInterval), 32'(cfg.interval));
    reg_write(b, chan_reg(0, ChanEpochLen), 32'(EpochLen));
    reg_write(b, chan_reg(0, ChanEpochPeriod), 32'(PeriodNs));
    reg_write(b, chan_reg(0, ChanTrGain), {cfg.tr_ki, cfg.tr_kp});
    reg_write(b, chan_reg(0, ChanCrGain), {cfg.cr_ki, cfg.cr_kp});
    reg_write(b, chan_reg(0, ChanCrAid), {cfg.cr_k3, cfg.cr_kf});
    reg_write(b, chan_reg(0, ChanCarLock), {cfg.car_lock_off, cfg.car_lock_on});
    reg_write(b, chan_reg(0, ChanSymLock), {cfg.sym_lock_off, cfg.sym_lock_on});
    reg_write(b, chan_reg(0, ChanSync), {4'd0, 4'(cfg.miss_limit), 8'(cfg.fly_window), cfg.sync_thresh});
    reg_write(b, chan_reg(0, ChanGroupDelay), 32'h0);
    if (equalize) load_eq_table(b, cfg);
    if (equalize && b == BlockA) begin
      reg_write(b, chan_reg(0, ChanEqCtrl), EqRun);
      rx_model[b].channels[0].cfg.eq_enable = 1;
      rx_model[b].channels[0].cfg.eq_adapt = 1;
    end
  endtask

  // recommended pulse table of channel 0, in the model and the block alike
  task automatic load_eq_table(input int unsigned b, input cbm_refmodel_cfg cfg);
    cfg.recommended_eq(SymbolRate, RollOff);
    for (int w = 0; w < EqTableWords; w++)
      reg_write(b, RegEqTableBase + 16'(4 * w), cfg.eq_table[w]);
    rx_model[b].channels[0].load_eq_table();
  endtask

  // both equalizers adapting, tracking the cable's echo and settled, from their status
  task automatic both_settled(output bit settled);
    settled = 1'b1;
    for (int b = 0; b < Blocks; b++) begin
      logic [31:0] status;
      reg_read(b, chan_reg(0, ChanEqStatus), status);
      if (status[2:0] != 3'b111 || status[5:4] < 2'd2) settled = 1'b0;
    end
  endtask

  // B's channel is eligible as reference only once settled, so its equalizer is switched on
  // after B has jammed, and the loop holds over until the channel is settled again
  task automatic equalize_b();
    reg_write(BlockB, chan_reg(0, ChanEqCtrl), EqRun);
    commit_now(BlockB);
    rx_model[BlockB].channels[0].cfg.eq_enable = 1;
    rx_model[BlockB].channels[0].cfg.eq_adapt = 1;
  endtask

  // both receivers must be settled through the measured epochs
  task automatic check_settled(input string when);
    for (int b = 0; b < Blocks; b++) begin
      logic [31:0] status;
      reg_read(b, chan_reg(0, ChanEqStatus), status);
      $display("block %0d: equalizer status 0x%08h %s", b, status, when);
      check(status[2:0] == 3'b111 && status[5:4] >= 2'd2, $sformatf(
            "block %0d: equalizer settled and tracking the echo %s (status 0x%08h)", b, when,
            status));
    end
  endtask

  task automatic configure_transmitter(input int unsigned b);
    for (int j = 0; j < cbm_tx_ref_pkg::TableWords; j++)
      reg_write(b, RegTxPulseBase + 16'(4 * j), cbm_tx_ref_pkg::table_word(j, RollOff));
    reg_write(b, RegTxPeriodHi, 32'd400);
    reg_write(b, RegTxPeriodLo, 32'h0);
    reg_write(b, RegTxRecip, 32'(longint'(2.0 ** 39 / SymbolNs + 0.5)));
    reg_write(b, RegTxOffsetLo, 32'h0);
    reg_write(b, RegTxOffsetHi, 32'h0);
    reg_write(b, RegTxEpochLen, 32'(EpochLen));
    reg_write(b, RegTxTune, tune_word(b));
    reg_write(b, RegTxGain, TxGainOne);
    reg_write(b, RegTxTimecode, 32'(RefId[b]));
    reg_write(b, RegTxTcStatus, b == BlockA ? 32'h2 : 32'h0);
  endtask

  // B's nominal increment ppm off 3.0 ns, its code scale to match, and a loop of natural
  // frequency wn with wn T = 0.0158 and damping one, which puts the proportional gain word
  // near its largest value at 10,000 epochs a second
  task automatic configure_loop_b();
    logic [IncW-1:0] increment;
    real scale;
    real wn_t;
    increment = IncW'(longint'(NominalNs * (1.0 + ppm * 1.0e-6) * (2.0 ** 40))) << 8;
    reg_write(BlockB, RegNcoIncLo, increment[31:0]);
    reg_write(BlockB, RegNcoIncHi, 32'(increment[IncW-1:32]));
    reg_write(BlockB, RegNcoCodeScale, 32'(longint'(2.0 ** 32 / (NominalNs * (1.0 + ppm * 1.0e-6)))));
    scale = NominalNs * Frac48 / real'(PeriodNs);
    wn_t = 0.0158;
    reg_write(BlockB, RegDpllKp, gain_word(2.0 * wn_t * scale));
    reg_write(BlockB, RegDpllKi, gain_word(wn_t * wn_t * scale));
    for (int step = 0; step < 4; step++) begin
      reg_write(BlockB, dpll_acq_reg(step, 'h0), gain_word(2.0 * wn_t * scale));
      reg_write(BlockB, dpll_acq_reg(step, 'h4), gain_word(wn_t * wn_t * scale));
      reg_write(BlockB, dpll_acq_reg(step, 'h8), 32'h0);
    end
    reg_write(BlockB, RegDpllCtrl, 32'h0000_0400 | 32'h1);
    reg_write(BlockB, RegSelOutlierThresh, 32'(100) << 16);
  endtask

  // local time of both blocks in one cycle
  task automatic read_times(output real a_ns, output real b_ns, output longint at_cycle);
    logic [31:0] ns_word[Blocks];
    real value[Blocks];
    at_cycle = cycle;
    fork
      reg_read(BlockA, RegNcoTimeNs, ns_word[0]);
      reg_read(BlockB, RegNcoTimeNs, ns_word[1]);
    join
    for (int b = 0; b < Blocks; b++) begin
      logic [31:0] sec_lo;
      logic [31:0] sec_hi;
      logic [31:0] frac_lo;
      logic [31:0] frac_hi;
      reg_read(b, RegNcoTimeSecLo, sec_lo);
      reg_read(b, RegNcoTimeSecHi, sec_hi);
      reg_read(b, RegNcoTimeFracLo, frac_lo);
      reg_read(b, RegNcoTimeFracHi, frac_hi);
      value[b] = real'(longint'({sec_hi[15:0], sec_lo}) - longint'(BaseSec)) * 1.0e9 +
          real'(ns_word[b][NsW-1:0]) + real'({frac_hi[15:0], frac_lo}) / Frac48;
    end
    a_ns = value[0];
    b_ns = value[1];
  endtask

  // one truth read: A's clock map and B's offset
  task automatic take_truth(output real theta);
    real a_ns;
    real b_ns;
    longint at_cycle;
    read_times(a_ns, b_ns, at_cycle);
    la_ns = a_ns;
    la_cycle = at_cycle;
    la_known = 1'b1;
    theta = b_ns - a_ns;
    if (theta_ns.size() > 0 && magnitude(theta - theta_ns[$]) < 1000.0)
      theta_slope = (theta - theta_ns[$]) / real'(at_cycle - theta_cycle[$]);
    else theta_slope = 0.0;
    theta_ns.push_back(theta);
    theta_cycle.push_back(at_cycle);
  endtask

  task automatic wait_local_a(input real t);
    while (local_a(real'(cycle)) < t) @(posedge clk);
  endtask

  task automatic read_freq(output longint freq);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(BlockB, RegDpllFreqLo, low);
    reg_read(BlockB, RegDpllFreqHi, high);
    freq = longint'({{24{high[7]}}, high[7:0], low});
  endtask

  // integrator bits 63:24, the frequency word less its proportional term
  task automatic read_integrator(output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(BlockB, RegDpllIntegLo, low);
    reg_read(BlockB, RegDpllIntegHi, high);
    value = longint'({high, low}) >>> 24;
  endtask

  task automatic start_blocks();
    cbm_tx_model_pkg::cbm_tx_rng unused;
    band_t bands[$];
    real coef[];
    logic [17:0] words[512];

    rng = new(64'(seed) * 64'd7919 + 64'd3);
    adc = new();
    for (int b = 0; b < Blocks; b++) begin
      band_t band;
      band.low_hz = BinHz * TxBin[b] - 2.5e6;
      band.high_hz = BinHz * TxBin[b] + 2.5e6;
      bands.push_back(band);
    end
    for (int b = 0; b < Blocks; b++) begin
      cable_rtl[b] = new(cable_ns, echo_ns, echo_gain, bands);
      cable_model[b] = new(cable_ns, echo_ns, echo_gain, bands);
      tx_model[b] = new();
      tx_model[b].roll_off = RollOff;
      tx_model[b].base_sec = longint'(BaseSec);
      rx_model[b] = new(1, 2);
    end

    // the cable's realized delay at both carriers
    for (int b = 0; b < Blocks; b++) begin
      real error;
      error = cable_rtl[0].delay_error_ns(BinHz * TxBin[b]);
      $display("cable %.3f ns, echo %.3f of %.1f ns later: delay error %.6f ns at bin %0d",
               cable_ns, echo_gain, echo_ns, error, TxBin[b]);
      check(magnitude(error) < 0.005, $sformatf("cable delay within 5 ps at bin %0d (%.6f ns)", TxBin[b],
                                          error));
    end

    $readmemh("dv/chz/cases/prototype.hex", words);
    coef = new[512];
    foreach (words[n]) coef[n] = real'($signed(words[n]));
    for (int b = 0; b < Blocks; b++) rx_model[b].chz[0].load_prototype(coef);

    // reset, then both chains run from the first cycle after the release
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // receive channel 0 of both blocks and A's transmitter; the far carrier in two-way runs and
  // the own one in the loopback run
  task automatic configure_blocks();
    fork
      begin
        load_window(BlockA);
        configure_channel(BlockA, two_way ? TxBin[BlockB] : TxBin[BlockA]);
        reg_write(BlockA, RegNcoEpochPeriod, 32'(PeriodNs));
        configure_transmitter(BlockA);
        commit_now(BlockA);
      end
      begin
        if (two_way) begin
          load_window(BlockB);
          configure_channel(BlockB, TxBin[BlockA]);
          reg_write(BlockB, RegNcoEpochPeriod, 32'(PeriodNs));
          configure_transmitter(BlockB);
          configure_loop_b();
          commit_now(BlockB);
        end
      end
    join
    for (int b = 0; b < Blocks; b++) begin
      if (b == BlockA || two_way) begin
        rx_model[b].channels[0].cfg.enable = 1;
        reg_write(b, chan_reg(0, ChanCtrl), 32'h1);
      end
    end
  endtask

  // A's time is loaded LeadEpochs before a second, and its transmitter started
  task automatic start_master();
    longint unsigned load_ns;
    real theta;
    load_ns = 1_000_000_000 - LeadEpochs * PeriodNs;
    reg_write(BlockA, RegNcoLoadNs, 32'(load_ns));
    reg_write(BlockA, RegNcoLoadSecLo, BaseSec[31:0] - 32'd1);
    reg_write(BlockA, RegNcoLoadSecHi, 32'(BaseSec[47:32]));
    reg_write(BlockA, RegNcoLoadFracLo, 32'h0);
    reg_write(BlockA, RegNcoLoadFracHi, 32'h0);
    reg_write(BlockA, RegNcoLoad, 32'h1);
    repeat (20) @(posedge clk);
    take_truth(theta);
    reg_write(BlockA, RegTxCtrl, 32'h1);
    commit_now(BlockA);
    model_on = 1'b1;
  endtask

  // stamps of every measured epoch, and the run's checks

  task automatic write_exchange(input longint first, input longint last);
    int fd;
    int complete;
    int missing;
    int block_lost;
    int model_lost;
    int unsettled;
    real worst;
    fd = $fopen(out_name, "w");
    check(fd != 0, $sformatf("output file %s opens", out_name));
    if (fd == 0) return;
    $fdisplay(fd, "# seed %0d esn0 %.1f cable %.3f echo %.3f %.1f ppm %.2f", seed, esn0_db,
              cable_ns, echo_gain, echo_ns, ppm);
    $fdisplay(fd, "# epoch rtl_ab rtl_ba model_ab model_ba theta cable");
    complete = 0;
    missing = 0;
    block_lost = 0;
    model_lost = 0;
    unsettled = 0;
    worst = 0.0;
    for (longint key = first; key <= last; key++) begin
      bit have_rtl;
      bit have_model;
      have_rtl = t1.exists(key) && t2.exists(key) && t3.exists(key) && t4.exists(key) &&
          theta_truth.exists(key);
      have_model = t2_model_cycle.exists(key) && t4_model.exists(key);
      if (!t1.exists(key) || !t3.exists(key) || !theta_truth.exists(key)) missing++;
      if (!t2.exists(key) || !t4.exists(key)) block_lost++;
      if (!have_model) model_lost++;
      if (equalize && have_rtl && !(rx_settled[BlockA][key] && rx_settled[BlockB][key])) unsettled++;
      if (!have_rtl || !have_model) begin
        $display("epoch %0d: stamps t1 %0d t2 %0d t3 %0d t4 %0d model %0d %0d truth %0d", key,
                 t1.exists(key), t2.exists(key), t3.exists(key), t4.exists(key),
                 t2_model_cycle.exists(key), t4_model.exists(key), theta_truth.exists(key));
        continue;
      end
      begin
        real ab;
        real ba;
        real offset_error;
        real delay_error;
        real t2_model;
        ab = t2[key] - t1[key];
        ba = t4[key] - t3[key];
        offset_error = (ab - ba) / 2.0 - theta_truth[key];
        delay_error = (ab + ba) / 2.0 - TxPinNs - RxDelayNs - cable_ns;
        if (magnitude(offset_error) > worst) worst = magnitude(offset_error);
        if (magnitude(delay_error) > worst) worst = magnitude(delay_error);
        t2_model = local_a(t2_model_cycle[key]) + theta_between(t2_model_cycle[key]);
        $fdisplay(fd, "%0d %.6f %.6f %.6f %.6f %.6f %.6f", key, ab, ba, t2_model - t1[key],
                  t4_model[key] - t3[key], theta_truth[key], cable_ns);
      end
      complete++;
    end
    $fclose(fd);
    $display("%0d complete epochs of %0d, worst error %.3f ns", complete, last - first + 1, worst);
    // a frame can fail its CRC at 10 dB in the block and the model alike
    check(missing == 0, $sformatf("transmit records and truth of every measured epoch (%0d missing)",
                                  missing));
    if (equalize)
      check(unsettled == 0, $sformatf("records of every measured epoch show both equalizers settled (%0d do not)",
                                      unsettled));
    // the comparison above passes when the model decodes nothing, so the pairs must be there
    check(complete * 10 >= (last - first + 1) * 9, $sformatf(
          "block and model stamp at least nine in ten measured epochs (%0d of %0d)", complete,
          last - first + 1));
    check(block_lost <= model_lost + 2, $sformatf(
          "the block loses at most two ToAs more than the model (%0d, model %0d)", block_lost,
          model_lost));
    // a slip of one symbol would be 400 ns
    check(worst < 50.0, $sformatf("offset and delay errors within 50 ns in every epoch (%.3f ns)",
                                  worst));
  endtask

  task automatic run_exchange();
    real theta;
    longint jam_epoch;
    longint freq;
    longint integral;
    longint wanted;
    longint key;
    logic [31:0] status;

    configure_blocks();
    start_master();

    // B jams at A's start of second, then starts its own transmitter
    jam_epoch = -1;
    key = epoch_of(local_a(real'(cycle))) + 1;
    while (jam_epoch < 0 && key < 8) begin
      wait_local_a(real'(key) * PeriodNs + 1500.0);
      take_truth(theta);
      reg_read(BlockB, RegIntStatus, status);
      if (status[IntJam]) jam_epoch = key;
      key++;
    end
    check(jam_epoch >= 0, "B jams to A's carrier at the start of the second");
    if (jam_epoch < 0) return;
    $display("B jammed by epoch %0d, offset %.3f ns", jam_epoch, theta);
    b_jammed = 1'b1;
    theta_ns.delete();
    theta_cycle.delete();
    theta_slope = 0.0;
    take_truth(theta);
    reg_write(BlockB, RegTxCtrl, 32'h1);
    commit_now(BlockB);
    if (equalize) equalize_b();

    // One truth read per epoch near the middle of the exchange, and one after B's loop update
    // of the epoch, so that B's offset is linear between reads and its model clock follows it.
    // With the equalizers on, the measurement starts after both have settled.
    if (equalize) begin
      bit settled;
      longint limit;
      settled = 1'b0;
      limit = key + longint'(EqSettleEpochs);
      while (!settled && key < limit) begin
        wait_local_a(real'(key) * PeriodNs + 1500.0);
        take_truth(theta);
        wait_local_a(real'(key) * PeriodNs + 90_000.0);
        take_truth(theta);
        both_settled(settled);
        key++;
      end
      $display("both equalizers settled by epoch %0d, %0d epochs after B's jam", key, key - jam_epoch);
      check(settled, $sformatf("both equalizers track the echo and are settled within %0d epochs of B's jam",
                               EqSettleEpochs));
    end
    first_measured = key + 2 + longint'(settle_epochs);
    for (; key < first_measured + longint'(measure_epochs); key++) begin
      if (equalize && key == first_measured) check_settled("at the first measured epoch");
      wait_local_a(real'(key) * PeriodNs + 1500.0);
      take_truth(theta);
      theta_truth[key] = theta;
      wait_local_a(real'(key) * PeriodNs + 90_000.0);
      take_truth(theta);
    end

    // Both receivers' records of an epoch come out within that epoch, so the run ends 20 us
    // into the epoch after the last measured one.
    wait_local_a(real'(key) * PeriodNs + 20_000.0);
    if (equalize) check_settled("after the last measured epoch");

    // The frequency word carries the proportional term of the latest epoch's noisy error, about
    // 0.3 ppm per ns, so the steered value is judged on the integrator's top 40 bits.
    read_freq(freq);
    read_integrator(integral);
    wanted = -longint'(ppm * 1.0e-6 * NominalNs * Frac48);
    $display("B's frequency word %0d (%.4f ppm), integrator part %0d (%.4f ppm), %0d for %.2f ppm",
             freq, real'(freq) / (NominalNs * Frac48) * 1.0e6, integral,
             real'(integral) / (NominalNs * Frac48) * 1.0e6, wanted, -ppm);
    if (check_freq) begin
      check(magnitude(real'(integral - wanted)) <= 0.1 * magnitude(real'(wanted)), $sformatf(
            "B's integrator steered to within 10%% of %0d (%0d)", wanted, integral));
    end
    write_exchange(first_measured, first_measured + longint'(measure_epochs) - 1);
    check(tx_records[BlockA] >= measure_epochs && tx_records[BlockB] >= measure_epochs,
          $sformatf("transmit records of every epoch (%0d, %0d)", tx_records[0], tx_records[1]));
  endtask

  // loopback: A's own frames through the cable into its own receiver
  task automatic run_loopback();
    real theta;
    longint key;
    real sum;
    real square;
    int count;
    real bound;
    real expected;
    int fd;

    configure_blocks();
    start_master();
    key = epoch_of(local_a(real'(cycle))) + 1;
    first_measured = key + 2 + longint'(settle_epochs);
    wait_local_a(real'(first_measured + longint'(measure_epochs)) * PeriodNs + 20_000.0);

    // per-epoch bound: five times the bound of the 64-symbol sync fit at this Es/N0
    bound = SymbolNs / $sqrt(8.0 * 3.14159265358979 ** 2 * 0.0862659 * 64.0 * (10.0 ** (esn0_db / 10.0)));
    expected = TxPinNs + RxDelayNs + cable_ns;
    sum = 0.0;
    square = 0.0;
    count = 0;
    fd = $fopen(out_name, "w");
    for (key = first_measured; key < first_measured + longint'(measure_epochs); key++) begin
      real error;
      if (!t1.exists(key) || !t4.exists(key)) begin
        check(1'b0, $sformatf("epoch %0d: transmit record %0d and own ToA %0d", key,
                              t1.exists(key), t4.exists(key)));
        continue;
      end
      error = t4[key] - t1[key] - expected;
      if (fd != 0) $fdisplay(fd, "%0d %.6f", key, t4[key] - t1[key]);
      check(magnitude(error) <= 5.0 * bound, $sformatf(
            "epoch %0d: ToA less on-time point %.3f ns, %.3f ns expected within %.3f ns", key,
            t4[key] - t1[key], expected, 5.0 * bound));
      sum += error;
      square += error * error;
      count++;
    end
    if (fd != 0) $fclose(fd);
    if (count > 0) begin
      real mean;
      mean = sum / count;
      $display("loopback: %0d epochs, mean error %.4f ns, RMS %.4f ns, bound %.4f ns", count,
               mean, $sqrt(square / count), bound);
      check(magnitude(mean) <= 3.0 * bound / $sqrt(real'(count)), $sformatf(
            "mean of ToA less on-time point within %.4f ns of %.3f ns (%.4f ns off)",
            3.0 * bound / $sqrt(real'(count)), expected, mean));
    end
    check(count == int'(measure_epochs), $sformatf("%0d of %0d epochs decoded", count,
                                                    measure_epochs));
  endtask

  initial begin
    // reset asserted before the first edge
    #0.2 rst_n = 1'b0;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "exchange";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 20.0;
    if (!$value$plusargs("cable=%f", cable_ns)) cable_ns = 5.0;
    if (!$value$plusargs("echo=%f", echo_gain)) echo_gain = 0.0;
    if (!$value$plusargs("echo_ns=%f", echo_ns)) echo_ns = 2.0 * cable_ns;
    if (!$value$plusargs("leak=%f", leak_level)) leak_level = 0.2;
    if (!$value$plusargs("noise=%f", noise_sigma)) noise_sigma = 0.0611;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 4.0;
    if (!$value$plusargs("settle=%d", settle_epochs)) settle_epochs = 8;
    if (!$value$plusargs("measure=%d", measure_epochs)) measure_epochs = 10;
    if (!$value$plusargs("out=%s", out_name)) out_name = "twoway.txt";
    check_freq = $test$plusargs("check_freq");
    equalize = $test$plusargs("eq");
    two_way = test_case != "loopback";

    // far carrier amplitude for the Es/N0, in ADC full scales per unit baseband
    far_level = $sqrt(4.0 * noise_sigma * noise_sigma * (10.0 ** (esn0_db / 10.0)) /
                      (1.0e9 / (SymbolRate * NominalNs)));
    $display("case %s seed %0d: Es/N0 %.1f dB, far level %.5f, leak %.3f, cable %.3f ns", test_case,
             seed, esn0_db, far_level, leak_level, cable_ns);

    start_blocks();
    if (two_way) run_exchange();
    else run_loopback();

    for (int b = 0; b < Blocks; b++) begin
      check(gen_block[0].u_apb.timeout_count == 0 && gen_block[1].u_apb.timeout_count == 0,
            "no APB time-out");
    end
    check(gen_block[0].u_sink.error_count == 0 && gen_block[1].u_sink.error_count == 0,
          "no stream protocol fault");
    check(bad_records == 0, $sformatf("%0d malformed records", bad_records));
    check(timecode_mismatches == 0, $sformatf("%0d decoded timecodes differ from those sent",
                                              timecode_mismatches));
    $display("CRC failures after lock: block %0d %0d, model %0d %0d; ADC overrange %0d, model %0d",
             crc_failures[0], crc_failures[1], model_crc_failures[0], model_crc_failures[1],
             adc.overrange_count, model_overrange);
    check(adc.overrange_count == 0, "no ADC overrange");
    $display("case %s: %0d cycles simulated", test_case, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "case %s failed", test_case);
    $finish;
  end

  // cycle watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 4_000_000;
    @(posedge clk);
    while (cycle < longint'(limit)) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: case %s still running after %0d cycles", test_case, limit);
  end

endmodule
