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
  localparam int unsigned Cycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  bin_pair_t pairs[NumInputs];
  bin_sample_t sample_even_b[NumInputs];
  bin_sample_t sample_odd_b[NumInputs];
  chan_cfg_t cfg_a[NumChannels];
  chan_cfg_t cfg_b[NumChannels];
  logic [NumChannels-1:0] reset_a;
  logic [NumChannels-1:0] reset_b;
  token_t token_a;
  token_t token_b;

  cbm_seq_isolation #(
      .NumInputs  (NumInputs),
      .NumChannels(NumChannels),
      .Observed   (Observed)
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

  function automatic chan_cfg_t random_cfg();
    chan_cfg_t cfg;
    cfg = '0;
    cfg.enable = ($urandom_range(0, 7) != 0);
    cfg.input_sel = InputW'($urandom_range(0, NumInputs - 1));
    cfg.bin = BinW'($urandom);
    return cfg;
  endfunction

  // stimulus
  frame_t frame;
  int unsigned phase;
  logic [NumInputs-1:0] input_on;

  task automatic drive();
    chan_cfg_t   observed;
    int unsigned sel;
    for (int i = 0; i < NumInputs; i++) begin
      pairs[i].valid = input_on[i];
      pairs[i].frame = frame;
      pairs[i].bin_even = BinW'(2 * phase);
      pairs[i].sample_even = random_sample();
      pairs[i].sample_odd = random_sample();
      sample_even_b[i] = random_sample();
      sample_odd_b[i] = random_sample();
    end

    if ($urandom_range(0, 299) == 0) begin
      cfg_a[Observed] = random_cfg();
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (c != Observed) begin
        if ($urandom_range(0, 19) == 0) cfg_a[c] = random_cfg();
        if ($urandom_range(0, 19) == 0) cfg_b[c] = random_cfg();
        reset_a[c] = ($urandom_range(0, 63) == 0);
        reset_b[c] = ($urandom_range(0, 63) == 0);
      end
    end
    cfg_b[Observed] = cfg_a[Observed];
    reset_a[Observed] = ($urandom_range(0, 499) == 0);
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

    phase = (phase + 1) % FrameCycles;
    if (phase == 0) begin
      frame = frame + 1'b1;
      if ($urandom_range(0, 49) == 0) begin
        input_on = NumInputs'($urandom);
      end
    end
  endtask

  // checks
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned observed_data = 0;
  int unsigned observed_resets = 0;
  int unsigned others_differ = 0;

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
    frame = FrameW'($urandom);
    phase = $urandom_range(0, FrameCycles - 1);
    input_on = '1;
    for (int c = 0; c < NumChannels; c++) begin
      cfg_a[c] = random_cfg();
      cfg_b[c] = random_cfg();
    end
    reset_a = '0;
    reset_b = '0;
    drive();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive();
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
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
    $display("observed tokens %0d, with data %0d, with reset %0d, other tokens that differed %0d",
             passed + failed, observed_data, observed_resets, others_differ);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isolation check failed");
    $finish;
  end

endmodule
