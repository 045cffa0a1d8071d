module tb_chz_kill
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
();

  localparam int Taps = 512;
  localparam int CoefMax = 131071;
  localparam logic [AdcW-1:0] AdcZero = AdcW'(1) << (AdcW - 1);
  localparam int Trials = 4;
  localparam longint Watchdog = 200000;

  logic clk;
  logic rst_n = 1'b0;
  longint cycle;

  cbm_tb_clock #(
      .WatchdogCycles(Watchdog)
  ) u_clock (
      .rst_ni (rst_n),
      .clk_o  (clk),
      .cycle_o(cycle)
  );

  cbm_tb_checker #(.ErrorLimit(20)) u_check (.cycle_i(cycle));

  logic soft_rst = 1'b0;
  chz_cfg_t cfg;
  logic [AdcW-1:0] adc_data = AdcZero;
  logic adc_valid = 1'b1;
  frame_t frame = '0;
  logic [FftIndexW-1:0] frame_phase = '0;
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;
  bin_pair_t bin_pair;
  chz_events_t events;

  cbm_chz dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .soft_rst_i(soft_rst),
      .cfg_i(cfg),
      .adc_data_i(adc_data),
      .adc_valid_i(adc_valid),
      .adc_overrange_i(1'b0),
      .frame_i(frame),
      .frame_phase_i(frame_phase),
      .ram_req_i(ram_req),
      .ram_rsp_o(ram_rsp),
      .bins_o(bin_pair),
      .events_o(events)
  );

  always @(posedge clk) begin
    frame_phase <= frame_phase + 1'b1;
    if (frame_phase == '1) frame <= frame + 1'b1;
  end

  // bins delivered while the input is loud, and nonzero bins once it is quiet
  bit quiet = 1'b0;
  int loud_nonzero = 0;
  int quiet_pairs = 0;
  int quiet_nonzero = 0;

  always @(posedge clk) begin
    if (rst_n && bin_pair.valid) begin
      bit nonzero;
      nonzero = bin_pair.sample_even != '0 || bin_pair.sample_odd != '0;
      if (quiet) begin
        quiet_pairs++;
        if (nonzero) begin
          quiet_nonzero++;
          if (quiet_nonzero < 5) $display("%0d: frame %0d bin %0d nonzero after the soft reset",
                                         cycle, bin_pair.frame, bin_pair.bin_even);
        end
      end else if (nonzero) begin
        loud_nonzero++;
      end
    end
  end

  task automatic write_tap(input int tap, input int value);
    @(negedge clk);
    ram_req.req <= 1'b1;
    ram_req.we <= 1'b1;
    ram_req.addr <= RamAddrW'(tap);
    ram_req.wdata <= ApbDataW'(value);
    do @(negedge clk); while (!ram_rsp.ack);
    u_check.check(!ram_rsp.err, $sformatf("write of tap %0d refused", tap));
    ram_req <= '0;
    @(negedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    ram_req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // full-scale taps of alternating sign, so any history sample reaches the bins
    for (int j = 0; j < Taps; j++) write_tap(j, (j % 2) ? -CoefMax : CoefMax);
    @(negedge clk);
    cfg.enable <= 1'b1;

    for (int trial = 0; trial < Trials; trial++) begin
      // loud input fills the history
      quiet = 1'b0;
      repeat (40 * FrameCycles) begin
        @(negedge clk);
        adc_data <= AdcW'($urandom);
      end

      // soft reset in a random phase; from its cycle on the input is zero
      repeat ($urandom_range(FrameCycles - 1)) @(negedge clk);
      @(negedge clk);
      soft_rst <= 1'b1;
      adc_data <= AdcZero;
      @(negedge clk);
      soft_rst <= 1'b0;
      quiet = 1'b1;
      repeat (45 * FrameCycles) @(negedge clk);
    end

    u_check.check(loud_nonzero > 0, "no nonzero bins from the loud input");
    u_check.check(quiet_pairs >= Trials * 40 * FrameCycles, $sformatf(
          "only %0d bin pairs after the soft resets", quiet_pairs));
    u_check.check(quiet_nonzero == 0, $sformatf(
          "%0d bin pairs nonzero with a zero input after a soft reset", quiet_nonzero));
    u_check.check(cycle < Watchdog, "cycle watchdog");
    u_check.report("channelizer soft reset", "channelizer soft reset checks: ", $sformatf(
                   ", %0d quiet bin pairs", quiet_pairs));
  end

endmodule
