module cbm_edge
  import cbm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input local_time_t time_i,
    input logic [IncW-1:0] increment_i,
    input logic step_i,
    input logic [PeriodW-1:0] period_i,
    input logic [31:0] code_scale_i,

    output edge_out_t edge_o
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

  // next edge
  logic [SecW-1:0] edge_sec_q;
  logic [SecW-1:0] edge_sec_prev_q;
  logic [NsW-1:0] edge_ns_q;
  logic [PeriodW-1:0] period_q;
  logic period_seen_q;
  logic reseed_pending_q;
  logic reseed;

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
  assign reseed = reseed_pending_q || (period_seen_q && (period_i != period_q));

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
      valid1_q <= !step_i;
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

  // stage 3: hit and edge advance
  assign hit = valid2_q && in_range2_q && (distance2_q < increment2_q);
  assign next_ns_sum = {1'b0, edge_ns_q} + (NsW + 1)'(period_q);
  assign next_ns_wrap = $signed({1'b0, next_ns_sum}) - (NsW + 2)'(NsPerSecond);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_sec_q <= '0;
      edge_sec_prev_q <= '1;
      edge_ns_q <= '0;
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
      end else if (hit && advance2_q) begin
        if (next_ns_wrap >= 0) begin
          edge_sec_q <= edge_sec_q + 1'b1;
          edge_sec_prev_q <= edge_sec_q;
          edge_ns_q <= next_ns_wrap[NsW-1:0];
        end else begin
          edge_ns_q <= next_ns_sum[NsW-1:0];
        end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
    end else begin
      edge_q.strobe <= hit4;
      edge_q.code   <= code_saturated ? '1 : product[ProductFracW+:CodeW];
    end
  end

  assign edge_o = edge_q;

  // a clip larger than 256 codes means the scale does not match the increment
  `CBM_ASSERT(code_clip_small, (hit4 && code_saturated) |-> (product < ClipLimit), clk_i, rst_ni)
  `CBM_ASSERT(edge_ns_in_second, edge_ns_q <= NsMax, clk_i, rst_ni)
  `CBM_ASSERT(edge_spacing, hit |=> !hit ##1 !hit, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(edge_known, edge_q, clk_i, rst_ni)
  `CBM_COVER(code_clipped, hit4 && code_saturated, clk_i, rst_ni)
  `CBM_COVER(edge_reseed, reseed, clk_i, rst_ni)

endmodule
