module cbm_carrier_loop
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

    input interp_token_t token_i[1:13],
    input logic active_i[1:13],
    input logic reset_i[1:13],
    input logic [IndexW-1:0] index_i[1:13],

    input logic update_i,
    input logic signed [NormW-1:0] phase_error_i,
    input logic signed [NormW-1:0] freq_error_i,
    input logic restart_i,
    input logic hold_i,
    input logic car_lock_i,
    input logic signed [LockLevelW-1:0] lock_level_i,
    input logic quarter_i,

    output carrier_corr_t corr_o[NumChannels]
);

  `include "cbm_assert.svh"

  localparam int unsigned MantW = 11;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GainProductW = NormW + MantW + 1;
  localparam int unsigned LoopW = 48;
  localparam int unsigned DriftSumW = LoopW + 1;
  localparam int unsigned FreqSumW = LoopW + 2;
  localparam int unsigned PhaseAccW = 40;
  localparam logic [PhaseAccW-1:0] QuarterCycle = PhaseAccW'(1) << (PhaseAccW - 2);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [GainW-1:0] kp;
    logic [GainW-1:0] ki;
    logic [GainW-1:0] kf;
    logic [GainW-1:0] k3;
    logic fll_enable;
    logic third_enable;
    logic [LockThreshW-1:0] lock_off;
  } loop_cfg_t;
  typedef logic signed [LoopW-1:0] loop_t;

  function automatic loop_t sat_loop(input logic signed [63:0] v);
    if (v > 64'sd140737488355327) return {1'b0, {(LoopW - 1) {1'b1}}};
    if (v < -64'sd140737488355328) return {1'b1, {(LoopW - 1) {1'b0}}};
    return v[LoopW-1:0];
  endfunction

  function automatic loop_t apply_gain(input logic signed [GainProductW-1:0] v,
                                       input logic [ShiftW-1:0] shift);
    return sat_loop(64'(v) <<< shift);
  endfunction

  // the frequency-locked aid runs one shift slower near lock and one faster far from it
  function automatic logic [ShiftW-1:0] aid_shift(input logic [ShiftW-1:0] shift, input logic near);
    if (near && shift != '0) return shift - 1'b1;
    if (!near && shift != '1) return shift + 1'b1;
    return shift;
  endfunction

  function automatic logic signed [GainProductW-1:0] times_mantissa(
      input logic signed [NormW-1:0] v, input logic [MantW-1:0] mantissa);
    return GainProductW'(v) * GainProductW'($signed({1'b0, mantissa}));
  endfunction

  // stage flags and tokens from the unit's pipeline
  interp_token_t token_q[1:13];
  logic active_c[1:13];
  logic reset_c[1:13];
  index_t index_c[1:13];

  assign token_q  = token_i;
  assign active_c = active_i;
  assign reset_c  = reset_i;
  assign index_c  = index_i;

  // per-channel state
  loop_t drift_q[NumChannels];
  loop_t freq_q[NumChannels];
  logic [PhaseAccW-1:0] phase_q[NumChannels];

  // errors, restart, hold and lock from the detectors and the lock detector
  logic c7_update_q;
  logic signed [NormW-1:0] c7_phase_error_q;
  logic signed [NormW-1:0] c8_freq_error_q;
  logic c8_restart_q;
  logic c8_hold_q;
  logic c8_car_lock;
  logic signed [LockLevelW-1:0] c8_lock_level;

  assign c7_update_q = update_i;
  assign c7_phase_error_q = phase_error_i;
  assign c8_freq_error_q = freq_error_i;
  assign c8_restart_q = restart_i;
  assign c8_hold_q = hold_i;
  assign c8_car_lock = car_lock_i;
  assign c8_lock_level = lock_level_i;

  // loop settings of the channel, read a stage ahead of use
  loop_cfg_t c7_cfg_q;
  loop_cfg_t c8_cfg_q;
  logic c9_third_q;
  logic c9_fll_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c7_cfg_q <= '0;
      c8_cfg_q <= '0;
      c9_third_q <= 1'b0;
      c9_fll_enable_q <= 1'b0;
    end else begin
      c7_cfg_q <= '{
          kp: cfg_i[index_c[6]].cr_kp,
          ki: cfg_i[index_c[6]].cr_ki,
          kf: cfg_i[index_c[6]].cr_kf,
          k3: cfg_i[index_c[6]].cr_k3,
          fll_enable: cfg_i[index_c[6]].fll_enable,
          third_enable: cfg_i[index_c[6]].third_enable,
          lock_off: cfg_i[index_c[6]].car_lock_off
      };
      c8_cfg_q <= c7_cfg_q;
      c9_third_q <= c8_cfg_q.third_enable;
      c9_fll_enable_q <= c8_cfg_q.fll_enable;
    end
  end

  // the proportional and drift products in the slot's first cycle, the integral and
  // frequency-locked aid's in its second
  logic c8_update_q;
  logic signed [NormW-1:0] c8_phase_error_q;
  logic signed [GainProductW-1:0] c8_phase_gain_q;
  logic signed [GainProductW-1:0] c8_shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c8_update_q <= 1'b0;
      c8_phase_error_q <= '0;
      c8_phase_gain_q <= '0;
      c8_shared_q <= '0;
    end else begin
      c8_update_q <= c7_update_q;
      c8_phase_error_q <= c7_phase_error_q;
      c8_phase_gain_q <= token_q[7].slot ? times_mantissa(
          c7_phase_error_q, c7_cfg_q.kp[MantW-1:0]
      ) : times_mantissa(
          c8_phase_error_q, c8_cfg_q.ki[MantW-1:0]
      );
      c8_shared_q <= token_q[7].slot ? times_mantissa(
          c7_phase_error_q, c7_cfg_q.k3[MantW-1:0]
      ) : times_mantissa(
          c8_freq_error_q, c8_cfg_q.kf[MantW-1:0]
      );
    end
  end

  // aid gain from the lock level
  logic [ShiftW-1:0] c9_fll_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c9_fll_shift_q <= '0;
    else
      c9_fll_shift_q <= aid_shift(
          c8_cfg_q.kf[GainW-1-:ShiftW],
          c8_lock_level > $signed({2'b0, c8_cfg_q.lock_off[LockThreshW-1:1]})
      );
  end

  logic c9_update_q;
  logic c9_quarter_q;
  logic c9_restart_q;
  logic c9_hold_q;
  logic c9_car_lock_q;
  logic [PhaseAccW-1:0] c9_prop_q;
  logic [ShiftW-1:0] c9_integ_shift_q;
  loop_t c9_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c9_update_q <= 1'b0;
      c9_quarter_q <= 1'b0;
      c9_restart_q <= 1'b0;
      c9_hold_q <= 1'b0;
      c9_car_lock_q <= 1'b0;
      c9_prop_q <= '0;
      c9_integ_shift_q <= '0;
      c9_drift_q <= '0;
    end else begin
      c9_update_q <= c8_update_q;
      c9_quarter_q <= quarter_i;
      c9_restart_q <= c8_restart_q;
      c9_hold_q <= c8_hold_q;
      c9_car_lock_q <= c8_car_lock;
      c9_prop_q <= PhaseAccW'(apply_gain(c8_phase_gain_q, c8_cfg_q.kp[GainW-1-:ShiftW]));
      c9_integ_shift_q <= c8_cfg_q.ki[GainW-1-:ShiftW];
      c9_drift_q <= apply_gain(c8_shared_q, c8_cfg_q.k3[GainW-1-:ShiftW]);
    end
  end

  // drift and frequency integrators
  // Every wide sum has a cycle of its own and is registered before its saturation, and
  // the drift sum takes two. The channel's state is read at c8, c10 and c11 and written
  // back at c11 and c13, long before its next token 16 cycles later.
  loop_t c9_drift_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c9_drift_read_q <= '0;
    else
      c9_drift_read_q <= (reset_c[8] || c8_restart_q || !c8_cfg_q.third_enable) ? '0
          : drift_q[index_c[8]];
  end

  logic c11_drift_valid;
  logic [DriftSumW-1:0] c11_drift_sum;

  cbm_add_pipe #(
      .Width (DriftSumW),
      .Stages(2)
  ) u_drift_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(c9_update_q && c9_third_q),
      .a_i(DriftSumW'(c9_drift_read_q)),
      .b_i(DriftSumW'(c9_drift_q)),
      .valid_o(c11_drift_valid),
      .sum_o(c11_drift_sum),
      /* verilator lint_off PINCONNECTEMPTY */
      .carry_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic c10_update_q;
  logic c10_restart_q;
  logic c10_hold_q;
  logic [PhaseAccW-1:0] c10_prop_q;
  loop_t c10_integ_q;
  loop_t c10_fll_q;
  loop_t c10_drift_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c10_update_q <= 1'b0;
      c10_restart_q <= 1'b0;
      c10_hold_q <= 1'b0;
      c10_prop_q <= '0;
      c10_integ_q <= '0;
      c10_fll_q <= '0;
      c10_drift_keep_q <= '0;
    end else begin
      c10_update_q <= c9_update_q;
      c10_restart_q <= c9_restart_q;
      c10_hold_q <= c9_hold_q;
      c10_prop_q <= c9_prop_q + (c9_quarter_q ? QuarterCycle : '0);
      c10_integ_q <= apply_gain(c8_phase_gain_q, c9_integ_shift_q);
      c10_fll_q <= (c9_fll_enable_q && !c9_car_lock_q) ? apply_gain(c8_shared_q, c9_fll_shift_q)
          : '0;
      c10_drift_keep_q <= c9_drift_read_q;
    end
  end

  // phase and frequency state, read a cycle before the sums that use it
  logic c10_third_q;
  logic [PhaseAccW-1:0] c10_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c10_third_q <= 1'b0;
    else c10_third_q <= c9_third_q;
  end

  assign c10_phase = (reset_c[10] || c10_restart_q) ? '0 : phase_q[index_c[10]];

  logic c11_update_q;
  logic c11_restart_q;
  logic c11_hold_q;
  logic c11_drift_update_q;
  logic signed [DriftSumW-1:0] c11_gain_sum_q;
  loop_t c11_drift_keep_q;
  logic [PhaseAccW-1:0] c11_phase_q;
  logic [PhaseAccW-1:0] c11_prop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c11_update_q <= 1'b0;
      c11_restart_q <= 1'b0;
      c11_hold_q <= 1'b0;
      c11_drift_update_q <= 1'b0;
      c11_gain_sum_q <= '0;
      c11_drift_keep_q <= '0;
      c11_phase_q <= '0;
      c11_prop_q <= '0;
    end else begin
      c11_update_q <= c10_update_q;
      c11_restart_q <= c10_restart_q;
      c11_hold_q <= c10_hold_q;
      c11_drift_update_q <= c10_update_q && c10_third_q;
      c11_gain_sum_q <= DriftSumW'(c10_integ_q) + DriftSumW'(c10_fll_q);
      c11_drift_keep_q <= c10_drift_keep_q;
      c11_phase_q <= c10_phase;
      c11_prop_q <= c10_prop_q;
    end
  end

  loop_t c11_freq;
  loop_t c11_drift;

  assign c11_freq = (reset_c[11] || c11_restart_q) ? '0 : freq_q[index_c[11]];

  always_comb begin
    c11_drift = c11_drift_keep_q;
    if (c11_hold_q) c11_drift = '0;
    else if (c11_drift_update_q) c11_drift = sat_loop(64'($signed(c11_drift_sum)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) drift_q[c] <= '0;
    end else if (active_c[11]) begin
      drift_q[index_c[11]] <= c11_drift;
    end
  end

  logic c12_update_q;
  logic c12_hold_q;
  logic signed [FreqSumW-1:0] c12_freq_part_q;
  loop_t c12_drift_q;
  loop_t c12_freq_q;
  logic [PhaseAccW-1:0] c12_phase_q;
  logic [PhaseAccW-1:0] c12_phase_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c12_update_q <= 1'b0;
      c12_hold_q <= 1'b0;
      c12_freq_part_q <= '0;
      c12_drift_q <= '0;
      c12_freq_q <= '0;
      c12_phase_q <= '0;
      c12_phase_sum_q <= '0;
    end else begin
      c12_update_q <= c11_update_q;
      c12_hold_q <= c11_hold_q;
      c12_freq_part_q <= FreqSumW'(c11_freq) + FreqSumW'(c11_gain_sum_q);
      c12_drift_q <= c11_drift;
      c12_freq_q <= c11_freq;
      c12_phase_q <= c11_phase_q;
      c12_phase_sum_q <= c11_phase_q + c11_prop_q;
    end
  end

  logic c13_update_q;
  logic c13_hold_q;
  logic signed [FreqSumW-1:0] c13_freq_sum_q;
  loop_t c13_freq_q;
  logic [PhaseAccW-1:0] c13_phase_q;
  logic [PhaseAccW-1:0] c13_phase_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c13_update_q <= 1'b0;
      c13_hold_q <= 1'b0;
      c13_freq_sum_q <= '0;
      c13_freq_q <= '0;
      c13_phase_q <= '0;
      c13_phase_sum_q <= '0;
    end else begin
      c13_update_q <= c12_update_q;
      c13_hold_q <= c12_hold_q;
      c13_freq_sum_q <= c12_freq_part_q + FreqSumW'(c12_drift_q);
      c13_freq_q <= c12_freq_q;
      c13_phase_q <= c12_phase_q;
      c13_phase_sum_q <= c12_phase_sum_q;
    end
  end

  // frequency and phase corrections
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        freq_q[c]  <= '0;
        phase_q[c] <= '0;
      end
    end else if (active_c[13]) begin
      if (c13_hold_q) begin
        freq_q[index_c[13]]  <= '0;
        phase_q[index_c[13]] <= '0;
      end else if (c13_update_q) begin
        freq_q[index_c[13]]  <= sat_loop(64'(c13_freq_sum_q));
        phase_q[index_c[13]] <= c13_phase_sum_q;
      end else begin
        freq_q[index_c[13]]  <= c13_freq_q;
        phase_q[index_c[13]] <= c13_phase_q;
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_corr
    assign corr_o[c].freq  = freq_q[c][LoopW-1-:PhaseW];
    assign corr_o[c].phase = phase_q[c][PhaseAccW-1-:CarrierPhaseW];
  end

  // assertions
  `CBM_ASSERT(a_drift_sum_aligned, c11_drift_valid == c11_drift_update_q, clk_i, rst_ni)
  `CBM_ASSERT(a_restart_on_update, c8_restart_q |-> c8_update_q && !c8_hold_q, clk_i, rst_ni)
  `CBM_ASSERT(a_hold_on_update, c8_hold_q |-> c8_update_q, clk_i, rst_ni)
  `CBM_ASSERT(a_quarter_on_update, quarter_i |-> c8_update_q, clk_i, rst_ni)
  `CBM_ASSERT(a_hold_aligned, c13_hold_q |-> c13_update_q && active_c[13], clk_i, rst_ni)
  `CBM_ASSERT(a_aid_only_unlocked, c10_fll_q != '0 |-> $past(c9_fll_enable_q && !c9_car_lock_q),
              clk_i, rst_ni)

endmodule
