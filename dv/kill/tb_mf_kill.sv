module tb_mf_kill
  import cbm_pkg::*;
();

  localparam int NumChannels = 2;
  localparam int Slots = 8;
  localparam int Taps = 33;
  localparam int Unique = 17;
  localparam int Latency = 7;
  localparam longint OutMax = 131071;
  localparam longint OutMin = -131072;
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

  mf_token_t token_in;
  mf_token_t token_out;
  chan_cfg_t chan_cfg[NumChannels];
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;
  logic [NumChannels-1:0] saturation;

  cbm_mf #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .token_i(token_in),
      .chan_cfg_i(chan_cfg),
      .ram_req_i(ram_req),
      .ram_rsp_o(ram_rsp),
      .token_o(token_out),
      .saturation_o(saturation)
  );

  // model state
  longint coef[Slots][Unique];
  longint history_re[Slots][Taps];
  longint history_im[Slots][Taps];

  typedef struct {
    longint due;
    int channel;
    bit data_valid;
    bit channel_reset;
    longint re;
    longint im;
    bit clipped;
  } expect_t;

  expect_t expected[$];

  function automatic longint tap_weight(int channel, int k);
    return (k < Unique) ? coef[channel][k] : coef[channel][Taps - 1 - k];
  endfunction

  function automatic longint filter_output(longint acc, output bit clipped);
    longint value;
    value = (acc + (longint'(1) << 15)) >>> 16;
    clipped = (value > OutMax) || (value < OutMin);
    if (value > OutMax) return OutMax;
    if (value < OutMin) return OutMin;
    return value;
  endfunction

  // coefficient port
  task automatic ram_access(input bit write, input int channel, input int tap, input int high,
                            input longint data, output bit err, output longint rdata);
    ram_req.req <= 1'b1;
    ram_req.we <= write;
    ram_req.addr <= RamAddrW'((high << 8) | (channel << 5) | tap);
    ram_req.wdata <= ApbDataW'(data);
    @(posedge clk);
    while (!ram_rsp.ack) @(posedge clk);
    err = ram_rsp.err;
    rdata = longint'(signed'(ram_rsp.rdata));
    ram_req <= '0;
    @(posedge clk);
  endtask

  task automatic write_coef(input int channel, input int tap, input longint value);
    bit err;
    longint rdata;
    ram_access(1'b1, channel, tap, 0, value, err, rdata);
    u_check.check(!err, $sformatf("coefficient write ch%0d tap%0d refused", channel, tap));
    ram_access(1'b0, channel, tap, 0, 0, err, rdata);
    u_check.check(!err && rdata == value, $sformatf(
          "coefficient ch%0d tap%0d reads %0d, wrote %0d", channel, tap, rdata, value));
    coef[channel][tap] = value;
  endtask

  // one slot: the token cycle and its empty second cycle
  task automatic send(input int channel, input bit data_valid, input bit channel_reset,
                      input longint re, input longint im);
    expect_t item;
    longint acc_re;
    longint acc_im;
    bit clip_re;
    bit clip_im;

    token_in <= '0;
    token_in.slot <= 1'b1;
    token_in.channel <= channel_t'(channel);
    token_in.frame <= frame_t'(cycle);
    token_in.data_valid <= data_valid;
    token_in.channel_reset <= channel_reset;
    token_in.gen <= gen_t'(channel_reset);
    token_in.sample.re <= DemodW'(data_valid ? re : 0);
    token_in.sample.im <= DemodW'(data_valid ? im : 0);

    if (channel < NumChannels) begin
      for (int k = Taps - 1; k > 0; k--) begin
        history_re[channel][k] = channel_reset ? 0 : history_re[channel][k-1];
        history_im[channel][k] = channel_reset ? 0 : history_im[channel][k-1];
      end
      history_re[channel][0] = data_valid ? re : 0;
      history_im[channel][0] = data_valid ? im : 0;
      acc_re = 0;
      acc_im = 0;
      for (int k = 0; k < Taps; k++) begin
        acc_re += tap_weight(channel, k) * history_re[channel][k];
        acc_im += tap_weight(channel, k) * history_im[channel][k];
      end
      item.re = data_valid ? filter_output(acc_re, clip_re) : 0;
      item.im = data_valid ? filter_output(acc_im, clip_im) : 0;
      item.clipped = data_valid && (clip_re || clip_im);
    end else begin
      item.re = 0;
      item.im = 0;
      item.clipped = 1'b0;
    end
    item.due = cycle + Latency + 1;
    item.channel = channel;
    item.data_valid = data_valid;
    item.channel_reset = channel_reset;
    expected.push_back(item);

    @(posedge clk);
    token_in.slot <= 1'b0;
    @(posedge clk);
  endtask

  // output check
  always @(posedge clk) begin
    if (rst_n && token_out.slot) begin
      expect_t item;
      if (expected.size() == 0) begin
        u_check.check(1'b0, "output token with none expected");
      end else begin
        item = expected.pop_front();
        u_check.check(cycle == item.due, $sformatf(
              "token of ch%0d out at %0d, due %0d", item.channel, cycle, item.due));
        u_check.check(int'(token_out.channel) == item.channel, "output channel");
        u_check.check(token_out.data_valid == item.data_valid, "output data_valid");
        u_check.check(token_out.channel_reset == item.channel_reset, "output channel_reset");
        u_check.check(
            longint'(token_out.sample.re) == item.re && longint'(token_out.sample.im) == item.im,
              $sformatf("ch%0d%s sample %0d,%0d, expected %0d,%0d", item.channel,
                        item.channel_reset ? " reset token" : "", token_out.sample.re,
                        token_out.sample.im, item.re, item.im));
        for (int c = 0; c < NumChannels; c++) begin
          u_check.check(saturation[c] == (item.clipped && c == item.channel), $sformatf(
                "saturation flag of ch%0d", c));
        end
      end
    end else if (rst_n) begin
      u_check.check(saturation == '0, "saturation flag outside a token");
    end
  end

  // a frame of eight slots, channels at or above NumChannels without data as in the small build
  task automatic send_frame(input longint scale, input bit [Slots-1:0] resets);
    for (int s = 0; s < Slots; s++) begin
      longint re;
      longint im;
      re = $signed($urandom) % scale;
      im = $signed($urandom) % scale;
      send(s, s < NumChannels, resets[s], re, im);
    end
  endtask

  task automatic set_enable(input bit enable);
    for (int c = 0; c < NumChannels; c++) chan_cfg[c].enable <= enable;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    bit err;
    longint rdata;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    token_in = '0;
    ram_req = '0;
    for (int c = 0; c < NumChannels; c++) chan_cfg[c] = '0;
    for (int c = 0; c < Slots; c++) begin
      for (int k = 0; k < Unique; k++) coef[c][k] = 0;
      for (int k = 0; k < Taps; k++) begin
        history_re[c][k] = 0;
        history_im[c][k] = 0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // absent channel windows read as zero and take writes without error
    for (int c = NumChannels; c < Slots; c++) begin
      ram_access(1'b1, c, 3, 0, 12345, err, rdata);
      u_check.check(!err, $sformatf("write to absent ch%0d refused", c));
      ram_access(1'b0, c, 3, 0, 0, err, rdata);
      u_check.check(!err && rdata == 0, $sformatf(
            "absent ch%0d reads %0d, err %0d", c, rdata, err));
    end

    // refused accesses: tap past the center, upper address bits, enabled channel
    ram_access(1'b1, 0, Unique, 0, 5, err, rdata);
    u_check.check(err && rdata == 0, "write to tap 17 accepted");
    ram_access(1'b0, 1, 2, 3, 0, err, rdata);
    u_check.check(err && rdata == 0, "read with address bits 11:8 set accepted");
    set_enable(1'b1);
    ram_access(1'b1, 0, 4, 0, 77, err, rdata);
    u_check.check(err && rdata == 0, "write to an enabled channel accepted");
    set_enable(1'b0);
    ram_access(1'b0, 0, 4, 0, 0, err, rdata);
    u_check.check(!err && rdata == 0, "write to an enabled channel changed the coefficient");

    // center tap of one half, so odd samples sit exactly on the rounding step
    write_coef(0, Unique - 1, 32768);
    write_coef(1, Unique - 1, -32768);
    set_enable(1'b1);
    for (int f = 0; f < 40; f++) begin
      for (int s = 0; s < Slots; s++) begin
        longint re;
        longint im;
        re = 2 * ($signed($urandom) % 60000) + 1;
        im = 2 * ($signed($urandom) % 60000) - 1;
        send(s, s < NumChannels, 1'b0, re, im);
      end
    end

    // random taps, then reset tokens into full delay lines
    set_enable(1'b0);
    for (int c = 0; c < NumChannels; c++) begin
      for (int k = 0; k < Unique; k++) write_coef(c, k, $signed($urandom) % 40000);
    end
    set_enable(1'b1);
    for (int f = 0; f < 120; f++) begin
      bit [Slots-1:0] resets;
      resets = (f % 37 == 36) ? 8'b0000_0001 : ((f % 41 == 40) ? 8'b0000_0010 : '0);
      send_frame((f % 5 == 4) ? 131072 : 20000, resets);
    end

    // tokens without data shift zeros into the line
    for (int f = 0; f < 10; f++) begin
      for (int s = 0; s < Slots; s++) send(s, 1'b0, 1'b0, 0, 0);
      send_frame(131072, 8'b0000_0011);
    end

    repeat (Latency + 4) @(posedge clk);
    u_check.check(expected.size() == 0, $sformatf("%0d tokens never came out", expected.size()));
    u_check.check(cycle < Watchdog, "cycle watchdog");
    u_check.report("matched filter", "matched filter checks: ");
  end

endmodule
