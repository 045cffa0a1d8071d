`include "cbm_assert.svh"

module cbm_chz_cmul
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  fft_sample_t                 data_i,
    input  twiddle_t                    twiddle_i,
    input  logic        [FftIndexW-1:0] index_i,
    input  logic                        valid_i,
    output fft_sample_t                 data_o,
    output logic        [FftIndexW-1:0] index_o,
    output logic                        valid_o,
    output logic                        saturation_o,
    output logic                        overflow_o
);

  localparam int unsigned ProductW = FftW + TwW;
  localparam int unsigned SumW = ProductW + 1;
  logic signed [ProductW-1:0] product_q[4];
  logic [FftIndexW-1:0] index_q[2];
  logic [1:0] valid_q;
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  logic signed [FftW-1:0] round_re;
  logic signed [FftW-1:0] round_im;
  logic [1:0] round_saturation;
  logic [1:0] round_overflow;
  fft_sample_t data_q;
  logic saturation_q;
  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '{default: '0};
    end else begin
      product_q[0] <= ProductW'(data_i.re) * ProductW'(twiddle_i.re);
      product_q[1] <= ProductW'(data_i.im) * ProductW'(twiddle_i.im);
      product_q[2] <= ProductW'(data_i.re) * ProductW'(twiddle_i.im);
      product_q[3] <= ProductW'(data_i.im) * ProductW'(twiddle_i.re);
    end
  end

  assign sum_re = SumW'(product_q[0]) - SumW'(product_q[1]);
  assign sum_im = SumW'(product_q[2]) + SumW'(product_q[3]);

  cbm_chz_round #(
      .InW  (SumW),
      .OutW (FftW),
      .Shift(TwFracW)
  ) u_round_re (
      .value_i     (sum_re),
      .value_o     (round_re),
      .saturation_o(round_saturation[0]),
      .overflow_o  (round_overflow[0])
  );

  cbm_chz_round #(
      .InW  (SumW),
      .OutW (FftW),
      .Shift(TwFracW)
  ) u_round_im (
      .value_i     (sum_im),
      .value_o     (round_im),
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
      index_q[1] <= index_q[0];
      valid_q <= flush_i ? '0 : {valid_q[0], valid_i};
      data_q.re <= round_re;
      data_q.im <= round_im;
      saturation_q <= !flush_i && valid_q[0] && (|round_saturation);
      overflow_q <= !flush_i && valid_q[0] && (|round_overflow);
    end
  end

  assign data_o = data_q;
  assign index_o = index_q[1];
  assign valid_o = valid_q[1];
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  `CBM_ASSERT_KNOWN(ProductKnown, valid_o ? data_q : '0, clk_i, rst_ni)

endmodule
