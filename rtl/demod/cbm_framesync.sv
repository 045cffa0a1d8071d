module cbm_framesync
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    // the strobe position is used by the ToA estimator, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input symbol_token_t sym_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input chan_cfg_t cfg_i[NumChannels],

    output frame_event_t event_o,
    output chan_events_t chan_events_o[NumChannels],
    output logic [NumChannels-1:0] frame_lock_o,
    output logic [NumChannels-1:0] polarity_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned FillW = $clog2(SyncLen + 1);
  localparam int unsigned GroupW = SoftW + 2;
  localparam int unsigned QuadW = SoftW + 4;
  localparam int unsigned CorrW = SoftW + 6;
  localparam int unsigned SinceW = EpochLenW + 1;
  localparam int unsigned BitIndexW = $clog2(TimecodeW + CrcW);
  localparam int unsigned MissW = 4;
  localparam int unsigned SquareW = 2 * PowerW;
  localparam int unsigned LastBit = TimecodeW + CrcW - 1;
  localparam int unsigned LevelShift = 6;
  localparam int unsigned LevelW = PowerW + LevelShift;
  localparam int unsigned ThreshW = 16;
  localparam int unsigned ThreshSquareW = 2 * ThreshW;
  localparam int unsigned ThreshLevelW = ThreshSquareW + LevelW;
  localparam int unsigned CorrSquareW = 2 * CorrW;
  localparam int unsigned CorrScale = 2 * ThreshW - LevelShift;

  // one's complement stands in for negation, so each inverted term is one short
  localparam int signed SyncOnes = $countones(SyncWord);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic valid;
    channel_t channel;
    gen_t gen;
    logic channel_reset;
    logic strobe;
    logic signed [SoftW-1:0] soft_symbol;
    logic [PowerW-1:0] power;
    logic car_lock;
    logic sym_lock;
    eq_state_t eq;
    logic full;
  } stage_t;

  typedef struct packed {
    logic locked;
    logic waiting;
    logic polarity;
    logic collecting;
    logic [CorrW-1:0] detect_magnitude;
    logic slip;
    logic car_held;
    logic sym_held;
    logic car_prev;
    logic sym_prev;
    eq_state_t eq;
    logic [SinceW-1:0] since;
    logic [MissW-1:0] misses;
    logic [BitIndexW-1:0] bit_index;
    timecode_t timecode;
    logic [CrcW-1:0] crc_rx;
    logic [CrcW-1:0] crc;
    moments_t moments;
  } chan_state_t;

  function automatic logic [CrcW-1:0] crc_step(input logic [CrcW-1:0] crc, input logic data);
    logic feedback;
    feedback = crc[CrcW-1] ^ data;
    return {crc[CrcW-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
  endfunction

  // input register
  stage_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q.valid <= sym_i.slot && (int'(sym_i.channel) < int'(NumChannels));
      if (sym_i.slot) begin
        in_q.channel <= sym_i.channel;
        in_q.gen <= sym_i.gen;
        in_q.channel_reset <= sym_i.channel_reset;
        in_q.strobe <= sym_i.strobe;
        in_q.soft_symbol <= sym_i.soft_symbol;
        in_q.power <= sym_i.power;
        in_q.car_lock <= sym_i.car_lock;
        in_q.sym_lock <= sym_i.sym_lock;
        in_q.eq <= sym_i.eq;
      end
    end
  end

  // symbol history and signal level
  index_t in_index;
  logic [SyncLen-1:0][SoftW-1:0] history[NumChannels];
  logic [FillW-1:0] fill_q[NumChannels];
  logic [FillW-1:0] fill_cur;
  logic [FillW-1:0] fill_next;
  logic [LevelW-1:0] level_q[NumChannels];
  logic [LevelW-1:0] level_cur;
  logic [LevelW-1:0] level_next;
  logic [LevelW-1:0] level1_q;
  stage_t s1_q;

  assign in_index = index_t'(in_q.channel);
  assign fill_cur = in_q.channel_reset ? '0 : fill_q[in_index];
  assign level_cur = in_q.channel_reset ? '0 : level_q[in_index];

  always_comb begin
    fill_next = fill_cur;
    level_next = level_cur;
    if (in_q.strobe) begin
      if (fill_cur != FillW'(SyncLen)) begin
        fill_next = fill_cur + 1'b1;
        level_next = level_cur + LevelW'(in_q.power);
      end else begin
        level_next = level_cur - (level_cur >> LevelShift) + LevelW'(in_q.power);
      end
    end
  end

  // one register per channel; the history needs no clear because a hit needs 64 symbols
  // since the reset
  for (genvar c = 0; c < NumChannels; c++) begin : g_history
    logic [SyncLen-1:0][SoftW-1:0] symbols_q;

    always_ff @(posedge clk_i) begin
      if (in_q.valid && in_q.strobe && int'(in_index) == c) begin
        symbols_q <= {symbols_q[SyncLen-2:0], in_q.soft_symbol};
      end
    end

    assign history[c] = symbols_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        fill_q[c] <= '0;
        level_q[c] <= '0;
      end
      level1_q <= '0;
      s1_q <= '0;
    end else begin
      if (in_q.valid) begin
        fill_q[in_index] <= fill_next;
        level_q[in_index] <= level_next;
      end
      s1_q <= in_q;
      s1_q.full <= (fill_next == FillW'(SyncLen));
      level1_q <= level_next;
    end
  end

  // correlator, groups of four
  logic [SyncLen-1:0][SoftW-1:0] window;
  logic signed [GroupW-1:0] group_sum[SyncLen/4];
  logic signed [GroupW-1:0] group_q[SyncLen/4];
  logic [ThreshW-1:0] thresh_q;
  logic [LevelW-1:0] level2_q;
  stage_t s2_q;

  assign window = history[index_t'(s1_q.channel)];

  always_comb begin
    for (int g = 0; g < SyncLen / 4; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < 4; k++) begin
        group_sum[g] = group_sum[g] + GroupW'($signed(window[4*g+k] ^ {SoftW{SyncWord[4*g+k]}}));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < SyncLen / 4; g++) begin
        group_q[g] <= '0;
      end
      thresh_q <= '0;
      level2_q <= '0;
      s2_q <= '0;
    end else begin
      for (int g = 0; g < SyncLen / 4; g++) begin
        group_q[g] <= group_sum[g];
      end
      thresh_q <= cfg_i[index_t'(s1_q.channel)].sync_thresh;
      level2_q <= level1_q;
      s2_q <= s1_q;
    end
  end

  // threshold squared
  logic [ThreshSquareW-1:0] thresh_square;
  logic thresh_square_valid;

  cbm_mul_pipe #(
      .AW(ThreshW),
      .BW(ThreshW),
      .Stages(1),
      .Signed(1'b0)
  ) u_thresh_square (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s2_q.valid),
      .a_i(thresh_q),
      .b_i(thresh_q),
      .valid_o(thresh_square_valid),
      .product_o(thresh_square)
  );

  // correlator, sixteen to four
  logic signed [QuadW-1:0] quad_sum[4];
  logic signed [QuadW-1:0] quad_q[4];
  logic [LevelW-1:0] level3_q;
  stage_t s3_q;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_sum[q] = QuadW'(group_q[4*q]) + QuadW'(group_q[4*q+1])
                  + QuadW'(group_q[4*q+2]) + QuadW'(group_q[4*q+3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < 4; q++) begin
        quad_q[q] <= '0;
      end
      level3_q <= '0;
      s3_q <= '0;
    end else begin
      for (int q = 0; q < 4; q++) begin
        quad_q[q] <= quad_sum[q];
      end
      level3_q <= level2_q;
      s3_q <= s2_q;
    end
  end

  // threshold against the level, and the power squared for the moments
  logic [ThreshLevelW-1:0] thresh_level;
  logic [SquareW-1:0] power_square;
  logic thresh_level_valid;
  logic power_square_valid;

  cbm_mul_pipe #(
      .AW(ThreshSquareW),
      .BW(LevelW),
      .Stages(2),
      .Signed(1'b0)
  ) u_thresh_level (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s3_q.valid),
      .a_i(thresh_square),
      .b_i(level3_q),
      .valid_o(thresh_level_valid),
      .product_o(thresh_level)
  );

  cbm_mul_pipe #(
      .AW(PowerW),
      .BW(PowerW),
      .Stages(2),
      .Signed(1'b0)
  ) u_power_square (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s3_q.valid),
      .a_i(s3_q.power),
      .b_i(s3_q.power),
      .valid_o(power_square_valid),
      .product_o(power_square)
  );

  // correlation, and the channel's limits registered beside it
  logic signed [CorrW-1:0] corr_sum;
  logic signed [CorrW-1:0] corr_q;
  logic [SinceW-1:0] epoch_len4_q;
  logic [SinceW-1:0] fly_window4_q;
  logic [MissW-1:0] miss_limit4_q;
  stage_t s4_q;

  assign corr_sum = CorrW'(quad_q[0]) + CorrW'(quad_q[1]) + CorrW'(quad_q[2])
                  + CorrW'(quad_q[3]) + CorrW'(SyncOnes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q <= '0;
      epoch_len4_q <= '0;
      fly_window4_q <= '0;
      miss_limit4_q <= '0;
      s4_q <= '0;
    end else begin
      corr_q <= corr_sum;
      epoch_len4_q <= SinceW'(cfg_i[index_t'(s3_q.channel)].epoch_len);
      fly_window4_q <= SinceW'(cfg_i[index_t'(s3_q.channel)].fly_window);
      miss_limit4_q <= cfg_i[index_t'(s3_q.channel)].miss_limit;
      s4_q <= s3_q;
    end
  end

  // correlation squared, magnitude and channel limits
  chan_state_t state_q[NumChannels];
  logic [CorrSquareW-1:0] corr_square;
  logic corr_square_valid;
  index_t state_read_index;
  logic [SinceW-1:0] window_low;
  logic [SinceW-1:0] window_high;
  logic [CorrW-1:0] magnitude_q;
  logic negative_q;
  logic [SinceW-1:0] epoch_len_q;
  logic [SinceW-1:0] window_low_q;
  logic [SinceW-1:0] window_high_q;
  logic [MissW-1:0] miss_limit_q;
  stage_t s5_q;
  chan_state_t state_read_q;

  cbm_mul_pipe #(
      .AW(CorrW),
      .BW(CorrW),
      .Stages(1),
      .Signed(1'b1)
  ) u_corr_square (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s4_q.valid && s4_q.strobe && s4_q.full),
      .a_i(corr_q),
      .b_i(corr_q),
      .valid_o(corr_square_valid),
      .product_o(corr_square)
  );

  assign state_read_index = index_t'(s4_q.channel);
  assign window_high = epoch_len4_q + fly_window4_q;
  assign window_low = (epoch_len4_q > fly_window4_q) ? epoch_len4_q - fly_window4_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_q <= '0;
      negative_q <= 1'b0;
      epoch_len_q <= '0;
      window_low_q <= '0;
      window_high_q <= '0;
      miss_limit_q <= '0;
      s5_q <= '0;
      state_read_q <= '0;
    end else begin
      magnitude_q <= corr_q[CorrW-1] ? CorrW'(-corr_q) : CorrW'(corr_q);
      negative_q <= corr_q[CorrW-1];
      epoch_len_q <= epoch_len4_q;
      window_low_q <= window_low;
      window_high_q <= window_high;
      miss_limit_q <= miss_limit4_q;
      s5_q <= s4_q;
      state_read_q <= state_q[state_read_index];
    end
  end

  // sync decision and frame collection
  // The channel's state is read at the stage before, a cycle ahead of its
  // write, which is safe because symbols never come on consecutive cycles.
  index_t state_index;
  chan_state_t state_cur;
  chan_state_t state_next;
  frame_event_t event_next;
  chan_events_t chan_next;
  logic hit;
  logic replace;
  logic confirm;
  logic accept;
  logic in_window;
  logic hard_bit;
  logic crc_ok;
  logic [SinceW-1:0] since_next;
  logic [MissW-1:0] misses_next;
  logic [CrcW-1:0] crc_rx_next;

  assign state_index = index_t'(s5_q.channel);
  assign hit = s5_q.full && ({corr_square, CorrScale'(0)} >= thresh_level);

  always_comb begin
    state_cur = s5_q.channel_reset ? '0 : state_read_q;
    state_next = state_cur;
    event_next = '0;
    chan_next = '0;
    since_next = (state_cur.since == '1) ? state_cur.since : state_cur.since + 1'b1;
    misses_next = state_cur.misses + 1'b1;
    in_window = (since_next >= window_low_q) && (since_next <= window_high_q);
    hard_bit = s5_q.soft_symbol[SoftW-1] ^ state_cur.polarity;
    crc_rx_next = {state_cur.crc_rx[CrcW-2:0], hard_bit};
    crc_ok = (state_cur.crc == crc_rx_next);
    replace = (state_cur.collecting || state_cur.waiting) && !state_cur.locked && hit
            && (magnitude_q > state_cur.detect_magnitude);
    confirm = state_cur.waiting && hit && in_window;
    if (state_cur.locked) begin
      accept = hit && in_window;
    end else begin
      accept = replace || (hit && !state_cur.collecting && (!state_cur.waiting || in_window));
    end

    event_next.channel = s5_q.channel;
    event_next.gen = s5_q.gen;

    if (s5_q.valid) begin
      // lock loss
      if ((state_cur.car_prev && !s5_q.car_lock) || (state_cur.sym_prev && !s5_q.sym_lock)) begin
        chan_next.lock_loss = 1'b1;
      end
      state_next.car_prev = s5_q.car_lock;
      state_next.sym_prev = s5_q.sym_lock;

      if (s5_q.strobe) begin
        state_next.since = since_next;

        // moments, held once the count is full
        if (state_cur.moments.count != '1) begin
          state_next.moments.m2 = state_cur.moments.m2 + M2W'(s5_q.power);
          state_next.moments.m4 = state_cur.moments.m4 + M4W'(power_square);
          state_next.moments.count = state_cur.moments.count + 1'b1;
        end

        if (state_cur.collecting && !replace) begin
          state_next.car_held  = state_cur.car_held && s5_q.car_lock;
          state_next.sym_held  = state_cur.sym_held && s5_q.sym_lock;
          state_next.bit_index = state_cur.bit_index + 1'b1;
          if (int'(state_cur.bit_index) < TimecodeW) begin
            state_next.timecode = {state_cur.timecode[TimecodeW-2:0], hard_bit};
            state_next.crc = crc_step(state_cur.crc, hard_bit);
          end else begin
            state_next.crc_rx = crc_rx_next;
          end

          // a candidate that fails its crc waits for its confirmation
          if (int'(state_cur.bit_index) == LastBit) begin
            state_next.collecting = 1'b0;
            state_next.locked = state_cur.locked || crc_ok;
            state_next.waiting = !state_next.locked;
            event_next.complete = 1'b1;
            event_next.polarity = state_cur.polarity;
            event_next.slip = state_cur.slip;
            event_next.timecode = state_cur.timecode;
            event_next.crc_rx = crc_rx_next;
            event_next.crc_ok = crc_ok;
            event_next.car_lock = state_next.car_held;
            event_next.sym_lock = state_next.sym_held;
            event_next.frame_lock = state_next.locked;
            event_next.eq = state_cur.eq;
            event_next.moments = state_next.moments;
            chan_next.crc_error = !crc_ok;
            state_next.moments = '0;
          end
        end else if (accept) begin
          // sync word found, confirmed or replaced by a stronger candidate
          state_next.locked = state_cur.locked || confirm;
          state_next.waiting = 1'b0;
          state_next.polarity = negative_q;
          state_next.slip = state_cur.locked && (negative_q != state_cur.polarity);
          state_next.collecting = 1'b1;
          state_next.detect_magnitude = magnitude_q;
          state_next.since = '0;
          state_next.misses = '0;
          state_next.bit_index = '0;
          state_next.crc = CrcInit;
          state_next.crc_rx = '0;
          state_next.timecode = '0;
          state_next.car_held = s5_q.car_lock;
          state_next.sym_held = s5_q.sym_lock;
          state_next.eq = s5_q.eq;
          event_next.detect = 1'b1;
          event_next.polarity = negative_q;
          event_next.slip = state_next.slip;
          event_next.car_lock = s5_q.car_lock;
          event_next.sym_lock = s5_q.sym_lock;
          event_next.frame_lock = state_next.locked;
          event_next.eq = s5_q.eq;
          chan_next.cycle_slip = state_next.slip;
        end else if (state_cur.locked && since_next >= window_high_q) begin
          // flywheel miss
          chan_next.sync_miss = 1'b1;
          state_next.since = since_next - epoch_len_q;
          if (misses_next >= miss_limit_q) begin
            state_next.locked = 1'b0;
            state_next.misses = '0;
            chan_next.frame_lock_loss = 1'b1;
          end else begin
            state_next.misses = misses_next;
          end
        end else if (state_cur.waiting && since_next >= window_high_q) begin
          // unconfirmed candidate
          state_next.waiting = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        state_q[c] <= '0;
        chan_events_o[c] <= '0;
      end
      event_o <= '0;
    end else begin
      if (s5_q.valid) begin
        state_q[state_index] <= state_next;
      end
      for (int c = 0; c < NumChannels; c++) begin
        chan_events_o[c] <= (s5_q.valid && int'(state_index) == c) ? chan_next : '0;
      end
      event_o <= event_next;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_status
    assign frame_lock_o[c] = state_q[c].locked;
    assign polarity_o[c]   = state_q[c].polarity;

    // frame lock rises with a passing crc or a confirming detection
    `CBM_ASSERT(a_lock_rise, frame_lock_o[c] && !$past(frame_lock_o[c])
                |-> int'(event_o.channel) == c && event_o.frame_lock
                    && ((event_o.complete && event_o.crc_ok) || (event_o.detect && !event_o.slip)),
                clk_i, rst_ni)
    `CBM_ASSERT_NEVER(a_waiting_state, state_q[c].waiting && (state_q[c].locked
                      || state_q[c].collecting), clk_i, rst_ni)
  end

  `CBM_ASSERT_NEVER(a_slot_spacing, sym_i.slot && $past(sym_i.slot), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_detect_and_complete, event_o.detect && event_o.complete, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_event_known, {event_o.detect, event_o.complete}, clk_i, rst_ni)
  `CBM_ASSERT(a_hit_known, !(s5_q.valid && s5_q.strobe && s5_q.full) || !$isunknown(hit), clk_i,
              rst_ni)
  `CBM_ASSERT(a_products_aligned, {thresh_square_valid, thresh_level_valid, power_square_valid,
              corr_square_valid} == {s3_q.valid, s5_q.valid, s5_q.valid,
              s5_q.valid && s5_q.strobe && s5_q.full}, clk_i, rst_ni)
  `CBM_COVER(c_detect, event_o.detect, clk_i, rst_ni)
  `CBM_COVER(c_candidate, event_o.detect && !event_o.frame_lock, clk_i, rst_ni)
  `CBM_COVER(c_candidate_replaced, s5_q.valid && s5_q.strobe && replace, clk_i, rst_ni)
  `CBM_COVER(c_waiting_replaced, s5_q.valid && s5_q.strobe && replace && state_cur.waiting
             && !confirm, clk_i, rst_ni)
  `CBM_COVER(c_confirm, s5_q.valid && s5_q.strobe && confirm, clk_i, rst_ni)
  `CBM_COVER(c_candidate_dropped, s5_q.valid && s5_q.strobe && state_cur.waiting && !accept
             && since_next >= window_high_q, clk_i, rst_ni)
  `CBM_COVER(c_slip, event_o.detect && event_o.slip, clk_i, rst_ni)
  `CBM_COVER(c_crc_error, event_o.complete && !event_o.crc_ok, clk_i, rst_ni)

endmodule
