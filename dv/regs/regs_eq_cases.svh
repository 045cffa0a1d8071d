  localparam logic [15:0] AddrSoftReset = 16'h0010;
  localparam logic [15:0] AddrSelEqSettle = 16'h082C;
  localparam logic [15:0] ChanFlags = 16'h38;
  localparam logic [15:0] EqCtrl = 16'h60;
  localparam logic [15:0] EqSearch = 16'h64;
  localparam logic [15:0] EqStatus = 16'h70;
  localparam logic [15:0] EqClear = 16'h74;
  localparam logic [31:0] EqCtrlReset = 32'h0007_DC00;
  localparam logic [31:0] EqSearchReset = 32'h100A_0C30;
  localparam logic [31:0] EqSettleReset = 32'h0000_1388;
  localparam logic [31:0] EqOnAdapt = EqCtrlReset | 32'h3;
  localparam logic [31:0] EqOnly = EqCtrlReset | 32'h1;
  localparam logic [31:0] EqAdaptOnly = EqCtrlReset | 32'h2;
  localparam logic [31:0] EqOff = EqCtrlReset;
  localparam int unsigned EstWords = 5;
  localparam int unsigned EstState = 4;
  localparam int unsigned EstWindowWords = 64;
  localparam int unsigned TableWords = 512;
  localparam int unsigned EchoTracking = 2;
  localparam int unsigned EchoLimit = 3;

  // an estimate access waits at most two of its channel's tokens and a pulse table access
  // 256 cycles, each with the cycle after the acknowledge
  localparam int unsigned EstAccessCycles = 32 + 1;
  localparam int unsigned EstFirstAccessCycles = 41;

  // the wait allowed to the next estimate access
  int unsigned est_limit = EstAccessCycles;
  localparam int unsigned TableAccessCycles = 256 + 1;

  // reset interval of 2.5 MBd
  localparam real CyclesPerSymbol = 1.0e9 / 3.0 / 2.5e6;

  function automatic logic [15:0] chan_addr(int unsigned c, logic [15:0] offset);
    return 16'h0400 + 16'(c) * 16'h80 + offset;
  endfunction

  function automatic logic [15:0] est_addr(int unsigned c, int unsigned word);
    return 16'h2800 + 16'(c) * 16'h100 + 16'(4 * word);
  endfunction

  function automatic logic [15:0] table_addr(int unsigned c, int unsigned word);
    return 16'h8000 + 16'(c) * 16'h800 + 16'(4 * word);
  endfunction

  // a written word as the estimate window holds it
  function automatic logic [31:0] est_format(int unsigned word, logic [31:0] value);
    case (word)
      2: return {12'h0, value[19:0]};
      EstState: return {30'h0, value[1:0]};
      default: return {{4{value[27]}}, value[27:0]};
    endcase
  endfunction

  // a written word as the pulse table holds it, value in even words and slope in odd
  function automatic logic [31:0] table_format(int unsigned word, logic [31:0] value);
    if (word % 2 == 0) return {{12{value[19]}}, value[19:0]};
    return {{13{value[18]}}, value[18:0]};
  endfunction

  typedef struct {
    logic [15:0] offset;
    int unsigned window;
    int unsigned access;
    logic [31:0] reset;
  } eq_reg_t;

  eq_reg_t eq_regs[$] = '{
      '{EqCtrl, 2, AccessSh, EqCtrlReset},
      '{EqSearch, 2, AccessSh, EqSearchReset},
      '{EqStatus, 2, AccessRo, 32'h0000_0000},
      '{EqClear, 2, AccessW1p, 32'h0000_0000},
      '{ChanFlags, 2, AccessW1c, 32'h0000_0000},
      '{16'h2C, 3, AccessSh, EqSettleReset}
  };

  int unsigned worst_est_wait = 0;
  int unsigned worst_table_wait = 0;

  // one model equalizer per channel follows every access, commit, clear and reset, and its
  // tokens carry no interpolant, because the input is idle and no lock is ever held
  cbm_eq_model_pkg::cbm_eq_model eq_model[NumChannels];
  logic [31:0] ctrl_shadow[NumChannels];
  logic [31:0] search_shadow[NumChannels];

  function automatic void model_start();
    for (int c = 0; c < NumChannels; c++) begin
      if (eq_model[c] == null) eq_model[c] = new();
      ctrl_shadow[c] = EqCtrlReset;
      search_shadow[c] = EqSearchReset;
      model_present(c);
      eq_model[c].block_reset();
    end
  endfunction

  function automatic void model_present(int unsigned c);
    eq_model[c].cfg_on = ctrl_shadow[c][0];
    eq_model[c].cfg_adapt = ctrl_shadow[c][1];
    eq_model[c].cfg_step_gain = ctrl_shadow[c][11:8];
    eq_model[c].cfg_step_delay = ctrl_shadow[c][15:12];
    eq_model[c].cfg_step_ref = ctrl_shadow[c][19:16];
    eq_model[c].cfg_threshold = search_shadow[c][15:0];
    eq_model[c].cfg_floor = search_shadow[c][20:16];
    eq_model[c].cfg_lost = search_shadow[c][31:24];
  endfunction

  function automatic void model_boundary(int unsigned c, bit reset_token = 1'b0);
    void'(eq_model[c].token(cbm_eq_model_pkg::no_point(), reset_token));
  endfunction

  // the ADAPT-off that a block boundary of a running channel has taken, which the model's
  // tokens without interpolants never reach
  function automatic void model_block_end(int unsigned c);
    if (eq_model[c].adapt_off_due) begin
      eq_model[c].adapt = 1'b0;
      eq_model[c].adapt_off_due = 1'b0;
    end
  endfunction

  task automatic ctrl_write(input int unsigned c, input logic [31:0] value);
    wr(chan_addr(c, EqCtrl), value);
    if (c < NumChannels) ctrl_shadow[c] = value;
  endtask

  task automatic search_write(input int unsigned c, input logic [31:0] value);
    wr(chan_addr(c, EqSearch), value);
    if (c < NumChannels) search_shadow[c] = value;
  endtask

  // the configuration applies at each channel's next token boundary, and the pulse table
  // port, which is not tied to the boundaries, sees it only then
  task automatic commit();
    wr(16'h0008, 32'h2);
    for (int c = 0; c < NumChannels; c++) begin
      model_present(c);
      model_boundary(c);
    end
    idle(40);
  endtask

  task automatic clear(input int unsigned c);
    wr(chan_addr(c, EqClear), 32'h1);
    eq_model[c].clear_pending = 1;
    model_boundary(c);
  endtask

  task automatic channel_reset(input int unsigned c);
    wr(AddrSoftReset, 32'h1 << (8 + c));
    model_boundary(c, 1'b1);
  endtask

  // the estimate access as the model completes it; absent channels read zero
  task automatic est_check(input bit write, input int unsigned c, input int unsigned word,
                           input logic [31:0] wdata, input string what);
    logic [31:0] expected;
    logic expected_err;
    logic [31:0] data;
    logic err;
    if (c < NumChannels) begin
      eq_model[c].request_access(word, write, wdata);
      model_boundary(c);
      expected_err = eq_model[c].access_err;
      expected = eq_model[c].access_rdata;
    end else begin
      expected_err = word >= EstWords;
      expected = '0;
    end
    if (write) u_apb.write_err(est_addr(c, word), wdata, 4'hF, err);
    else u_apb.read(est_addr(c, word), data, err);
    if (u_apb.last_wait_cycles > worst_est_wait) worst_est_wait = u_apb.last_wait_cycles;
    u_check.check(u_apb.last_wait_cycles <= est_limit, $sformatf(
          "%s: estimate %s of channel %0d word %0d waited %0d cycles, at most %0d", what,
          write ? "write" : "read", c, word, u_apb.last_wait_cycles, est_limit));
    est_limit = EstAccessCycles;
    if (write || expected_err) begin
      u_check.check(err === expected_err, $sformatf(
            "%s: estimate %s of channel %0d word %0d, PSLVERR %b, model %b", what,
            write ? "write" : "read", c, word, err, expected_err));
    end else begin
      u_check.check(err === 1'b0 && data === expected, $sformatf(
            "%s: estimate of channel %0d word %0d read 0x%08h (PSLVERR %b), model 0x%08h", what,
            c, word, data, err, expected));
    end
  endtask

  task automatic est_write(input int unsigned c, input int unsigned word, input logic [31:0] value,
                           input string what);
    est_check(1'b1, c, word, value, what);
  endtask

  task automatic est_expect(input int unsigned c, input int unsigned word, input string what);
    est_check(1'b0, c, word, '0, what);
  endtask

  // the pulse table access as the model completes it; absent channels read zero
  task automatic table_check(input bit write, input int unsigned c, input int unsigned word,
                             input logic [31:0] wdata, input string what);
    logic [31:0] expected;
    bit expected_err;
    logic [31:0] data;
    logic err;
    if (c < NumChannels) begin
      eq_model[c].table_access(word, write, wdata, expected_err, expected);
    end else begin
      expected_err = 1'b0;
      expected = '0;
    end
    if (write) u_apb.write_err(table_addr(c, word), wdata, 4'hF, err);
    else u_apb.read(table_addr(c, word), data, err);
    if (u_apb.last_wait_cycles > worst_table_wait) worst_table_wait = u_apb.last_wait_cycles;
    u_check.check(u_apb.last_wait_cycles <= TableAccessCycles, $sformatf(
          "%s: pulse table %s of channel %0d word %0d waited %0d cycles, at most %0d", what,
          write ? "write" : "read", c, word, u_apb.last_wait_cycles, TableAccessCycles));
    if (write || expected_err) begin
      u_check.check(err === expected_err, $sformatf(
            "%s: pulse table %s of channel %0d word %0d, PSLVERR %b, model %b", what,
            write ? "write" : "read", c, word, err, expected_err));
    end else begin
      u_check.check(err === 1'b0 && data === expected, $sformatf(
            "%s: pulse table of channel %0d word %0d read 0x%08h (PSLVERR %b), model 0x%08h",
            what, c, word, data, err, expected));
    end
  endtask

  task automatic table_write(input int unsigned c, input int unsigned word,
                             input logic [31:0] value, input string what);
    table_check(1'b1, c, word, value, what);
  endtask

  task automatic table_expect(input int unsigned c, input int unsigned word, input string what);
    table_check(1'b0, c, word, '0, what);
  endtask

  task automatic table_point(input int unsigned c, input int unsigned point,
                             input logic [31:0] value, input logic [31:0] slope, input string what);
    table_write(c, 2 * point, value, what);
    table_write(c, 2 * point + 1, slope, what);
  endtask

  // the model's word against the specification's format, so the two cannot drift apart
  task automatic format_agrees(input int unsigned c, input int unsigned word,
                               input logic [31:0] value, input bit is_table);
    logic [31:0] model_word;
    bit err;
    if (is_table) eq_model[c].table_access(word, 1'b0, '0, err, model_word);
    else model_word = eq_model[c].estimate_word(word);
    u_check.check(model_word === (is_table ? table_format(word, value) : est_format(word, value)),
                  $sformatf("model %s word %0d 0x%08h for 0x%08h written, format gives 0x%08h",
                            is_table ? "pulse table" : "estimate", word, model_word, value,
                            is_table ? table_format(word, value) : est_format(word, value)));
  endtask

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
    for (int c = 0; c < MaxChannels; c++) begin
      for (int w = 0; w < EstWords; w++) begin
        logic [31:0] data;
        logic err;
        u_apb.read(est_addr(c, w), data, err);
        u_check.check(!err && data === 32'h0, $sformatf(
              "channel %0d estimate word %0d at reset: 0x%08h, PSLVERR %b", c, w, data, err));
      end
    end
  endtask

  // the offsets of the earlier pulse and interference words are unmapped
  task automatic eq_removed_offsets();
    logic [15:0] offsets[4];
    offsets = '{16'h68, 16'h6C, 16'h78, 16'h7C};
    for (int c = 0; c <= NumChannels; c++) begin
      foreach (offsets[i]) begin
        expect_error(1'b0, chan_addr(c, offsets[i]), 4'h0, "removed equalizer offset");
        expect_error(1'b1, chan_addr(c, offsets[i]), 4'hF, "removed equalizer offset");
      end
    end
  endtask

  // fields, shadow and access types of the control, search and threshold registers
  task automatic eq_control_fields();
    logic err;
    ctrl_write(1, 32'hFFFF_FFFF);
    expect_read(chan_addr(1, EqCtrl), 32'h000F_FF03, "CHAN_EQ_CTRL fields");
    ctrl_write(1, 32'h0001_2300);
    expect_read(chan_addr(1, EqCtrl), 32'h0001_2300, "CHAN_EQ_CTRL steps below 4");
    search_write(1, 32'hFFFF_FFFF);
    expect_read(chan_addr(1, EqSearch), 32'hFF1F_FFFF, "CHAN_EQ_SEARCH fields");
    search_write(1, 32'h00E0_0000);
    expect_read(chan_addr(1, EqSearch), 32'h0000_0000, "CHAN_EQ_SEARCH bits 23:21");
    wr(AddrSelEqSettle, 32'hFFFF_FFFF);
    expect_read(AddrSelEqSettle, 32'h0000_FFFF, "SEL_EQ_SETTLE holds 16 bits");

    // the active copies move only at the commit
    ctrl_write(1, 32'h000A_5C01);
    search_write(1, 32'h3717_1234);
    wr(AddrCfgView, 32'h1);
    expect_read(chan_addr(1, EqCtrl), EqCtrlReset, "CHAN_EQ_CTRL active before the commit");
    expect_read(chan_addr(1, EqSearch), EqSearchReset, "CHAN_EQ_SEARCH active before the commit");
    expect_read(AddrSelEqSettle, EqSettleReset, "SEL_EQ_SETTLE active before the commit");
    commit();
    expect_read(chan_addr(1, EqCtrl), 32'h000A_5C01, "CHAN_EQ_CTRL active after the commit");
    expect_read(chan_addr(1, EqSearch), 32'h3717_1234, "CHAN_EQ_SEARCH active after the commit");
    expect_read(AddrSelEqSettle, 32'h0000_FFFF, "SEL_EQ_SETTLE active after the commit");
    expect_read(chan_addr(0, EqCtrl), EqCtrlReset, "CHAN_EQ_CTRL of the other channel");
    wr(AddrCfgView, 32'h0);

    u_apb.write_err(chan_addr(1, EqStatus), 32'hFFFF_FFFF, 4'hF, err);
    u_check.check(err === 1'b1, "write to CHAN_EQ_STATUS without PSLVERR");
    clear(1);
    wr(chan_addr(1, EqClear), 32'hFFFF_FFFE);
    expect_read(chan_addr(1, EqClear), 32'h0, "CHAN_EQ_CLEAR reads zero");

    ctrl_write(1, EqOff);
    search_write(1, EqSearchReset);
    wr(AddrSelEqSettle, EqSettleReset);
    commit();
  endtask

  // words 0 to 5 in their formats, refused exactly while ON and ADAPT are both applied
  task automatic eq_estimate_window();
    logic [31:0] values[EstWords];
    logic [31:0] data;
    logic err;

    // unmapped words and partial strobes never reach the equalizer
    for (int c = 0; c <= NumChannels; c++) begin
      for (int w = EstWords; w < EstWindowWords; w += (w < 12 ? 1 : 13)) begin
        est_check(1'b0, c, w, '0, "unmapped estimate word");
        est_check(1'b1, c, w, 32'h0000_0001, "unmapped estimate word");
      end
      est_check(1'b0, c, EstWindowWords - 1, '0, "estimate word 63");
    end
    est_write(0, 1, 32'h0000_0123, "before a partial write");
    expect_error(1'b1, est_addr(0, 1), 4'b0111, "partial estimate write");
    expect_error(1'b1, est_addr(1, 0), 4'b0001, "partial estimate write");
    est_expect(0, 1, "estimate after a partial write");
    est_expect(1, 0, "estimate after a partial write");

    // every format with the equalizer off, extremes included
    values = '{32'h07FF_FFFF, 32'hF800_0000, 32'hFFFF_FFFF, 32'hFFFF_FF80, 32'hFFFF_FFFE};
    for (int w = 0; w < EstWords; w++) begin
      est_write(0, w, values[w], "equalizer off");
      format_agrees(0, w, values[w], 1'b0);
    end
    for (int w = 0; w < EstWords; w++) est_expect(0, w, "equalizer off");
    values = '{32'h0000_0400, 32'hFFFF_FC00, 32'h0002_8000, 32'h0004_0000, 32'h2};
    for (int w = 0; w < EstWords; w++) est_write(1, w, values[w], "equalizer off");
    for (int w = 0; w < EstWords; w++) est_expect(1, w, "equalizer off");
    expect_read(chan_addr(1, EqStatus), 32'(EchoTracking) << 4 | 32'(eq_model[1].equalized) << 3,
                "the echo state written with the equalizer off");

    // ON and ADAPT in the shadow only
    ctrl_write(0, EqOnAdapt);
    est_write(0, 2, 32'h0003_0000, "ON and ADAPT in the shadow only");
    est_expect(0, 2, "ON and ADAPT in the shadow only");

    // applied: reads go on, writes end in PSLVERR and change nothing
    commit();
    for (int w = 0; w < EstWords; w++) est_write(0, w, 32'h0000_0055, "ON and ADAPT applied");
    for (int w = 0; w < EstWords; w++) est_expect(0, w, "read while adapting");
    est_write(1, 3, 32'h0000_0777, "the other channel while channel 0 adapts");
    est_expect(1, 3, "the other channel while channel 0 adapts");

    // with no outputs no block ends, so ADAPT stays applied after its commit to 0
    ctrl_write(0, EqOnly);
    commit();
    idle(6000);
    est_write(0, 3, 32'h0000_0666, "ADAPT cleared on a channel without outputs");
    est_expect(0, 3, "ADAPT cleared on a channel without outputs");

    // a read behind the clear command returns the cleared estimate
    clear(0);
    for (int w = 0; w < EstWords; w++) est_expect(0, w, "after the clear command");
    rd(chan_addr(0, EqStatus), data);
    u_check.check(data[5:4] == 2'd0 && data[0], $sformatf("searching after the clear: 0x%08h",
                                                          data));
    est_expect(1, 3, "the other channel after channel 0's clear");

    // a commit that turns the equalizer off clears it, and writes go in again
    ctrl_write(0, EqAdaptOnly);
    commit();
    for (int w = 0; w < EstWords; w++) est_expect(0, w, "after the commit that turns ON off");
    est_write(0, 0, 32'h0000_0999, "ON clear");
    est_expect(0, 0, "ON clear");
    est_write(0, EstState, 32'(EchoLimit), "ON clear");
    rd(chan_addr(0, EqStatus), data);
    u_check.check(data[5:4] == 2'(EchoLimit) && !data[0], $sformatf(
          "status shows the written echo state: 0x%08h", data));

    // ON again, with the ADAPT-off still waiting for a block boundary
    ctrl_write(0, EqOnly);
    commit();
    est_write(0, 3, 32'h0000_0C00, "ON again without a block boundary");
    est_expect(0, 3, "ON again without a block boundary");

    // absent channel: the listed words read zero and take writes without effect
    if (NumChannels < MaxChannels) begin
      est_write(NumChannels, 0, 32'h0000_1111, "absent channel");
      est_expect(NumChannels, 0, "absent channel");
    end

    ctrl_write(0, EqOff);
    commit();
    for (int c = 0; c < NumChannels; c++) clear(c);
  endtask

  // even words staged, odd words write the point, refused while the channel's ON is applied
  task automatic eq_table_window();
    int unsigned points[4];
    points = '{0, 1, 137, 255};

    foreach (points[i]) begin
      table_point(0, points[i], 32'h0007_FFFF - 32'(i), 32'hFFFC_0000 + 32'(i), "channel 0");
      table_point(1, points[i], 32'hFFF8_0000 + 32'(i), 32'h0003_FFFF - 32'(i), "channel 1");
    end
    foreach (points[i]) begin
      for (int c = 0; c < 2; c++) begin
        table_expect(c, 2 * points[i], "value read back");
        table_expect(c, 2 * points[i] + 1, "slope read back");
      end
    end
    table_point(0, 5, 32'hABCD_1234, 32'h8765_4321, "upper bits ignored");
    format_agrees(0, 10, 32'hABCD_1234, 1'b1);
    format_agrees(0, 11, 32'h8765_4321, 1'b1);
    table_expect(0, 10, "value with upper bits written");
    table_expect(0, 11, "slope with upper bits written");

    // an even word alone changes nothing, and the odd word of another point takes it
    table_write(0, 2 * 137, 32'h0000_1111, "even word alone");
    table_expect(0, 2 * 137, "point after an even word alone");
    table_write(0, 2 * 40 + 1, 32'h0000_2222, "odd word of another point");
    table_expect(0, 2 * 40, "point written with the staged value");
    table_expect(0, 2 * 40 + 1, "point written with its slope");
    table_expect(0, 2 * 137, "staged point itself");
    u_check.check(eq_model[0].value_word[40] == 32'h0000_1111,
                  "model: the odd word writes the staged value");

    // a partial write is not forwarded and leaves the staged value
    table_write(0, 2 * 41, 32'h0000_3333, "staged before a partial write");
    expect_error(1'b1, table_addr(0, 2 * 41), 4'b1110, "partial pulse table write");
    expect_error(1'b1, table_addr(0, 2 * 41 + 1), 4'b0111, "partial pulse table write");
    table_write(0, 2 * 41 + 1, 32'h0000_0044, "odd word after a partial write");
    table_expect(0, 2 * 41, "value staged before a partial write");
    table_expect(0, 2 * 41 + 1, "slope after a partial write");

    // ON in the shadow only, then applied
    ctrl_write(0, EqOnly);
    table_point(0, 42, 32'h0000_0042, 32'h0000_0024, "ON in the shadow only");
    table_expect(0, 84, "ON in the shadow only");
    commit();
    table_write(1, 2 * 43, 32'h0000_5555, "channel 1 staged while channel 0 is on");
    table_write(0, 2 * 42, 32'h0000_0BAD, "even word with ON applied");
    table_write(0, 2 * 42 + 1, 32'h0000_0BAD, "odd word with ON applied");
    table_expect(0, 2 * 42, "read with ON applied");
    table_write(1, 2 * 43 + 1, 32'h0000_0066, "channel 1 while channel 0 is on");
    table_expect(1, 2 * 43, "staged value kept across refused writes");
    table_expect(1, 2 * 43 + 1, "channel 1 while channel 0 is on");
    ctrl_write(0, EqAdaptOnly);
    commit();
    table_expect(0, 84, "point kept across refused writes");
    table_expect(0, 85, "point kept across refused writes");
    table_point(0, 44, 32'h0000_0777, 32'h0000_0888, "ADAPT alone applied");
    table_expect(0, 88, "ADAPT alone applied");

    // absent channel
    if (NumChannels < MaxChannels) begin
      table_point(MaxChannels - 1, 255, 32'h0000_1111, 32'h0000_2222, "absent channel");
      table_expect(MaxChannels - 1, 511, "absent channel");
      table_expect(NumChannels, 0, "absent channel");
    end
    ctrl_write(0, EqOff);
    commit();
  endtask

  function automatic int unsigned settle_count(logic [31:0] status);
    return status[31:16];
  endfunction

  task automatic wait_count(input int unsigned channel, input int unsigned count,
                            output logic [31:0] status);
    int unsigned polls;
    polls = 0;
    do begin
      idle(100);
      rd(chan_addr(channel, EqStatus), status);
      polls++;
    end while (settle_count(status) < count && polls < 200);
    u_check.check(settle_count(status) >= count, $sformatf(
          "channel %0d count reached %0d: status 0x%08h", channel, count, status));
  endtask

  // the count restarts within two blocks of a change that ends at the current cycle
  task automatic expect_restart(input int unsigned channel, input int unsigned count_before,
                                input string what);
    logic [31:0] status;
    int unsigned start;
    bit restarted;
    start = cycle;
    restarted = 1'b0;
    while (!restarted && cycle < start + 2 * 5000) begin
      rd(chan_addr(channel, EqStatus), status);
      restarted = settle_count(status) < count_before && settle_count(status) <= 2 +
          int'(real'(cycle - start) / CyclesPerSymbol);
    end
    u_check.check(restarted, $sformatf("%s restarts the count of channel %0d: 0x%08h, %0d before",
                                       what, channel, status, count_before));
  endtask

  task automatic change_restarts(input int unsigned channel, input string what);
    logic [31:0] status;
    wait_count(channel, 12, status);
    case (what)
      "clear": clear(channel);
      "estimate write": est_write(channel, 3, 32'h0000_1000, what);
      "table write": table_point(channel, 20, 32'h0000_1234, 32'h0000_0321, what);
      default: commit();
    endcase
    expect_restart(channel, settle_count(status), what);
    model_block_end(channel);
  endtask

  // status bits, the count and every change that restarts it
  task automatic eq_settle();
    logic [31:0] status;
    logic [31:0] later;
    int unsigned start;
    real expected;

    for (int c = 0; c < NumChannels; c++)
      for (int t = 0; t < MfUnique; t++) wr(AddrMfCoef + 16'(c * 16'h80 + 4 * t), 32'h0);
    for (int t = 0; t < ProtoTaps; t++) wr(AddrWinCoef + 16'(4 * t), 32'h0);
    wr(AddrSelEqSettle, 32'd16);
    ctrl_write(0, EqOnly);
    ctrl_write(1, EqOff);
    commit();
    wr(AddrChzCtrl, 32'h0000_1003);
    wr(AddrChanCtrl, 32'h1);
    wr(chan_addr(1, 16'h00), 32'h1);
    idle(2 * 5000);
    for (int c = 0; c < NumChannels; c++) model_block_end(c);

    wait_count(0, 16, status);
    u_check.check(status[5:0] == 6'b00_1101 && settle_count(status) >= 16, $sformatf(
          "channel 0 on, settled at 16 symbols, equalized, searching: 0x%08h", status));
    rd(chan_addr(1, EqStatus), status);
    u_check.check(status[5:0] == {2'b00, eq_model[1].equalized, 3'b000}, $sformatf(
          "channel 1 with the equalizer off: 0x%08h, equalized path %0b", status,
          eq_model[1].equalized));

    // the count runs at the symbol rate, also on a channel whose equalizer is off
    for (int c = 0; c < NumChannels; c++) begin
      rd(chan_addr(c, EqStatus), status);
      start = cycle;
      idle(4000);
      rd(chan_addr(c, EqStatus), later);
      expected = real'(cycle - start) / CyclesPerSymbol;
      u_check.check(real'(settle_count(later) - settle_count(status)) >= expected - 2.0 &&
                    real'(settle_count(later) - settle_count(status)) <= expected + 2.0,
                    $sformatf("channel %0d count moved %0d in %0d cycles, %.1f symbols",
                              c, settle_count(later) - settle_count(status), cycle - start,
                              expected));
    end

    // a commit that changes nothing of the equalizer
    rd(chan_addr(0, EqStatus), status);
    wr(chan_addr(0, 16'h18), 32'h0010_0020);
    commit();
    idle(400);
    rd(chan_addr(0, EqStatus), later);
    u_check.check(settle_count(later) > settle_count(status), $sformatf(
          "count 0x%08h, then 0x%08h after a commit without an equalizer change", status, later));

    // every change restarts the count
    change_restarts(0, "clear");
    change_restarts(0, "estimate write");
    ctrl_write(0, EqOnAdapt);
    change_restarts(0, "commit of ADAPT");
    ctrl_write(0, EqOnly);
    change_restarts(0, "commit of ADAPT off");
    ctrl_write(0, EqOnly ^ 32'h0000_0100);
    change_restarts(0, "commit of STEP_GAIN");
    ctrl_write(0, EqOnly ^ 32'h0000_1100);
    change_restarts(0, "commit of STEP_DELAY");
    ctrl_write(0, EqOnly ^ 32'h0001_1100);
    change_restarts(0, "commit of STEP_REF");
    search_write(0, EqSearchReset ^ 32'h0000_0001);
    change_restarts(0, "commit of THRESHOLD");
    search_write(0, EqSearchReset ^ 32'h0001_0001);
    change_restarts(0, "commit of FLOOR");
    search_write(0, EqSearchReset ^ 32'h0101_0001);
    change_restarts(0, "commit of LOST");
    change_restarts(1, "table write");
    change_restarts(1, "clear");
    ctrl_write(1, EqAdaptOnly);
    change_restarts(1, "commit of ADAPT with the equalizer off");
    ctrl_write(1, EqOff);
    change_restarts(1, "commit of ADAPT off with the equalizer off");
    ctrl_write(0, EqOnly);
    search_write(0, EqSearchReset);
    commit();

    // the echo state written reaches the status
    wait_count(0, 16, status);
    est_write(0, EstState, 32'(EchoTracking), "echo state");
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[5:4] == 2'(EchoTracking) && !status[2], $sformatf(
          "tracking written, count restarted: 0x%08h", status));
    est_write(1, 2, 32'h0004_0000, "channel 1");

    // off: not settled and cleared, the path kept until a channel reset
    ctrl_write(0, EqOff);
    commit();
    idle(100);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[5:0] == 6'b00_1000, $sformatf(
          "off keeps the equalized path and clears the estimate: 0x%08h", status));
    est_expect(0, EstState, "estimate state after the equalizer is turned off");
    wait_count(0, 12, status);
    rd(chan_addr(1, EqStatus), later);
    start = cycle;
    channel_reset(0);
    idle(2000);
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[3:0] == 4'b0000 &&
                  settle_count(status) <= 2 + int'(real'(cycle - start) / CyclesPerSymbol),
                  $sformatf("channel reset leaves the undelayed path and restarts the count: 0x%08h",
                            status));
    rd(chan_addr(1, EqStatus), status);
    u_check.check(settle_count(status) > settle_count(later), $sformatf(
          "channel 1 count 0x%08h, then 0x%08h across channel 0's reset", later, status));
    est_expect(1, 2, "channel 1's estimate across channel 0's reset");

    // a channel reset with the equalizer on sets the equalized path and clears the estimate
    ctrl_write(1, EqOnly);
    commit();
    est_write(1, 0, 32'h0000_0400, "before channel 1's reset");
    wait_count(1, 12, status);
    start = cycle;
    channel_reset(1);
    idle(2000);
    rd(chan_addr(1, EqStatus), status);
    u_check.check(status[3:0] == 4'b1001 &&
                  settle_count(status) <= 2 + int'(real'(cycle - start) / CyclesPerSymbol),
                  $sformatf("channel 1 after its reset: 0x%08h", status));
    for (int w = 0; w < EstWords; w++) est_expect(1, w, "channel 1 after its reset");
    rd(chan_addr(0, EqStatus), status);
    u_check.check(status[3:0] == 4'b0000, $sformatf("channel 0 after channel 1's reset: 0x%08h",
                                                    status));

    // a retune acts as the reset
    est_write(1, 1, 32'h0000_0400, "before channel 1's retune");
    wait_count(1, 12, status);
    wr(chan_addr(1, 16'h04), 32'h0001_0700);
    commit();
    model_boundary(1, 1'b1);
    expect_restart(1, settle_count(status), "retune");
    idle(2000);
    rd(chan_addr(1, EqStatus), later);
    u_check.check(later[3:0] == 4'b1001, $sformatf("channel 1 after its retune: 0x%08h", later));
    for (int w = 0; w < EstWords; w++) est_expect(1, w, "channel 1 after its retune");

    // settle threshold at its full width
    wr(AddrSelEqSettle, 32'h0000_FFFF);
    commit();
    idle(10);
    rd(chan_addr(1, EqStatus), status);
    u_check.check(!status[2], $sformatf("not settled below a threshold of 65535: 0x%08h", status));

    wr(AddrChanCtrl, 32'h0);
    wr(chan_addr(1, 16'h00), 32'h0);
    wr(AddrChzCtrl, 32'h0000_1002);
    wr(AddrSelEqSettle, EqSettleReset);
    ctrl_write(0, EqOff);
    ctrl_write(1, EqOff);
    wr(chan_addr(0, 16'h18), 32'h0);
    wr(chan_addr(1, 16'h04), 32'h0001_0100);
    commit();
  endtask

  // estimate, clear and pulse table accesses started at every phase of the channel's two
  // tokens, against the model
  task automatic eq_token_phases();
    logic [31:0] status;
    wr(AddrChzCtrl, 32'h0000_1003);
    wr(AddrChanCtrl, 32'h1);
    wr(chan_addr(1, 16'h00), 32'h1);
    ctrl_write(0, EqOnly);
    commit();
    for (int phase = 0; phase < 32; phase++) begin
      while (cycle % 32 != phase) @(posedge clk);
      est_write(0, 2, 32'h0002_0000 + (32'(phase) << 13), $sformatf("phase %0d", phase));
      est_expect(0, 2, $sformatf("phase %0d", phase));
      rd(chan_addr(0, EqStatus), status);
      u_check.check(settle_count(status) <= 1, $sformatf(
            "estimate write at phase %0d restarts the count: 0x%08h", phase, status));
      while (cycle % 32 != phase) @(posedge clk);
      table_point(1, phase, 32'h0001_0000 + 32'(phase), 32'h0000_0100 - 32'(phase),
                  $sformatf("phase %0d", phase));
      while (cycle % 32 != phase) @(posedge clk);
      clear(0);
      est_expect(0, 2, $sformatf("clear at phase %0d", phase));
      while ((cycle + 7) % 32 != phase) @(posedge clk);
      est_write(0, 0, 32'(phase) << 4, $sformatf("phase %0d", phase));
      est_expect(0, 0, $sformatf("phase %0d", phase));
    end
    for (int phase = 0; phase < 32; phase++) begin
      table_expect(1, 2 * phase, $sformatf("phase %0d", phase));
      table_expect(1, 2 * phase + 1, $sformatf("phase %0d", phase));
    end
    wr(AddrChanCtrl, 32'h0);
    wr(chan_addr(1, 16'h00), 32'h0);
    wr(AddrChzCtrl, 32'h0000_1002);
    ctrl_write(0, EqOff);
    commit();
  endtask

  // the first access after the block reset's release, and after a channel reset
  task automatic eq_first_access();
    logic [31:0] data;
    logic err;
    for (int k = 0; k < 4; k++) table_point(k % 2, 200 + k, 32'h0000_0700 + 32'(k),
                                            32'h0000_0070 - 32'(k), "before the block reset");
    for (int first = 0; first < 2; first++) begin
      est_write(1, 3, 32'h0000_0321, "before the block reset");
      ctrl_write(1, EqOnAdapt);
      commit();
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        ctrl_shadow[c] = EqCtrlReset;
        search_shadow[c] = EqSearchReset;
        model_present(c);
        eq_model[c].block_reset();
      end
      repeat (ResetSyncCycles) @(posedge clk);
      // the channels' first tokens come after the front end's latency
      est_limit = EstFirstAccessCycles;
      if (first == 0) est_expect(1, 3, "first access after the block reset");
      else table_expect(1, 2 * 201, "first access after the block reset");
      $display("first access after the block reset waited %0d cycles", u_apb.last_wait_cycles);
      expect_read(chan_addr(1, EqCtrl), EqCtrlReset, "CHAN_EQ_CTRL after the block reset");
      expect_read(chan_addr(1, EqStatus), 32'h0, "CHAN_EQ_STATUS after the block reset");
      for (int c = 0; c < NumChannels; c++)
        for (int w = 0; w < EstWords; w++) est_expect(c, w, "after the block reset");
    end
    for (int k = 0; k < 4; k++) begin
      table_expect(k % 2, 2 * (200 + k), "pulse table kept across the block reset");
      table_expect(k % 2, 2 * (200 + k) + 1, "pulse table kept across the block reset");
    end

    // a channel reset with the channel running, then an access at once; the reset reaches
    // the equalizer in order with the channel's data, so the read may still see the estimate
    for (int t = 0; t < ProtoTaps; t++) wr(AddrWinCoef + 16'(4 * t), 32'h0);
    wr(AddrChzCtrl, 32'h0000_1003);
    wr(AddrChanCtrl, 32'h1);
    ctrl_write(0, EqOnly);
    commit();
    idle(3000);
    est_write(0, 3, 32'h0000_0800, "before the channel reset");
    wr(AddrSoftReset, 32'h1 << 8);
    u_apb.read(est_addr(0, 3), data, err);
    if (u_apb.last_wait_cycles > worst_est_wait) worst_est_wait = u_apb.last_wait_cycles;
    u_check.check(!err && (data == 32'h0 || data == 32'h0000_0800), $sformatf(
          "first access after the channel reset: 0x%08h, PSLVERR %b", data, err));
    u_check.check(u_apb.last_wait_cycles <= EstAccessCycles, $sformatf(
          "first access after the channel reset waited %0d cycles, at most %0d",
          u_apb.last_wait_cycles, EstAccessCycles));
    model_boundary(0, 1'b1);
    idle(2000);
    for (int w = 0; w < EstWords; w++) est_expect(0, w, "after the channel reset");
    wr(AddrChanCtrl, 32'h0);
    wr(AddrChzCtrl, 32'h0000_1002);
    ctrl_write(0, EqOff);
    commit();
  endtask

  // a whole table on every channel before any equalizer is switched on, because the table has
  // no reset value
  task automatic eq_table_load();
    logic [31:0] words[TableWords];
    cbm_eq_model_pkg::recommended_table(2.5e6, 0.25, words);
    for (int c = 0; c < NumChannels; c++)
      for (int w = 0; w < TableWords; w++) table_write(c, w, words[w], "recommended table");
    for (int c = 0; c < NumChannels; c++)
      for (int w = 0; w < TableWords; w += 37) table_expect(c, w, "recommended table");
  endtask

  task automatic test_equalizer();
    model_start();
    eq_reset_values();
    eq_table_load();
    eq_removed_offsets();
    eq_control_fields();
    eq_estimate_window();
    eq_table_window();
    eq_settle();
    $display("%0d: equalizer settle cases done", cycle);
    eq_token_phases();
    eq_first_access();
    $display("worst estimate wait %0d cycles, worst pulse table wait %0d cycles", worst_est_wait,
             worst_table_wait);
  endtask
