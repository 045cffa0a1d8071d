module cbm_carrier_lock
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels,
    parameter int unsigned IndexW = 3,
    parameter int unsigned NormW = 16,
    parameter int unsigned LockLevelW = NormW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],

    input logic active_i[1:13],
    input logic reset_i[1:13],
    input logic [IndexW-1:0] index_i[1:13],

    input logic update_i,
    input logic signed [NormW-1:0] balance_i,
    input logic [2*DemodW:0] power_i,
    input logic [2*DemodW:0] power_mean_i,

    output logic [NumChannels-1:0] car_lock_o,
    output logic restart_o,
    output logic hold_o,
    output logic lock_o,
    output logic signed [LockLevelW-1:0] level_o,
    output logic quarter_o
);

  `include "cbm_assert.svh"

  localparam int unsigned LockFracW = 7;
  localparam int unsigned PowerSumW = 2 * DemodW + 1;
  localparam int unsigned FloorFracW = 8;
  localparam int unsigned FloorW = PowerSumW + FloorFracW + 1;
  localparam int unsigned StepW = PowerSumW + 4;
  localparam int unsigned LockAvgW = NormW + LockFracW + 1;
  localparam int unsigned DropStrobes = 1024;
  localparam int unsigned MissW = $clog2(DropStrobes);
  localparam int unsigned SeedStrobe = 32;

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [LockThreshW-1:0] lock_on;
    logic [LockThreshW-1:0] lock_off;
  } lock_cfg_t;

  // stage flags from the unit's pipeline
  logic   active_c[1:13];
  logic   reset_c [1:13];
  index_t index_c [1:13];

  assign active_c = active_i;
  assign reset_c  = reset_i;
  assign index_c  = index_i;

  // per-channel state
  logic signed [LockAvgW-1:0] lock_avg_q[NumChannels];
  logic car_lock_q[NumChannels];
  logic [MissW-1:0] miss_q[NumChannels];
  logic [FloorW-1:0] floor_q[NumChannels];
  logic present_q[NumChannels];
  logic trial_q[NumChannels];

  // thresholds of the channel, read a stage ahead of use
  lock_cfg_t c7_cfg_q;
  lock_cfg_t c8_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c7_cfg_q <= '0;
      c8_cfg_q <= '0;
    end else begin
      c7_cfg_q <= '{
          lock_on: cfg_i[index_c[6]].car_lock_on,
          lock_off: cfg_i[index_c[6]].car_lock_off
      };
      c8_cfg_q <= c7_cfg_q;
    end
  end

  // lock average, cleared a cycle after its update when the loop is turned a quarter cycle
  logic c7_update_q;
  logic signed [NormW-1:0] c7_balance_q;
  logic signed [LockAvgW-1:0] c7_lock_avg;
  logic signed [LockAvgW-1:0] c7_lock_avg_next;
  logic c8_quarter;

  assign c7_update_q = update_i;
  assign c7_balance_q = balance_i;
  assign c7_lock_avg = reset_c[7] ? '0 : lock_avg_q[index_c[7]];
  assign c7_lock_avg_next = c7_update_q
      ? c7_lock_avg + LockAvgW'(c7_balance_q) - (c7_lock_avg >>> LockFracW)
      : c7_lock_avg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) lock_avg_q[c] <= '0;
    end else if (active_c[7]) begin
      lock_avg_q[index_c[7]] <= c7_lock_avg_next;
    end else if (c8_quarter) begin
      lock_avg_q[index_c[8]] <= '0;
    end
  end

  // power floor, read at c6 and written back at c8
  logic [PowerSumW-1:0] c5_power_q;
  logic [PowerSumW-1:0] c5_mean_q;
  logic [PowerSumW-1:0] c6_power_q;
  logic [PowerSumW-1:0] c6_mean_q;
  logic [FloorW-1:0] c6_floor;
  logic [PowerSumW-1:0] c7_power_q;
  logic [StepW-1:0] c7_twice_mean_q;
  logic [StepW-1:0] c7_base_q;
  logic [FloorW-1:0] c7_floor_q;
  logic c7_floor_unknown_q;

  assign c6_floor = reset_c[6] ? '0 : floor_q[index_c[6]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c5_power_q <= '0;
      c5_mean_q <= '0;
      c6_power_q <= '0;
      c6_mean_q <= '0;
      c7_power_q <= '0;
      c7_twice_mean_q <= '0;
      c7_base_q <= '0;
      c7_floor_q <= '0;
      c7_floor_unknown_q <= 1'b0;
    end else begin
      c5_power_q <= power_i;
      c5_mean_q <= power_mean_i;
      c6_power_q <= c5_power_q;
      c6_mean_q <= c5_mean_q;
      c7_power_q <= c6_power_q;
      c7_twice_mean_q <= StepW'(c6_mean_q) << 1;
      c7_base_q <= StepW'(c6_floor >> FloorFracW) * StepW'(5);
      c7_floor_q <= c6_floor;
      c7_floor_unknown_q <= c6_floor == '0;
    end
  end

  // signal presence: the short power mean against 2.5 times the floor
  logic c7_step;

  assign c7_step = !c7_floor_unknown_q && c7_twice_mean_q > c7_base_q;

  logic [FloorW-1:0] c8_floor_seed_q;
  logic [FloorW-1:0] c8_floor_decay_q;
  logic [FloorW-1:0] c8_floor_keep_q;
  logic c8_floor_unknown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_floor_seed_q <= '0;
      c8_floor_decay_q <= '0;
      c8_floor_keep_q <= '0;
      c8_floor_unknown_q <= 1'b0;
    end else begin
      c8_floor_seed_q <= FloorW'(c7_twice_mean_q) << (FloorFracW - 1);
      c8_floor_decay_q <= c7_floor_q + FloorW'(c7_power_q) - (c7_floor_q >> FloorFracW);
      c8_floor_keep_q <= c7_floor_q;
      c8_floor_unknown_q <= c7_floor_unknown_q;
    end
  end

  // presence, trials, the drop and the hold of the loop
  // Without a signal the frequency-locked aid walks the frequency integrator out of its
  // pull-in range within a few thousand symbols, so an unlocked channel without presence
  // holds its loop at zero. The miss count also runs while held, so that a carrier hidden
  // in the floor is released for a trial at most DropStrobes strobes after the drop. An
  // unknown floor is seeded in the reset's trial, once the power mean has settled.
  logic [MissW-1:0] c7_miss;
  logic c7_car_lock;
  logic c7_present;
  logic c7_trial;
  logic c7_last_miss;
  logic c7_held;
  logic c7_pass;
  logic c7_retry;
  logic c7_release;
  logic c7_drop;
  logic c8_present_q;
  logic c8_trial_q;
  logic c8_release_q;
  logic c8_retry_q;
  logic c8_learn_q;
  logic c8_drop_q;
  logic c8_hold_q;
  logic [MissW-1:0] c8_miss_q;

  assign c7_miss = reset_c[7] ? '0 : miss_q[index_c[7]];
  assign c7_car_lock = !reset_c[7] && car_lock_q[index_c[7]];
  assign c7_present = !reset_c[7] && present_q[index_c[7]];
  assign c7_trial = !reset_c[7] && trial_q[index_c[7]];
  assign c7_last_miss = c7_miss == MissW'(DropStrobes - 1);
  assign c7_held = !c7_car_lock && !c7_present;
  assign c7_pass = !c7_car_lock && (!c7_present || c7_trial) && c7_step;
  assign c7_retry = c7_held && !c7_pass && (c7_floor_unknown_q || c7_last_miss);
  assign c7_release = c7_pass || c7_retry;
  assign c7_drop = !c7_car_lock && c7_present && !c7_pass && c7_last_miss;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_miss_q <= '0;
      c8_present_q <= 1'b0;
      c8_trial_q <= 1'b0;
      c8_release_q <= 1'b0;
      c8_retry_q <= 1'b0;
      c8_learn_q <= 1'b0;
      c8_drop_q <= 1'b0;
      c8_hold_q <= 1'b0;
    end else begin
      c8_miss_q <= c7_miss;
      c8_present_q <= c7_present;
      c8_trial_q <= c7_trial;
      c8_release_q <= c7_update_q && c7_release;
      c8_retry_q <= c7_update_q && c7_retry;
      c8_learn_q <= c7_update_q && c7_held && !c7_release;
      c8_drop_q <= c7_update_q && c7_drop;
      c8_hold_q <= c7_update_q && !c7_car_lock && !c7_release && (!c7_present || c7_drop);
    end
  end

  logic c8_update_q;
  logic signed [LockAvgW-1:0] c8_lock_avg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_update_q   <= 1'b0;
      c8_lock_avg_q <= '0;
    end else begin
      c8_update_q   <= c7_update_q;
      c8_lock_avg_q <= c7_lock_avg_next;
    end
  end

  // carrier lock with hysteresis
  logic signed [LockAvgW-LockFracW-1:0] c8_lock_level;
  logic c8_car_lock;
  logic c8_car_lock_next;

  assign c8_lock_level = (LockAvgW - LockFracW)'(c8_lock_avg_q >>> LockFracW);
  assign c8_car_lock   = !reset_c[8] && car_lock_q[index_c[8]];

  // a level this far below zero holds the phase on the quadrature axis
  assign c8_quarter = c8_update_q
      && c8_lock_level < -$signed({2'b0, c8_cfg_q.lock_off[LockThreshW-1:1]});

  always_comb begin
    c8_car_lock_next = c8_car_lock;
    if (c8_update_q) begin
      if (!c8_car_lock && c8_lock_level > $signed({1'b0, c8_cfg_q.lock_on}))
        c8_car_lock_next = 1'b1;
      else if (c8_car_lock && c8_lock_level < $signed({1'b0, c8_cfg_q.lock_off}))
        c8_car_lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) car_lock_q[c] <= 1'b0;
    end else if (active_c[8]) begin
      car_lock_q[index_c[8]] <= c8_car_lock_next;
    end
  end

  logic [MissW-1:0] c8_miss_next;

  always_comb begin
    c8_miss_next = c8_miss_q;
    if (c8_update_q)
      c8_miss_next = (c8_car_lock || c8_release_q || c8_drop_q) ? '0 : c8_miss_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) miss_q[c] <= '0;
    end else if (active_c[8]) begin
      miss_q[index_c[8]] <= c8_miss_next;
    end
  end

  logic [FloorW-1:0] c8_floor_next;

  always_comb begin
    c8_floor_next = c8_floor_keep_q;
    if (c8_update_q && c8_floor_unknown_q && c8_miss_q == MissW'(SeedStrobe - 1))
      c8_floor_next = c8_floor_seed_q;
    else if (c8_learn_q) c8_floor_next = c8_floor_decay_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) floor_q[c] <= '0;
    end else if (active_c[8]) begin
      floor_q[index_c[8]] <= c8_floor_next;
    end
  end

  logic c8_present_next;
  logic c8_trial_next;

  always_comb begin
    c8_present_next = c8_present_q;
    if (c8_update_q)
      c8_present_next = c8_car_lock || c8_release_q || (c8_present_q && !c8_drop_q);
  end

  assign c8_trial_next = c8_release_q ? c8_retry_q : c8_trial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        present_q[c] <= 1'b0;
        trial_q[c]   <= 1'b0;
      end
    end else if (active_c[8]) begin
      present_q[index_c[8]] <= c8_present_next;
      trial_q[index_c[8]]   <= c8_trial_next;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_lock_out
    assign car_lock_o[c] = car_lock_q[c];
  end

  assign restart_o = c8_release_q;
  assign hold_o = c8_hold_q;
  assign lock_o = c8_car_lock;
  assign level_o = c8_lock_level;
  assign quarter_o = c8_quarter;

  // assertions
  logic c8_held;

  assign c8_held = !c8_car_lock && !c8_present_q;

  `CBM_ASSERT(a_hold_unlocked, c8_hold_q |-> c8_update_q && !c8_car_lock, clk_i, rst_ni)
  `CBM_ASSERT(a_lock_changes_on_update, c8_car_lock_next != c8_car_lock |-> c8_update_q, clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_miss_while_locked, c8_update_q && c8_car_lock && c8_miss_next != '0, clk_i,
                    rst_ni)
  `CBM_ASSERT(a_release_from_held_or_trial,
              c8_release_q |-> !c8_hold_q && (c8_held || (c8_present_q && c8_trial_q)), clk_i,
              rst_ni)
  `CBM_ASSERT(a_retry_held, c8_retry_q |-> c8_release_q && c8_held, clk_i, rst_ni)
  `CBM_ASSERT(a_drop_held, c8_drop_q |-> c8_hold_q && c8_present_q, clk_i, rst_ni)
  `CBM_ASSERT(a_absent_held, c8_update_q && c8_held && !c8_release_q |-> c8_hold_q, clk_i,
              rst_ni)
  `CBM_ASSERT(a_floor_still_while_present,
              (c8_present_q || c8_car_lock) && !c8_floor_unknown_q
              |-> c8_floor_next == c8_floor_keep_q, clk_i,
              rst_ni)
  `CBM_ASSERT(a_quarter_slot, c8_quarter |-> active_c[8] && !active_c[7], clk_i, rst_ni)
  `CBM_ASSERT(a_quarter_cleared, c8_quarter |=> lock_avg_q[index_c[9]] == '0, clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_quarter_locked, c8_quarter && c8_car_lock_next, clk_i, rst_ni)
  `CBM_COVER(c_quarter, c8_quarter && !c8_hold_q, clk_i, rst_ni)
  `CBM_COVER(c_drop, c8_drop_q, clk_i, rst_ni)
  `CBM_COVER(c_floor_seeded, c8_update_q && c8_floor_unknown_q && c8_miss_q == MissW'(SeedStrobe - 1)
             && c8_floor_seed_q != '0, clk_i, rst_ni)
  `CBM_COVER(c_pass_while_held, c8_release_q && !c8_retry_q && c8_held, clk_i, rst_ni)
  `CBM_COVER(c_trial_release, c8_retry_q, clk_i, rst_ni)
  `CBM_COVER(c_pass_in_trial, c8_release_q && !c8_retry_q && c8_present_q && c8_trial_q, clk_i,
             rst_ni)
  `CBM_COVER(c_trial_drop, c8_drop_q && c8_trial_q, clk_i, rst_ni)
  `CBM_COVER(c_retry_after_trial_drop, c8_retry_q && c8_trial_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // hold strobes of each channel since its last release, lock or unknown floor
  int unsigned held_run_q[NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) held_run_q[c] <= 0;
    end else if (active_c[8] && reset_c[8]) begin
      held_run_q[index_c[8]] <= 0;
    end else if (active_c[8] && c8_update_q) begin
      if (c8_release_q || c8_car_lock || c8_floor_unknown_q) held_run_q[index_c[8]] <= 0;
      else if (c8_hold_q) held_run_q[index_c[8]] <= held_run_q[index_c[8]] + 1;
    end
  end

  `CBM_ASSERT(a_held_released, c8_update_q && c8_hold_q && !c8_floor_unknown_q
              |-> held_run_q[index_c[8]] < DropStrobes, clk_i, rst_ni)
`endif

endmodule
