module cbm_eq_control
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input chan_cfg_t cfg_i[NumChannels],
    input logic [EqSettleW-1:0] settle_thresh_i,
    input logic [NumChannels-1:0] clear_i,
    input logic [NumChannels-1:0] car_lock_i,
    input logic [NumChannels-1:0] sym_lock_i,

    // the control reads the token's header and strobe
    /* verilator lint_off UNUSEDSIGNAL */
    input interp_token_t interp_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic emit_on_time_i,

    input logic write_change_i,
    input logic track_start_i,
    input logic [NumChannels-1:0] table_change_i,
    input echo_state_e echo_i[NumChannels],

    output eq_ctl_t ctl_o,
    output logic boundary_o,
    output logic block_due_o,
    output logic block_boundary_o,
    output logic clear_o,
    output eq_config_t config_o,
    output logic write_refused_o,
    output logic [NumChannels-1:0] applied_on_o,

    output eq_state_t state_o[NumChannels],
    output logic [EqSettleW-1:0] settle_count_o[NumChannels],
    output logic [NumChannels-1:0] path_o,
    output logic [NumChannels-1:0] change_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned FillW = $clog2(EqDelay + 1);
  localparam logic [EqSettleW-1:0] SettleMax = '1;
  localparam logic [EqTokenCountW-1:0] TokensFull = EqTokenCountW'(EqBlockTokens);
  localparam logic [EqBlockCountW-1:0] OutputsFull = EqBlockCountW'(EqBlockSymbols);

  typedef logic [IndexW-1:0] index_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // the equalizer reads only its own fields of the channel configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic eq_config_t presented_config(input chan_cfg_t cfg);
    eq_config_t config_value;
    config_value.on = cfg.eq_enable;
    config_value.adapt = cfg.eq_adapt;
    config_value.step_gain = cfg.eq_step_gain;
    config_value.step_delay = cfg.eq_step_delay;
    config_value.step_ref = cfg.eq_step_ref;
    config_value.threshold = cfg.eq_threshold;
    config_value.floor = cfg.eq_floor;
    config_value.lost = cfg.eq_lost;
    return config_value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // per-channel state
  logic [NumChannels-1:0] path_q;
  logic [NumChannels-1:0] update_pending_q;
  logic [NumChannels-1:0] output_pending_q;
  logic [NumChannels-1:0] hold_valid_q;
  logic [FillW-1:0] fill_q[NumChannels];
  logic started_q;
  eq_config_t config_q[NumChannels];
  logic [NumChannels-1:0] adapting_q;
  logic [NumChannels-1:0] clear_pending_q;
  logic [NumChannels-1:0] table_pending_q;
  logic [NumChannels-1:0] car_lock_q;
  logic [NumChannels-1:0] sym_lock_q;
  logic [EqTokenCountW-1:0] tokens_q[NumChannels];
  logic [EqBlockCountW-1:0] outputs_q[NumChannels];
  logic [EqSettleW-1:0] settle_q[NumChannels];
  logic [NumChannels-1:0] change_q;

  // token decode
  logic token_active;
  logic token_reset;
  index_t index;
  eq_config_t presented;
  eq_config_t current;
  eq_config_t applied;
  logic arriving;
  logic boundary;
  logic block_due;
  logic block_boundary;
  logic off_clear;
  logic lock_clear;
  logic clear_now;
  logic adapt_held;
  logic config_changed;
  logic on_next;
  logic path_next;

  assign token_active = active(interp_next_i.slot, interp_next_i.channel);
  assign token_reset = token_active && interp_next_i.channel_reset;
  // tokens of channels past NumChannels read channel 0's state and change nothing
  assign index = token_active ? index_t'(interp_next_i.channel) : '0;
  assign presented = presented_config(cfg_i[index]);
  assign current = config_q[index];
  assign arriving = token_active && interp_next_i.strobe;

  // every token is a boundary except an update token, and a reset token always is
  assign boundary = token_active && (token_reset || !update_pending_q[index]);
  assign block_due = boundary && tokens_q[index] >= TokensFull && outputs_q[index] >= OutputsFull;

  // clears, the clear winning over a block boundary
  assign off_clear = started_q && current.on && !presented.on;
  assign lock_clear = presented.on && ((car_lock_q[index] && !car_lock_i[index])
      || (sym_lock_q[index] && !sym_lock_i[index]));
  assign clear_now = boundary && (token_reset || clear_pending_q[index] || lock_clear || off_clear);
  assign block_boundary = block_due && !clear_now;

  // adapt turned off waits for a block boundary, after whose take no update is pending
  assign adapt_held = started_q && current.adapt && !presented.adapt && !token_reset
      && !block_boundary;

  always_comb begin
    applied = presented;
    if (adapt_held) applied.adapt = 1'b1;
  end

  assign config_changed = started_q && applied != current;
  assign on_next = boundary ? presented.on : current.on;
  assign path_next = token_reset ? presented.on : (path_q[index] || (boundary && presented.on));

  // token kind
  // an interpolant that arrives in an update token waits in the hold for the channel's next
  // token, and one that arrives while the hold is full is dropped, which needs two half-symbol
  // intervals in a row below 2.0 samples
  eq_ctl_t ctl;
  logic update_next;
  logic hold_next;
  logic [FillW-1:0] fill;

  assign fill = token_reset ? '0 : fill_q[index];

  always_comb begin
    ctl = '0;
    ctl.active = token_active;
    ctl.channel = token_active ? interp_next_i.channel : '0;
    ctl.channel_reset = token_reset;
    ctl.path = path_next;
    ctl.adapting = boundary ? (applied.on && applied.adapt && car_lock_i[index]
        && sym_lock_i[index]) : adapting_q[index];
    ctl.kind = EqIdle;
    update_next = 1'b0;
    hold_next = 1'b0;
    if (token_active && path_next) begin
      if (!boundary) begin
        ctl.kind = EqUpdate;
        ctl.output_valid = output_pending_q[index];
        ctl.store_hold = arriving && !hold_valid_q[index];
        hold_next = hold_valid_q[index] || arriving;
      end else if (!token_reset && hold_valid_q[index]) begin
        ctl.kind = EqCompute;
        ctl.use_hold = 1'b1;
        ctl.store_hold = arriving;
        hold_next = arriving;
      end else if (arriving) begin
        ctl.kind = EqCompute;
      end
      if (ctl.kind == EqCompute) ctl.output_valid = 32'(fill) == EqDelay;
      update_next = ctl.kind == EqCompute;
    end
  end

  assign ctl_o = ctl;
  assign boundary_o = boundary;
  assign block_due_o = block_due;
  assign block_boundary_o = block_boundary;
  assign clear_o = clear_now;
  assign config_o = boundary ? applied : current;
  assign write_refused_o = applied.on && applied.adapt;

  // block counts, tokens passed and on-time outputs emitted since the block began
  logic emit_on_time;
  logic block_start;

  assign emit_on_time = ctl.kind == EqUpdate && ctl.output_valid && emit_on_time_i;
  assign block_start  = block_boundary || clear_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        tokens_q[c]  <= '0;
        outputs_q[c] <= '0;
      end
    end else if (token_active) begin
      if (block_start) begin
        tokens_q[index]  <= EqTokenCountW'(1);
        outputs_q[index] <= '0;
      end else begin
        if (tokens_q[index] < TokensFull) tokens_q[index] <= tokens_q[index] + 1'b1;
        if (emit_on_time && outputs_q[index] < OutputsFull) begin
          outputs_q[index] <= outputs_q[index] + 1'b1;
        end
      end
    end
  end

  // per-channel control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
      update_pending_q <= '0;
      output_pending_q <= '0;
      hold_valid_q <= '0;
      adapting_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        fill_q[c] <= '0;
      end
    end else begin
      if (token_active) begin
        path_q[index] <= path_next;
        update_pending_q[index] <= update_next;
        output_pending_q[index] <= update_next && ctl.output_valid;
        hold_valid_q[index] <= hold_next;
        if (!path_next) fill_q[index] <= '0;
        else if (ctl.kind == EqCompute && !ctl.output_valid) fill_q[index] <= fill + 1'b1;
        else fill_q[index] <= fill;
        if (boundary) begin
          adapting_q[index] <= ctl.adapting;
        end
      end
    end
  end

  // The applied ON bits decide whether a waiting pulse table write may start, so the applied
  // configuration takes the reset at an edge. An asynchronous clear would start the write
  // between edges, inside the table macro's setup window.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        config_q[c] <= '0;
      end
    end else begin
      if (!started_q) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          config_q[c] <= presented_config(cfg_i[c]);
        end
      end
      if (token_active && boundary) begin
        config_q[index] <= applied;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) applied_on_o[c] = config_q[c].on;
  end

  // the configuration presented at the block reset is taken in the first cycle without a change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  // clears and table changes wait for the boundary, and the locks go from boundary to boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '0;
      table_pending_q <= '0;
      car_lock_q <= '0;
      sym_lock_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (boundary && index_t'(c) == index) begin
          clear_pending_q[c] <= clear_i[c];
          table_pending_q[c] <= table_change_i[c];
          car_lock_q[c] <= car_lock_i[c];
          sym_lock_q[c] <= sym_lock_i[c];
        end else begin
          clear_pending_q[c] <= clear_pending_q[c] || clear_i[c];
          table_pending_q[c] <= table_pending_q[c] || table_change_i[c];
        end
      end
    end
  end

  // settle count
  logic change_now;

  assign change_now = boundary && (token_reset || config_changed || clear_now || write_change_i
      || track_start_i || table_pending_q[index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) settle_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        change_q[c] <= change_now && index_t'(c) == index;
      end
      if (change_now) begin
        settle_q[index] <= '0;
      end else if (emit_on_time && settle_q[index] != SettleMax) begin
        settle_q[index] <= settle_q[index] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      state_o[c].on = config_q[c].on;
      state_o[c].adapt = adapting_q[c];
      state_o[c].settled = config_q[c].on && (settle_q[c] >= settle_thresh_i);
      state_o[c].echo = echo_i[c];
      settle_count_o[c] = settle_q[c];
    end
  end

  assign path_o   = path_q;
  assign change_o = change_q;

  // assertions
  `CBM_ASSERT(a_hold_only_on_path, !token_active || !hold_valid_q[index] || path_q[index], clk_i,
              rst_ni)
  `CBM_ASSERT(a_fill_range, !token_active || 32'(fill_q[index]) <= EqDelay, clk_i, rst_ni)
  `CBM_ASSERT(a_on_means_path, !boundary || !on_next || path_next, clk_i, rst_ni)
  `CBM_ASSERT(a_block_on_boundary, !block_due || boundary, clk_i, rst_ni)
  `CBM_ASSERT(a_block_on_path, !block_due || path_q[index], clk_i, rst_ni)
  `CBM_ASSERT(a_adapt_on_path, !(boundary && ctl.adapting) || path_next, clk_i, rst_ni)
  `CBM_ASSERT(a_update_follows_compute,
              !(token_active && ctl.kind == EqUpdate) || update_pending_q[index], clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ctl_known, ctl_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_path_known, path_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_change_known, change_o, clk_i, rst_ni)
  `CBM_COVER(c_update_token, token_active && ctl.kind == EqUpdate, clk_i, rst_ni)
  `CBM_COVER(c_held_compute, token_active && ctl.use_hold, clk_i, rst_ni)
  `CBM_COVER(c_hold_dropped, token_active && !boundary && arriving && hold_valid_q[index], clk_i,
             rst_ni)
  `CBM_COVER(c_block_boundary, block_boundary, clk_i, rst_ni)
  `CBM_COVER(c_clear_at_block_boundary, block_due && clear_now, clk_i, rst_ni)
  `CBM_COVER(c_lock_clear, boundary && lock_clear, clk_i, rst_ni)
  `CBM_COVER(c_off_clear, boundary && off_clear, clk_i, rst_ni)
  `CBM_COVER(c_adapt_held, boundary && adapt_held, clk_i, rst_ni)
  `CBM_COVER(c_adapt_off_at_block, block_boundary && current.adapt && !applied.adapt, clk_i, rst_ni)
  `CBM_COVER(c_config_change, boundary && config_changed, clk_i, rst_ni)
  `CBM_COVER(c_table_change, boundary && table_pending_q[index], clk_i, rst_ni)
  `CBM_COVER(c_empty_update, ctl.kind == EqUpdate && !ctl.output_valid, clk_i, rst_ni)
  `CBM_COVER(c_settle_saturated, emit_on_time && settle_q[index] == SettleMax, clk_i, rst_ni)

endmodule
