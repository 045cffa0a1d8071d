module cbm_mutant_carrier_lock
  import cbm_pkg::*;
#(
    parameter int unsigned NumChannels = 2,
    parameter int unsigned IndexW = 1,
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
    input logic [2*DemodW:0] power_mean_i
);

  logic [NumChannels-1:0] car_lock_gold;
  logic [NumChannels-1:0] car_lock_gate;
  logic restart_gold;
  logic restart_gate;
  logic hold_gold;
  logic hold_gate;
  logic lock_gold;
  logic lock_gate;
  logic signed [LockLevelW-1:0] level_gold;
  logic signed [LockLevelW-1:0] level_gate;
  logic quarter_gold;
  logic quarter_gate;

  // the configuration binds u_gate to the faulted copy
  cbm_carrier_lock #(
      .NumChannels(NumChannels),
      .IndexW(IndexW),
      .NormW(NormW),
      .LockLevelW(LockLevelW)
  ) u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .active_i    (active_i),
      .reset_i     (reset_i),
      .index_i     (index_i),
      .update_i    (update_i),
      .balance_i   (balance_i),
      .power_i     (power_i),
      .power_mean_i(power_mean_i),
      .car_lock_o  (car_lock_gold),
      .restart_o   (restart_gold),
      .hold_o      (hold_gold),
      .lock_o      (lock_gold),
      .level_o     (level_gold),
      .quarter_o   (quarter_gold)
  );

  cbm_carrier_lock #(
      .NumChannels(NumChannels),
      .IndexW(IndexW),
      .NormW(NormW),
      .LockLevelW(LockLevelW)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .active_i    (active_i),
      .reset_i     (reset_i),
      .index_i     (index_i),
      .update_i    (update_i),
      .balance_i   (balance_i),
      .power_i     (power_i),
      .power_mean_i(power_mean_i),
      .car_lock_o  (car_lock_gate),
      .restart_o   (restart_gate),
      .hold_o      (hold_gate),
      .lock_o      (lock_gate),
      .level_o     (level_gate),
      .quarter_o   (quarter_gate)
  );

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // the stage flags of one token stream, as the carrier unit shifts them, with active
  // tokens never on consecutive cycles, a channel's tokens far apart, resets and updates only
  // on active tokens, and no token while the block is reset
  for (genvar g = 6; g <= 8; g++) begin : g_stages
    always_comb begin
      assume (!reset_i[g] || active_i[g]);
      assume (rst_ni || !active_i[g]);
    end

    if (g < 8) begin : g_shift
      always @(posedge clk_i) begin
        if (started) begin
          assume (active_i[g+1] == $past(active_i[g]));
          assume (reset_i[g+1] == $past(reset_i[g]));
          assume (index_i[g+1] == $past(index_i[g]));
        end
      end
    end
  end

  always_comb begin
    assume (!(active_i[6] && active_i[7]));
    assume (!(active_i[6] && active_i[8] && index_i[6] == index_i[8]));
    assume (!update_i || active_i[7]);
  end

  // The miss count may differ only while a channel is held with its floor unknown, where
  // every update releases it. Neither count may then stand at the seed's strobe, because the
  // seed reads the count whether or not the strobe releases.
  localparam int unsigned SeedMiss = 31;

  // pipeline registers, the miss count only for an active token
  logic same_pipeline;

  assign same_pipeline = (u_gold.c7_cfg_q == u_gate.c7_cfg_q)
      && (u_gold.c8_cfg_q == u_gate.c8_cfg_q)
      && (u_gold.c5_power_q == u_gate.c5_power_q)
      && (u_gold.c5_mean_q == u_gate.c5_mean_q)
      && (u_gold.c6_power_q == u_gate.c6_power_q)
      && (u_gold.c6_mean_q == u_gate.c6_mean_q)
      && (u_gold.c7_power_q == u_gate.c7_power_q)
      && (u_gold.c7_twice_mean_q == u_gate.c7_twice_mean_q)
      && (u_gold.c7_base_q == u_gate.c7_base_q)
      && (u_gold.c7_floor_q == u_gate.c7_floor_q)
      && (u_gold.c7_floor_unknown_q == u_gate.c7_floor_unknown_q)
      && (u_gold.c8_floor_seed_q == u_gate.c8_floor_seed_q)
      && (u_gold.c8_floor_decay_q == u_gate.c8_floor_decay_q)
      && (u_gold.c8_floor_keep_q == u_gate.c8_floor_keep_q)
      && (u_gold.c8_floor_unknown_q == u_gate.c8_floor_unknown_q)
      && (u_gold.c8_present_q == u_gate.c8_present_q)
      && (u_gold.c8_trial_q == u_gate.c8_trial_q)
      && (u_gold.c8_release_q == u_gate.c8_release_q)
      && (u_gold.c8_retry_q == u_gate.c8_retry_q)
      && (u_gold.c8_learn_q == u_gate.c8_learn_q)
      && (u_gold.c8_drop_q == u_gate.c8_drop_q)
      && (u_gold.c8_hold_q == u_gate.c8_hold_q)
      && (u_gold.c8_update_q == u_gate.c8_update_q)
      && (u_gold.c8_lock_avg_q == u_gate.c8_lock_avg_q)
      && (!active_i[8] || (u_gold.c8_miss_q == u_gate.c8_miss_q)
          || !u_gold.c8_present_q && u_gold.c8_floor_unknown_q
          && u_gold.c8_miss_q != SeedMiss && u_gate.c8_miss_q != SeedMiss);

  // per-channel state
  logic [NumChannels-1:0] same_channel;

  for (genvar c = 0; c < NumChannels; c++) begin : g_check
    assign same_channel[c] = (u_gold.lock_avg_q[c] == u_gate.lock_avg_q[c])
        && (u_gold.car_lock_q[c] == u_gate.car_lock_q[c])
        && (u_gold.floor_q[c] == u_gate.floor_q[c])
        && (u_gold.present_q[c] == u_gate.present_q[c])
        && (u_gold.trial_q[c] == u_gate.trial_q[c])
        && ((u_gold.miss_q[c] == u_gate.miss_q[c])
            || !u_gold.present_q[c] && u_gold.floor_q[c] == '0
            && u_gold.miss_q[c] != SeedMiss && u_gate.miss_q[c] != SeedMiss);
  end

  // outputs, then the invariants that make them inductive
  always_comb begin
    if (started) begin
      assert (car_lock_gold == car_lock_gate);
      assert (restart_gold == restart_gate);
      assert (hold_gold == hold_gate);
      assert (lock_gold == lock_gate);
      assert (level_gold == level_gate);
      assert (quarter_gold == quarter_gate);

`ifndef OUTPUTS_ONLY
      assert (same_pipeline);
      assert (&same_channel);
`endif
    end
  end
`endif

endmodule

config cbm_mutant_carrier_lock_config;
  design work.cbm_mutant_carrier_lock;
  default liblist work;
  instance cbm_mutant_carrier_lock.u_gate liblist gate work;
endconfig
