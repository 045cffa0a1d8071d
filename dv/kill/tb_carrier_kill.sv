module tb_carrier_kill
  import cbm_pkg::*;
();

  localparam int NumChannels = 2;
  localparam int Slots = 8;
  localparam int WarmStrobes = 16;
  localparam int RestartStrobes = 1024;
  localparam int Restarts = 3;
  localparam int CorrLatency = 14;
  localparam longint Watchdog = 4000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $error("%0d: %s", cycle, what);
    end
  endtask

  chan_cfg_t cfg[NumChannels];
  mf_token_t mf;
  interp_token_t interp;
  symbol_token_t symbol;
  carrier_corr_t corr[NumChannels];
  logic [NumChannels-1:0] lock_loss;

  cbm_timing #(
      .NumChannels(NumChannels)
  ) u_timing (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .mf_i(mf),
      .interp_o(interp)
  );

  cbm_carrier #(
      .NumChannels(NumChannels)
  ) u_carrier (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .interp_i(interp),
      .symbol_o(symbol),
      .corr_o(corr),
      .lock_loss_o(lock_loss)
  );

  // ready on-time strobes of channel 0 since its reset token, and the frequency word after each
  int on_time_count = 0;
  bit counting = 1'b0;
  longint freq_after[$];
  int lock_tokens = 0;

  always @(posedge clk) begin
    if (rst_n && interp.slot && interp.channel == '0) begin
      if (interp.channel_reset) begin
        counting = 1'b1;
        on_time_count = 0;
        freq_after.delete();
      end
      if (counting && interp.strobe && interp.on_time) begin
        on_time_count++;
        if (on_time_count > WarmStrobes) begin
          fork
            begin
              repeat (CorrLatency + 2) @(posedge clk);
              freq_after.push_back(longint'(corr[0].freq));
            end
          join_none
        end
      end
    end
    if (rst_n && symbol.slot && symbol.car_lock) lock_tokens++;
  end

  initial begin
    int gen;
    longint frame;
    longint jump_max;
    int jump_at;

    mf = '0;
    for (int c = 0; c < NumChannels; c++) begin
      cfg[c] = '0;
      cfg[c].enable = 1'b1;
      cfg[c].interval = IntervalW'(64'h215555);
      cfg[c].tr_kp = 16'h6471;
      cfg[c].tr_ki = 16'h1FAC;
      cfg[c].cr_kp = 16'h5C86;
      cfg[c].cr_ki = 16'h5F68;
      cfg[c].cr_kf = 16'h7E85;
      cfg[c].fll_enable = 1'b1;
      cfg[c].sym_lock_on = 16'h0800;
      cfg[c].sym_lock_off = 16'h0400;
      cfg[c].car_lock_on = 16'h0800;
      cfg[c].car_lock_off = 16'h0400;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // noise alone, so carrier lock never comes and the loop restarts every 1024 ready strobes
    gen = 0;
    frame = 100;
    while (on_time_count < WarmStrobes + Restarts * RestartStrobes + 8
           && cycle < Watchdog) begin
      for (int s = 0; s < Slots; s++) begin
        mf <= '0;
        mf.slot <= 1'b1;
        mf.channel <= channel_t'(s);
        mf.frame <= frame_t'(frame);
        mf.data_valid <= s < NumChannels;
        mf.channel_reset <= (frame == 100) && s < NumChannels;
        mf.gen <= gen_t'(1);
        mf.sample.re <= DemodW'($signed($urandom % 40001) - 20000);
        mf.sample.im <= DemodW'($signed($urandom % 40001) - 20000);
        @(posedge clk);
        mf.slot <= 1'b0;
        @(posedge clk);
      end
      frame++;
    end
    repeat (CorrLatency + 8) @(posedge clk);

    check(lock_tokens == 0, $sformatf("carrier lock on %0d tokens of noise", lock_tokens));
    check(freq_after.size() >= Restarts * RestartStrobes, $sformatf(
          "only %0d ready strobes", freq_after.size()));

    // the restart clears F before its strobe's own update, the largest step of its stretch
    for (int r = 1; r <= Restarts && freq_after.size() >= r * RestartStrobes; r++) begin
      jump_max = -1;
      jump_at = -1;
      for (int k = (r - 1) * RestartStrobes + 1; k < r * RestartStrobes + 8 && k < freq_after.size(); k++) begin
        longint jump;
        jump = freq_after[k] - freq_after[k-1];
        if (jump < 0) jump = -jump;
        if (jump > jump_max) begin
          jump_max = jump;
          jump_at = k + 1;
        end
      end
      $display("restart %0d: largest step %0d at ready strobe %0d, after it %0d", r, jump_max,
               jump_at, freq_after[jump_at-1]);
      check(jump_at == r * RestartStrobes, $sformatf(
            "restart %0d at ready strobe %0d, expected %0d", r, jump_at, r * RestartStrobes));
    end

    check(cycle < Watchdog, "cycle watchdog");
    $display("carrier restart checks: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "carrier restart test failed");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "cycle watchdog");
  end

endmodule
