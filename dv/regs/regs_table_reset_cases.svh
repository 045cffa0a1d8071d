  // pulse table and window coefficient writes cut by the block reset close to the macro's edge

  typedef enum int {
    TableTransmit,
    TableEqualizer,
    TableWindow
  } table_e;

  localparam logic [15:0] AddrTxTable = 16'h3000;
  localparam int unsigned TxTableWords = 512;
  localparam int unsigned EqTableWords = 512;
  // the reset falls 0.5 ns before an edge (setup window) or 0.1 ns after it (hold window)
  localparam realtime CutBefore = 1.5;
  localparam realtime CutAfter = 0.1;
  localparam int unsigned CutEdges = 3;

  logic [31:0] table_expected[table_e][$];

  function automatic int unsigned table_words(table_e kind);
    case (kind)
      TableTransmit: return TxTableWords;
      TableEqualizer: return NumChannels * EqTableWords;
      default: return ProtoTaps;
    endcase
  endfunction

  function automatic logic [15:0] table_word_addr(table_e kind, int unsigned index);
    case (kind)
      TableTransmit: return AddrTxTable + 16'(4 * index);
      TableEqualizer: return table_addr(index / EqTableWords, index % EqTableWords);
      default: return AddrWinCoef + 16'(4 * index);
    endcase
  endfunction

  // a written word as the table returns it
  function automatic logic [31:0] table_stored(table_e kind, int unsigned index,
                                               logic [31:0] value);
    case (kind)
      TableTransmit: return value;
      TableEqualizer: return table_format(index % EqTableWords, value);
      default: return {{(32 - WinCoefW) {value[WinCoefW-1]}}, value[WinCoefW-1:0]};
    endcase
  endfunction

  task automatic table_fill(table_e kind);
    table_expected[kind] = {};
    for (int unsigned i = 0; i < table_words(kind); i++) begin
      logic [31:0] value;
      value = $urandom();
      wr(table_word_addr(kind, i), value);
      table_expected[kind].push_back(table_stored(kind, i, value));
    end
  endtask

  // every word but those in skip must read back as written
  task automatic table_compare(table_e kind, int unsigned skip[$], string what);
    int unsigned wrong;
    wrong = 0;
    for (int unsigned i = 0; i < table_words(kind); i++) begin
      logic [31:0] data;
      if (i inside {skip}) continue;
      rd(table_word_addr(kind, i), data);
      if (data !== table_expected[kind][i]) begin
        if (wrong < 4) begin
          $display("%s: %s word %0d read 0x%08h, expected 0x%08h", what, kind.name(), i, data,
                   table_expected[kind][i]);
        end
        wrong++;
      end
    end
    u_check.check(wrong == 0, $sformatf("%s: %0d other words of the %s table changed", what,
                                        wrong, kind.name()));
  endtask

  // one write driven on the ports, cut by the reset near the edge 'edges' cycles after the
  // setup edge, then the synchronized release
  task automatic table_write_cut(input logic [15:0] addr, input logic [31:0] data,
                                 input int unsigned edges, input realtime offset);
    @(negedge clk);
    force dut.psel_i = 1'b1;
    force dut.penable_i = 1'b0;
    force dut.pwrite_i = 1'b1;
    force dut.paddr_i = addr;
    force dut.pwdata_i = data;
    force dut.pstrb_i = 4'hF;
    @(negedge clk);
    force dut.penable_i = 1'b1;
    repeat (edges) @(posedge clk);
    #offset;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    release dut.psel_i;
    release dut.penable_i;
    release dut.pwrite_i;
    release dut.paddr_i;
    release dut.pwdata_i;
    release dut.pstrb_i;
    rst_n <= 1'b1;
    repeat (ResetSyncCycles + 1) @(posedge clk);
  endtask

  task automatic table_cut_trial(table_e kind, int unsigned edges, realtime offset);
    int unsigned index;
    int unsigned skip[$];
    logic [31:0] value;
    logic [31:0] data;
    string what;
    what = $sformatf("%s write cut %.1f ns after edge %0d", kind.name(), offset, edges);
    value = $urandom();
    index = $urandom_range(table_words(kind) - 1);
    if (kind == TableEqualizer) begin
      // a point is written by its even word, which is only staged, then by its odd word
      index = index | 1;
      wr(table_word_addr(kind, index - 1), value ^ 32'h5A5A_5A5A);
      skip = '{index - 1, index};
    end else begin
      skip = '{index};
    end
    table_write_cut(table_word_addr(kind, index), value, edges, offset);

    // the word written holds its old or its new value, and both words of a point agree
    rd(table_word_addr(kind, index), data);
    if (data === table_stored(kind, index, value)) begin
      table_expected[kind][index] = data;
      if (kind == TableEqualizer) begin
        table_expected[kind][index-1] = table_stored(kind, index - 1, value ^ 32'h5A5A_5A5A);
      end
    end else begin
      u_check.check(data === table_expected[kind][index], $sformatf(
                    "%s: word %0d read 0x%08h, neither its old nor its new value", what, index,
                    data));
    end
    if (kind == TableEqualizer) begin
      rd(table_word_addr(kind, index - 1), data);
      u_check.check(data === table_expected[kind][index-1], $sformatf(
                    "%s: value word %0d read 0x%08h, 0x%08h with its slope word", what,
                    index - 1, data, table_expected[kind][index-1]));
    end
    table_compare(kind, skip, what);
  endtask

  task automatic test_table_reset();
    int unsigned none[$];
    table_e kinds[3];
    kinds = '{TableTransmit, TableEqualizer, TableWindow};
    foreach (kinds[k]) table_fill(kinds[k]);
    foreach (kinds[k]) begin
      for (int unsigned edges = 1; edges <= CutEdges; edges++) begin
        table_cut_trial(kinds[k], edges, CutBefore);
        table_cut_trial(kinds[k], edges, CutAfter);
      end
    end
    foreach (kinds[k]) table_compare(kinds[k], none, "after every cut write");
  endtask
