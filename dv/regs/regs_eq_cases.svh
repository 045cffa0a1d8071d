  localparam logic [15:0] AddrSoftReset = 16'h0010;
  localparam logic [15:0] AddrSelEqSettle = 16'h082C;
  localparam logic [15:0] EqCtrl = 16'h60;
  localparam logic [15:0] EqStatus = 16'h70;
  localparam logic [15:0] EqClear = 16'h74;
  localparam logic [15:0] EqIsi0 = 16'h78;
  localparam logic [15:0] EqIsi1 = 16'h7C;
  localparam int unsigned EqTapWords = 48;
  localparam int unsigned EqWindowWords = 64;
  localparam logic [31:0] EqOnAdapt = 32'h0000_0A03;
  localparam logic [31:0] EqOnly = 32'h0000_0A01;
  localparam logic [31:0] EqAdaptOnly = 32'h0000_0A02;
  localparam logic [31:0] EqOff = 32'h0000_0A00;

  function automatic logic [15:0] chan_addr(int unsigned c, logic [15:0] offset);
    return 16'h0400 + 16'(c) * 16'h80 + offset;
  endfunction

  function automatic logic [15:0] tap_addr(int unsigned c, int unsigned word);
    return 16'h2800 + 16'(c) * 16'h100 + 16'(4 * word);
  endfunction

  typedef struct {
    logic [15:0] offset;
    int unsigned window;
    int unsigned access;
    logic [31:0] reset;
  } eq_reg_t;

  // the equalizer's registers as the specification gives them
  eq_reg_t eq_regs[$] = '{
      '{16'h60, 2, AccessSh, 32'h0000_0A00},
      '{16'h64, 2, AccessSh, 32'hF41F_058B},
      '{16'h68, 2, AccessSh, 32'h2827_2827},
      '{16'h6C, 2, AccessSh, 32'h058B_F41F},
      '{16'h70, 2, AccessRo, 32'h0000_0000},
      '{16'h74, 2, AccessW1p, 32'h0000_0000},
      '{16'h78, 2, AccessSh, 32'h0000_0000},
      '{16'h7C, 2, AccessSh, 32'h0000_0000},
      '{16'h2C, 3, AccessSh, 32'h0000_1388}
  };

  // the header's table and the block both hold the specification's reset values
  task automatic eq_reset_values();
    foreach (eq_regs[i]) begin
      int found;
      found = -1;
      foreach (map[j])
        if (map[j].window == eq_regs[i].window && map[j].offset == 32'(eq_regs[i].offset)) found = j;
      u_check.check(found >= 0, $sformatf("header has no register at offset 0x%02h of window %0d",
                                          eq_regs[i].offset, eq_regs[i].window));
      if (found < 0) continue;
      u_check.check(map[found].has_reset && map[found].reset == eq_regs[i].reset &&
                        map[found].access == eq_regs[i].access,
                    $sformatf("header %s: access %0d reset 0x%08h, specification %0d 0x%08h",
                              map[found].name, map[found].access, map[found].reset,
                              eq_regs[i].access, eq_regs[i].reset));
      for (int unsigned k = 0; k < window_count(eq_regs[i].window, NumInputs, NumChannels); k++)
        expect_read(window_base(eq_regs[i].window, k) + eq_regs[i].offset, eq_regs[i].reset,
                    {map[found].name, " at reset"});
    end
    for (int c = 0; c < NumChannels; c++)
      for (int w = 0; w < EqTapWords; w++) expect_read(tap_addr(c, w), 32'h0, "tap at reset");
  endtask

  task automatic eq_unmapped_words();
    logic [31:0] data;
    logic err;
    for (int c = 0; c < 3; c++) begin
      for (int w = EqTapWords; w < EqWindowWords; w++) begin
        u_apb.read(tap_addr(c, w), data, err);
        u_check.check(err === 1'b1 && data === 32'h0, $sformatf(
              "channel %0d tap word %0d read: PSLVERR %b, PRDATA 0x%08h", c, w, err, data));
        expect_error(1'b1, tap_addr(c, w), 4'hF, "unmapped tap word");
      end
    end
    expect_error(1'b1, tap_addr(0, 3), 4'b0111, "partial tap write");
    expect_error(1'b1, tap_addr(1, 0), 4'b0001, "partial tap write");
    expect_read(tap_addr(0, 3), 32'h0, "tap after a partial write");
  endtask

  // writes refused exactly while ON and ADAPT are both applied
  task automatic eq_tap_writes();
    logic [31:0] values[4];
    values = '{32'h07FF_FFFF, 32'hF800_0000, 32'h0000_1234, 32'hFFFF_EDCC};
    foreach (values[i]) begin
      wr(tap_addr(0, 2 * i), values[i]);
      wr(tap_addr(1, 47 - i), values[i]);
    end
    foreach (values[i]) begin
      expect_read(tap_addr(0, 2 * i), values[i], "tap written with the equalizer off");
      expect_read(tap_addr(1, 47 - i), values[i], "tap written with the equalizer off");
    end

    // a shadow word alone changes nothing
    wr(chan_addr(0, EqCtrl), EqOnAdapt);
    wr(tap_addr(0, 9), 32'h0000_0555);
    expect_read(tap_addr(0, 9), 32'h0000_0555, "tap written with ON and ADAPT in the shadow only");

    wr(AddrCommit, 32'h2);
    expect_error(1'b1, tap_addr(0, 9), 4'hF, "tap write with ON and ADAPT applied");
    expect_error(1'b1, tap_addr(0, 0), 4'hF, "tap write with ON and ADAPT applied");
    expect_read(tap_addr(0, 9), 32'h0000_0555, "tap after a refused write");
    expect_read(tap_addr(0, 0), values[0], "tap after a refused write");
    wr(tap_addr(1, 20), 32'h0000_0777);
    expect_read(tap_addr(1, 20), 32'h0000_0777, "other channel's tap while channel 0 adapts");

    wr(chan_addr(0, EqCtrl), EqOnly);
    wr(AddrCommit, 32'h2);
    wr(tap_addr(0, 9), 32'h0000_0666);
    expect_read(tap_addr(0, 9), 32'h0000_0666, "tap written with ADAPT clear");

    wr(chan_addr(0, EqCtrl), EqAdaptOnly);
    wr(AddrCommit, 32'h2);
    wr(tap_addr(0, 9), 32'h0000_0999);
    expect_read(tap_addr(0, 9), 32'h0000_0999, "tap written with ON clear");

    // absent channel: the window reads zero and takes writes without effect
    wr(tap_addr(2, 0), 32'h0000_1111);
    expect_read(tap_addr(2, 0), 32'h0, "tap of an absent channel");
  endtask

  function automatic int unsigned settle_count(logic [31:0] status);
    return status[31:16];
  endfunction

  task automatic wait_count(input int unsigned channel, input int unsigned count,
                            output logic [31:0] status);
    int unsigned polls;
    polls = 0;
    do begin
      idle(50);
      rd(chan_addr(channel, EqStatus), status);
      polls++;
    end while (settle_count(status) < count && polls < 400);
  endtask

  // the settle count runs on the channel's outputs whatever the lock, and restarts at every change
  task automatic eq_settle();
    logic [31:0] status;
    logic [31:0] later;
    int unsigned count;

    for (int c = 0; c < NumChannels; c++)
      for (int t = 0; t < MfUnique; t++) wr(AddrMfCoef + 16'(c * 16'h80 + 4 * t), 32'h0);
    for (int t = 0; t < ProtoTaps; t++) wr(AddrWinCoef + 16'(4 * t), 32'h0);
    wr(AddrSelEqSettle, 32'd16);
    wr(chan_addr(0, EqCtrl), EqOnly);
    wr(chan_addr(1, EqCtrl), EqOff);
    wr(AddrCommit, 32'h2);
    wr(AddrChzCtrl, 32'h0000_1003);
    wr(AddrChanCtrl, 32'h1);
    wr(chan_addr(1, 16'h00), 32'h1);

    wait_count(0, 16, status);
    u_check.check(status[3:0] == 4'b1101 && settle_count(status) >= 16, $sformatf(
          "channel 0 on and settled at 16 symbols: 0x%08h", status));
    rd(chan_addr(1, EqStatus), status);
    u_check.check(status[2:0] == 3'b000, $sformatf(
          "channel 1 with the equalizer off: 0x%08h", status));

    // a commit that leaves the equalizer as it is
    rd(chan_addr(0, EqStatus), status);
    wr(AddrCommit, 32'h2);
    idle(400);
    rd(chan_addr(0, EqStatus), later);
    u_check.check(settle_count(later) > settle_count(status), $sformatf(
          "count 0x%08h, then 0x%08h after a commit without change", status, later));

    wr(chan_addr(0, EqClear), 32'h1);
    idle(40);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(settle_count(status) < 3 && !status[2], $sformatf(
          "clear restarts the count: 0x%08h", status));
    expect_read(chan_addr(0, EqClear), 32'h0, "EQ_CLEAR reads zero");
    expect_read(tap_addr(0, 9), 32'h0, "tap after the clear");

    wait_count(0, 8, status);
    wr(tap_addr(0, 5), 32'h0000_0042);
    idle(40);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(settle_count(status) < 3, $sformatf("tap write restarts the count: 0x%08h",
                                                      status));

    wait_count(0, 8, status);
    wr(chan_addr(0, EqCtrl), 32'h0000_0C01);
    wr(AddrCommit, 32'h2);
    idle(40);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(settle_count(status) < 3, $sformatf("step commit restarts the count: 0x%08h",
                                                      status));

    wait_count(0, 8, status);
    wr(chan_addr(0, 16'h64), 32'hF41F_058C);
    wr(AddrCommit, 32'h2);
    idle(40);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(settle_count(status) < 3, $sformatf(
          "pulse constant commit restarts the count: 0x%08h", status));

    // off: not settled, the path kept until a channel reset
    wr(chan_addr(0, EqCtrl), EqOff);
    wr(AddrCommit, 32'h2);
    idle(100);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[3:0] == 4'b1000, $sformatf("off keeps the equalized path: 0x%08h",
                                                    status));
    wr(AddrSoftReset, 32'h1 << 8);
    idle(100);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[3:0] == 4'b0000, $sformatf("channel reset leaves the undelayed path: 0x%08h",
                                                    status));

    // a channel reset with the equalizer on sets the equalized path, without touching channel 1
    wr(chan_addr(1, EqCtrl), EqOnly);
    wr(AddrCommit, 32'h2);
    wait_count(1, 12, status);
    count = settle_count(status);
    wr(AddrSoftReset, 32'h1 << 9);
    idle(100);
    rd(chan_addr(1, EqStatus), status);
    u_check.check(status[3:0] == 4'b1001 && settle_count(status) < count, $sformatf(
          "channel 1 after its reset: 0x%08h", status));
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[3:0] == 4'b0000, $sformatf("channel 0 after channel 1's reset: 0x%08h",
                                                    status));

    // a retune acts as the reset
    wait_count(1, 12, status);
    count = settle_count(status);
    wr(chan_addr(1, 16'h04), 32'h0001_0700);
    wr(AddrCommit, 32'h2);
    idle(50);
    rd(chan_addr(1, EqStatus), later);
    u_check.check(later[3:0] == 4'b1001 && settle_count(later) < count && settle_count(later) < 8,
                  $sformatf("channel 1 after its retune: 0x%08h", later));

    // settle threshold at its full width
    wr(AddrSelEqSettle, 32'hFFFF_FFFF);
    expect_read(AddrSelEqSettle, 32'h0000_FFFF, "SEL_EQ_SETTLE holds 16 bits");
    wr(AddrCommit, 32'h2);
    rd(chan_addr(1, EqStatus), status);
    u_check.check(!status[2], $sformatf("not settled below a threshold of 65535: 0x%08h", status));

    wr(AddrChanCtrl, 32'h0);
    wr(chan_addr(1, 16'h00), 32'h0);
    wr(AddrChzCtrl, 32'h0000_1002);
    wr(AddrSelEqSettle, 32'h0000_1388);
    wr(chan_addr(0, EqCtrl), EqOff);
    wr(chan_addr(1, EqCtrl), EqOff);
    wr(chan_addr(0, 16'h64), 32'hF41F_058B);
    wr(chan_addr(1, 16'h04), 32'h0001_0100);
    wr(AddrCommit, 32'h2);
  endtask

  // the step field reads back as written, a value below 4 included
  task automatic eq_control_fields();
    wr(chan_addr(1, EqCtrl), 32'hFFFF_FFFF);
    expect_read(chan_addr(1, EqCtrl), 32'h0000_0F03, "EQ_CTRL fields");
    wr(chan_addr(1, EqCtrl), 32'h0000_0100);
    expect_read(chan_addr(1, EqCtrl), 32'h0000_0100, "EQ_CTRL step 1");
    wr(chan_addr(1, EqCtrl), EqOff);
  endtask

  // the interference constants go through the shadow like the pulse constants
  task automatic eq_isi_commit();
    wr(chan_addr(1, EqIsi0), 32'hFCF3_00D5);
    wr(chan_addr(1, EqIsi1), 32'hFFFF_005A);
    expect_read(chan_addr(1, EqIsi1), 32'h0000_005A, "EQ_ISI1 upper half");
    wr(AddrCfgView, 32'h1);
    expect_read(chan_addr(1, EqIsi0), 32'h0, "EQ_ISI0 active before the commit");
    expect_read(chan_addr(1, EqIsi1), 32'h0, "EQ_ISI1 active before the commit");
    wr(AddrCommit, 32'h2);
    expect_read(chan_addr(1, EqIsi0), 32'hFCF3_00D5, "EQ_ISI0 active after the commit");
    expect_read(chan_addr(1, EqIsi1), 32'h0000_005A, "EQ_ISI1 active after the commit");
    expect_read(chan_addr(0, EqIsi0), 32'h0, "EQ_ISI0 of the other channel");
    wr(AddrCfgView, 32'h0);
    wr(chan_addr(1, EqIsi0), 32'h0);
    wr(chan_addr(1, EqIsi1), 32'h0);
    wr(AddrCommit, 32'h2);
  endtask

  task automatic test_equalizer();
    eq_reset_values();
    eq_unmapped_words();
    eq_control_fields();
    eq_isi_commit();
    eq_tap_writes();
    eq_settle();
  endtask
