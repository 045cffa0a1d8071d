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

    input ram_req_t tap_req_i,
    output ram_rsp_t tap_rsp_o,
    output channel_t tap_read_channel_o,
    output logic [$clog2(EqTaps)-1:0] tap_read_tap_o,
    output logic tap_read_im_o,
    input eq_tap_t tap_read_data_i,
    output eq_tap_write_t tap_write_o,

    output eq_ctl_t ctl_o,
    output logic [EqPulseTerms-1:0][EqPulseW-1:0] pulse_o[NumChannels],
    output logic [EqIsiTerms-1:0][EqPulseW-1:0] isi_o[NumChannels],

    output eq_state_t state_o[NumChannels],
    output logic [EqSettleW-1:0] settle_count_o[NumChannels],
    output logic [NumChannels-1:0] path_o,
    output logic [NumChannels-1:0] change_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned FillW = $clog2(EqDelay + 1);
  localparam int unsigned TapW = $clog2(EqTaps);
  localparam int unsigned WordW = 6;
  localparam int unsigned TapChannelW = RamAddrW - WordW;
  localparam logic [EqSettleW-1:0] SettleMax = '1;

  typedef logic [IndexW-1:0] index_t;

  function automatic logic active(input logic slot, input channel_t channel);
    return slot && (32'(channel) < NumChannels);
  endfunction

  // per-channel state
  logic [NumChannels-1:0] path_q;
  logic [NumChannels-1:0] update_pending_q;
  logic [NumChannels-1:0] output_pending_q;
  logic [NumChannels-1:0] hold_valid_q;
  logic [FillW-1:0] fill_q[NumChannels];
  logic started_q;
  logic [NumChannels-1:0] on_q;
  logic [NumChannels-1:0] adapt_q;
  logic [NumChannels-1:0] adapting_q;
  logic [EqStepW-1:0] step_q[NumChannels];
  logic [EqPulseTerms-1:0][EqPulseW-1:0] pulse_q[NumChannels];
  logic [EqIsiTerms-1:0][EqPulseW-1:0] isi_q[NumChannels];
  logic [NumChannels-1:0] clear_pending_q;
  logic [NumChannels-1:0] car_lock_q;
  logic [NumChannels-1:0] sym_lock_q;
  logic [EqSettleW-1:0] settle_q[NumChannels];
  logic [NumChannels-1:0] change_q;

  // token decode
  logic token_active;
  logic token_reset;
  index_t index;
  /* verilator lint_off UNUSEDSIGNAL */
  chan_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic arriving;
  logic boundary;
  logic config_changed;
  logic lock_clear;
  logic clear_now;
  logic on_next;
  logic path_next;

  assign token_active = active(interp_next_i.slot, interp_next_i.channel);
  assign token_reset = token_active && interp_next_i.channel_reset;
  // tokens of channels past NumChannels read channel 0's state and change nothing
  assign index = token_active ? index_t'(interp_next_i.channel) : '0;
  assign cfg = cfg_i[index];
  assign arriving = token_active && interp_next_i.strobe;

  // every token is a boundary except an update token, and a reset token always is
  assign boundary = token_active && (token_reset || !update_pending_q[index]);

  assign config_changed = started_q && (
      cfg.eq_enable != on_q[index] || cfg.eq_adapt != adapt_q[index]
      || cfg.eq_step != step_q[index] || cfg.eq_pulse != pulse_q[index]
      || cfg.eq_isi != isi_q[index]);
  assign lock_clear = cfg.eq_enable && ((car_lock_q[index] && !car_lock_i[index])
      || (sym_lock_q[index] && !sym_lock_i[index]));
  assign clear_now = boundary && (token_reset || clear_pending_q[index] || lock_clear);
  assign on_next = boundary ? cfg.eq_enable : on_q[index];
  assign path_next = token_reset ? cfg.eq_enable : (path_q[index] || (boundary && cfg.eq_enable));

  // tap access decode
  logic [TapChannelW-1:0] req_channel;
  logic [WordW-1:0] req_word;
  logic req_open;
  logic req_absent;
  logic req_unmapped;
  logic req_here;
  logic write_refused;
  logic write_accepted;
  logic rsp_ack_q;
  logic rsp_err_q;
  logic [ApbDataW-1:0] rsp_rdata_q;

  assign req_channel = tap_req_i.addr[RamAddrW-1:WordW];
  assign req_word = tap_req_i.addr[WordW-1:0];
  assign req_open = tap_req_i.req && !rsp_ack_q;
  assign req_absent = 32'(req_channel) >= NumChannels;
  assign req_unmapped = 32'(req_word) >= 2 * EqTaps;
  assign req_here = req_open && !req_absent && boundary
      && (32'(req_channel) == 32'(interp_next_i.channel));
  assign write_refused = cfg.eq_enable && cfg.eq_adapt;
  assign write_accepted = req_here && !req_unmapped && tap_req_i.we && !write_refused;

  assign tap_read_channel_o = channel_t'(req_channel);
  assign tap_read_tap_o = TapW'(req_word >> 1);
  assign tap_read_im_o = req_word[0];

  always_comb begin
    tap_write_o = '0;
    tap_write_o.valid = write_accepted;
    tap_write_o.channel = channel_t'(req_channel);
    tap_write_o.tap = TapW'(req_word >> 1);
    tap_write_o.im = req_word[0];
    tap_write_o.data = tap_req_i.wdata[EqTapW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ack_q   <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_ack_q <= req_open && (req_absent || req_here);
      rsp_err_q <= req_open && (req_absent || (req_here && (req_unmapped
          || (tap_req_i.we && write_refused))));
      if (req_here && !req_unmapped && !tap_req_i.we) begin
        rsp_rdata_q <= clear_now ? '0 : ApbDataW'(tap_read_data_i);
      end else begin
        rsp_rdata_q <= '0;
      end
    end
  end

  assign tap_rsp_o = '{ack: rsp_ack_q, err: rsp_err_q, rdata: rsp_rdata_q};

  // token kind
  // an interpolant that arrives in an update token waits in the hold for the channel's next
  // token, and one that arrives while the hold is full is dropped, which needs two half-symbol
  // intervals in a row below 2.0 samples
  eq_ctl_t ctl;
  logic update_next;
  logic hold_next;
  logic [FillW-1:0] fill;
  logic [EqStepW-1:0] step_applied;

  function automatic logic [EqStepW-1:0] step_floor(input logic [EqStepW-1:0] step);
    return (step < EqStepW'(EqStepMin)) ? EqStepW'(EqStepMin) : step;
  endfunction

  assign fill = token_reset ? '0 : fill_q[index];
  assign step_applied = step_floor(cfg.eq_step);

  always_comb begin
    ctl = '0;
    ctl.active = token_active;
    ctl.channel = token_active ? interp_next_i.channel : '0;
    ctl.channel_reset = token_reset;
    ctl.path = path_next;
    ctl.clear_taps = clear_now;
    ctl.on = on_next;
    ctl.adapting = boundary ? (cfg.eq_enable && cfg.eq_adapt && car_lock_i[index]
        && sym_lock_i[index]) : adapting_q[index];
    ctl.step = boundary ? step_applied : step_floor(step_q[index]);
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

  // per-channel control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '0;
      update_pending_q <= '0;
      output_pending_q <= '0;
      hold_valid_q <= '0;
      on_q <= '0;
      adapt_q <= '0;
      adapting_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        fill_q[c]  <= '0;
        step_q[c]  <= EqStepW'(EqStepMin);
        pulse_q[c] <= '0;
        isi_q[c]   <= '0;
      end
    end else begin
      if (!started_q) begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          on_q[c] <= cfg_i[c].eq_enable;
          adapt_q[c] <= cfg_i[c].eq_adapt;
          step_q[c] <= cfg_i[c].eq_step;
          pulse_q[c] <= cfg_i[c].eq_pulse;
          isi_q[c] <= cfg_i[c].eq_isi;
        end
      end
      if (token_active) begin
        path_q[index] <= path_next;
        update_pending_q[index] <= update_next;
        output_pending_q[index] <= update_next && ctl.output_valid;
        hold_valid_q[index] <= hold_next;
        if (!path_next) fill_q[index] <= '0;
        else if (ctl.kind == EqCompute && !ctl.output_valid) fill_q[index] <= fill + 1'b1;
        else fill_q[index] <= fill;
        if (boundary) begin
          on_q[index] <= cfg.eq_enable;
          adapt_q[index] <= cfg.eq_adapt;
          adapting_q[index] <= ctl.adapting;
          step_q[index] <= cfg.eq_step;
          pulse_q[index] <= cfg.eq_pulse;
          isi_q[index] <= cfg.eq_isi;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      pulse_o[c] = pulse_q[c];
      isi_o[c]   = isi_q[c];
    end
  end

  // the configuration presented at the block reset is taken in the first cycle without a change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  // clear requests wait for the boundary, and the locks are compared from boundary to boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '0;
      car_lock_q <= '0;
      sym_lock_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (boundary && index_t'(c) == index) begin
          clear_pending_q[c] <= clear_i[c];
          car_lock_q[c] <= car_lock_i[c];
          sym_lock_q[c] <= sym_lock_i[c];
        end else begin
          clear_pending_q[c] <= clear_pending_q[c] || clear_i[c];
        end
      end
    end
  end

  // settle count
  logic change_now;
  logic emit_on_time;

  assign change_now   = boundary && (token_reset || config_changed || clear_now || write_accepted);
  assign emit_on_time = ctl.kind == EqUpdate && ctl.output_valid && emit_on_time_i;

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
      state_o[c].on = on_q[c];
      state_o[c].adapt = adapting_q[c];
      state_o[c].settled = on_q[c] && (settle_q[c] >= settle_thresh_i);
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
  `CBM_ASSERT(a_ack_with_req, !rsp_ack_q || tap_req_i.req, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_ctl_known, ctl_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_rsp_known, tap_rsp_o, clk_i, rst_ni)
  `CBM_COVER(c_update_token, token_active && ctl.kind == EqUpdate, clk_i, rst_ni)
  `CBM_COVER(c_held_compute, token_active && ctl.use_hold, clk_i, rst_ni)
  `CBM_COVER(c_hold_dropped, token_active && !boundary && arriving && hold_valid_q[index], clk_i,
             rst_ni)
  `CBM_COVER(c_lock_clear, boundary && lock_clear, clk_i, rst_ni)
  `CBM_COVER(c_config_change, boundary && config_changed, clk_i, rst_ni)
  `CBM_COVER(c_write_refused, req_here && tap_req_i.we && write_refused, clk_i, rst_ni)
  `CBM_COVER(c_write_accepted, write_accepted, clk_i, rst_ni)
  `CBM_COVER(c_unmapped, req_here && req_unmapped, clk_i, rst_ni)
  `CBM_COVER(c_absent, req_open && req_absent, clk_i, rst_ni)
  `CBM_COVER(c_empty_update, ctl.kind == EqUpdate && !ctl.output_valid, clk_i, rst_ni)
  `CBM_COVER(c_settle_saturated, emit_on_time && settle_q[index] == SettleMax, clk_i, rst_ni)

endmodule
