module cbm_toa
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // soft symbol, power and carrier lock are used by frame sync, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input symbol_token_t sym_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input frame_event_t  event_i,
    input frame_stamp_t  stamp_i,

    output logic request_o,
    output frame_event_t request_event_o,
    output toa_snapshot_t request_snapshot_o,
    output logic [JamCountW-1:0] request_jam_count_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned PosW = FrameW + MuW;
  localparam int unsigned SumW = 48;
  localparam int unsigned SpacingW = 5 + MuW;
  localparam int unsigned PointerW = $clog2(SyncLen);
  localparam int unsigned FillW = $clog2(SyncLen + 1);
  localparam int unsigned HistDepth = NumChannels * SyncLen;
  localparam int unsigned HistAddrW = $clog2(HistDepth);
  localparam int unsigned EntryW = SpacingW + JamCountW;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [SumW-1:0] sum_t;

  typedef struct packed {
    logic valid;
    channel_t channel;
    logic channel_reset;
    logic strobe;
    logic sym_lock;
    logic [PosW-1:0] position;
  } stage_t;

  // input register
  stage_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q.valid <= sym_i.slot && (int'(sym_i.channel) < int'(NumChannels));
      if (sym_i.slot) begin
        in_q.channel <= sym_i.channel;
        in_q.channel_reset <= sym_i.channel_reset;
        in_q.strobe <= sym_i.strobe;
        in_q.sym_lock <= sym_i.sym_lock;
        in_q.position <= sym_i.position;
      end
    end
  end

  // per-channel state
  sum_t sum0_q[NumChannels];
  sum_t sum1_q[NumChannels];
  sum_t oldest_q[NumChannels];
  logic [PosW-1:0] newest_q[NumChannels];
  logic [JamCountW-1:0] oldest_jam_q[NumChannels];
  logic [FillW-1:0] fill_q[NumChannels];
  logic [FillW-1:0] run_q[NumChannels];
  logic [PointerW-1:0] pointer_q[NumChannels];
  logic [NumChannels-1:0] last_strobe_q;

  // stage 1: the channel's state, read from the registered input
  index_t in_index;
  stage_t s1_q;
  sum_t sum0_read_q;
  sum_t sum1_read_q;
  sum_t oldest_read_q;
  logic [PosW-1:0] newest_read_q;
  logic [PointerW-1:0] pointer_read_q;
  logic [FillW-1:0] fill_read_q;
  logic [JamCountW-1:0] jam1_q;

  assign in_index = index_t'(in_q.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      sum0_read_q <= '0;
      sum1_read_q <= '0;
      oldest_read_q <= '0;
      newest_read_q <= '0;
      pointer_read_q <= '0;
      fill_read_q <= '0;
      jam1_q <= '0;
    end else begin
      s1_q <= in_q;
      sum0_read_q <= sum0_q[in_index];
      sum1_read_q <= sum1_q[in_index];
      oldest_read_q <= oldest_q[in_index];
      newest_read_q <= newest_q[in_index];
      pointer_read_q <= pointer_q[in_index];
      fill_read_q <= fill_q[in_index];
      jam1_q <= stamp_i.jam_count;
    end
  end

  // stage 2: spacing, restart decision and the new sums S0 - oldest + p, S1 - S0 + oldest + 63 p
  index_t s1_index;
  sum_t s1_position;
  logic [PosW-1:0] spacing;
  logic fresh;
  logic history_read;

  stage_t s2_q;
  logic [SpacingW-1:0] spacing_q;
  logic restart_q;
  logic [PointerW-1:0] write_pointer_q;
  logic [JamCountW-1:0] jam_q;
  sum_t sum0_next_q;
  sum_t sum1_next_q;
  sum_t oldest_next_q;

  assign s1_index = index_t'(s1_q.channel);
  assign s1_position = SumW'(s1_q.position);
  assign spacing = s1_q.position - newest_read_q;
  assign fresh = s1_q.channel_reset || (fill_read_q == '0) || (spacing >= (PosW'(1) << SpacingW));
  assign history_read = s1_q.valid && s1_q.strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      spacing_q <= '0;
      restart_q <= 1'b0;
      write_pointer_q <= '0;
      jam_q <= '0;
      sum0_next_q <= '0;
      sum1_next_q <= '0;
      oldest_next_q <= '0;
    end else begin
      s2_q <= s1_q;
      spacing_q <= spacing[SpacingW-1:0];
      restart_q <= fresh;
      write_pointer_q <= fresh ? '0 : pointer_read_q;
      jam_q <= jam1_q;
      sum0_next_q <= sum0_read_q - oldest_read_q + s1_position;
      sum1_next_q <= sum1_read_q - sum0_read_q + oldest_read_q + s1_position * 63;
      oldest_next_q <= oldest_read_q;
    end
  end

  // spacing history, read in stage 2 and written in stage 3
  logic history_write;
  logic history_req;
  logic [HistAddrW-1:0] history_addr;
  logic [HistAddrW-1:0] read_addr;
  logic [HistAddrW-1:0] write_addr;
  logic [EntryW-1:0] history_rdata;
  logic [SpacingW-1:0] leaving_spacing;
  logic [JamCountW-1:0] leaving_jam;

  assign history_write = s2_q.valid && s2_q.strobe;
  assign history_req = history_read || history_write;
  // a restarted window ignores its read data, so the read skips the restart decision
  assign read_addr = HistAddrW'({s1_index, PointerW'(pointer_read_q + 1'b1)});
  assign write_addr = HistAddrW'({index_t'(s2_q.channel), write_pointer_q});
  assign history_addr = history_write ? write_addr : read_addr;
  assign {leaving_spacing, leaving_jam} = history_rdata;

  cbm_ram_sp #(
      .Depth(HistDepth),
      .Width(EntryW)
  ) u_history (
      .clk_i(clk_i),
      .req_i(history_req),
      .we_i(history_write),
      .addr_i(history_addr),
      .wdata_i({spacing_q, jam_q}),
      .rdata_o(history_rdata)
  );

  // stage 3: sliding sums written back
  index_t s2_index;
  sum_t   s2_position;
  logic   full;

  assign s2_index = index_t'(s2_q.channel);
  assign s2_position = SumW'(s2_q.position);
  assign full = (fill_q[s2_index] == FillW'(SyncLen));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        sum0_q[c] <= '0;
        sum1_q[c] <= '0;
        oldest_q[c] <= '0;
        newest_q[c] <= '0;
        oldest_jam_q[c] <= '0;
        fill_q[c] <= '0;
        run_q[c] <= '0;
        pointer_q[c] <= '0;
      end
      last_strobe_q <= '0;
    end else if (s2_q.valid) begin
      last_strobe_q[s2_index] <= s2_q.strobe;
      if (s2_q.strobe) begin
        newest_q[s2_index] <= s2_q.position;
        pointer_q[s2_index] <= write_pointer_q + 1'b1;
        if (restart_q) begin
          // the window starts as 64 copies of this position, which leave one per strobe
          sum0_q[s2_index] <= s2_position << 6;
          sum1_q[s2_index] <= (s2_position << 11) - (s2_position << 5);
          oldest_q[s2_index] <= s2_position;
          oldest_jam_q[s2_index] <= jam_q;
          fill_q[s2_index] <= FillW'(1);
          run_q[s2_index] <= FillW'(s2_q.sym_lock);
        end else begin
          sum0_q[s2_index] <= sum0_next_q;
          sum1_q[s2_index] <= sum1_next_q;
          if (full) begin
            oldest_q[s2_index] <= oldest_next_q + SumW'(leaving_spacing);
            oldest_jam_q[s2_index] <= leaving_jam;
          end else begin
            fill_q[s2_index] <= fill_q[s2_index] + 1'b1;
          end
          if (!s2_q.sym_lock) begin
            run_q[s2_index] <= '0;
          end else if (run_q[s2_index] != FillW'(SyncLen)) begin
            run_q[s2_index] <= run_q[s2_index] + 1'b1;
          end
        end
      end else if (s2_q.channel_reset) begin
        fill_q[s2_index] <= '0;
        run_q[s2_index]  <= '0;
      end else if (!s2_q.sym_lock) begin
        run_q[s2_index] <= '0;
      end
    end
  end

  // snapshot at detection
  index_t event_index;
  toa_snapshot_t snapshot_q[NumChannels];
  logic [NumChannels-1:0] snapshot_valid_q;

  assign event_index = index_t'(event_i.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        snapshot_q[c] <= '0;
      end
      snapshot_valid_q <= '0;
    end else begin
      if (s1_q.valid && s1_q.channel_reset) begin
        snapshot_valid_q[s1_index] <= 1'b0;
      end
      if (event_i.detect) begin
        snapshot_q[event_index].sum0 <= sum0_q[event_index];
        snapshot_q[event_index].sum1 <= 64'(sum1_q[event_index]);
        snapshot_q[event_index].newest <= newest_q[event_index];
        snapshot_q[event_index].stamp <= stamp_i;
        snapshot_q[event_index].first_jam_count <= oldest_jam_q[event_index];
        snapshot_q[event_index].window_valid <= (run_q[event_index] == FillW'(SyncLen));
        snapshot_valid_q[event_index] <= 1'b1;
      end
    end
  end

  // request to the epoch unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_o <= 1'b0;
      request_event_o <= '0;
      request_snapshot_o <= '0;
      request_jam_count_o <= '0;
    end else begin
      request_o <= event_i.complete;
      if (event_i.complete) begin
        request_event_o <= event_i;
        request_snapshot_o <= snapshot_q[event_index];
        request_jam_count_o <= stamp_i.jam_count;
      end
    end
  end

  `CBM_ASSERT_NEVER(a_history_port, history_read && history_write, clk_i, rst_ni)
  // a channel's next token must find its last one written back
  `CBM_ASSERT_NEVER(a_partial_sums_fresh,
                    in_q.valid && ((s1_q.valid && s1_q.strobe && (in_q.channel == s1_q.channel))
                                || (s2_q.valid && s2_q.strobe && (in_q.channel == s2_q.channel))),
                    clk_i, rst_ni)
  `CBM_ASSERT(a_detect_on_strobe, event_i.detect |-> last_strobe_q[event_index], clk_i, rst_ni)
  `CBM_ASSERT(a_complete_after_detect, event_i.complete |-> snapshot_valid_q[event_index], clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(
      a_event_channel,
      (event_i.detect || event_i.complete) && int'(event_i.channel) >= int'(NumChannels), clk_i,
      rst_ni)
  `CBM_ASSERT_KNOWN(a_request_known, request_o, clk_i, rst_ni)
  `CBM_COVER(c_restart_spacing,
             s1_q.valid && s1_q.strobe && fill_read_q != '0 && !s1_q.channel_reset && fresh, clk_i,
             rst_ni)
  `CBM_COVER(c_window_valid, event_i.detect && run_q[event_index] == FillW'(SyncLen), clk_i, rst_ni)

endmodule
