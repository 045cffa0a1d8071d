module cbm_mutant_toa
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input symbol_token_t sym_i,
    input frame_event_t  event_i,
    input frame_stamp_t  stamp_i
);

  localparam int unsigned FillW = $clog2(SyncLen + 1);
  localparam int unsigned GapW = $clog2(FrameCycles + 1);

  logic request_gold;
  logic request_gate;
  frame_event_t request_event_gold;
  frame_event_t request_event_gate;
  toa_snapshot_t request_snapshot_gold;
  toa_snapshot_t request_snapshot_gate;
  logic [JamCountW-1:0] request_jam_count_gold;
  logic [JamCountW-1:0] request_jam_count_gate;

  // the configuration binds u_gate to the faulted copy
  cbm_toa #(
      .NumChannels(NumChannels)
  ) u_gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sym_i              (sym_i),
      .event_i            (event_i),
      .stamp_i            (stamp_i),
      .request_o          (request_gold),
      .request_event_o    (request_event_gold),
      .request_snapshot_o (request_snapshot_gold),
      .request_jam_count_o(request_jam_count_gold)
  );

  cbm_toa #(
      .NumChannels(NumChannels)
  ) u_gate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sym_i              (sym_i),
      .event_i            (event_i),
      .stamp_i            (stamp_i),
      .request_o          (request_gate),
      .request_event_o    (request_event_gate),
      .request_snapshot_o (request_snapshot_gate),
      .request_jam_count_o(request_jam_count_gate)
  );

  // cycles since each channel's last token, saturating at the token spacing
  logic [GapW-1:0] gap_q[NumChannels];
  logic [NumChannels-1:0] token_of;

  for (genvar c = 0; c < NumChannels; c++) begin : g_gap
    assign token_of[c] = sym_i.slot && (int'(sym_i.channel) == c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_q[c] <= GapW'(FrameCycles);
      end else if (token_of[c]) begin
        gap_q[c] <= GapW'(1);
      end else if (gap_q[c] != GapW'(FrameCycles)) begin
        gap_q[c] <= gap_q[c] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // The history RAM is a black box in both copies. Its read data is taken equal in both,
  // which holds for RAMs that start equal while their accesses are asserted equal below.
  logic same_access;

  assign same_access = (u_gold.history_req == u_gate.history_req)
      && (u_gold.history_write == u_gate.history_write)
      && (u_gold.history_addr == u_gate.history_addr)
      && (!u_gold.history_write || ({u_gold.spacing_q, u_gold.jam_q}
                                    == {u_gate.spacing_q, u_gate.jam_q}));

  // pipeline registers
  logic same_pipeline;

  assign same_pipeline = (u_gold.in_q == u_gate.in_q)
      && (u_gold.s1_q == u_gate.s1_q)
      && (u_gold.sum0_read_q == u_gate.sum0_read_q)
      && (u_gold.sum1_read_q == u_gate.sum1_read_q)
      && (u_gold.oldest_read_q == u_gate.oldest_read_q)
      && (u_gold.newest_read_q == u_gate.newest_read_q)
      && (u_gold.pointer_read_q == u_gate.pointer_read_q)
      && (u_gold.fill_read_q == u_gate.fill_read_q)
      && (u_gold.jam1_q == u_gate.jam1_q)
      && (u_gold.s2_q == u_gate.s2_q)
      && (u_gold.spacing_q == u_gate.spacing_q)
      && (u_gold.restart_q == u_gate.restart_q)
      && (u_gold.write_pointer_q == u_gate.write_pointer_q)
      && (u_gold.jam_q == u_gate.jam_q)
      && (u_gold.sum0_next_q == u_gate.sum0_next_q)
      && (u_gold.sum1_next_q == u_gate.sum1_next_q)
      && (u_gold.oldest_next_q == u_gate.oldest_next_q)
      && (u_gold.last_strobe_q == u_gate.last_strobe_q)
      && (u_gold.snapshot_valid_q == u_gate.snapshot_valid_q);

  // per-channel state, the run counts apart
  logic [NumChannels-1:0] same_channel;
  logic [NumChannels-1:0] runs_related;
  logic [NumChannels-1:0] pipeline_spaced;

  for (genvar c = 0; c < NumChannels; c++) begin : g_check
    logic [FillW-1:0] run_gold;
    logic [FillW-1:0] run_gate;

    assign run_gold = u_gold.run_q[c];
    assign run_gate = u_gate.run_q[c];

    assign same_channel[c] = (u_gold.sum0_q[c] == u_gate.sum0_q[c])
        && (u_gold.sum1_q[c] == u_gate.sum1_q[c])
        && (u_gold.oldest_q[c] == u_gate.oldest_q[c])
        && (u_gold.newest_q[c] == u_gate.newest_q[c])
        && (u_gold.oldest_jam_q[c] == u_gate.oldest_jam_q[c])
        && (u_gold.fill_q[c] == u_gate.fill_q[c])
        && (u_gold.pointer_q[c] == u_gate.pointer_q[c])
        && (u_gold.snapshot_q[c] == u_gate.snapshot_q[c]);

    // the run counts may differ only while the window is empty, and then
    // neither reads as a complete window
    assign runs_related[c] = (run_gold == run_gate)
        || ((u_gold.fill_q[c] == '0) && (run_gold != FillW'(SyncLen))
            && (run_gate != FillW'(SyncLen)));

    // a token in the pipeline is the channel's latest, so its reads are current
    assign pipeline_spaced[c] =
        (!u_gold.in_q.valid || (int'(u_gold.in_q.channel) != c) || (gap_q[c] == GapW'(1)))
        && (!u_gold.s1_q.valid || (int'(u_gold.s1_q.channel) != c) || (gap_q[c] == GapW'(2)))
        && (!u_gold.s2_q.valid || (int'(u_gold.s2_q.channel) != c) || (gap_q[c] == GapW'(3)))
        && (!u_gold.s1_q.valid || (int'(u_gold.s1_q.channel) != c)
            || (u_gold.fill_read_q == u_gold.fill_q[c]))
        && (!u_gold.s2_q.valid || !u_gold.s2_q.strobe || (int'(u_gold.s2_q.channel) != c)
            || u_gold.restart_q || (u_gold.fill_q[c] != '0));
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (u_gold.history_rdata == u_gate.history_rdata);

    // token spacing of the symbol stream
    for (int c = 0; c < NumChannels; c++) begin
      if (rst_ni && token_of[c]) begin
        assume (gap_q[c] == GapW'(FrameCycles));
      end
    end
  end

  // outputs and RAM accesses, then the invariants that make them inductive
  always_comb begin
    if (started) begin
      assert (request_gold == request_gate);
      assert (request_event_gold == request_event_gate);
      assert (request_snapshot_gold == request_snapshot_gate);
      assert (request_jam_count_gold == request_jam_count_gate);
      assert (same_access);

`ifndef OUTPUTS_ONLY
      assert (same_pipeline);
      assert (&same_channel);
      assert (&runs_related);
      assert (&pipeline_spaced);
`endif
    end
  end
`endif

endmodule

config cbm_mutant_toa_config;
  design work.cbm_mutant_toa;
  default liblist work;
  instance cbm_mutant_toa.u_gate liblist gate work;
endconfig
