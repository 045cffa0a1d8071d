module cbm_timing_lock
  import cbm_pkg::*;
  import cbm_norm_pkg::*;
  import cbm_timing_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],
    input logic [NumChannels-1:0] car_lock_i,

    input timing_header_t s16_header_i,
    input logic s17_eye_update_i,
    input logic signed [NormW-1:0] s17_eye_i,

    output logic [NumChannels-1:0] sym_lock_o,
    output timing_header_t s18_header_o,
    output logic s18_sym_lock_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned LockFracW = 6;
  localparam int unsigned LockAvgW = NormW + LockFracW + 1;

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [LockThreshW-1:0] lock_on;
    logic [LockThreshW-1:0] lock_off;
  } lock_cfg_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // per-channel state
  logic signed [LockAvgW-1:0] lock_avg_q[NumChannels];
  logic sym_lock_q[NumChannels];

  timing_header_t header_q[17:18];
  lock_cfg_t s17_cfg_q;
  lock_cfg_t s18_cfg_q;
  logic s18_eye_update_q;
  logic signed [LockAvgW-1:0] s18_lock_avg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q[17] <= '0;
      header_q[18] <= '0;
    end else begin
      header_q[17] <= s16_header_i;
      header_q[18] <= header_q[17];
    end
  end

  // lock thresholds of the channel, the lower one under carrier lock, read a stage ahead of use
  index_t s16_index;

  assign s16_index = index_t'(s16_header_i.channel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s17_cfg_q <= '0;
      s18_cfg_q <= '0;
    end else begin
      s17_cfg_q <= '{
          lock_on: car_lock_i[s16_index]
              ? cfg_i[s16_index].sym_lock_on - (cfg_i[s16_index].sym_lock_on >> 2)
              : cfg_i[s16_index].sym_lock_on,
          lock_off: cfg_i[s16_index].sym_lock_off
      };
      s18_cfg_q <= s17_cfg_q;
    end
  end

  // lock average, with the state read a cycle early
  logic s16_reset;
  logic signed [LockAvgW-1:0] s17_lock_avg_q;
  logic s18_sym_lock_q;

  assign s16_reset = active(s16_header_i.slot, s16_header_i.channel) && s16_header_i.channel_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s17_lock_avg_q <= '0;
    else s17_lock_avg_q <= s16_reset ? '0 : lock_avg_q[s16_index];
  end

  logic s17_active;
  logic s17_reset;
  index_t s17_index;
  logic signed [LockAvgW-1:0] s17_lock_avg;
  logic signed [LockAvgW-1:0] s17_lock_avg_next;

  assign s17_active = active(header_q[17].slot, header_q[17].channel);
  assign s17_reset = s17_active && header_q[17].channel_reset;
  assign s17_index = index_t'(header_q[17].channel);
  assign s17_lock_avg = s17_lock_avg_q;
  assign s17_lock_avg_next = s17_eye_update_i
      ? s17_lock_avg + LockAvgW'(s17_eye_i) - (s17_lock_avg >>> LockFracW)
      : s17_lock_avg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) lock_avg_q[c] <= '0;
    end else if (s17_active) begin
      lock_avg_q[s17_index] <= s17_lock_avg_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s18_eye_update_q <= 1'b0;
      s18_lock_avg_q <= '0;
      s18_sym_lock_q <= 1'b0;
    end else begin
      s18_eye_update_q <= s17_eye_update_i;
      s18_lock_avg_q <= s17_lock_avg_next;
      s18_sym_lock_q <= !s17_reset && sym_lock_q[s17_index];
    end
  end

  // symbol lock with hysteresis
  logic s18_active;
  index_t s18_index;
  logic signed [LockAvgW-LockFracW-1:0] s18_lock_level;
  logic s18_sym_lock;
  logic s18_sym_lock_next;

  assign s18_active = active(header_q[18].slot, header_q[18].channel);
  assign s18_index = index_t'(header_q[18].channel);
  assign s18_lock_level = (LockAvgW - LockFracW)'(s18_lock_avg_q >>> LockFracW);
  assign s18_sym_lock = s18_sym_lock_q;

  always_comb begin
    s18_sym_lock_next = s18_sym_lock;
    if (s18_eye_update_q) begin
      if (!s18_sym_lock && s18_lock_level > $signed({1'b0, s18_cfg_q.lock_on}))
        s18_sym_lock_next = 1'b1;
      else if (s18_sym_lock && s18_lock_level < $signed({1'b0, s18_cfg_q.lock_off}))
        s18_sym_lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) sym_lock_q[c] <= 1'b0;
    end else if (s18_active) begin
      sym_lock_q[s18_index] <= s18_sym_lock_next;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) sym_lock_o[c] = sym_lock_q[c];
  end

  assign s18_header_o = header_q[18];
  assign s18_sym_lock_o = s18_sym_lock;

  // assertions
  `CBM_ASSERT_NEVER(a_change_without_eye, s18_active && s18_sym_lock_next != s18_sym_lock && !s18_eye_update_q,
                    clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_lock_known, sym_lock_o, clk_i, rst_ni)
  `CBM_COVER(c_lock_gained, s18_active && s18_sym_lock_next && !s18_sym_lock, clk_i, rst_ni)
  `CBM_COVER(c_lock_lost, s18_active && !s18_sym_lock_next && s18_sym_lock, clk_i, rst_ni)

endmodule
