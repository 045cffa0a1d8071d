module cbm_nco
  import cbm_pkg::*;
  import cbm_nco_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input nco_cfg_t cfg_i,
    input logic signed [FreqW-1:0] freq_i,

    input logic jam_i,
    input time_step_t jam_step_i,
    input logic load_i,
    input local_time_t load_time_i,
    input logic valid_clear_i,

    input frame_t frame_i,
    input logic [3:0] frame_phase_i,

    output local_time_t time_o,
    output logic [IncW-1:0] increment_o,
    output logic [EpochCountW-1:0] epoch_count_o,
    output logic [JamCountW-1:0] jam_count_o,
    output frame_stamp_t frame_stamp_o,
    output logic frame_stamp_valid_o,
    output edge_out_t edges_o[NumEdges],
    output epoch_tick_t epoch_o,
    output logic stepped_o,
    output logic time_valid_o,
    output logic loaded_o
);

  `include "cbm_assert.svh"

  localparam int unsigned EdgeLatency = 5;
  localparam int unsigned ScaleDelay = 6;
  localparam int unsigned SumW = IncW + 2;
  localparam int unsigned WrapW = NsW + 2;
  localparam logic [PeriodW-1:0] PpsPeriod = PeriodW'(NsPerSecond);
  localparam logic [PeriodW-1:0] TenMegPeriod = PeriodW'(100);
  localparam logic signed [WrapW-1:0] SecondNs = WrapW'(NsPerSecond);
  localparam logic [IncW-1:0] IncMax = '1;
  localparam logic [IncW-1:0] ResetInc = IncW'(3) << NsFracW;
  localparam logic [31:0] ResetScale = 32'h5555_5555;

  typedef struct packed {
    local_time_t time_value;
    logic [IncW-1:0] increment;
    logic step;
    logic loop_jam;
    logic load;
    logic live;
    logic redo;
  } time_slot_t;

  // increment in force
  logic [IncW-1:0] nominal_q;
  logic [31:0] code_scale_q;
  logic [31:0] scale_delay_q[ScaleDelay];
  logic signed [SumW-1:0] inc_sum_q;
  logic [IncW-1:0] inc_q;

  // jam pipeline
  logic jam_last_q;
  logic jam0_q;
  time_step_t step0_q;
  logic jam1_q;
  logic signed [SecW-1:0] jam1_sec_q;
  logic [NsW:0] jam1_ns_q;
  logic [NsFracW-1:0] jam1_frac_q;
  logic jam2_q;
  logic signed [SecW-1:0] jam2_sec_q;
  logic [NsW-1:0] jam2_ns_q;
  logic [NsFracW-1:0] jam2_frac_q;
  logic signed [WrapW-1:0] jam_ns_wrap;

  // accumulator operands
  logic add_step_q;
  logic add_loop_jam_q;
  logic add_load_q;
  logic [NsW-1:0] add_load_ns_q;
  logic [NsFracW-1:0] add_load_frac_q;
  logic [NsW-1:0] add_ns_q;
  logic signed [WrapW-1:0] add_ns_wrap_q;
  logic [NsFracW-1:0] add_frac_q;
  logic signed [SecW-1:0] add_sec_q;
  logic [IncW-1:0] add_inc_q;
  logic signed [WrapW-1:0] add_inc_wrap_q;

  // accumulator
  logic [NsW-1:0] acc_ns_q;
  logic [NsFracW-1:0] acc_frac_q;
  logic wrap_q;
  logic [SecW-1:0] sec_add_q;
  logic sec_load_q;
  logic [SecW-1:0] sec_q;
  logic [NsW+NsFracW-1:0] acc_sum;
  logic signed [WrapW+NsFracW-1:0] acc_wrap;
  logic wrap_d;

  // time without the jam in the accumulator
  logic acc_jam_q;
  logic [NsW-1:0] plain_ns_q;
  logic [NsFracW-1:0] plain_frac_q;
  logic plain_wrap_q;
  logic take_back_q;
  logic [NsW+NsFracW-1:0] plain_base;
  logic [NsW+NsFracW-1:0] plain_sum;
  logic signed [WrapW+NsFracW-1:0] plain_wrap;
  logic use_plain;

  // aligned time and its delay line
  time_slot_t aligned_q;
  time_slot_t published_q[EdgeLatency];
  time_slot_t published;

  // dropped jam in the delay line
  logic [EdgeLatency-2:0] jam_dropped_at;
  logic [EdgeLatency-2:0] behind_drop;
  logic jam_dropped;
  logic [1:0] dropped_q;

  // time without the jam at the last stage
  logic signed [WrapW-1:0] out_inc_wrap_q;
  logic [NsW+NsFracW-1:0] out_sum;
  logic signed [WrapW+NsFracW-1:0] out_wrap;
  logic [SecW-1:0] out_sec_next;
  local_time_t out_time;
  local_time_t next_time_o;

  logic [EpochCountW-1:0] epoch_count_q;
  logic [JamCountW-1:0] jam_count_q;
  logic valid_pending_q;
  logic time_valid_q;
  frame_stamp_t frame_stamp_q;
  logic frame_stamp_valid_q;
  logic [PeriodW-1:0] edge_period[NumEdges];
  epoch_tick_t boundary[NumEdges];
  logic time_o_live;
  logic time_o_step;
  logic time_o_loop_jam;
  logic time_o_load;
  logic time_o_redo;
  logic time_o_wraps;
  logic time_o_ahead;

  // the configuration is registered once more because its path from the register block is
  // long, and a new nominal increment then takes one cycle longer than a new loop word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_q <= ResetInc;
      code_scale_q <= ResetScale;
    end else begin
      nominal_q <= cfg_i.nominal_inc;
      code_scale_q <= cfg_i.code_scale;
    end
  end

  // the scale is delayed as the nominal increment is (sum, clamp, add stage, realignment and
  // two generator stages), so that a new pair takes effect on one interval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ScaleDelay; i++) begin
        scale_delay_q[i] <= ResetScale;
      end
    end else begin
      scale_delay_q[0] <= code_scale_q;
      for (int i = 1; i < ScaleDelay; i++) begin
        scale_delay_q[i] <= scale_delay_q[i-1];
      end
    end
  end

  // nominal plus loop word, clamped in the next stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_sum_q <= SumW'(ResetInc);
    end else begin
      inc_sum_q <= $signed({2'b00, nominal_q}) + SumW'(freq_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= ResetInc;
    end else if (inc_sum_q <= 0) begin
      inc_q <= IncW'(1);
    end else if (inc_sum_q[SumW-2:IncW] != '0) begin
      inc_q <= IncMax;
    end else begin
      inc_q <= inc_sum_q[IncW-1:0];
    end
  end

  // jam step plus one increment, normalized
  assign jam_ns_wrap = $signed({1'b0, jam1_ns_q}) - SecondNs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jam_last_q <= 1'b0;
      jam0_q <= 1'b0;
      step0_q <= '0;
      jam1_q <= 1'b0;
      jam1_sec_q <= '0;
      jam1_ns_q <= '0;
      jam1_frac_q <= '0;
      jam2_q <= 1'b0;
      jam2_sec_q <= '0;
      jam2_ns_q <= '0;
      jam2_frac_q <= '0;
    end else begin
      // jams in consecutive cycles would need a second take-back, so only the first is taken
      jam_last_q <= jam_i;
      jam0_q <= jam_i && !jam_last_q && !load_i;
      if (jam_i) begin
        step0_q <= jam_step_i;
      end
      jam1_q <= jam0_q && !load_i;
      jam1_sec_q <= step0_q.sec;
      {jam1_ns_q, jam1_frac_q} <= {1'b0, step0_q.ns, step0_q.frac} +
          (NsW + 1 + NsFracW)'(inc_q);
      jam2_q <= jam1_q && !load_i;
      if (jam_ns_wrap >= 0) begin
        jam2_sec_q <= jam1_sec_q + 1'b1;
        jam2_ns_q  <= jam_ns_wrap[NsW-1:0];
      end else begin
        jam2_sec_q <= jam1_sec_q;
        jam2_ns_q  <= jam1_ns_q[NsW-1:0];
      end
      jam2_frac_q <= jam1_frac_q;
    end
  end

  // operands for the next accumulator step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_step_q <= 1'b0;
      add_loop_jam_q <= 1'b0;
      add_load_q <= 1'b0;
      add_load_ns_q <= '0;
      add_load_frac_q <= '0;
      add_ns_q <= NsW'(ResetInc[IncW-1:NsFracW]);
      add_ns_wrap_q <= $signed(WrapW'(ResetInc[IncW-1:NsFracW])) - SecondNs;
      add_frac_q <= '0;
      add_sec_q <= '0;
      add_inc_q <= ResetInc;
      add_inc_wrap_q <= $signed(WrapW'(ResetInc[IncW-1:NsFracW])) - SecondNs;
    end else begin
      add_load_q <= load_i;
      add_load_ns_q <= load_time_i.ns;
      add_load_frac_q <= load_time_i.frac;
      add_inc_q <= inc_q;
      add_inc_wrap_q <= $signed(WrapW'(inc_q[IncW-1:NsFracW])) - SecondNs;
      if (load_i) begin
        add_step_q <= 1'b1;
        add_loop_jam_q <= 1'b0;
        add_ns_q <= '0;
        add_ns_wrap_q <= -SecondNs;
        add_frac_q <= '0;
        add_sec_q <= load_time_i.sec;
      end else if (jam2_q) begin
        add_step_q <= 1'b1;
        add_loop_jam_q <= 1'b1;
        add_ns_q <= jam2_ns_q;
        add_ns_wrap_q <= $signed({2'b00, jam2_ns_q}) - SecondNs;
        add_frac_q <= jam2_frac_q;
        add_sec_q <= jam2_sec_q;
      end else begin
        add_step_q <= 1'b0;
        add_loop_jam_q <= 1'b0;
        add_ns_q <= NsW'(inc_q[IncW-1:NsFracW]);
        add_ns_wrap_q <= $signed(WrapW'(inc_q[IncW-1:NsFracW])) - SecondNs;
        add_frac_q <= inc_q[NsFracW-1:0];
        add_sec_q <= '0;
      end
    end
  end

  // next time and the same less one second, side by side
  assign acc_sum  = {acc_ns_q, acc_frac_q} + {add_ns_q, add_frac_q};
  assign acc_wrap = $signed({2'b00, acc_ns_q, acc_frac_q}) + $signed({add_ns_wrap_q, add_frac_q});
  assign wrap_d   = (acc_wrap >= 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ns_q <= '0;
      acc_frac_q <= '0;
      wrap_q <= 1'b0;
      sec_add_q <= '0;
      sec_load_q <= 1'b0;
      sec_q <= '0;
    end else begin
      if (add_load_q) begin
        acc_ns_q <= add_load_ns_q;
        acc_frac_q <= add_load_frac_q;
        wrap_q <= 1'b0;
      end else if (wrap_d) begin
        {acc_ns_q, acc_frac_q} <= acc_wrap[NsW+NsFracW-1:0];
        wrap_q <= 1'b1;
      end else begin
        {acc_ns_q, acc_frac_q} <= acc_sum;
        wrap_q <= 1'b0;
      end
      sec_add_q <= add_sec_q;
      sec_load_q <= add_load_q;
      // a load cycle never wraps, so the loaded seconds pass around the add
      if (sec_load_q) begin
        sec_q <= sec_add_q;
      end else if (use_plain) begin
        sec_q <= sec_q + SecW'(plain_wrap_q);
      end else begin
        sec_q <= sec_q + sec_add_q + SecW'(wrap_q);
      end
    end
  end

  // A load in the add stage or accumulator cycle of a jam cancels it. The accumulator keeps
  // the jam until the load's own value arrives, and the aligned register takes the time
  // formed here instead, which adds the increment to the last time without the jam.
  assign plain_base = acc_jam_q ? {plain_ns_q, plain_frac_q} : {acc_ns_q, acc_frac_q};
  assign plain_sum = plain_base + (NsW + NsFracW)'(add_inc_q);
  assign plain_wrap = $signed({2'b00, plain_base}) +
      $signed({add_inc_wrap_q, add_inc_q[NsFracW-1:0]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_jam_q <= 1'b0;
      plain_ns_q <= '0;
      plain_frac_q <= '0;
      plain_wrap_q <= 1'b0;
      take_back_q <= 1'b0;
    end else begin
      acc_jam_q <= add_loop_jam_q;
      if (plain_wrap >= 0) begin
        {plain_ns_q, plain_frac_q} <= plain_wrap[NsW+NsFracW-1:0];
        plain_wrap_q <= 1'b1;
      end else begin
        {plain_ns_q, plain_frac_q} <= plain_sum;
        plain_wrap_q <= 1'b0;
      end
      take_back_q <= load_i && (add_loop_jam_q || (acc_jam_q && !add_load_q));
    end
  end

  assign use_plain = take_back_q || (acc_jam_q && load_i);

  // seconds land one cycle after their nanoseconds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_q <= '0;
    end else begin
      if (use_plain) begin
        aligned_q.time_value.ns <= plain_ns_q;
        aligned_q.time_value.frac <= plain_frac_q;
      end else begin
        aligned_q.time_value.ns <= acc_ns_q;
        aligned_q.time_value.frac <= acc_frac_q;
      end
      aligned_q.increment <= add_inc_q;
      aligned_q.step <= add_step_q && !(add_loop_jam_q && load_i);
      aligned_q.loop_jam <= add_loop_jam_q && !load_i;
      aligned_q.load <= add_load_q;
      aligned_q.live <= 1'b1;
    end
  end

  // the generators take the step flag a cycle before the stepped time, so a load in that
  // cycle clears the jam's flag on its way to them
  always_comb begin
    published = aligned_q;
    published.time_value.sec = sec_q;
    published.step = aligned_q.step && !(aligned_q.loop_jam && load_i);
    published.loop_jam = aligned_q.loop_jam && !load_i;
    published.redo = jam_dropped || (dropped_q != '0);
  end

  // A load that finds the jam's step flag in the delay line clears it, silences the
  // generators up to its own step flag and has the last stage rebuild the time without the
  // jam, because the generators already run on the jammed time and cannot take it back.
  for (genvar k = 0; k < EdgeLatency - 1; k++) begin : g_drop
    assign jam_dropped_at[k] = load_i && published_q[k].loop_jam;
  end

  assign jam_dropped = jam_dropped_at != '0;

  // slots after a dropped flag
  always_comb begin
    behind_drop = '0;
    for (int k = EdgeLatency - 3; k >= 0; k--) begin
      behind_drop[k] = behind_drop[k+1] || jam_dropped_at[k+1];
    end
  end

  // published entries up to the load's step flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= {dropped_q[0], jam_dropped};
    end
  end

  // previous time_o plus its increment, and the same less one second
  assign out_sum = {time_o.ns, time_o.frac} + (NsW + NsFracW)'(increment_o);
  assign out_wrap = $signed({2'b00, time_o.ns, time_o.frac}) +
      $signed({out_inc_wrap_q, increment_o[NsFracW-1:0]});
  assign out_sec_next = time_o.sec + 1'b1;

  always_comb begin
    if (out_wrap >= 0) begin
      out_time.sec = out_sec_next;
      {out_time.ns, out_time.frac} = out_wrap[NsW+NsFracW-1:0];
    end else begin
      out_time.sec = time_o.sec;
      {out_time.ns, out_time.frac} = out_sum;
    end
  end

  assign next_time_o = published_q[EdgeLatency-2].redo ? out_time :
      published_q[EdgeLatency-2].time_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_inc_wrap_q <= -SecondNs;
    end else begin
      out_inc_wrap_q <= $signed(WrapW'(published_q[EdgeLatency-2].increment[IncW-1:NsFracW])) -
          SecondNs;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < EdgeLatency; i++) begin
        published_q[i] <= '0;
      end
    end else begin
      published_q[0] <= published;
      for (int i = 1; i < EdgeLatency; i++) begin
        published_q[i] <= published_q[i-1];
        if (jam_dropped_at[i-1]) begin
          published_q[i].step <= 1'b0;
          published_q[i].loop_jam <= 1'b0;
        end
        if (behind_drop[i-1]) begin
          published_q[i].redo <= 1'b1;
        end
      end
      published_q[EdgeLatency-1].time_value <= next_time_o;
    end
  end

  // edge generators
  assign edge_period[EdgePps]   = PpsPeriod;
  assign edge_period[Edge10M]   = TenMegPeriod;
  assign edge_period[EdgeProg]  = cfg_i.prog_period;
  assign edge_period[EdgeEpoch] = cfg_i.epoch_period;

  for (genvar g = 0; g < NumEdges; g++) begin : g_edge
    cbm_edge #(
        .SeedToPeriod(g == EdgeEpoch)
    ) u_edge (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .time_i      (published.time_value),
        .increment_i (published.increment),
        .step_i      (published.step),
        .quiet_i     (published_q[EdgeLatency-2].redo),
        .period_i    (edge_period[g]),
        .code_scale_i(scale_delay_q[ScaleDelay-1]),
        .edge_o      (edges_o[g]),
        .boundary_o  (boundary[g])
    );
  end

  // counters and time valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_count_q <= '0;
      jam_count_q <= '0;
      valid_pending_q <= 1'b0;
      time_valid_q <= 1'b0;
    end else begin
      if (edges_o[EdgeEpoch].strobe) begin
        epoch_count_q <= epoch_count_q + 1'b1;
      end
      if (time_o_step) begin
        jam_count_q <= jam_count_q + 1'b1;
      end
      if (valid_clear_i || time_o_load) begin
        valid_pending_q <= 1'b0;
        time_valid_q <= 1'b0;
      end else if (time_o_loop_jam) begin
        valid_pending_q <= 1'b1;
      end else if (valid_pending_q && edges_o[EdgePps].strobe) begin
        valid_pending_q <= 1'b0;
        time_valid_q <= 1'b1;
      end
    end
  end

  assign time_o = published_q[EdgeLatency-1].time_value;
  assign increment_o = published_q[EdgeLatency-1].increment;
  assign time_o_live = published_q[EdgeLatency-1].live;
  assign time_o_step = published_q[EdgeLatency-1].step;
  assign time_o_loop_jam = published_q[EdgeLatency-1].loop_jam;
  assign time_o_load = published_q[EdgeLatency-1].load;
  assign time_o_redo = published_q[EdgeLatency-1].redo;
  assign epoch_count_o = epoch_count_q;
  assign jam_count_o = jam_count_q;
  assign time_valid_o = time_valid_q;
  assign loaded_o = time_o_load;
  assign stepped_o = time_o_step;
  assign epoch_o = boundary[EdgeEpoch];

  // the seconds wrap modulo 2^48, so the next time is only larger without a step or the wrap
  assign time_o_wraps = (time_o.sec == '1) && (next_time_o.sec == '0);
  assign time_o_ahead = time_o_live && !time_o_step && !time_o_wraps;

  // only the epoch tick carries its boundary out
  logic unused_boundary;
  assign unused_boundary = ^{boundary[EdgePps], boundary[Edge10M], boundary[EdgeProg]};

  // frame stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_stamp_q <= '0;
      frame_stamp_valid_q <= 1'b0;
    end else begin
      frame_stamp_valid_q <= (frame_phase_i == '0);
      if (frame_phase_i == '0) begin
        frame_stamp_q.frame <= frame_i;
        frame_stamp_q.time_stamp <= time_o;
        frame_stamp_q.increment <= increment_o;
        frame_stamp_q.epoch_count <= epoch_count_q;
        frame_stamp_q.jam_count <= jam_count_q;
      end
    end
  end

  assign frame_stamp_o = frame_stamp_q;
  assign frame_stamp_valid_o = frame_stamp_valid_q;

  `CBM_ASSERT(increment_positive, inc_q != '0, clk_i, rst_ni)
  `CBM_ASSERT(ns_in_second, acc_ns_q < NsW'(NsPerSecond), clk_i, rst_ni)
  `CBM_ASSERT(time_monotonic, time_o_ahead |=> time_o > $past(time_o), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(
      strobe_in_step,
      time_o_step && (edges_o[EdgePps].strobe || edges_o[Edge10M].strobe || edges_o[EdgeProg].strobe || edges_o[EdgeEpoch].strobe),
      clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(time_known, time_o, clk_i, rst_ni)
  `CBM_COVER(loop_jam_seen, time_o_loop_jam, clk_i, rst_ni)
  `CBM_COVER(second_wrap, wrap_q, clk_i, rst_ni)
  `CBM_COVER(jam_cancelled_in_add, add_loop_jam_q && load_i, clk_i, rst_ni)
  `CBM_COVER(jam_cancelled_in_acc, acc_jam_q && load_i, clk_i, rst_ni)
  `CBM_COVER(taken_back_wrap, use_plain && plain_wrap_q, clk_i, rst_ni)
  `CBM_COVER(time_wrap, time_o_wraps, clk_i, rst_ni)

`ifndef SYNTHESIS
  // time one increment on, for the checks of a dropped jam
  localparam logic [NsW+NsFracW:0] SecondFrac = (NsW + NsFracW + 1)'(NsPerSecond) << NsFracW;

  function automatic local_time_t advanced(input local_time_t t, input logic [IncW-1:0] step);
    logic [NsW+NsFracW:0] sum;
    sum = {1'b0, t.ns, t.frac} + (NsW + NsFracW + 1)'(step);
    advanced.sec = t.sec;
    if (sum >= SecondFrac) begin
      sum = sum - SecondFrac;
      advanced.sec = t.sec + 1'b1;
    end
    {advanced.ns, advanced.frac} = sum[NsW+NsFracW-1:0];
  endfunction
`endif

  `CBM_ASSERT(redo_after_drop, time_o_redo |-> $past(jam_dropped, 2) || $past(jam_dropped, 3)
              || $past(jam_dropped, 4) || $past(jam_dropped, 5) || $past(jam_dropped, 6)
              || $past(jam_dropped, 7), clk_i, rst_ni)
  `CBM_ASSERT(redo_until_load, time_o_redo && !time_o_load |=> time_o_redo, clk_i, rst_ni)
  `CBM_ASSERT(redo_time, time_o_redo |-> time_o == advanced($past(time_o), $past(increment_o)),
              clk_i, rst_ni)
  `CBM_ASSERT_NEVER(
      strobe_after_drop,
      time_o_redo && (edges_o[EdgePps].strobe || edges_o[Edge10M].strobe || edges_o[EdgeProg].strobe || edges_o[EdgeEpoch].strobe || epoch_o.tick),
      clk_i, rst_ni)
  `CBM_COVER(redo_wrap, published_q[EdgeLatency-2].redo && (out_wrap >= 0), clk_i, rst_ni)
  `CBM_COVER(jam_dropped_at_0, jam_dropped_at[0], clk_i, rst_ni)
  `CBM_COVER(jam_dropped_at_1, jam_dropped_at[1], clk_i, rst_ni)
  `CBM_COVER(jam_dropped_at_2, jam_dropped_at[2], clk_i, rst_ni)
  `CBM_COVER(jam_dropped_at_3, jam_dropped_at[3], clk_i, rst_ni)

endmodule
