module cbm_edge
  import cbm_pkg::*;
#(
    // after a step, seed to the first period boundary instead of the next second
    parameter bit SeedToPeriod = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input local_time_t time_i,
    input logic [IncW-1:0] increment_i,
    input logic step_i,
    input logic quiet_i,
    input logic [PeriodW-1:0] period_i,
    input logic [31:0] code_scale_i,

    output edge_out_t   edge_o,
    output epoch_tick_t boundary_o
);

  `include "cbm_assert.svh"

  localparam int unsigned DiffW = NsW + 2;
  localparam int unsigned DiffIntW = IncIntW;
  localparam int unsigned CodeDiffFracW = 20;
  localparam int unsigned CodeDiffW = DiffIntW + CodeDiffFracW;
  localparam int unsigned ScaleW = 32;
  localparam int unsigned ScaleFracW = 16;
  localparam int unsigned ProductW = CodeDiffW + ScaleW;
  localparam int unsigned ProductFracW = CodeDiffFracW + ScaleFracW;
  localparam logic [ProductW-1:0] RoundHalf = ProductW'(1) << (ProductFracW - 1);
  localparam logic [ProductW-1:0] ClipLimit = ProductW'(65536 + 256) << ProductFracW;
  localparam logic [NsW-1:0] NsMax = NsW'(NsPerSecond - 1);
  localparam logic signed [DiffW-1:0] SecondNs = DiffW'(NsPerSecond);
  localparam logic signed [DiffW-1:0] DiffLimit = DiffW'(1 << DiffIntW);
  localparam int unsigned DivSteps = NsW;
  localparam int unsigned StepW = $clog2(DivSteps + 1);
  // the boundary is sought this far after the step, beyond the seeding time at any increment
  localparam logic [NsW-1:0] SeedLead = NsW'(1024);

  typedef enum logic [2:0] {
    SeedIdle,
    SeedDivide,
    SeedGap,
    SeedSum,
    SeedWrite
  } seed_state_e;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [EpochNumW-1:0] number;
  } boundary_t;

  // next edge
  logic [SecW-1:0] edge_sec_q;
  logic [SecW-1:0] edge_sec_prev_q;
  logic [NsW-1:0] edge_ns_q;
  logic [PeriodW-1:0] period_q;
  logic period_seen_q;
  logic [EpochNumW-1:0] number_q;
  logic reseed_pending_q;
  logic reseed;

  // seeding to a period boundary after a step
  seed_state_e seed_state_q;
  logic seeding;
  logic [StepW-1:0] seed_step_q;
  logic [SecW-1:0] seed_sec_q;
  logic [NsW-1:0] seed_target_q;
  logic [NsW-1:0] seed_dividend_q;
  logic [PeriodW-1:0] seed_period_q;
  logic [NsW-1:0] seed_quotient_q;
  logic [PeriodW:0] seed_rem_q;
  logic [PeriodW:0] seed_gap_q;
  logic [NsW:0] seed_sum_q;
  logic [NsW:0] seed_start_sum;
  logic signed [NsW+1:0] seed_start_wrap;
  logic [PeriodW:0] seed_shifted;
  logic signed [NsW+1:0] seed_sum_wrap;

  // boundary of a hit, carried beside the code product
  boundary_t boundary3_q;
  boundary_t boundary4_q;
  epoch_tick_t boundary_q;

  // step flag beside stages 1 to 3
  logic step1_q;
  logic step2_q;
  logic step3_q;

  // stage 1 registers
  logic valid1_q;
  logic advance1_q;
  logic signed [DiffW-1:0] diff1_q;
  logic sec_equal1_q;
  logic sec_next1_q;
  logic [NsFracW-1:0] frac1_q;
  logic [IncW-1:0] increment1_q;

  // stage 2 registers
  logic valid2_q;
  logic advance2_q;
  logic in_range2_q;
  logic [IncW-1:0] distance2_q;
  logic [IncW-1:0] increment2_q;

  // code product, registered twice
  logic hit4;
  logic keep4;
  logic strobe;
  logic [ProductW-1:0] product4;
  // the bits below the code only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  edge_out_t edge_q;

  logic [NsW-1:0] edge_ns_operand;
  logic signed [DiffW-1:0] diff1_d;
  logic signed [DiffW-1:0] distance_ns;
  logic hit;
  logic [NsW:0] next_ns_sum;
  logic signed [NsW+1:0] next_ns_wrap;
  logic code_saturated;

  // a changed period restarts the grid at the next second
  assign reseed = (reseed_pending_q && !SeedToPeriod) || (period_seen_q && (period_i != period_q));

  // stage 1: nanoseconds to the edge, less one when the fraction is nonzero
  assign edge_ns_operand = reseed ? '0 : edge_ns_q;
  assign diff1_d = $signed(
      {2'b00, edge_ns_operand}
  ) - $signed(
      {2'b00, time_i.ns}
  ) - DiffW'(time_i.frac != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      advance1_q <= 1'b0;
      diff1_q <= '0;
      sec_equal1_q <= 1'b0;
      sec_next1_q <= 1'b0;
      frac1_q <= '0;
      increment1_q <= '0;
    end else begin
      valid1_q <= !step_i && !seeding;
      advance1_q <= 1'b1;
      diff1_q <= diff1_d;
      sec_equal1_q <= !reseed && (edge_sec_q == time_i.sec);
      sec_next1_q <= reseed || (edge_sec_prev_q == time_i.sec);
      frac1_q <= -time_i.frac;
      increment1_q <= increment_i;
    end
  end

  // stage 2: distance to the edge as 4.48 ns
  assign distance_ns = diff1_q + (sec_next1_q ? SecondNs : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      advance2_q <= 1'b0;
      in_range2_q <= 1'b0;
      distance2_q <= '0;
      increment2_q <= '0;
    end else begin
      valid2_q <= valid1_q;
      advance2_q <= advance1_q && !reseed;
      in_range2_q <= (sec_equal1_q || sec_next1_q) && (distance_ns >= 0) && (distance_ns < DiffLimit);
      distance2_q <= {distance_ns[DiffIntW-1:0], frac1_q};
      increment2_q <= increment1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step1_q <= 1'b0;
      step2_q <= 1'b0;
      step3_q <= 1'b0;
    end else begin
      step1_q <= step_i;
      step2_q <= step1_q;
      step3_q <= step2_q;
    end
  end

  // stage 3: hit and edge advance
  assign hit = valid2_q && in_range2_q && (distance2_q < increment2_q);
  assign next_ns_sum = {1'b0, edge_ns_q} + (NsW + 1)'(period_q);
  assign next_ns_wrap = $signed({1'b0, next_ns_sum}) - (NsW + 2)'(NsPerSecond);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_sec_q <= '0;
      edge_sec_prev_q <= '1;
      edge_ns_q <= '0;
      number_q <= '0;
      period_q <= '0;
      period_seen_q <= 1'b0;
      reseed_pending_q <= 1'b0;
    end else begin
      reseed_pending_q <= step_i;
      period_seen_q <= 1'b1;
      period_q <= period_i;
      if (reseed) begin
        edge_sec_q <= time_i.sec + 1'b1;
        edge_sec_prev_q <= time_i.sec;
        edge_ns_q <= '0;
        number_q <= '0;
      end else if (seed_state_q == SeedWrite) begin
        if (seed_sum_wrap >= 0) begin
          edge_sec_q <= seed_sec_q + 1'b1;
          edge_sec_prev_q <= seed_sec_q;
          edge_ns_q <= seed_sum_wrap[NsW-1:0];
          number_q <= '0;
        end else begin
          edge_sec_q <= seed_sec_q;
          edge_sec_prev_q <= seed_sec_q - 1'b1;
          edge_ns_q <= seed_sum_q[NsW-1:0];
          number_q <= EpochNumW'(seed_quotient_q + NsW'(seed_rem_q != '0));
        end
      end else if (hit && advance2_q) begin
        if (next_ns_wrap >= 0) begin
          edge_sec_q <= edge_sec_q + 1'b1;
          edge_sec_prev_q <= edge_sec_q;
          edge_ns_q <= next_ns_wrap[NsW-1:0];
          number_q <= '0;
        end else begin
          edge_ns_q <= next_ns_sum[NsW-1:0];
          number_q  <= number_q + 1'b1;
        end
      end
    end
  end

  // first boundary after the new time plus the lead, seen in the cycle after the step: the
  // target is divided by the period one quotient bit per cycle, and the boundary is the
  // target plus the gap to the next multiple
  assign seed_start_sum = {1'b0, time_i.ns} + (NsW + 1)'(SeedLead);
  assign seed_start_wrap = $signed({1'b0, seed_start_sum}) - (NsW + 2)'(NsPerSecond);
  assign seed_shifted = {seed_rem_q[PeriodW-1:0], seed_dividend_q[NsW-1]};
  assign seed_sum_wrap = $signed({1'b0, seed_sum_q}) - (NsW + 2)'(NsPerSecond);
  assign seeding = (seed_state_q != SeedIdle) || (SeedToPeriod && reseed_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_state_q <= SeedIdle;
      seed_step_q <= '0;
      seed_sec_q <= '0;
      seed_target_q <= '0;
      seed_dividend_q <= '0;
      seed_period_q <= '0;
      seed_quotient_q <= '0;
      seed_rem_q <= '0;
      seed_gap_q <= '0;
      seed_sum_q <= '0;
    end else if (!SeedToPeriod || reseed) begin
      seed_state_q <= SeedIdle;
    end else if (reseed_pending_q) begin
      seed_state_q <= SeedDivide;
      seed_step_q <= '0;
      seed_period_q <= period_i;
      seed_quotient_q <= '0;
      seed_rem_q <= '0;
      if (seed_start_wrap >= 0) begin
        seed_sec_q <= time_i.sec + 1'b1;
        seed_target_q <= seed_start_wrap[NsW-1:0];
        seed_dividend_q <= seed_start_wrap[NsW-1:0];
      end else begin
        seed_sec_q <= time_i.sec;
        seed_target_q <= seed_start_sum[NsW-1:0];
        seed_dividend_q <= seed_start_sum[NsW-1:0];
      end
    end else begin
      unique case (seed_state_q)
        SeedDivide: begin
          if (seed_shifted >= {1'b0, seed_period_q}) begin
            seed_rem_q <= seed_shifted - {1'b0, seed_period_q};
            seed_quotient_q <= {seed_quotient_q[NsW-2:0], 1'b1};
          end else begin
            seed_rem_q <= seed_shifted;
            seed_quotient_q <= {seed_quotient_q[NsW-2:0], 1'b0};
          end
          seed_dividend_q <= {seed_dividend_q[NsW-2:0], 1'b0};
          seed_step_q <= seed_step_q + 1'b1;
          if (seed_step_q == StepW'(DivSteps - 1)) begin
            seed_state_q <= SeedGap;
          end
        end
        SeedGap: begin
          seed_gap_q   <= (seed_rem_q == '0) ? '0 : {1'b0, seed_period_q} - seed_rem_q;
          seed_state_q <= SeedSum;
        end
        SeedSum: begin
          seed_sum_q   <= {1'b0, seed_target_q} + (NsW + 1)'(seed_gap_q);
          seed_state_q <= SeedWrite;
        end
        SeedWrite: seed_state_q <= SeedIdle;
        default:   seed_state_q <= SeedIdle;
      endcase
    end
  end

  // boundary of each strobe, delayed as the code is
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary3_q <= '0;
      boundary4_q <= '0;
      boundary_q  <= '0;
    end else begin
      boundary3_q <= '{sec: edge_sec_q, ns: edge_ns_q, number: number_q};
      boundary4_q <= boundary3_q;
      boundary_q.tick <= strobe;
      if (strobe) begin
        boundary_q.sec <= boundary4_q.sec;
        boundary_q.ns <= boundary4_q.ns;
        boundary_q.number <= boundary4_q.number;
      end
    end
  end

  // stages 3 and 4: distance times scale
  cbm_mul_pipe #(
      .AW(CodeDiffW),
      .BW(ScaleW),
      .Stages(2),
      .Signed(1'b0)
  ) u_code_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (hit),
      .a_i      (distance2_q[IncW-1-:CodeDiffW]),
      .b_i      (code_scale_i),
      .valid_o  (hit4),
      .product_o(product4)
  );

  // stage 5: round to the nearest code and saturate
  assign product = product4 + RoundHalf;
  assign code_saturated = product[ProductW-1:ProductFracW+CodeW] != '0;

  // a strobe in the cycle before a step gives way when the first edge of the new time falls
  // in the cycle after it, to keep strobes three cycles apart
  assign keep4 = hit4 && !(hit && step3_q);
  assign strobe = keep4 && !quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
    end else begin
      edge_q.strobe <= strobe;
      edge_q.code   <= code_saturated ? '1 : product[ProductFracW+:CodeW];
    end
  end

  assign edge_o = edge_q;
  assign boundary_o = boundary_q;

  // a clip larger than 256 codes means the scale does not match the increment
  `CBM_ASSERT(code_clip_small, (hit4 && code_saturated) |-> (product < ClipLimit), clk_i, rst_ni)
  `CBM_ASSERT(edge_ns_in_second, edge_ns_q <= NsMax, clk_i, rst_ni)
  `CBM_ASSERT(edge_spacing, edge_q.strobe |=> !edge_q.strobe ##1 !edge_q.strobe, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(edge_known, edge_q, clk_i, rst_ni)
  `CBM_COVER(code_clipped, hit4 && code_saturated, clk_i, rst_ni)
  `CBM_COVER(edge_reseed, reseed, clk_i, rst_ni)
  `CBM_COVER(edge_given_way, hit4 && !keep4, clk_i, rst_ni)
  `CBM_ASSERT(boundary_with_strobe, boundary_q.tick == edge_q.strobe, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(compare_while_seeding, valid1_q && $past(seeding), clk_i, rst_ni)
  `CBM_ASSERT(seed_steps_bounded,
              (seed_state_q == SeedDivide) |-> (seed_step_q < StepW'(DivSteps)), clk_i, rst_ni)
  `CBM_COVER(seeded_to_period, seed_state_q == SeedWrite, clk_i, rst_ni)

endmodule
