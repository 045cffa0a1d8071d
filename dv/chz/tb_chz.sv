`timescale 1ns / 1ps

module tb_chz;
  import cbm_pkg::*;
  import chz_model_pkg::*;

  localparam int AdcMax = (1 << (AdcW - 1)) - 1;
  localparam int AdcMin = -(1 << (AdcW - 1));
  localparam int CoefMax = (1 << (WinCoefW - 1)) - 1;
  localparam real LimitDb = 12.0;
  localparam longint unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  chz_cfg_t cfg = '0;
  logic [AdcW-1:0] adc_data = 14'h2000;
  logic adc_valid = 1'b1;
  logic adc_overrange = 1'b0;
  frame_t frame;
  logic [3:0] frame_phase;
  ram_req_t ram_req = '0;
  ram_rsp_t ram_rsp;
  bin_pair_t bin_pair;
  chz_events_t events;

  always #1 clk = ~clk;

  cbm_chz_frame u_frame (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .frame_o      (frame),
      .frame_phase_o(frame_phase)
  );

  cbm_chz dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .soft_rst_i     (soft_rst),
      .cfg_i          (cfg),
      .adc_data_i     (adc_data),
      .adc_valid_i    (adc_valid),
      .adc_overrange_i(adc_overrange),
      .frame_i        (frame),
      .frame_phase_i  (frame_phase),
      .ram_req_i      (ram_req),
      .ram_rsp_o      (ram_rsp),
      .bins_o         (bin_pair),
      .events_o       (events)
  );

  chz_model model = new();
  string case_name;
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;

  // stimulus, set frames_before each rising edge
  typedef enum int {
    SigSilence,
    SigTone,
    SigNoise,
    SigConstant
  } signal_e;
  signal_e signal_kind = SigSilence;
  real tone_freq = 0.0;
  real tone_amp = 0.0;
  real tone_phase = 0.0;
  real noise_sigma = 0.0;
  int constant_value = 0;
  real invalid_rate = 0.0;
  real overrange_rate = 0.0;
  longint sample_index = 0;
  int tone_number = 0;

  // comparison statistics per bin
  real err_power[NumBins];
  real err_max[NumBins];
  longint err_count[NumBins];
  longint frames_checked = 0;
  int expect_pair = 0;
  longint expect_frame = -1;
  bit compare_enable = 1'b1;
  real gross_limit = 64.0;
  int gross_errors = 0;
  longint first_frame_after = -1;
  int arm_countdown = 0;
  int valid_while_disabled = 0;

  // swept-tone accumulation
  real sweep_sum[NumBins];
  real frame_magnitude[NumBins];
  int sweep_count = 0;
  int sweep_tone_start_frame = 0;
  int sweep_fd = 0;
  int bit_fd = 0;

  // event bookkeeping
  int invalid_driven = 0;
  int overrange_driven = 0;
  int invalid_seen = 0;
  int overrange_seen = 0;
  int event_misaligned = 0;
  logic invalid_port_q = 1'b0;
  logic overrange_port_q = 1'b0;
  int saturation_seen[ChzStages];
  int overflow_seen[ChzStages];

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed: %s", what);
    end
  endtask

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic int clip_adc(real value);
    int rounded;
    if (value >= real'(AdcMax)) return AdcMax;
    if (value <= real'(AdcMin)) return AdcMin;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    return rounded;
  endfunction

  function automatic int next_sample();
    case (signal_kind)
      SigTone:
      return clip_adc(tone_amp * $cos(2.0 * Pi * tone_freq * real'(sample_index) + tone_phase));
      SigNoise: return clip_adc(noise_sigma * gaussian());
      SigConstant: return constant_value;
      default: return 0;
    endcase
  endfunction

  // drive the adc on the falling edge, the model takes the same sample at the rising edge
  int driven_value = 0;
  bit driven_valid = 1'b1;

  always @(negedge clk) begin
    if (rst_n) begin
      driven_value = next_sample();
      driven_valid = !(uniform() < invalid_rate);
      adc_data <= AdcW'(driven_value) ^ (1 << (AdcW - 1));
      adc_valid <= driven_valid;
      adc_overrange <= driven_valid && (uniform() < overrange_rate) || !driven_valid && (uniform() < overrange_rate);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WatchdogCycles) begin
        $error("cycle watchdog expired");
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
      if (soft_rst) model.reset();
      if (bit_fd != 0) begin
        $fdisplay(bit_fd, "s %0d %0d", adc_valid ? driven_value : 0, cycle - 1);
        if (bin_pair.valid) begin
          $fdisplay(bit_fd, "b %0d %0d %0d %0d %0d %0d", bin_pair.frame, bin_pair.bin_even,
                    bin_pair.sample_even.re, bin_pair.sample_even.im, bin_pair.sample_odd.re,
                    bin_pair.sample_odd.im);
        end
      end
      model.push(adc_valid ? driven_value : 0, longint'(frame), int'(frame_phase));
      sample_index++;
      if (!adc_valid) invalid_driven++;
      if (adc_valid && adc_overrange) overrange_driven++;
      invalid_port_q   <= !adc_valid;
      overrange_port_q <= adc_valid && adc_overrange;
      if (events.sample_invalid) invalid_seen++;
      if (events.overrange) overrange_seen++;
      if (events.sample_invalid != invalid_port_q || events.overrange != overrange_port_q) begin
        event_misaligned++;
      end
      for (int stage = 0; stage < ChzStages; stage++) begin
        if (events.saturation[stage]) saturation_seen[stage]++;
        if (events.overflow[stage]) overflow_seen[stage]++;
      end
      if (bin_pair.valid) take_bins();
      if (bin_pair.valid && !cfg.enable) valid_while_disabled++;
      if (arm_countdown > 0) arm_countdown--;
    end
  end

  function automatic int reverse4(int value);
    return ((value & 1) << 3) | ((value & 2) << 1) | ((value & 4) >> 1) | ((value & 8) >> 3);
  endfunction

  function automatic void take_bins();
    longint m = longint'(bin_pair.frame);
    int even = int'(bin_pair.bin_even);
    int pair = reverse4(even / 2);
    real rtl[4];
    real ref_value[4];
    if (pair == 0 && arm_countdown == 0 && first_frame_after < 0) first_frame_after = m;
    if (pair == 0) begin
      expect_frame = m;
    end else if (m != expect_frame || pair != expect_pair) begin
      failed++;
      $error("bin order broken at frame %0d pair %0d (expected frame %0d pair %0d)", m, pair,
             expect_frame, expect_pair);
    end
    expect_pair = (pair + 1) % 16;
    if (pair == 15) frames_checked++;
    if (!model.frames.exists(m)) begin
      failed++;
      $error("frame %0d has no model result", m);
      return;
    end
    rtl[0] = real'(bin_pair.sample_even.re);
    rtl[1] = real'(bin_pair.sample_even.im);
    rtl[2] = real'(bin_pair.sample_odd.re);
    rtl[3] = real'(bin_pair.sample_odd.im);
    ref_value[0] = model.frames[m][2*even];
    ref_value[1] = model.frames[m][2*even+1];
    ref_value[2] = model.frames[m][2*even+2];
    ref_value[3] = model.frames[m][2*even+3];
    for (int lane = 0; lane < 2; lane++) begin
      int  k = even + lane;
      real er = rtl[2*lane] - ref_value[2*lane];
      real ei = rtl[2*lane+1] - ref_value[2*lane+1];
      real magnitude = $sqrt(er * er + ei * ei);
      if (compare_enable) begin
        err_power[k] += er * er + ei * ei;
        err_count[k]++;
        if (magnitude > err_max[k]) err_max[k] = magnitude;
        if (magnitude > gross_limit) begin
          if (gross_errors < 4) begin
            $display("bin %0d of frame %0d off the model by %.1f lsb at cycle %0d", k, m,
                     magnitude, cycle);
          end
          gross_errors++;
        end
      end
      frame_magnitude[k] = $sqrt(rtl[2*lane] * rtl[2*lane] + rtl[2*lane+1] * rtl[2*lane+1]);
    end
    // a frame counts once all of its pairs are in
    if (pair == 15 && m >= sweep_tone_start_frame + 34) begin
      for (int k = 0; k < NumBins; k++) sweep_sum[k] += frame_magnitude[k];
      sweep_count++;
    end
  endfunction

  function automatic void clear_stats();
    for (int k = 0; k < NumBins; k++) begin
      err_power[k] = 0.0;
      err_max[k]   = 0.0;
      err_count[k] = 0;
    end
    frames_checked = 0;
    gross_errors   = 0;
  endfunction

  // ram access through the register block's request, held until ack
  task automatic ram_access(input bit write, input int addr, input int data, output int rdata,
                            output bit err, input bit at_once = 1'b0);
    int wait_cycles = 0;
    // drive and sample away from the rising edge so that every simulator sees the same order
    if (!at_once) @(negedge clk);
    ram_req.req <= 1'b1;
    ram_req.we <= write;
    ram_req.addr <= RamAddrW'(addr);
    ram_req.wdata <= ApbDataW'(data);
    do begin
      @(negedge clk);
      wait_cycles++;
    end while (!ram_rsp.ack && wait_cycles < 100);
    rdata = int'(ram_rsp.rdata);
    err   = ram_rsp.err;
    ram_req <= '0;
    if (wait_cycles >= 100) begin
      failed++;
      $error("ram access at %0d never acknowledged", addr);
    end
  endtask

  int prototype[ProtoTaps];

  task automatic load_prototype();
    string path;
    logic [WinCoefW-1:0] raw[ProtoTaps];
    if (!$value$plusargs("COEF=%s", path)) path = "dv/chz/cases/prototype.hex";
    $readmemh(path, raw);
    for (int j = 0; j < ProtoTaps; j++) begin
      if ($isunknown(raw[j])) $fatal(1, "coefficient file %s is short at tap %0d", path, j);
      prototype[j] = int'($signed(raw[j]));
    end
  endtask

  task automatic write_coefficients(input int values[ProtoTaps]);
    int rdata;
    bit err;
    int errors = 0;
    for (int j = 0; j < ProtoTaps; j++) begin
      ram_access(1'b1, j, values[j], rdata, err);
      if (err) errors++;
      model.coef[j] = values[j];
    end
    check(errors == 0, "coefficient writes while disabled are accepted");
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start(bit dc_enable, int dc_shift);
    cfg.enable <= 1'b0;
    cfg.dc_enable <= dc_enable;
    cfg.dc_shift <= DcShiftW'(dc_shift);
    model.dc_enable = dc_enable;
    model.dc_shift  = dc_shift;
    rst_n <= 1'b0;
    cycles(4);
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic bit report_accuracy(string label);
    real noise_power = model.adc_noise_power();
    bit  all_pass = 1'b1;
    $display(
        "accuracy %s: adc quantization noise %.2f lsb rms per bin, limit %.1f dB below, %0d frames",
        label, $sqrt(noise_power), LimitDb, frames_checked);
    for (int k = 1; k < NumBins / 2; k++) begin
      real rms;
      real margin;
      rms = (err_count[k] > 0) ? $sqrt(err_power[k] / real'(err_count[k])) : 0.0;
      margin = (rms > 0.0) ? 10.0 * $log10(noise_power / (rms * rms)) : 999.0;
      $display(
          "bin %2d %s rms error %.4f lsb max %.3f lsb, %.1f dB below adc noise (limit %.1f) %s", k,
          label, rms, err_max[k], margin, LimitDb,
          (margin >= LimitDb && err_count[k] > 0) ? "pass" : "FAIL");
      if (!(margin >= LimitDb && err_count[k] > 0)) all_pass = 1'b0;
    end
    return all_pass;
  endfunction

  task automatic accuracy_case(string label);
    string path;
    load_prototype();
    if ($value$plusargs("BINDUMP=%s", path)) begin
      bit_fd = $fopen(path, "w");
      if (bit_fd == 0) $fatal(1, "cannot open %s", path);
    end
    start(1'b1, 10);
    write_coefficients(prototype);
    cfg.enable <= 1'b1;
    clear_stats();
    cycles(320 * FrameCycles);
    check(frames_checked >= 300, $sformatf("%s: %0d frames compared", label, frames_checked));
    check(gross_errors == 0, $sformatf("%s: no bin off by more than %.0f lsb", label, gross_limit));
    check(report_accuracy(label), $sformatf("%s: every used bin meets the 12 dB limit", label));
    if (bit_fd != 0) $fclose(bit_fd);
    bit_fd = 0;
  endtask

  task automatic sweep_case();
    string path;
    real offsets[$];
    int bins_of_interest[$];
    load_prototype();
    start(1'b0, 0);
    write_coefficients(prototype);
    if (!$value$plusargs("DUMP=%s", path)) path = "chz_sweep.txt";
    sweep_fd = $fopen(path, "w");
    if (sweep_fd == 0) $fatal(1, "cannot open %s", path);
    $fdisplay(sweep_fd, "# tone frequency_cycles_per_sample amplitude bin mean_magnitude frames");
    cfg.enable <= 1'b1;
    signal_kind = SigTone;
    tone_amp = 4096.0;
    for (int step = -25; step <= 25; step++) offsets.push_back(5.0 + 0.1 * step);
    offsets.push_back(1.0);
    offsets.push_back(9.5);
    offsets.push_back(12.25);
    offsets.push_back(15.0);
    for (int t = 0; t < offsets.size(); t++) begin
      @(negedge clk);
      tone_freq  = offsets[t] / 32.0;
      tone_phase = 2.0 * Pi * uniform();
      // the new tone starts at the next whole frame
      while (frame_phase != 4'd15) @(negedge clk);
      sweep_tone_start_frame = int'(frame) + 1;
      for (int k = 0; k < NumBins; k++) sweep_sum[k] = 0.0;
      sweep_count = 0;
      cycles((34 + 16 + 4) * FrameCycles);
      for (int k = 0; k < NumBins; k++) begin
        $fdisplay(sweep_fd, "%0d %.12f %.3f %0d %.6f %0d", t, tone_freq, tone_amp, k,
                  sweep_count > 0 ? sweep_sum[k] / sweep_count : -1.0, sweep_count);
      end
      check(sweep_count >= 16, $sformatf("tone %0d measured over %0d frames", t, sweep_count));
    end
    $fclose(sweep_fd);
    check(gross_errors == 0, "swept tones: no bin off the model by more than the gross limit");
  endtask

  task automatic saturation_case();
    int all_max[ProtoTaps];
    for (int j = 0; j < ProtoTaps; j++) all_max[j] = CoefMax;
    start(1'b0, 0);
    write_coefficients(all_max);
    signal_kind = SigConstant;
    constant_value = AdcMax;
    compare_enable = 1'b0;
    cfg.enable <= 1'b1;
    cycles(40 * FrameCycles);
    for (int stage = 0; stage < ChzStages; stage++) begin
      $display("stage %0d saturation pulses %0d overflow pulses %0d", stage,
               saturation_seen[stage], overflow_seen[stage]);
    end
    // sixteen saturated branches of 2^21 - 1 still fit through stage 4, stage 5 clips at 32 of them
    check(saturation_seen[1] > 0, "window saturates on an overdriven frame");
    check(saturation_seen[6] > 0, "fft stage 5 saturates on an overdriven frame");
    check(overflow_seen[6] > 0, "output rounding of a clipped bin raises the stage 5 overflow");
    check(
        saturation_seen[0] == 0 && saturation_seen[2] == 0 && saturation_seen[3] == 0
          && saturation_seen[4] == 0 && saturation_seen[5] == 0,
        "stages with full growth allowance never saturate");
    // back to a quiet input, the flags stop
    signal_kind = SigSilence;
    cycles(40 * FrameCycles);
    for (int stage = 0; stage < ChzStages; stage++) saturation_seen[stage] = 0;
    cycles(8 * FrameCycles);
    check(saturation_seen[1] == 0 && saturation_seen[6] == 0,
          "saturation pulses stop once the input is quiet");
    // branch 0 alone lands exactly 24/32 of an lsb below the branch-sum limit, so rounding overflows
    cfg.enable <= 1'b0;
    for (int j = 0; j < ProtoTaps; j++) all_max[j] = 0;
    for (int l = 0; l < 15; l++) all_max[32*l] = 32769;
    all_max[32*15] = 32817;
    write_coefficients(all_max);
    signal_kind = SigConstant;
    cfg.enable <= 1'b1;
    cycles(40 * FrameCycles);
    for (int stage = 0; stage < ChzStages; stage++) begin
      saturation_seen[stage] = 0;
      overflow_seen[stage]   = 0;
    end
    cycles(8 * FrameCycles);
    for (int stage = 0; stage < ChzStages; stage++) begin
      $display("crafted branch: stage %0d saturation pulses %0d overflow pulses %0d", stage,
               saturation_seen[stage], overflow_seen[stage]);
    end
    check(overflow_seen[1] > 0 && saturation_seen[1] == 0,
          "a branch sum that rounds past its limit raises the window overflow only");
    check(overflow_seen[0] == 0 && overflow_seen[2] == 0 && overflow_seen[6] == 0,
          "no other stage overflows on the crafted branch");
  endtask

  task automatic events_case();
    load_prototype();
    start(1'b1, 8);
    write_coefficients(prototype);
    signal_kind = SigTone;
    tone_freq = 3.4 / 32.0;
    tone_amp = 6000.0;
    invalid_rate = 0.01;
    overrange_rate = 0.01;
    cfg.enable <= 1'b1;
    clear_stats();
    invalid_driven = 0;
    overrange_driven = 0;
    invalid_seen = 0;
    overrange_seen = 0;
    event_misaligned = 0;
    cycles(200 * FrameCycles);
    $display("invalid driven %0d seen %0d, overrange driven %0d seen %0d", invalid_driven,
             invalid_seen, overrange_driven, overrange_seen);
    check(invalid_driven > 10 && overrange_driven > 10, "events were exercised");
    check(event_misaligned == 0, "event pulses follow the port one cycle later");
    check(invalid_seen == invalid_driven || invalid_seen == invalid_driven - 1,
          "one sample_invalid pulse per invalid sample");
    check(overrange_seen == overrange_driven || overrange_seen == overrange_driven - 1,
          "one overrange pulse per valid overrange sample");
    check(frames_checked >= 180, "bin_pair kept flowing");
    check(gross_errors == 0, "invalid samples enter the bank as zero");
  endtask

  task automatic ram_case();
    int rdata;
    bit err;
    int mismatches = 0;
    int other[ProtoTaps];
    load_prototype();
    start(1'b1, 10);
    // first cycle after reset
    ram_access(1'b1, 7, 12345, rdata, err, 1'b1);
    check(!err, "write in the first cycle after reset is accepted");
    ram_access(1'b0, 7, 0, rdata, err);
    check(!err && rdata == 12345, "read back after reset");
    ram_access(1'b1, 8, -5, rdata, err);
    ram_access(1'b0, 8, 0, rdata, err);
    check(!err && rdata == -5, $sformatf(
          "negative coefficient reads back sign-extended (%0d)", rdata));
    ram_access(1'b0, ProtoTaps, 0, rdata, err);
    check(err, "address past the last tap ends with err");
    write_coefficients(prototype);
    for (int j = 0; j < ProtoTaps; j++) begin
      ram_access(1'b0, j, 0, rdata, err);
      if (err || rdata != prototype[j]) mismatches++;
    end
    check(mismatches == 0, "every tap reads back");
    signal_kind = SigTone;
    tone_freq = 7.7 / 32.0;
    tone_amp = 5000.0;
    cfg.enable <= 1'b1;
    clear_stats();
    cycles(40 * FrameCycles);
    // accesses while running
    for (int j = 0; j < 8; j++) begin
      ram_access(1'b1, j * 61, 777, rdata, err);
      check(err, $sformatf("write to tap %0d while running ends with err", j * 61));
      ram_access(1'b0, j * 61, 0, rdata, err);
      check(err, $sformatf("read of tap %0d while running ends with err", j * 61));
    end
    cycles(40 * FrameCycles);
    check(frames_checked > 60 && gross_errors == 0,
          "bin_pair match the model while accesses are refused");
    // soft reset, then an access in the next cycle while still running
    @(negedge clk);
    soft_rst <= 1'b1;
    @(negedge clk);
    soft_rst <= 1'b0;
    ram_access(1'b1, 3, 99, rdata, err, 1'b1);
    check(err, "write in the first cycle after soft reset while running ends with err");
    cfg.enable <= 1'b0;
    cycles(2);
    mismatches = 0;
    for (int j = 0; j < ProtoTaps; j++) begin
      ram_access(1'b0, j, 0, rdata, err);
      if (err || rdata != prototype[j]) mismatches++;
    end
    check(mismatches == 0, "refused writes and the soft reset left the store unchanged");
    for (int j = 0; j < ProtoTaps; j++) other[j] = int'($urandom_range(2 * CoefMax)) - CoefMax;
    write_coefficients(other);
    cfg.enable <= 1'b1;
    clear_stats();
    cycles(60 * FrameCycles);
    check(frames_checked > 20 && gross_errors == 0,
          "a random store loaded over the port matches the model");
  endtask

  // the prototype loaded and noise running
  task automatic start_noise(input int dc_shift);
    load_prototype();
    start(1'b1, dc_shift);
    write_coefficients(prototype);
    signal_kind = SigNoise;
    noise_sigma = 2000.0;
    cfg.enable <= 1'b1;
    clear_stats();
  endtask

  task automatic soft_reset_case();
    int reset_cycle;
    longint lost_frames;
    longint reset_frame;
    longint enable_position;
    start_noise(6);
    cycles(60 * FrameCycles);
    for (int trial = 0; trial < 6; trial++) begin
      longint frames_before = frames_checked;
      longint gross_before = gross_errors;
      reset_cycle = int'($urandom_range(FrameCycles - 1));
      cycles(reset_cycle);
      @(negedge clk);
      soft_rst <= 1'b1;
      first_frame_after = -1;
      arm_countdown = 1;
      reset_frame = longint'(frame);
      $display("soft reset in cycle %0d, frame %0d phase %0d", cycle + 1, frame, frame_phase);
      @(negedge clk);
      soft_rst <= 1'b0;
      cycles(45 * FrameCycles);
      lost_frames = 45 - (frames_checked - frames_before);
      $display("soft reset at phase %0d: %0d whole frames in 45, %0d lost", reset_cycle,
               frames_checked - frames_before, lost_frames);
      check(lost_frames <= 4, "output resumes within four frames of a soft reset");
      check(first_frame_after == reset_frame, $sformatf(
            "first frame after the soft reset is %0d, the one holding the reset cycle's sample (%0d)",
            first_frame_after,
            reset_frame
            ));
      check(gross_errors == gross_before,
            "output after soft reset equals the model restarted there");
    end
    // disable, wait, enable again: history is kept, frames resume whole
    for (int trial = 0; trial < 3; trial++) begin
      longint frames_before;
      @(negedge clk);
      cfg.enable <= 1'b0;
      cycles(int'($urandom_range(200)) + 1);
      check(!bin_pair.valid, "no bin_pair while disabled");
      frames_before = frames_checked;
      @(negedge clk);
      // the first two rises sit on either side of the edge of the first delivered frame
      if (trial < 2) begin
        while (frame_phase != 4'(4 + trial)) @(negedge clk);
      end
      cfg.enable <= 1'b1;
      first_frame_after = -1;
      arm_countdown = 1;
      enable_position = 16 * longint'(frame) + longint'(frame_phase);
      cycles(20 * FrameCycles);
      check(frames_checked - frames_before >= 16, "frames resume after enable");
      check(first_frame_after == (enable_position - 5) / 16, $sformatf(
            "first frame after enable is %0d, the first ending at most five samples before it (%0d)",
            first_frame_after,
            (enable_position - 5) / 16
            ));
    end
    check(gross_errors == 0, "enable toggles never give a wrong bin");
    check(valid_while_disabled == 0, "no bins while disabled");
    check(report_accuracy("soft-reset"), "accuracy holds across soft resets");
  endtask

  // the block reset low over a single rising edge, in traffic, four times
  task automatic reset_edge_case();
    int rdata;
    bit err;
    int mismatches = 0;
    start_noise(10);
    cycles(40 * FrameCycles);
    for (int trial = 0; trial < 4; trial++) begin
      longint frames_before;
      cycles(int'($urandom_range(FrameCycles - 1)));
      // low after one edge and high again before the second edge after it
      @(posedge clk);
      #0.3;
      rst_n = 1'b0;
      model.reset();
      model.frames.delete();
      $display("reset over the edge of cycle %0d", cycle + 1);
      @(posedge clk);
      #0.3;
      rst_n = 1'b1;
      frames_before = frames_checked;
      cycles(45 * FrameCycles);
      check(frames_checked - frames_before >= 40, $sformatf(
            "%0d whole frames in the 45 after a reset over one edge",
            frames_checked - frames_before));
    end
    check(gross_errors == 0, "bins after each reset match the model restarted there");
    cfg.enable <= 1'b0;
    cycles(2);
    for (int j = 0; j < ProtoTaps; j++) begin
      ram_access(1'b0, j, 0, rdata, err);
      if (err || rdata != prototype[j]) mismatches++;
    end
    check(mismatches == 0, "every coefficient kept through the resets");
  endtask

  initial begin
    for (int stage = 0; stage < ChzStages; stage++) begin
      saturation_seen[stage] = 0;
      overflow_seen[stage]   = 0;
    end
    clear_stats();
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "tone_fs";
    case (case_name)
      "tone_fs": begin
        signal_kind = SigTone;
        tone_freq = 5.3 / 32.0;
        tone_amp = 8191.0;
        tone_phase = 0.7;
        accuracy_case("full-scale tone");
      end
      "tone_m40": begin
        signal_kind = SigTone;
        tone_freq = 5.3 / 32.0;
        tone_amp = 81.91;
        tone_phase = 0.7;
        accuracy_case("-40 dBFS tone");
      end
      "noise": begin
        signal_kind = SigNoise;
        noise_sigma = 2048.0;
        accuracy_case("white noise");
      end
      "sweep": sweep_case();
      "saturation": saturation_case();
      "events": events_case();
      "ram": ram_case();
      "soft_reset": soft_reset_case();
      "reset_edge": reset_edge_case();
      default: $fatal(1, "unknown case %s", case_name);
    endcase
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "case %s failed", case_name);
    $finish;
  end

endmodule
