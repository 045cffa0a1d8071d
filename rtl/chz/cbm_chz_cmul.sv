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
  localparam int unsigned RowW = SumW + 1;
  localparam int unsigned FloorW = SumW - TwFracW;
  localparam int unsigned RoundW = FloorW + 1;
  localparam logic [AddW-1:0] RoundHalf = AddW'(1) << (TwFracW - 1);

  typedef struct packed {
    logic signed [FftW-1:0] value;
    logic saturation;
    logic overflow;
  } rounded_t;

  // product in carry-save form, one shifted row per twiddle bit
  function automatic logic [2*AddW-1:0] multiply_rows(logic signed [FftW-1:0] data,
                                                      logic [TwW-1:0] twiddle);
    logic [  AddW-1:0] multiplicand;
    logic [  AddW-1:0] row;
    logic [2*AddW-1:0] rows;
    multiplicand = AddW'(data);

    // the sign bit weighs -2^(TwW-1), so its row enters inverted and the +1 starts the carry row
    rows = {AddW'(1) << (TwW - 1), twiddle[0] ? multiplicand : '0};
    for (int bit_index = 1; bit_index < TwW; bit_index++) begin
      row = twiddle[bit_index] ? multiplicand : '0;
      if (bit_index == TwW - 1) begin
        row = ~row;
      end
      rows = carry_save(rows[AddW-1:0], rows[2*AddW-1:AddW], row << bit_index);
    end
    return rows;
  endfunction

  // saturation as in the rounding stage, from the floor and from the sum that holds the half
  function automatic rounded_t round_product(logic signed [FloorW-1:0] floor_value,
                                             logic signed [RoundW-1:0] rounded);
    logic floor_fits;
    logic round_fits;
    floor_fits = (floor_value[FloorW-1:FftW-1] == '0) || (floor_value[FloorW-1:FftW-1] == '1);
    round_fits = (rounded[RoundW-1:FftW-1] == '0) || (rounded[RoundW-1:FftW-1] == '1);
    round_product.saturation = !floor_fits;
    round_product.overflow = floor_fits && !round_fits;
    if (!floor_fits) begin
      round_product.value = floor_value[FloorW-1] ? {1'b1, {(FftW - 1) {1'b0}}}
                                                  : {1'b0, {(FftW - 1) {1'b1}}};
    end else if (!round_fits) begin
      round_product.value = {1'b0, {(FftW - 1) {1'b1}}};
    end else begin
      round_product.value = rounded[FftW-1:0];
    end
  endfunction

  // each product stays in carry-save form until the next stage adds the four together
  logic [RowW-1:0] sum_row_q[4];
  logic [RowW-1:0] carry_row_q[4];
  logic [2*AddW-1:0] product_rows[4];
  logic [AddW-1:0] sum_row[4];
  logic [AddW-1:0] carry_row[4];
  logic [2*AddW-1:0] first_re;
  logic [2*AddW-1:0] second_re;
  logic [2*AddW-1:0] third_re;
  logic [2*AddW-1:0] first_im;
  logic [2*AddW-1:0] second_im;
  logic [2*AddW-1:0] third_im;
  logic signed [FloorW-1:0] floor_re;
  logic signed [FloorW-1:0] floor_im;
  logic signed [RoundW-1:0] rounded_re;
  logic signed [RoundW-1:0] rounded_im;
  rounded_t round_re;
  rounded_t round_im;
  logic [FftIndexW-1:0] index_q[2];
  logic [1:0] valid_q;
  fft_sample_t data_q;
  logic saturation_q;
  logic overflow_q;

  assign product_rows[0] = multiply_rows(data_i.re, twiddle_i.re);
  assign product_rows[1] = multiply_rows(data_i.im, twiddle_i.im);
  assign product_rows[2] = multiply_rows(data_i.re, twiddle_i.im);
  assign product_rows[3] = multiply_rows(data_i.im, twiddle_i.re);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_row_q   <= '{default: '0};
      carry_row_q <= '{default: '0};
    end else begin
      for (int term = 0; term < 4; term++) begin
        sum_row_q[term]   <= product_rows[term][RowW-1:0];
        carry_row_q[term] <= product_rows[term][AddW+:RowW];
      end
    end
  end

  // rows are exact modulo 2^RowW, which holds every sum and its rounding
  for (genvar term = 0; term < 4; term++) begin : g_row
    assign sum_row[term]   = AddW'(sum_row_q[term]);
    assign carry_row[term] = AddW'(carry_row_q[term]);
  end

  // the subtrahend's rows are inverted, and their two +1 enter as the spare carry bit and the carry in
  assign first_re = carry_save(sum_row[0], carry_row[0], ~sum_row[1]);
  assign second_re = carry_save(first_re[AddW-1:0], first_re[2*AddW-1:AddW], ~carry_row[1]);
  assign third_re = carry_save(second_re[AddW-1:0], second_re[2*AddW-1:AddW] | AddW'(1), RoundHalf);
  assign floor_re = FloorW'(add_prefix(
      second_re[AddW-1:0], second_re[2*AddW-1:AddW] | AddW'(1), 1'b1
  ) >> TwFracW);
  assign rounded_re = RoundW'(add_prefix(
      third_re[AddW-1:0], third_re[2*AddW-1:AddW], 1'b1
  ) >> TwFracW);
  assign round_re = round_product(floor_re, rounded_re);

  assign first_im = carry_save(sum_row[2], carry_row[2], sum_row[3]);
  assign second_im = carry_save(first_im[AddW-1:0], first_im[2*AddW-1:AddW], carry_row[3]);
  assign third_im = carry_save(second_im[AddW-1:0], second_im[2*AddW-1:AddW], RoundHalf);
  assign floor_im = FloorW'(add_prefix(
      second_im[AddW-1:0], second_im[2*AddW-1:AddW], 1'b0
  ) >> TwFracW);
  assign rounded_im = RoundW'(add_prefix(
      third_im[AddW-1:0], third_im[2*AddW-1:AddW], 1'b0
  ) >> TwFracW);
  assign round_im = round_product(floor_im, rounded_im);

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
      data_q.re <= round_re.value;
      data_q.im <= round_im.value;
      saturation_q <= !flush_i && valid_q[0] && (round_re.saturation || round_im.saturation);
      overflow_q <= !flush_i && valid_q[0] && (round_re.overflow || round_im.overflow);
    end
  end

  assign data_o = data_q;
  assign index_o = index_q[1];
  assign valid_o = valid_q[1];
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  `CBM_ASSERT_KNOWN(ProductKnown, valid_o ? data_q : '0, clk_i, rst_ni)

endmodule
