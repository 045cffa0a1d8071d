`include "cbm_assert.svh"

module cbm_tx_frame
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    // the carrier fields belong to the output stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  epoch_tick_t          epoch_i,
    input  logic [  PeriodW-1:0] epoch_period_i,
    input  logic [JamCountW-1:0] jam_count_i,
    input  logic                 take_i,
    output tx_symbol_t           symbol_o,
    output logic                 busy_o,
    output logic                 record_valid_o,
    output tx_record_t           record_o
);

  localparam int unsigned WideNsW = NsW + 1;
  localparam int unsigned HalfW = PeriodW + ToaFracW + 1;
  localparam int unsigned AnchorW = NsW + ToaFracW + 2;
  localparam int unsigned SymbolW = TxNsFracW + 1;
  localparam int unsigned QuadW = TxPeriodW + 2;
  localparam int unsigned SyncPlaceW = $clog2(SyncLen);

  localparam logic signed [HalfW-1:0] OffsetLsb = HalfW'(1);
  localparam logic [WideNsW-1:0] SecondNs = WideNsW'(NsPerSecond);
  localparam logic signed [AnchorW-1:0] SecondAnchor = AnchorW'(NsPerSecond) <<< ToaFracW;
  localparam logic [SymbolW-1:0] SecondSymbol = SymbolW'(NsPerSecond) << TxCenterFracW;
  localparam logic [EpochLenW-1:0] ShortestEpoch = EpochLenW'(MinEpochLen);
  localparam logic [EpochLenW-1:0] LongestEpoch = EpochLenW'(MaxEpochLen);
  localparam logic [EpochLenW-1:0] SyncEnd = EpochLenW'(TimecodeStart);
  localparam logic [EpochLenW-1:0] TimecodeEnd = EpochLenW'(CrcStart);
  localparam logic [EpochLenW-1:0] CrcEnd = EpochLenW'(FillStart);

  typedef struct packed {
    logic [TxPeriodW-1:0] period;
    logic [TxRecipW-1:0] recip;
    logic [RefIdW-1:0] ref_id;
    logic [LeapW-1:0] leap;
    logic [TcStatusW-1:0] status;
  } latch_fields_t;

  // latch at the tick: the frame of the next boundary
  logic l1_valid_q;
  logic [SecW-1:0] l1_sec_q;
  logic [WideNsW-1:0] l1_ns_q;
  logic [EpochNumW-1:0] l1_number_q;
  logic [PeriodW-1:0] l1_epoch_period_q;
  latch_fields_t l1_fields_q;
  logic signed [TxOffsetW-1:0] l1_offset_q;
  logic [EpochLenW-1:0] l1_epoch_len_q;
  logic [JamCountW-1:0] l1_jam_count_q;

  logic [EpochLenW-1:0] epoch_len_clamped;

  always_comb begin
    epoch_len_clamped = cfg_i.epoch_len;
    if (cfg_i.epoch_len < ShortestEpoch) begin
      epoch_len_clamped = ShortestEpoch;
    end else if (cfg_i.epoch_len > LongestEpoch) begin
      epoch_len_clamped = LongestEpoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l1_sec_q <= '0;
      l1_ns_q <= '0;
      l1_number_q <= '0;
      l1_epoch_period_q <= '0;
      l1_fields_q <= '0;
      l1_offset_q <= '0;
      l1_epoch_len_q <= '0;
      l1_jam_count_q <= '0;
    end else begin
      l1_valid_q <= epoch_i.tick && cfg_i.enable && !clear_i;
      if (epoch_i.tick) begin
        l1_sec_q <= epoch_i.sec;
        l1_ns_q <= WideNsW'(epoch_i.ns) + WideNsW'(epoch_period_i);
        l1_number_q <= epoch_i.number + 1'b1;
        l1_epoch_period_q <= epoch_period_i;
        l1_fields_q.period <= cfg_i.period;
        l1_fields_q.recip <= cfg_i.recip;
        l1_fields_q.ref_id <= cfg_i.ref_id;
        l1_fields_q.leap <= cfg_i.leap;
        l1_fields_q.status <= cfg_i.status;
        l1_offset_q <= cfg_i.offset;
        l1_epoch_len_q <= epoch_len_clamped;
        l1_jam_count_q <= jam_count_i;
      end
    end
  end

  // second wrap and offset bound
  logic l2_valid_q;
  logic [SecW-1:0] l2_sec_q;
  logic [NsW-1:0] l2_ns_q;
  logic [EpochNumW-1:0] l2_number_q;
  logic signed [TxOffsetW-1:0] l2_offset_q;
  latch_fields_t l2_fields_q;
  logic [EpochLenW-1:0] l2_epoch_len_q;
  logic [JamCountW-1:0] l2_jam_count_q;

  logic wrap_second;
  logic signed [HalfW-1:0] half_period;
  logic signed [HalfW-1:0] offset_wide;
  logic signed [TxOffsetW-1:0] offset_bounded;

  assign wrap_second = l1_ns_q >= SecondNs;
  assign half_period = signed'(HalfW'(l1_epoch_period_q) << (ToaFracW - 1));
  assign offset_wide = HalfW'(l1_offset_q);

  always_comb begin
    offset_bounded = l1_offset_q;
    if (offset_wide >= half_period) begin
      offset_bounded = TxOffsetW'(half_period - OffsetLsb);
    end else if (offset_wide <= -half_period) begin
      offset_bounded = TxOffsetW'(OffsetLsb - half_period);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
      l2_sec_q <= '0;
      l2_ns_q <= '0;
      l2_number_q <= '0;
      l2_offset_q <= '0;
      l2_fields_q <= '0;
      l2_epoch_len_q <= '0;
      l2_jam_count_q <= '0;
    end else begin
      l2_valid_q <= l1_valid_q && !clear_i;
      l2_sec_q <= l1_sec_q + SecW'(wrap_second);
      l2_ns_q <= NsW'(wrap_second ? l1_ns_q - SecondNs : l1_ns_q);
      l2_number_q <= wrap_second ? '0 : l1_number_q;
      l2_offset_q <= offset_bounded;
      l2_fields_q <= l1_fields_q;
      l2_epoch_len_q <= l1_epoch_len_q;
      l2_jam_count_q <= l1_jam_count_q;
    end
  end

  // on-time point and timecode
  logic l3_valid_q;
  logic [SecW-1:0] l3_sec_q;
  logic signed [AnchorW-1:0] l3_anchor_q;
  timecode_t l3_timecode_q;
  logic [TxPeriodW-1:0] l3_period_q;
  logic [TxRecipW-1:0] l3_recip_q;
  logic [EpochLenW-1:0] l3_epoch_len_q;
  logic [JamCountW-1:0] l3_jam_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q <= 1'b0;
      l3_sec_q <= '0;
      l3_anchor_q <= '0;
      l3_timecode_q <= '0;
      l3_period_q <= '0;
      l3_recip_q <= '0;
      l3_epoch_len_q <= '0;
      l3_jam_count_q <= '0;
    end else begin
      l3_valid_q <= l2_valid_q && !clear_i;
      l3_sec_q <= l2_sec_q;
      l3_anchor_q <= signed'(AnchorW'({l2_ns_q, ToaFracW'(0)})) + AnchorW'(l2_offset_q);
      l3_timecode_q.sec <= l2_sec_q;
      l3_timecode_q.index <= l2_number_q[EpochIndexW-1:0];
      l3_timecode_q.ref_id <= l2_fields_q.ref_id;
      l3_timecode_q.leap <= l2_fields_q.leap;
      l3_timecode_q.status <= {l2_fields_q.status[TcStatusW-1:1], l2_number_q == '0};
      l3_period_q <= l2_fields_q.period;
      l3_recip_q <= l2_fields_q.recip;
      l3_epoch_len_q <= l2_epoch_len_q;
      l3_jam_count_q <= l2_jam_count_q;
    end
  end

  // normalized frame for the queue
  tx_frame_t latched;
  logic signed [AnchorW-1:0] anchor_norm;
  logic [SecW-1:0] anchor_sec;

  always_comb begin
    anchor_norm = l3_anchor_q;
    anchor_sec  = l3_sec_q;
    if (l3_anchor_q < 0) begin
      anchor_norm = l3_anchor_q + SecondAnchor;
      anchor_sec  = l3_sec_q - 1'b1;
    end else if (l3_anchor_q >= SecondAnchor) begin
      anchor_norm = l3_anchor_q - SecondAnchor;
      anchor_sec  = l3_sec_q + 1'b1;
    end
  end

  always_comb begin
    latched.timecode = l3_timecode_q;
    latched.on_time.sec = anchor_sec;
    latched.on_time.ns = NsW'(anchor_norm >>> ToaFracW);
    latched.on_time.frac = ToaFracW'(anchor_norm);
    latched.jam_count = l3_jam_count_q;
    latched.period = l3_period_q;
    latched.recip = l3_recip_q;
    latched.epoch_len = l3_epoch_len_q;
  end

  // frames waiting, the oldest in slot 0
  logic [TxQueueDepth-1:0] queue_valid_q;
  tx_frame_t queue_q[TxQueueDepth];
  logic push;
  logic pop;

  assign push = l3_valid_q && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      for (int slot = 0; slot < TxQueueDepth; slot++) begin
        queue_q[slot] <= '0;
      end
    end else if (clear_i) begin
      queue_valid_q <= '0;
    end else begin
      if (pop) begin
        queue_valid_q[0] <= queue_valid_q[1];
        queue_q[0] <= queue_q[1];
        queue_valid_q[1] <= 1'b0;
        if (push) begin
          if (queue_valid_q[1]) begin
            queue_valid_q[1] <= 1'b1;
            queue_q[1] <= latched;
          end else begin
            queue_valid_q[0] <= 1'b1;
            queue_q[0] <= latched;
          end
        end
      end else if (push) begin
        // a third frame can only come from broken registers and is dropped
        if (!queue_valid_q[0]) begin
          queue_valid_q[0] <= 1'b1;
          queue_q[0] <= latched;
        end else if (!queue_valid_q[1]) begin
          queue_valid_q[1] <= 1'b1;
          queue_q[1] <= latched;
        end
      end
    end
  end

  // symbol sender
  typedef enum logic [2:0] {
    SendIdle,
    SendBounds,
    SendBoundsWrap,
    SendReady,
    SendStep,
    SendWrap
  } send_state_e;

  send_state_e state_q;
  tx_frame_t frame_q;
  logic [EpochLenW-1:0] index_q;
  logic [TimecodeW-1:0] timecode_bits_q;
  logic [CrcW-1:0] crc_q;
  logic [PnW-1:0] pn_q;
  logic [SecW-1:0] center_sec_q;
  logic [SymbolW-1:0] center_q;
  logic signed [SymbolW:0] entry_q;
  logic [SymbolW:0] expiry_q;
  tx_symbol_t symbol_q;
  logic record_valid_q;
  tx_record_t record_q;

  logic [SyncPlaceW-1:0] sync_place;
  logic [QuadW-1:0] quad_period;
  logic symbol_bit;
  logic take;
  logic last_symbol;
  logic crc_feedback;

  assign quad_period = QuadW'(frame_q.period) << 2;
  assign sync_place = SyncPlaceW'(SyncLen - 1) - index_q[SyncPlaceW-1:0];
  assign pop = (state_q == SendIdle) && queue_valid_q[0];
  assign take = take_i && symbol_q.valid;
  assign last_symbol = (index_q + 1'b1) >= frame_q.epoch_len;

  always_comb begin
    if (index_q < SyncEnd) begin
      symbol_bit = SyncWord[sync_place];
    end else if (index_q < TimecodeEnd) begin
      symbol_bit = timecode_bits_q[TimecodeW-1];
    end else if (index_q < CrcEnd) begin
      symbol_bit = crc_q[CrcW-1];
    end else begin
      symbol_bit = pn_q[PnW-1];
    end
  end

  assign crc_feedback = crc_q[CrcW-1] ^ timecode_bits_q[TimecodeW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SendIdle;
      frame_q <= '0;
      index_q <= '0;
      timecode_bits_q <= '0;
      crc_q <= '0;
      pn_q <= '0;
      center_sec_q <= '0;
      center_q <= '0;
      entry_q <= '0;
      expiry_q <= '0;
      symbol_q <= '0;
      record_valid_q <= 1'b0;
      record_q <= '0;
    end else if (clear_i) begin
      state_q <= SendIdle;
      symbol_q.valid <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= 1'b0;
      unique case (state_q)
        SendIdle: begin
          if (queue_valid_q[0]) begin
            frame_q <= queue_q[0];
            index_q <= '0;
            timecode_bits_q <= queue_q[0].timecode;
            crc_q <= CrcInit;
            pn_q <= PnSeed;
            center_sec_q <= queue_q[0].on_time.sec;
            center_q <= {1'b0, queue_q[0].on_time.ns, queue_q[0].on_time.frac,
                         (TxCenterFracW - ToaFracW)'(0)};
            state_q <= SendBounds;
          end
        end

        SendBounds: begin
          entry_q  <= signed'({1'b0, center_q}) - signed'((SymbolW + 1)'(quad_period));
          expiry_q <= {1'b0, center_q} + (SymbolW + 1)'(quad_period);
          state_q  <= SendBoundsWrap;
        end

        SendBoundsWrap: begin
          symbol_q.valid <= 1'b1;
          symbol_q.bit_value <= symbol_bit;
          symbol_q.center.sec <= center_sec_q;
          symbol_q.center.ns <= center_q[TxCenterFracW+:NsW];
          symbol_q.center.frac <= center_q[TxCenterFracW-1:0];
          symbol_q.recip <= frame_q.recip;
          if (entry_q < 0) begin
            {symbol_q.entry.ns, symbol_q.entry.frac} <= TxNsFracW'(entry_q + signed'({1'b0, SecondSymbol}));
            symbol_q.entry.sec <= center_sec_q - 1'b1;
          end else begin
            {symbol_q.entry.ns, symbol_q.entry.frac} <= TxNsFracW'(entry_q);
            symbol_q.entry.sec <= center_sec_q;
          end
          if (expiry_q >= {1'b0, SecondSymbol}) begin
            {symbol_q.expiry.ns, symbol_q.expiry.frac} <= TxNsFracW'(expiry_q - {1'b0, SecondSymbol});
            symbol_q.expiry.sec <= center_sec_q + 1'b1;
          end else begin
            {symbol_q.expiry.ns, symbol_q.expiry.frac} <= TxNsFracW'(expiry_q);
            symbol_q.expiry.sec <= center_sec_q;
          end
          state_q <= SendReady;
        end

        SendReady: begin
          if (take) begin
            symbol_q.valid <= 1'b0;
            index_q <= index_q + 1'b1;
            if (index_q == '0) begin
              record_valid_q <= 1'b1;
              record_q.timecode <= frame_q.timecode;
              record_q.on_time <= frame_q.on_time;
              record_q.jam_count <= frame_q.jam_count;
            end
            if (index_q >= SyncEnd && index_q < TimecodeEnd) begin
              timecode_bits_q <= timecode_bits_q << 1;
              crc_q <= (crc_q << 1) ^ (crc_feedback ? CrcPoly : '0);
            end else if (index_q >= TimecodeEnd && index_q < CrcEnd) begin
              crc_q <= crc_q << 1;
            end else if (index_q >= CrcEnd) begin
              pn_q <= {pn_q[PnW-2:0], pn_q[PnW-1] ^ pn_q[4]};
            end
            state_q <= last_symbol ? SendIdle : SendStep;
          end
        end

        SendStep: begin
          center_q <= center_q + SymbolW'(frame_q.period);
          state_q  <= SendWrap;
        end

        SendWrap: begin
          if (center_q >= SecondSymbol) begin
            center_q <= center_q - SecondSymbol;
            center_sec_q <= center_sec_q + 1'b1;
          end
          state_q <= SendBounds;
        end

        default: state_q <= SendIdle;
      endcase
    end
  end

  assign symbol_o = symbol_q;
  assign busy_o = l1_valid_q || l2_valid_q || l3_valid_q || (|queue_valid_q) ||
      (state_q != SendIdle);
  assign record_valid_o = record_valid_q;
  assign record_o = record_q;

  `CBM_ASSERT(a_take_offered, take_i |-> symbol_q.valid, clk_i, rst_ni)
  `CBM_ASSERT(a_symbol_stable, symbol_q.valid && !take_i && !clear_i |=> $stable(symbol_q),
              clk_i, rst_ni)
  `CBM_ASSERT(a_queue_order, queue_valid_q[1] |-> queue_valid_q[0], clk_i, rst_ni)
  `CBM_ASSERT(a_index_range, index_q <= frame_q.epoch_len, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_record_known, record_valid_o, clk_i, rst_ni)
  `CBM_COVER(c_queue_full, &queue_valid_q, clk_i, rst_ni)
  `CBM_COVER(c_frame_dropped, push && !pop && (&queue_valid_q), clk_i, rst_ni)

endmodule
