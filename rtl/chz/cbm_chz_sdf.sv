`include "cbm_assert.svh"

module cbm_chz_sdf
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
#(
    parameter int unsigned Delay = 8,
    parameter bit Multiply = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        flush_i,
    input  fft_sample_t                 data_i,
    input  logic        [FftIndexW-1:0] index_i,
    input  logic                        valid_i,
    output fft_sample_t                 data_o,
    output logic        [FftIndexW-1:0] index_o,
    output logic                        valid_o,
    output logic                        saturation_o,
    output logic                        overflow_o
);

  localparam int unsigned HalfBit = $clog2(Delay);
  localparam int unsigned TwiddleStep = FrameCycles / Delay;

  typedef struct packed {
    logic valid;
    fft_sample_t data;
  } entry_t;

  entry_t fifo_q[Delay];
  entry_t fifo_in;
  entry_t fifo_out;
  entry_t stage;
  logic upper;
  logic signed [FftW:0] sum_re;
  logic signed [FftW:0] sum_im;
  logic signed [FftW:0] diff_re;
  logic signed [FftW:0] diff_im;
  logic [3:0] fits;

  entry_t stage_q;
  logic [FftIndexW-1:0] stage_index_q;
  logic bfly_saturation_q;

  function automatic logic signed [FftW-1:0] clip(logic signed [FftW:0] value);
    if (value[FftW] != value[FftW-1]) begin
      return value[FftW] ? {1'b1, {(FftW - 1) {1'b0}}} : {1'b0, {(FftW - 1) {1'b1}}};
    end
    return value[FftW-1:0];
  endfunction

  assign fifo_out = fifo_q[Delay-1];
  assign upper = index_i[HalfBit];

  assign sum_re = (FftW + 1)'(fifo_out.data.re) + (FftW + 1)'(data_i.re);
  assign sum_im = (FftW + 1)'(fifo_out.data.im) + (FftW + 1)'(data_i.im);
  assign diff_re = (FftW + 1)'(fifo_out.data.re) - (FftW + 1)'(data_i.re);
  assign diff_im = (FftW + 1)'(fifo_out.data.im) - (FftW + 1)'(data_i.im);
  assign fits = {
    sum_re[FftW] == sum_re[FftW-1],
    sum_im[FftW] == sum_im[FftW-1],
    diff_re[FftW] == diff_re[FftW-1],
    diff_im[FftW] == diff_im[FftW-1]
  };

  // second half of a block: butterfly, sum leaves now and difference waits in the fifo
  always_comb begin
    if (upper) begin
      stage.valid = fifo_out.valid && valid_i;
      stage.data.re = clip(sum_re);
      stage.data.im = clip(sum_im);
      fifo_in.valid = fifo_out.valid && valid_i;
      fifo_in.data.re = clip(diff_re);
      fifo_in.data.im = clip(diff_im);
    end else begin
      stage = fifo_out;
      fifo_in.valid = valid_i;
      fifo_in.data = data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q <= '{default: '0};
    end else if (clear_i) begin
      fifo_q <= '{default: '0};
    end else begin
      fifo_q[0] <= fifo_in;
      for (int position = 1; position < Delay; position++) begin
        fifo_q[position] <= fifo_q[position-1];
      end
      if (flush_i) begin
        for (int position = 0; position < Delay; position++) begin
          fifo_q[position].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_index_q <= '0;
      bfly_saturation_q <= 1'b0;
    end else begin
      stage_q.data <= stage.data;
      stage_q.valid <= stage.valid && !flush_i;
      stage_index_q <= index_i - FftIndexW'(Delay);
      bfly_saturation_q <= !flush_i && upper && fifo_out.valid && valid_i && (fits != '1);
    end
  end

  if (Multiply) begin : g_multiply
    logic bfly_saturation_delay_q;
    logic mul_saturation;
    logic mul_overflow;
    logic [FftIndexW-1:0] twiddle;
    twiddle_t twiddle_value;

    // stored differences take w^(step j), sums pass with w^0
    assign twiddle = upper ? '0 : FftIndexW'(TwiddleStep) * (index_i & FftIndexW'(Delay - 1));

    // looked up in the butterfly cycle, the multiplier registers its own copies
    cbm_chz_twiddle u_twiddle (
        .index_i  (twiddle),
        .twiddle_o(twiddle_value)
    );

    cbm_chz_cmul u_cmul (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .twiddle_i   (twiddle_value),
        .data_i      (stage_q.data),
        .index_i     (stage_index_q),
        .valid_i     (stage_q.valid),
        .data_o      (data_o),
        .index_o     (index_o),
        .valid_o     (valid_o),
        .saturation_o(mul_saturation),
        .overflow_o  (mul_overflow)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bfly_saturation_delay_q <= 1'b0;
      end else begin
        bfly_saturation_delay_q <= bfly_saturation_q;
      end
    end

    assign saturation_o = mul_saturation || bfly_saturation_delay_q;
    assign overflow_o   = mul_overflow;
  end else begin : g_pass
    assign data_o = stage_q.data;
    assign index_o = stage_index_q;
    assign valid_o = stage_q.valid;
    assign saturation_o = bfly_saturation_q;
    assign overflow_o = 1'b0;
  end

  `CBM_ASSERT(UpperFindsLower, upper && valid_i |-> fifo_out.valid, clk_i, rst_ni)
  `CBM_ASSERT(IndexAdvances, stage_q.valid && $past(stage_q.valid) |-> stage_index_q == $past
                             (stage_index_q) + 1'b1, clk_i, rst_ni)

endmodule
