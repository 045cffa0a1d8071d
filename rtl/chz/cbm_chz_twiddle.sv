module cbm_chz_twiddle
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
  import cbm_chz_twiddle_pkg::*;
(
    input  logic     [FftIndexW-1:0] index_i,
    output twiddle_t                 twiddle_o
);

  localparam int unsigned TableShift = TableFracW - TwFracW;
  localparam int unsigned Twiddles = NumBins / 2;

  function automatic logic signed [TwW-1:0] round_entry(logic signed [TableW-1:0] entry);
    logic signed [TableW:0] wide;
    wide = (TableW + 1)'(entry) + (TableW + 1)'(1 << (TableShift - 1));
    return TwW'(wide >>> TableShift);
  endfunction

  // exp(+i 2 pi t / 32) rounded half up to the twiddle width
  always_comb begin
    twiddle_o = '0;
    for (int position = 0; position < Twiddles; position++) begin
      if (index_i == FftIndexW'(position)) begin
        twiddle_o.re = round_entry(TwiddleCos[position]);
        twiddle_o.im = round_entry(TwiddleSin[position]);
      end
    end
  end

endmodule
