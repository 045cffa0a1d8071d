module cbm_eq_taps
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumChannels-1:0] take_i,
    input logic [NumChannels-1:0] clear_i,

    input logic write_i,
    input channel_t write_channel_i,
    input logic [EqRowIndexW-1:0] write_row_i,
    input eq_coef_t write_h_i,
    input eq_ref_t write_f_i,

    // reads come only for mapped channels
    /* verilator lint_off UNUSEDSIGNAL */
    input channel_t read_channel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic read_phase_i,
    input logic read_im_i,
    output eq_tap_t read_h_o[EqLags],
    output eq_ref_t read_f_o[EqLags],

    output logic [NumChannels-1:0] active_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  typedef logic [IndexW-1:0] index_t;

  // two banks per channel, the engine writing the inactive one
  eq_coef_t [EqRows-1:0] h_q[NumChannels][2];
  eq_ref_t [EqRows-1:0] f_q[NumChannels][2];
  logic [NumChannels-1:0] active_q;
  logic [NumChannels-1:0] zero_q;

  index_t write_index;
  logic write_bank;

  assign write_index = index_t'(write_channel_i);
  assign write_bank  = !active_q[write_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          h_q[c][b] <= '0;
          f_q[c][b] <= '0;
        end
      end
    end else if (write_i) begin
      h_q[write_index][write_bank][write_row_i] <= write_h_i;
      f_q[write_index][write_bank][write_row_i] <= write_f_i;
    end
  end

  // a take flips the bank, and a clear reads the active bank as zero until the next take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      zero_q   <= '1;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (clear_i[c]) begin
          zero_q[c] <= 1'b1;
        end else if (take_i[c]) begin
          active_q[c] <= !active_q[c];
          zero_q[c]   <= 1'b0;
        end
      end
    end
  end

  assign active_o = active_q;

  // taps of one phase from the active bank
  index_t read_index;
  eq_coef_t [EqRows-1:0] read_h;
  eq_ref_t [EqRows-1:0] read_f;
  logic read_zero;

  assign read_index = index_t'(read_channel_i);
  assign read_h = h_q[read_index][active_q[read_index]];
  assign read_f = f_q[read_index][active_q[read_index]];
  assign read_zero = zero_q[read_index];

  always_comb begin
    for (int unsigned lag = 0; lag < EqLags; lag++) begin
      eq_coef_t coef;
      coef = read_h[32'(read_phase_i)*EqLags+lag];
      read_h_o[lag] = read_zero ? '0 : (read_im_i ? coef.im : coef.re);
      read_f_o[lag] = read_zero ? '0 : read_f[32'(read_phase_i)*EqLags+lag];
    end
  end

  // assertions
  logic write_take;

  assign write_take = write_i && take_i[write_index];

  `CBM_ASSERT(a_write_range,
              !write_i || (32'(write_channel_i) < NumChannels && 32'(write_row_i) < EqRows), clk_i,
              rst_ni)
  `CBM_ASSERT_NEVER(a_write_at_take, write_take, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_take_and_clear, |(take_i & clear_i), clk_i, rst_ni)
  `CBM_ASSERT(a_take_one_hot, $onehot0(take_i), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_active_known, active_o, clk_i, rst_ni)
  `CBM_COVER(c_take, |take_i, clk_i, rst_ni)
  `CBM_COVER(c_write_while_zero, write_i && zero_q[write_index], clk_i, rst_ni)
  `CBM_COVER(c_clear_then_take, |(take_i & zero_q), clk_i, rst_ni)

endmodule
