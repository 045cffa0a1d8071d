package cbm_eq_pkg;
  import cbm_pkg::*;

  // regressor lanes, one on-time and one mid regressor per tap pair
  localparam int unsigned EqPairs = EqTaps / 2;
  localparam int unsigned EqHistBase = EqFirstTap / 2;
  localparam int unsigned EqHistDepth = EqHistBase + EqPairs;
  localparam int unsigned EqMidW = EqPulseW + $clog2(EqPulseTerms);

  // step exponent range
  localparam int unsigned EqStepMin = 4;

  // error and amplitude, in interpolant LSBs with fraction bits
  localparam int unsigned EqErrFracW = 4;
  localparam int unsigned EqErrW = DemodW + $clog2(EqPulseTerms) + 2 + EqErrFracW;
  localparam int unsigned EqAmpFracW = 12;
  localparam int unsigned EqAmpW = DemodW + EqAmpFracW;
  localparam int unsigned EqAmpShift = 6;

  // shared multipliers
  localparam int unsigned EqMulAW = (EqTapW > EqErrW) ? EqTapW : EqErrW;
  localparam int unsigned EqMulBW = EqMidW;
  localparam int unsigned EqMulPW = EqMulAW + EqMulBW;
  localparam int unsigned EqMulStages = 2;

  // output sum, with the taps' fraction
  localparam int unsigned EqSumFracW = EqTapFracW;
  localparam int unsigned EqSumW = EqTapW + $clog2(EqPulseTerms) + $clog2(EqTaps) + 1;

  typedef logic signed [EqTapW-1:0] eq_tap_t;
  typedef logic signed [EqMidW-1:0] eq_mid_t;
  typedef logic signed [EqErrW-1:0] eq_err_t;
  typedef logic signed [EqAmpW-1:0] eq_amp_t;

  typedef struct packed {
    eq_tap_t re;
    eq_tap_t im;
  } eq_coef_t;

  typedef struct packed {
    eq_err_t re;
    eq_err_t im;
  } eq_error_t;

  // decision or on-time regressor: zero until known, else +1 or -1
  typedef struct packed {
    logic valid;
    logic negative;
  } eq_decision_t;

  typedef struct packed {
    demod_sample_t sample;
    position_t position;
    logic on_time;
  } eq_point_t;

  // tap window access applied at a boundary
  typedef struct packed {
    logic valid;
    channel_t channel;
    logic [$clog2(EqTaps)-1:0] tap;
    logic im;
    eq_tap_t data;
  } eq_tap_write_t;

  typedef enum logic [1:0] {
    EqIdle = 2'd0,
    EqCompute = 2'd1,
    EqUpdate = 2'd2
  } eq_kind_e;

  // per-token control at the token's first cycle
  typedef struct packed {
    logic active;
    channel_t channel;
    logic channel_reset;
    logic path;
    eq_kind_e kind;
    logic use_hold;
    logic store_hold;
    logic output_valid;
    logic clear_taps;
    logic on;
    logic adapting;
    logic [EqStepW-1:0] step;
  } eq_ctl_t;

  // work carried down the output and update pipeline
  typedef struct packed {
    logic valid;
    logic update;
    channel_t channel;
    logic on_time;
    logic on;
    logic adapting;
    logic [EqStepW-1:0] step;
    logic im;
  } eq_tag_t;

endpackage
