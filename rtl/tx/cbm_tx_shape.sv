`include "cbm_assert.svh"

module cbm_tx_shape
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              idle_i,
    input  local_time_t       time_i,
    input  logic        [3:0] frame_phase_i,
    input  tx_symbol_t        symbol_i,
    output logic              take_o,
    output logic              window_busy_o,
    input  ram_req_t          ram_req_i,
    output ram_rsp_t          ram_rsp_o,
    output tx_base_t          base_o
);

  localparam int unsigned NsDiffW = NsW + 2;
  localparam int unsigned FracDiffW = TxCenterFracW + 1;
  localparam int unsigned SecDiffW = SecW + 1;
  localparam int unsigned ProductW = TxDistW + TxRecipW + 1;
  localparam int unsigned ArgShift = TxRecipShift + TxDistFracW - TxArgFracW;
  localparam int unsigned ArgFullW = ProductW - ArgShift;
  localparam int unsigned TableWordW = TxPointW + TxSlopeW;
  localparam int unsigned SlopeProductW = TxSlopeW + TxFracW + 1;
  localparam int unsigned TermW = TxPointW + TxSlopeFracW - TxPointFracW + TxFracW + 1;
  localparam int unsigned AccW = TermW + TxTermW;
  localparam int unsigned AccFracW = TxSlopeFracW + TxFracW;
  localparam int unsigned BaseShift = AccFracW - TxBaseFracW;
  localparam int unsigned IndexLsb = TxArgFracW - TxDensityW;

  localparam logic signed [SecDiffW-1:0] OneSecond = SecDiffW'(1);
  localparam logic signed [NsDiffW+1:0] SecondNs = (NsDiffW + 2)'(NsPerSecond);
  localparam logic signed [TxDistW-1:0] DistMax = {1'b0, {(TxDistW - 1) {1'b1}}};
  localparam logic signed [TxDistW-1:0] DistMin = {1'b1, {(TxDistW - 1) {1'b0}}};
  localparam logic signed [TxArgW-1:0] ArgMax = {1'b0, {(TxArgW - 1) {1'b1}}};
  localparam logic signed [TxArgW-1:0] ArgMin = {1'b1, {(TxArgW - 1) {1'b0}}};
  localparam logic [TxArgW-1:0] ArgSpan = TxArgW'(TxHalfSpan) << TxArgFracW;
  localparam logic signed [AccW-1:0] BaseRound = AccW'(1) <<< (BaseShift - 1);
  localparam logic signed [TxBaseW-1:0] BaseMax = {1'b0, {(TxBaseW - 1) {1'b1}}};
  localparam logic signed [TxBaseW-1:0] BaseMin = {1'b1, {(TxBaseW - 1) {1'b0}}};

  // local time of the sample, and the two window comparisons
  logic [SecW-1:0] sample_sec_q;
  logic [NsW-1:0] sample_ns_q;
  logic [TxCenterFracW-1:0] sample_frac_q;
  logic offered_q;
  logic entry_due_q;
  logic expired_q;

  function automatic logic time_reached(input local_time_t now, input tx_time_t mark);
    logic sec_after;
    logic sec_same;
    logic low_reached;
    sec_after = now.sec > mark.sec;
    sec_same = now.sec == mark.sec;
    low_reached = {now.ns, now.frac[NsFracW-1-:TxCenterFracW]} >= {mark.ns, mark.frac};
    return sec_after || (sec_same && low_reached);
  endfunction

  // window, newest symbol in place 0
  logic [TxTerms-1:0] window_bits_q;
  logic [TxTerms-1:0] window_valid_q;
  tx_time_t newest_center_q;
  tx_time_t newest_expiry_q;
  logic [TxRecipW-1:0] newest_recip_q;
  logic take;
  logic expire;

  assign take = (frame_phase_i == 4'd1) && offered_q && entry_due_q;
  assign expire = (frame_phase_i == 4'd1) && expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_sec_q <= '0;
      sample_ns_q <= '0;
      sample_frac_q <= '0;
      offered_q <= 1'b0;
      entry_due_q <= 1'b0;
      expired_q <= 1'b0;
      window_bits_q <= '0;
      window_valid_q <= '0;
      newest_center_q <= '0;
      newest_expiry_q <= '0;
      newest_recip_q <= '0;
    end else if (clear_i) begin
      offered_q <= 1'b0;
      entry_due_q <= 1'b0;
      expired_q <= 1'b0;
      window_valid_q <= '0;
    end else begin
      if (frame_phase_i == 4'd0) begin
        sample_sec_q <= time_i.sec;
        sample_ns_q <= time_i.ns;
        sample_frac_q <= time_i.frac[NsFracW-1-:TxCenterFracW];
        offered_q <= symbol_i.valid;
        entry_due_q <= time_reached(time_i, symbol_i.entry);
        expired_q <= (|window_valid_q) && time_reached(time_i, newest_expiry_q);
      end
      if (take) begin
        window_bits_q <= {window_bits_q[TxTerms-2:0], symbol_i.bit_value};
        window_valid_q <= {expire ? '0 : window_valid_q[TxTerms-2:0], 1'b1};
        newest_center_q <= symbol_i.center;
        newest_expiry_q <= symbol_i.expiry;
        newest_recip_q <= symbol_i.recip;
      end else if (expire) begin
        window_valid_q <= '0;
      end
    end
  end

  assign take_o = take && !clear_i;
  assign window_busy_o = |window_valid_q;

  // distance from the newest center, in ns
  logic [TxTerms-1:0] snap_bits_q;
  logic [TxTerms-1:0] snap_valid_q;
  logic [TxRecipW-1:0] snap_recip_q;
  logic signed [SecDiffW-1:0] sec_diff;
  logic sec_ahead_q;
  logic sec_behind_q;
  logic sec_far_ahead_q;
  logic sec_far_behind_q;
  logic signed [NsDiffW-1:0] ns_diff_q;
  logic signed [FracDiffW-1:0] frac_diff_q;

  assign sec_diff = signed'({1'b0, sample_sec_q}) - signed'({1'b0, newest_center_q.sec});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_bits_q <= '0;
      snap_valid_q <= '0;
      snap_recip_q <= '0;
      sec_ahead_q <= 1'b0;
      sec_behind_q <= 1'b0;
      sec_far_ahead_q <= 1'b0;
      sec_far_behind_q <= 1'b0;
      ns_diff_q <= '0;
      frac_diff_q <= '0;
    end else if (clear_i) begin
      snap_valid_q <= '0;
    end else if (frame_phase_i == 4'd2) begin
      snap_bits_q <= window_bits_q;
      snap_valid_q <= window_valid_q;
      snap_recip_q <= newest_recip_q;
      sec_ahead_q <= sec_diff == OneSecond;
      sec_behind_q <= sec_diff == -OneSecond;
      sec_far_ahead_q <= sec_diff > OneSecond;
      sec_far_behind_q <= sec_diff < -OneSecond;
      ns_diff_q <= signed'(NsDiffW'(sample_ns_q)) - signed'(NsDiffW'(newest_center_q.ns));
      frac_diff_q <= signed'({1'b0, sample_frac_q}) - signed'({1'b0, newest_center_q.frac});
    end
  end

  // whole nanoseconds with the second and borrow folded in
  logic signed [NsDiffW+1:0] ns_total_q;
  logic [TxDistFracW-1:0] frac_low_q;
  logic far_ahead_q;
  logic far_behind_q;
  logic signed [NsDiffW+1:0] second_term;

  always_comb begin
    second_term = '0;
    if (sec_ahead_q) begin
      second_term = SecondNs;
    end else if (sec_behind_q) begin
      second_term = -SecondNs;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ns_total_q <= '0;
      frac_low_q <= '0;
      far_ahead_q <= 1'b0;
      far_behind_q <= 1'b0;
    end else if (frame_phase_i == 4'd3) begin
      ns_total_q <= (NsDiffW + 2)'(ns_diff_q) + second_term -
          (NsDiffW + 2)'(frac_diff_q[FracDiffW-1]);
      frac_low_q <= frac_diff_q[TxCenterFracW-1-:TxDistFracW];
      far_ahead_q <= sec_far_ahead_q;
      far_behind_q <= sec_far_behind_q;
    end
  end

  // saturated distance
  logic signed [TxDistW-1:0] distance_q;
  logic distance_valid_q;
  logic signed [NsDiffW+1:0] ns_limit;

  assign ns_limit = (NsDiffW + 2)'(1) <<< (TxDistIntW - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q <= '0;
      distance_valid_q <= 1'b0;
    end else begin
      distance_valid_q <= frame_phase_i == 4'd4;
      if (frame_phase_i == 4'd4) begin
        if (far_ahead_q || ns_total_q >= ns_limit) begin
          distance_q <= DistMax;
        end else if (far_behind_q || ns_total_q < -ns_limit) begin
          distance_q <= DistMin;
        end else begin
          distance_q <= {ns_total_q[TxDistIntW-1:0], frac_low_q};
        end
      end
    end
  end

  // argument in symbols, one product per sample
  logic arg_valid;
  logic [ProductW-1:0] arg_product;

  cbm_mul_pipe #(
      .AW(TxDistW),
      .BW(TxRecipW + 1),
      .Stages(3),
      .Signed(1'b1)
  ) u_arg_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (distance_valid_q),
      .a_i      (distance_q),
      .b_i      ({1'b0, snap_recip_q}),
      .valid_o  (arg_valid),
      .product_o(arg_product)
  );

  logic signed [TxArgW-1:0] argument_q;
  logic signed [ArgFullW-1:0] arg_full;

  assign arg_full = ArgFullW'(signed'(arg_product) >>> ArgShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      argument_q <= '0;
    end else if (arg_valid) begin
      if (arg_full > ArgFullW'(ArgMax)) begin
        argument_q <= ArgMax;
      end else if (arg_full < ArgFullW'(ArgMin)) begin
        argument_q <= ArgMin;
      end else begin
        argument_q <= TxArgW'(arg_full);
      end
    end
  end

  // terms, one per cycle: place, table address and fraction
  logic term_run_q;
  logic [TxTermW-1:0] term_index_q;
  logic signed [TxArgW-1:0] term_arg;
  logic [TxArgW-1:0] term_mag;
  logic t1_use_q;
  logic t1_bit_q;
  logic t1_first_q;
  logic t1_last_q;
  logic [TxTableAddrW-1:0] t1_addr_q;
  logic [TxFracW-1:0] t1_frac_q;

  assign term_arg = argument_q + (TxArgW'(term_index_q) <<< TxArgFracW);
  assign term_mag = term_arg[TxArgW-1] ? TxArgW'(-term_arg) : TxArgW'(term_arg);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_run_q <= 1'b0;
      term_index_q <= '0;
      t1_bit_q <= 1'b0;
      t1_first_q <= 1'b0;
      t1_last_q <= 1'b0;
      t1_frac_q <= '0;
    end else begin
      if (arg_valid) begin
        term_run_q   <= 1'b1;
        term_index_q <= '0;
      end else if (term_run_q) begin
        term_index_q <= term_index_q + 1'b1;
        term_run_q   <= term_index_q != TxTermW'(TxTerms - 1);
      end
      t1_bit_q <= snap_bits_q[term_index_q];
      t1_first_q <= term_run_q && (term_index_q == '0);
      t1_last_q <= term_run_q && (term_index_q == TxTermW'(TxTerms - 1));
      t1_frac_q <= term_mag[IndexLsb-1-:TxFracW];
    end
  end

  // read request to the table, reset at an edge like the access state below
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      t1_use_q  <= 1'b0;
      t1_addr_q <= '0;
    end else begin
      t1_use_q  <= term_run_q && snap_valid_q[term_index_q] && (term_mag < ArgSpan) && !clear_i;
      t1_addr_q <= term_mag[IndexLsb+:TxTableAddrW];
    end
  end

  // table port, shared with register access while idle
  typedef enum logic [1:0] {
    AccessIdle,
    AccessRam,
    AccessReply,
    AccessDone
  } access_state_e;

  access_state_e access_d;
  access_state_e access_q;
  logic access_refused;
  logic access_write_q;
  logic [TxTableAddrW-1:0] access_addr_q;
  logic [ApbDataW-1:0] access_wdata_q;
  ram_rsp_t rsp_q;
  logic access_in_range;
  logic ram_req;
  logic ram_we;
  logic [TxTableAddrW-1:0] ram_addr;
  logic [TableWordW-1:0] ram_rdata;

  assign access_in_range = ram_req_i.addr < RamAddrW'(TxTableDepth);
  assign access_refused = !idle_i || !access_in_range;

  always_comb begin
    access_d = access_q;
    unique case (access_q)
      AccessIdle: begin
        if (ram_req_i.req) begin
          access_d = access_refused ? AccessDone : AccessRam;
        end
      end
      AccessRam: access_d = AccessReply;
      AccessReply: access_d = AccessDone;
      AccessDone: access_d = AccessIdle;
      default: access_d = AccessIdle;
    endcase
  end

  // The registers that drive the table's inputs take the reset at an edge. An asynchronous
  // clear would change the inputs between edges, inside the macro's setup or hold window, and
  // could overwrite any word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      access_q <= AccessIdle;
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_wdata_q <= '0;
    end else begin
      access_q <= access_d;
      if (access_q == AccessIdle && ram_req_i.req) begin
        access_write_q <= ram_req_i.we;
        access_addr_q <= ram_req_i.addr[TxTableAddrW-1:0];
        access_wdata_q <= ram_req_i.wdata;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (access_q == AccessIdle && ram_req_i.req && access_refused) begin
        rsp_q.ack <= 1'b1;
        rsp_q.err <= 1'b1;
      end else if (access_q == AccessReply) begin
        rsp_q.ack <= 1'b1;
        rsp_q.rdata <= access_write_q ? '0 : ram_rdata;
      end
    end
  end

  always_comb begin
    ram_req = t1_use_q;
    ram_we = 1'b0;
    ram_addr = t1_addr_q;
    if (access_q == AccessRam) begin
      ram_req  = 1'b1;
      ram_we   = access_write_q;
      ram_addr = access_addr_q;
    end
  end

  cbm_ram_sp #(
      .Depth(TxTableDepth),
      .Width(TableWordW)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(access_wdata_q),
      .rdata_o(ram_rdata)
  );

  assign ram_rsp_o = rsp_q;

  // slope times fraction
  logic t2_use_q;
  logic t2_bit_q;
  logic t2_first_q;
  logic t2_last_q;
  logic [TxFracW-1:0] t2_frac_q;
  logic signed [TxPointW-1:0] point;
  logic signed [TxSlopeW-1:0] slope;
  logic slope_valid;
  logic [SlopeProductW-1:0] slope_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_use_q <= 1'b0;
      t2_bit_q <= 1'b0;
      t2_first_q <= 1'b0;
      t2_last_q <= 1'b0;
      t2_frac_q <= '0;
    end else begin
      t2_use_q <= t1_use_q && !clear_i;
      t2_bit_q <= t1_bit_q;
      t2_first_q <= t1_first_q;
      t2_last_q <= t1_last_q;
      t2_frac_q <= t1_frac_q;
    end
  end

  assign point = signed'(ram_rdata[TxSlopeW+:TxPointW]);
  assign slope = signed'(ram_rdata[TxSlopeW-1:0]);

  cbm_mul_pipe #(
      .AW(TxSlopeW),
      .BW(TxFracW + 1),
      .Stages(2),
      .Signed(1'b1)
  ) u_slope_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (t2_use_q),
      .a_i      (slope),
      .b_i      ({1'b0, t2_frac_q}),
      .valid_o  (slope_valid),
      .product_o(slope_product)
  );

  logic signed [TxPointW-1:0] point_q[2];
  logic [1:0] t3_use_q;
  logic [1:0] t3_bit_q;
  logic [1:0] t3_first_q;
  logic [1:0] t3_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q[0] <= '0;
      point_q[1] <= '0;
      t3_use_q <= '0;
      t3_bit_q <= '0;
      t3_first_q <= '0;
      t3_last_q <= '0;
    end else begin
      point_q[0] <= point;
      point_q[1] <= point_q[0];
      t3_use_q <= {t3_use_q[0] && !clear_i, t2_use_q && !clear_i};
      t3_bit_q <= {t3_bit_q[0], t2_bit_q};
      t3_first_q <= {t3_first_q[0], t2_first_q};
      t3_last_q <= {t3_last_q[0], t2_last_q};
    end
  end

  // signed term and the sum over the window
  logic signed [TermW-1:0] term_q;
  logic term_negative_q;
  logic term_use_q;
  logic term_first_q;
  logic term_last_q;
  logic signed [TermW-1:0] term_value;

  assign term_value = (TermW'(point_q[1]) <<< (TxSlopeFracW - TxPointFracW + TxFracW)) +
      TermW'(signed'(slope_product));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q <= '0;
      term_negative_q <= 1'b0;
      term_use_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q <= 1'b0;
    end else begin
      term_use_q <= t3_use_q[1] && !clear_i;
      term_first_q <= t3_first_q[1];
      term_last_q <= t3_last_q[1];
      term_q <= t3_use_q[1] ? term_value : '0;
      term_negative_q <= t3_bit_q[1];
    end
  end

  logic signed [AccW-1:0] sum_q;
  logic sum_active_q;
  logic sum_done_q;
  logic signed [AccW-1:0] sum_next;
  logic active_next;

  logic signed [AccW-1:0] sum_base;

  // a bit of 1 is sent as -1, so its term is subtracted
  assign sum_base = term_first_q ? '0 : sum_q;
  assign sum_next = term_negative_q ? sum_base - AccW'(term_q) : sum_base + AccW'(term_q);
  assign active_next = (term_first_q ? 1'b0 : sum_active_q) || term_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      sum_active_q <= 1'b0;
      sum_done_q <= 1'b0;
    end else begin
      sum_q <= sum_next;
      sum_active_q <= active_next && !clear_i;
      sum_done_q <= term_last_q;
    end
  end

  // rounded baseband sample
  logic signed [AccW-BaseShift-1:0] sum_scaled;
  tx_base_t base_q;

  assign sum_scaled = (AccW - BaseShift)'((sum_q + BaseRound) >>> BaseShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else begin
      base_q.valid <= sum_done_q;
      base_q.active <= sum_done_q && sum_active_q && !clear_i;
      if (!sum_done_q || !sum_active_q || clear_i) begin
        base_q.sample <= '0;
      end else if (sum_scaled > (AccW - BaseShift)'(BaseMax)) begin
        base_q.sample <= BaseMax;
      end else if (sum_scaled < (AccW - BaseShift)'(BaseMin)) begin
        base_q.sample <= BaseMin;
      end else begin
        base_q.sample <= TxBaseW'(sum_scaled);
      end
    end
  end

  assign base_o = base_q;

  `CBM_ASSERT(a_take_offered, take_o |-> symbol_i.valid, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_table_collision, (access_q == AccessRam) && t1_use_q, clk_i, rst_ni)
  `CBM_ASSERT(a_ack_pulse, rsp_q.ack |=> !rsp_q.ack, clk_i, rst_ni)
  `CBM_ASSERT(a_err_with_ack, rsp_q.err |-> rsp_q.ack, clk_i, rst_ni)
  `CBM_ASSERT(a_ack_answers, rsp_q.ack |-> $past(ram_req_i.req), clk_i, rst_ni)
  `CBM_ASSERT(a_terms_in_frame, arg_valid |-> !term_run_q, clk_i, rst_ni)
  `CBM_ASSERT(a_slope_aligned, t3_use_q[1] |-> slope_valid, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_base_known, base_o, clk_i, rst_ni)
  `CBM_COVER(c_table_refused, rsp_q.ack && rsp_q.err, clk_i, rst_ni)
  `CBM_COVER(c_window_expired, expire && (|window_valid_q), clk_i, rst_ni)

endmodule
