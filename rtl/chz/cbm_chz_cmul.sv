`include "cbm_assert.svh"

module cbm_chz_cmul
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  twiddle_t                    twiddle_i,
    input  fft_sample_t                 data_i,
    input  logic        [FftIndexW-1:0] index_i,
    input  logic                        valid_i,
    output fft_sample_t                 data_o,
    output logic        [FftIndexW-1:0] index_o,
    output logic                        valid_o,
    output logic                        saturation_o,
    output logic                        overflow_o
);

  localparam int unsigned Terms = 4;
  localparam int unsigned ProductW = FftW + TwW;
  localparam int unsigned SumW = ProductW + 1;

  logic signed [TwW-1:0] factor_q[Terms];
  logic signed [FftW-1:0] operand[Terms];
  logic signed [ProductW-1:0] product[Terms];
  logic [Terms-1:0] product_valid;
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  fft_sample_t rounded;
  logic [1:0] round_saturation;
  logic [1:0] round_overflow;

  logic [FftIndexW-1:0] index_q[CmulLatency];
  logic [CmulLatency-1:0] valid_q;
  fft_sample_t data_q;
  logic saturation_q;
  logic overflow_q;

  // The twiddle arrives a cycle ahead of its data and is registered once per product, to keep
  // the fan-out of each copy to one multiplier. Synthesis must not merge the copies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_q <= '{default: '0};
    end else begin
      factor_q[0] <= twiddle_i.re;
      factor_q[1] <= twiddle_i.im;
      factor_q[2] <= twiddle_i.im;
      factor_q[3] <= twiddle_i.re;
    end
  end

  assign operand[0] = data_i.re;
  assign operand[1] = data_i.im;
  assign operand[2] = data_i.re;
  assign operand[3] = data_i.im;

  for (genvar term = 0; term < Terms; term++) begin : g_product
    cbm_mul_pipe #(
        .AW    (FftW),
        .BW    (TwW),
        .Stages(CmulStages),
        .Signed(1'b1)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i),
        .a_i      (operand[term]),
        .b_i      (factor_q[term]),
        .valid_o  (product_valid[term]),
        .product_o(product[term])
    );
  end

  // (a + ib)(c + is), rounded once
  assign sum_re = product[0] - product[1];
  assign sum_im = product[2] + product[3];

  cbm_chz_round #(
      .InW  (SumW),
      .OutW (FftW),
      .Shift(TwFracW)
  ) u_round_re (
      .value_i     (sum_re),
      .value_o     (rounded.re),
      .saturation_o(round_saturation[0]),
      .overflow_o  (round_overflow[0])
  );

  cbm_chz_round #(
      .InW  (SumW),
      .OutW (FftW),
      .Shift(TwFracW)
  ) u_round_im (
      .value_i     (sum_im),
      .value_o     (rounded.im),
      .saturation_o(round_saturation[1]),
      .overflow_o  (round_overflow[1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '{default: '0};
      valid_q <= '0;
      data_q <= '0;
      saturation_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      index_q[0] <= index_i;
      for (int stage = 1; stage < CmulLatency; stage++) begin
        index_q[stage] <= index_q[stage-1];
      end
      valid_q <= flush_i ? '0 : {valid_q[CmulLatency-2:0], valid_i};
      data_q <= rounded;
      saturation_q <= !flush_i && valid_q[CmulStages-1] && (|round_saturation);
      overflow_q <= !flush_i && valid_q[CmulStages-1] && (|round_overflow);
    end
  end

  assign data_o = data_q;
  assign index_o = index_q[CmulLatency-1];
  assign valid_o = valid_q[CmulLatency-1];
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  `CBM_ASSERT(ProductsInStep, valid_q[CmulStages-1] |-> (&product_valid), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(ProductKnown, valid_o ? data_q : '0, clk_i, rst_ni)

endmodule
