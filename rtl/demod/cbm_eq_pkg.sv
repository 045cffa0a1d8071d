package cbm_eq_pkg;
  import cbm_pkg::*;

  // rows of both phases and search lags
  localparam int unsigned EqRows = 2 * EqLags;
  localparam int unsigned EqRowIndexW = $clog2(EqRows);
  localparam int unsigned EqSearchIndexW = $clog2(EqSearchLags);

  // echo taps and reference rows, in interpolant LSBs with fraction bits
  localparam int unsigned EqTapW = 24;
  localparam int unsigned EqTapFracW = 6;
  localparam int unsigned EqRefW = 24;
  localparam int unsigned EqRefFracW = 6;

  // error, block accumulators and search sums
  localparam int unsigned EqErrFracW = 2;
  localparam int unsigned EqErrW = DemodW + 2 + EqErrFracW;
  localparam int unsigned EqAccW = EqErrW + 7;
  localparam int unsigned EqSearchW = EqAccW + $clog2(EqSearchBlocks) + 1;

  // block and search counters
  localparam int unsigned EqBlockCountW = 7;
  localparam int unsigned EqTokenCountW = $clog2(EqBlockTokens) + 1;
  localparam int unsigned EqWindowCountW = $clog2(EqSearchBlocks) + 1;
  localparam int unsigned EqSearchLagW = 5;

  typedef logic signed [EqTapW-1:0] eq_tap_t;
  typedef logic signed [EqRefW-1:0] eq_ref_t;
  typedef logic signed [EqErrW-1:0] eq_err_t;
  typedef logic signed [EqAccW-1:0] eq_acc_t;
  typedef logic signed [EqSearchW-1:0] eq_search_t;

  typedef struct packed {
    eq_tap_t re;
    eq_tap_t im;
  } eq_coef_t;

  typedef struct packed {
    eq_err_t re;
    eq_err_t im;
  } eq_error_t;

  typedef struct packed {
    eq_acc_t re;
    eq_acc_t im;
  } eq_sum_t;

  typedef struct packed {
    eq_search_t re;
    eq_search_t im;
  } eq_search_sum_t;

  // decision: zero until known, else +1 or -1
  typedef struct packed {
    logic valid;
    logic negative;
  } eq_decision_t;

  typedef struct packed {
    demod_sample_t sample;
    position_t position;
    logic on_time;
  } eq_point_t;

  typedef enum logic [1:0] {
    EqIdle = 2'd0,
    EqCompute = 2'd1,
    EqUpdate = 2'd2
  } eq_kind_e;

  typedef eq_decision_t [EqLags-1:0] eq_window_t;

  // control of one token, decoded in its slot
  typedef struct packed {
    logic active;
    channel_t channel;
    logic channel_reset;
    logic path;
    eq_kind_e kind;
    logic output_valid;
    logic use_hold;
    logic store_hold;
    logic adapting;
  } eq_ctl_t;

  // token entering the sums, phase 1 for a mid output
  typedef struct packed {
    logic compute;
    logic accumulate;
    channel_t channel;
    logic phase;
  } eq_tag_t;

  // applied configuration of one channel
  typedef struct packed {
    logic on;
    logic adapt;
    logic [EqStepW-1:0] step_gain;
    logic [EqStepW-1:0] step_delay;
    logic [EqStepW-1:0] step_ref;
    logic [EqThreshW-1:0] threshold;
    logic [EqFloorW-1:0] floor;
    logic [EqLostW-1:0] lost;
  } eq_config_t;

  // the estimate of one channel, in the formats of the estimate window
  typedef struct packed {
    logic signed [EqGainW-1:0] gain_re;
    logic signed [EqGainW-1:0] gain_im;
    logic [EqDelayW-1:0] delay;
    logic signed [EqAmpW-1:0] amp;
    echo_state_e echo;
  } eq_estimate_t;

  // search and track counters carried with the estimate
  typedef struct packed {
    logic [EqWindowCountW-1:0] window_blocks;
    logic memory_valid;
    logic [EqSearchLagW-1:0] memory_lag;
    logic [EqLostW-1:0] low_blocks;
  } eq_track_t;

  typedef enum logic [1:0] {
    EqRequestUpdate = 2'd0,
    EqRequestSearch = 2'd1,
    EqRequestForm   = 2'd2
  } eq_request_e;

  // block request, queued at a channel's block boundary
  typedef struct packed {
    logic valid;
    channel_t channel;
    gen_t gen;
    eq_request_e kind;
    logic bank;
    eq_estimate_t estimate;
    eq_track_t track;
    logic [EqStepW-1:0] step_gain;
    logic [EqStepW-1:0] step_delay;
    logic [EqStepW-1:0] step_ref;
    logic [EqThreshW-1:0] threshold;
    logic [EqFloorW-1:0] floor;
    logic [EqLostW-1:0] lost;
  } eq_request_t;

  // what happens to the search sums when the result is taken
  typedef enum logic [1:0] {
    EqSearchKeep  = 2'd0,
    EqSearchAdd   = 2'd1,
    EqSearchClear = 2'd2
  } eq_search_action_e;

  // block boundary or clear of one channel, acted on by the sums
  typedef struct packed {
    logic valid;
    channel_t channel;
    logic handover;
    logic clear;
    eq_search_action_e search;
  } eq_block_t;

  // result held per channel until its next block boundary; the taps are in the tap store
  typedef struct packed {
    logic valid;
    gen_t gen;
    eq_estimate_t estimate;
    eq_track_t track;
    eq_search_action_e search;
    logic track_start;
    logic gain_saturation;
    logic delay_limit;
  } eq_result_t;

endpackage
