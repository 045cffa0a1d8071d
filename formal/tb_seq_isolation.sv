module tb_seq_isolation
  import cbm_pkg::*;
();

`ifdef SMALL
  localparam int unsigned NumInputs = 1;
  localparam int unsigned NumChannels = 2;
  localparam int unsigned Observed = 0;
`else
  localparam int unsigned NumInputs = 2;
  localparam int unsigned NumChannels = 3;
  localparam int unsigned Observed = 1;
`endif
`ifdef STOP
  localparam int unsigned Stopped = 0;
`else
  localparam int unsigned Stopped = NumInputs;
`endif
  localparam int unsigned Cycles = 40000;
  localparam int unsigned BinsDelay = cbm_chz_pkg::ChzOffsetCycles;
  localparam int unsigned PositionW = FrameW + $clog2(FrameCycles);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  bin_pair_t pairs[NumInputs];
  bin_sample_t sample_even_b[NumInputs];
  bin_sample_t sample_odd_b[NumInputs];
  seq_cfg_t cfg_a[NumChannels];
  seq_cfg_t cfg_b[NumChannels];
  logic [NumChannels-1:0] reset_a;
  logic [NumChannels-1:0] reset_b;
  token_t token_a;
  token_t token_b;
  frame_t frame_label;
  logic [$clog2(FrameCycles)-1:0] phase_label;
  logic [NumInputs-1:0] run_b;

  cbm_seq_isolation #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .Observed   (Observed),
      .Stopped    (Stopped)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bins_i         (pairs),
      .sample_even_b_i(sample_even_b),
      .sample_odd_b_i (sample_odd_b),
      .cfg_a_i        (cfg_a),
      .cfg_b_i        (cfg_b),
      .reset_a_i      (reset_a),
      .reset_b_i      (reset_b),
      .frame_i        (frame_label),
      .frame_phase_i  (phase_label),
      .run_b_i        (run_b),
      .token_a_o      (token_a),
      .token_b_o      (token_b)
  );

  always #5 clk = ~clk;

  function automatic bin_sample_t random_sample();
    bin_sample_t sample;
    sample.re = BinSampleW'($urandom);
    sample.im = BinSampleW'($urandom);
    return sample;
  endfunction

  // the observed channel stays off the input that may stop
  function automatic seq_cfg_t observed_cfg();
    seq_cfg_t cfg;
    cfg = random_cfg();
    if (Stopped < NumInputs && int'(cfg.input_sel) == Stopped) begin
      cfg.input_sel = InputW'((Stopped + 1) % NumInputs);
    end
    return cfg;
  endfunction

  function automatic seq_cfg_t random_cfg();
    seq_cfg_t cfg;
    cfg = '0;
    cfg.enable = ($urandom_range(0, 7) != 0);
    cfg.input_sel = InputW'($urandom_range(0, NumInputs - 1));
    cfg.bin = BinW'($urandom);
    return cfg;
  endfunction

  // stimulus
  // the shared frame counter as the pairs show it, restarting with the sequencers
  logic [PositionW-1:0] grid_position;
  frame_t frame;
  int unsigned phase;
  logic [NumInputs-1:0] input_on;

  task automatic drive();
    seq_cfg_t observed;
    int unsigned sel;
    frame = grid_position[PositionW-1:$clog2(FrameCycles)];
    phase = grid_position[$clog2(FrameCycles)-1:0];
    frame_label = frame;
    phase_label = ($clog2(FrameCycles))'(phase);

    // the stopped input's channelizer in copy b stops at any pair once the output
    // frame has been realigned, and comes back with a whole frame
    for (int i = 0; i < NumInputs; i++) begin
      if (i != Stopped || !u_dut.u_seq_a.grid_locked_q) begin
        run_b[i] = 1'b1;
      end else if (run_b[i]) begin
        run_b[i] = ($urandom_range(0, 59) != 0);
      end else if (phase == 0) begin
        run_b[i] = ($urandom_range(0, 3) == 0);
      end
    end

    for (int i = 0; i < NumInputs; i++) begin
      pairs[i].valid = input_on[i];
      pairs[i].frame = frame;
      pairs[i].bin_even = BinW'(2 * phase);
      pairs[i].sample_even = random_sample();
      pairs[i].sample_odd = random_sample();
      sample_even_b[i] = random_sample();
      sample_odd_b[i] = random_sample();
    end

    // a new input comes with a reset of the channel, as a commit brings it
    observed = cfg_a[Observed];
    if ($urandom_range(0, 299) == 0) begin
      cfg_a[Observed] = observed_cfg();
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (c != Observed) begin
        seq_cfg_t old_a;
        seq_cfg_t old_b;
        old_a = cfg_a[c];
        old_b = cfg_b[c];
        if ($urandom_range(0, 19) == 0) cfg_a[c] = random_cfg();
        if ($urandom_range(0, 19) == 0) cfg_b[c] = random_cfg();
        reset_a[c] = ($urandom_range(0, 63) == 0) || (cfg_a[c].input_sel != old_a.input_sel);
        reset_b[c] = ($urandom_range(0, 63) == 0) || (cfg_b[c].input_sel != old_b.input_sel);
      end
    end
    cfg_b[Observed] = cfg_a[Observed];
    reset_a[Observed] = ($urandom_range(0, 499) == 0)
                      || (cfg_a[Observed].input_sel != observed.input_sel);
    reset_b[Observed] = reset_a[Observed];

    // the observed channel's own bin is the one sample both copies share
    observed = cfg_a[Observed];
    sel = int'(observed.input_sel);
    if (sel < NumInputs && pairs[sel].bin_even[BinW-1:1] == observed.bin[BinW-1:1]) begin
      if (observed.bin[0]) begin
        sample_odd_b[sel] = pairs[sel].sample_odd;
      end else begin
        sample_even_b[sel] = pairs[sel].sample_even;
      end
    end

    grid_position = grid_position + 1'b1;
    if (grid_position[$clog2(FrameCycles)-1:0] == 0) begin
      if ($urandom_range(0, 49) == 0 || (Stopped < NumInputs && input_on == '0)) begin
        input_on = NumInputs'($urandom);
      end
    end
  endtask

  // with a stopped input the channelizers follow their contract: quiet after a
  // reset and back with a whole frame
  task automatic pulse_reset();
    rst_n = 1'b0;
    grid_position = '0 - PositionW'(BinsDelay);
    if (Stopped < NumInputs) input_on = '0;
  endtask

  // checks
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned observed_data = 0;
  int unsigned observed_resets = 0;
  int unsigned others_differ = 0;
  int unsigned stopped_pairs = 0;
  int unsigned restarts = 0;
  logic [NumInputs-1:0] run_b_last = '1;

  always @(posedge clk) begin
    if (rst_n && Stopped < NumInputs) begin
      if (pairs[Stopped].valid && !run_b[Stopped]) stopped_pairs++;
      if (run_b[Stopped] && !run_b_last[Stopped]) restarts++;
    end
    run_b_last <= run_b;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(token_a.channel) == Observed) begin
        if (token_a == token_b) begin
          passed++;
        end else begin
          failed++;
          $error("observed token differs: a %h b %h", token_a, token_b);
        end
        if (token_a.data_valid) observed_data++;
        if (token_a.channel_reset) observed_resets++;
      end else if (token_a != token_b) begin
        others_differ++;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    grid_position = '0 - PositionW'(BinsDelay);
    input_on = (Stopped < NumInputs) ? '0 : '1;
    for (int c = 0; c < NumChannels; c++) begin
      cfg_a[c] = random_cfg();
      cfg_b[c] = random_cfg();
    end
    if (Stopped < NumInputs) cfg_a[Observed] = observed_cfg();
    reset_a = '0;
    reset_b = '0;
    run_b = '1;
    drive();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive();
      if (cycle == Cycles / 2) begin
        pulse_reset();
        @(negedge clk);
        drive();
        rst_n = 1'b1;
      end
    end

    // the run must have carried data and resets, and the other channels must have differed
    if (observed_data == 0) begin
      failed++;
      $error("no data token in the observed slot");
    end
    if (observed_resets == 0) begin
      failed++;
      $error("no reset token in the observed slot");
    end
    if (others_differ == 0) begin
      failed++;
      $error("the other slots never differed, so the run shows nothing");
    end
    if (Stopped < NumInputs && (stopped_pairs == 0 || restarts == 0)) begin
      failed++;
      $error("input %0d never stopped and came back in copy b", Stopped);
    end
    $display("observed tokens %0d, with data %0d, with reset %0d, other tokens that differed %0d",
             passed + failed, observed_data, observed_resets, others_differ);
    if (Stopped < NumInputs) begin
      $display("input %0d in copy b: %0d pairs held back, %0d restarts", Stopped, stopped_pairs,
               restarts);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isolation check failed");
    $finish;
  end

endmodule
