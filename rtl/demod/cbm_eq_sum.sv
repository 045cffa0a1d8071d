module cbm_eq_sum
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input logic slot_i,
    input eq_tag_t tag_i,
    input demod_sample_t x_i,
    input eq_window_t window_i,
    input eq_block_t block_i,

    output channel_t tap_channel_o,
    output logic tap_phase_o,
    output logic tap_im_o,
    input eq_tap_t tap_h_i[EqLags],
    input eq_ref_t tap_f_i[EqLags],

    // engine reads come only for mapped channels
    /* verilator lint_off UNUSEDSIGNAL */
    input channel_t acc_channel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic acc_bank_i,
    input logic [EqRowIndexW-1:0] acc_row_i,
    output eq_sum_t acc_o,
    input logic [EqSearchIndexW-1:0] search_row_i,
    output eq_search_sum_t search_o,

    output logic [NumChannels-1:0] acc_active_o,
    output demod_sample_t sample_o[NumChannels]
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SumFracW = (EqTapFracW > EqRefFracW) ? EqTapFracW : EqRefFracW;
  localparam int unsigned TapIntW = EqTapW - EqTapFracW;
  localparam int unsigned RefIntW = EqRefW - EqRefFracW;
  localparam int unsigned IntW0 = (DemodW > TapIntW) ? DemodW : TapIntW;
  localparam int unsigned IntW = (IntW0 > RefIntW) ? IntW0 : RefIntW;
  localparam int unsigned SumW = IntW + SumFracW + $clog2(EqLags + 1) + 1;
  localparam int unsigned ErrShift = SumFracW - EqErrFracW;
  localparam int unsigned TermW = EqErrW + 1;

  // adder tree sizes, x and the 19 taps for y, the 19 rows for the error
  localparam int unsigned YTerms0 = EqLags + 1;
  localparam int unsigned YTerms1 = (YTerms0 + 1) / 2;
  localparam int unsigned YTerms2 = (YTerms1 + 1) / 2;
  localparam int unsigned YTerms3 = (YTerms2 + 1) / 2;
  localparam int unsigned YTerms4 = (YTerms3 + 1) / 2;
  localparam int unsigned YTerms5 = (YTerms4 + 1) / 2;
  localparam int unsigned FTerms0 = EqLags;
  localparam int unsigned FTerms1 = (FTerms0 + 1) / 2;
  localparam int unsigned FTerms2 = (FTerms1 + 1) / 2;
  localparam int unsigned FTerms3 = (FTerms2 + 1) / 2;
  localparam int unsigned FTerms4 = (FTerms3 + 1) / 2;
  localparam int unsigned FTerms5 = (FTerms4 + 1) / 2;

  typedef logic [IndexW-1:0] index_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [DemodW-1:0] sample_t;
  typedef logic signed [TermW-1:0] term_t;

  localparam sum_t SampleMax = sum_t'((2 ** (DemodW - 1)) - 1);
  localparam sum_t SampleMin = -sum_t'(2 ** (DemodW - 1));
  localparam sum_t ErrMax = sum_t'((2 ** (EqErrW - 1)) - 1);
  localparam sum_t ErrMin = -sum_t'(2 ** (EqErrW - 1));

  // round to nearest with ties up, then saturate
  function automatic sample_t round_sample(input sum_t value);
    sum_t rounded;
    rounded = (value + (sum_t'(1) <<< (SumFracW - 1))) >>> SumFracW;
    if (rounded > SampleMax) return SampleMax[DemodW-1:0];
    if (rounded < SampleMin) return SampleMin[DemodW-1:0];
    return rounded[DemodW-1:0];
  endfunction

  function automatic eq_err_t round_error(input sum_t value);
    sum_t rounded;
    rounded = (value + (sum_t'(1) <<< (ErrShift - 1))) >>> ErrShift;
    if (rounded > ErrMax) return ErrMax[EqErrW-1:0];
    if (rounded < ErrMin) return ErrMin[EqErrW-1:0];
    return rounded[EqErrW-1:0];
  endfunction

  // a block holds at most 33 outputs of a phase and a window 36 blocks, which the widths
  // hold with room, so these sums never wrap; the assertions below check it
  function automatic eq_acc_t add_acc(input eq_acc_t acc, input term_t term);
    return acc + EqAccW'(term);
  endfunction

  function automatic eq_search_t add_search(input eq_search_t search, input eq_acc_t acc);
    return search + EqSearchW'(acc);
  endfunction

  // row of a search lag, (p, j) = (l mod 2, l / 2)
  function automatic int unsigned search_row(input int unsigned index);
    int unsigned lag;
    lag = index + EqSearchLagFirst;
    return (lag % 2) * EqLags + (lag / 2) - EqLagMin;
  endfunction

  // the two parts of a slot, real in its first cycle after the snapshot and imaginary in the next
  logic slot_q;
  logic slot_qq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= 1'b0;
      slot_qq <= 1'b0;
    end else begin
      slot_q  <= slot_i;
      slot_qq <= slot_q;
    end
  end

  // per-channel state
  demod_sample_t y_q[NumChannels];
  eq_error_t error_q[NumChannels];
  eq_window_t pending_window_q[NumChannels];
  logic [NumChannels-1:0] pending_phase_q;
  eq_sum_t [EqRows-1:0] acc_q[NumChannels][2];
  eq_search_sum_t [EqSearchLags-1:0] search_q[NumChannels];
  logic [NumChannels-1:0] acc_active_q;

  // stage 1, taps of the output's phase
  logic compute_valid;
  logic part_im;
  index_t tag_index;

  assign part_im = slot_qq;
  assign compute_valid = tag_i.compute && (slot_q || slot_qq);
  assign tag_index = index_t'(tag_i.channel);
  assign tap_channel_o = tag_i.channel;
  assign tap_phase_o = tag_i.phase;
  assign tap_im_o = part_im;

  logic s2_valid_q;
  logic s2_im_q;
  index_t s2_channel_q;
  eq_tap_t s2_h_q[EqLags];
  eq_ref_t s2_f_q[EqLags];
  sample_t s2_x_q;
  eq_window_t s2_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_im_q <= 1'b0;
      s2_channel_q <= '0;
      s2_x_q <= '0;
      s2_window_q <= '0;
      for (int unsigned lag = 0; lag < EqLags; lag++) begin
        s2_h_q[lag] <= '0;
        s2_f_q[lag] <= '0;
      end
    end else begin
      s2_valid_q <= compute_valid;
      s2_im_q <= part_im;
      s2_channel_q <= tag_index;
      s2_x_q <= part_im ? x_i.im : x_i.re;
      s2_window_q <= window_i;
      for (int unsigned lag = 0; lag < EqLags; lag++) begin
        s2_h_q[lag] <= tap_h_i[lag];
        s2_f_q[lag] <= part_im ? '0 : tap_f_i[lag];
      end
    end
  end

  // stage 2, signed terms, y = x - sum h d and e = y - sum f d
  sum_t y_terms[YTerms0];
  sum_t f_terms[FTerms0];

  always_comb begin
    y_terms[0] = sum_t'(s2_x_q) <<< SumFracW;
    for (int unsigned lag = 0; lag < EqLags; lag++) begin
      sum_t h;
      sum_t f;
      h = sum_t'(s2_h_q[lag]) <<< (SumFracW - EqTapFracW);
      f = sum_t'(s2_f_q[lag]) <<< (SumFracW - EqRefFracW);
      if (!s2_window_q[lag].valid) begin
        y_terms[lag+1] = '0;
        f_terms[lag]   = '0;
      end else if (s2_window_q[lag].negative) begin
        y_terms[lag+1] = h;
        f_terms[lag]   = f;
      end else begin
        y_terms[lag+1] = -h;
        f_terms[lag]   = -f;
      end
    end
  end

  logic s3_valid_q;
  logic s3_im_q;
  index_t s3_channel_q;
  sum_t s3_y_q[YTerms0];
  sum_t s3_f_q[FTerms0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_im_q <= 1'b0;
      s3_channel_q <= '0;
      for (int unsigned n = 0; n < YTerms0; n++) s3_y_q[n] <= '0;
      for (int unsigned n = 0; n < FTerms0; n++) s3_f_q[n] <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_im_q <= s2_im_q;
      s3_channel_q <= s2_channel_q;
      for (int unsigned n = 0; n < YTerms0; n++) s3_y_q[n] <= y_terms[n];
      for (int unsigned n = 0; n < FTerms0; n++) s3_f_q[n] <= f_terms[n];
    end
  end

  // stage 3, two tree levels
  sum_t y_level1[YTerms1];
  sum_t y_level2[YTerms2];
  sum_t f_level1[FTerms1];
  sum_t f_level2[FTerms2];

  for (genvar n = 0; n < YTerms1; n++) begin : g_y_level1
    if (2 * n + 1 < YTerms0) begin : g_pair
      assign y_level1[n] = s3_y_q[2*n] + s3_y_q[2*n+1];
    end else begin : g_single
      assign y_level1[n] = s3_y_q[2*n];
    end
  end

  for (genvar n = 0; n < YTerms2; n++) begin : g_y_level2
    if (2 * n + 1 < YTerms1) begin : g_pair
      assign y_level2[n] = y_level1[2*n] + y_level1[2*n+1];
    end else begin : g_single
      assign y_level2[n] = y_level1[2*n];
    end
  end

  for (genvar n = 0; n < FTerms1; n++) begin : g_f_level1
    if (2 * n + 1 < FTerms0) begin : g_pair
      assign f_level1[n] = s3_f_q[2*n] + s3_f_q[2*n+1];
    end else begin : g_single
      assign f_level1[n] = s3_f_q[2*n];
    end
  end

  for (genvar n = 0; n < FTerms2; n++) begin : g_f_level2
    if (2 * n + 1 < FTerms1) begin : g_pair
      assign f_level2[n] = f_level1[2*n] + f_level1[2*n+1];
    end else begin : g_single
      assign f_level2[n] = f_level1[2*n];
    end
  end

  logic s4_valid_q;
  logic s4_im_q;
  index_t s4_channel_q;
  sum_t s4_y_q[YTerms2];
  sum_t s4_f_q[FTerms2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_im_q <= 1'b0;
      s4_channel_q <= '0;
      for (int unsigned n = 0; n < YTerms2; n++) s4_y_q[n] <= '0;
      for (int unsigned n = 0; n < FTerms2; n++) s4_f_q[n] <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_im_q <= s3_im_q;
      s4_channel_q <= s3_channel_q;
      for (int unsigned n = 0; n < YTerms2; n++) s4_y_q[n] <= y_level2[n];
      for (int unsigned n = 0; n < FTerms2; n++) s4_f_q[n] <= f_level2[n];
    end
  end

  // stage 4, two more levels
  sum_t y_level3[YTerms3];
  sum_t y_level4[YTerms4];
  sum_t f_level3[FTerms3];
  sum_t f_level4[FTerms4];

  for (genvar n = 0; n < YTerms3; n++) begin : g_y_level3
    if (2 * n + 1 < YTerms2) begin : g_pair
      assign y_level3[n] = s4_y_q[2*n] + s4_y_q[2*n+1];
    end else begin : g_single
      assign y_level3[n] = s4_y_q[2*n];
    end
  end

  for (genvar n = 0; n < YTerms4; n++) begin : g_y_level4
    if (2 * n + 1 < YTerms3) begin : g_pair
      assign y_level4[n] = y_level3[2*n] + y_level3[2*n+1];
    end else begin : g_single
      assign y_level4[n] = y_level3[2*n];
    end
  end

  for (genvar n = 0; n < FTerms3; n++) begin : g_f_level3
    if (2 * n + 1 < FTerms2) begin : g_pair
      assign f_level3[n] = s4_f_q[2*n] + s4_f_q[2*n+1];
    end else begin : g_single
      assign f_level3[n] = s4_f_q[2*n];
    end
  end

  for (genvar n = 0; n < FTerms4; n++) begin : g_f_level4
    if (2 * n + 1 < FTerms3) begin : g_pair
      assign f_level4[n] = f_level3[2*n] + f_level3[2*n+1];
    end else begin : g_single
      assign f_level4[n] = f_level3[2*n];
    end
  end

  logic s5_valid_q;
  logic s5_im_q;
  index_t s5_channel_q;
  sum_t s5_y_q[YTerms4];
  sum_t s5_f_q[FTerms4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_im_q <= 1'b0;
      s5_channel_q <= '0;
      for (int unsigned n = 0; n < YTerms4; n++) s5_y_q[n] <= '0;
      for (int unsigned n = 0; n < FTerms4; n++) s5_f_q[n] <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_im_q <= s4_im_q;
      s5_channel_q <= s4_channel_q;
      for (int unsigned n = 0; n < YTerms4; n++) s5_y_q[n] <= y_level4[n];
      for (int unsigned n = 0; n < FTerms4; n++) s5_f_q[n] <= f_level4[n];
    end
  end

  // stage 5, last level
  sum_t y_full;
  sum_t f_full;

  if (YTerms4 > 1) begin : g_y_full
    assign y_full = s5_y_q[0] + s5_y_q[YTerms4-1];
  end else begin : g_y_single
    assign y_full = s5_y_q[0];
  end

  if (FTerms4 > 1) begin : g_f_full
    assign f_full = s5_f_q[0] + s5_f_q[FTerms4-1];
  end else begin : g_f_single
    assign f_full = s5_f_q[0];
  end

  logic   s6_valid_q;
  logic   s6_im_q;
  index_t s6_channel_q;
  sum_t   s6_y_q;
  sum_t   s6_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_im_q <= 1'b0;
      s6_channel_q <= '0;
      s6_y_q <= '0;
      s6_f_q <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      s6_im_q <= s5_im_q;
      s6_channel_q <= s5_channel_q;
      s6_y_q <= y_full;
      s6_f_q <= f_full;
    end
  end

  // stage 6, the output rounded and the exact error
  logic   s7_valid_q;
  logic   s7_im_q;
  index_t s7_channel_q;
  sum_t   s7_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
      s7_im_q <= 1'b0;
      s7_channel_q <= '0;
      s7_e_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) y_q[c] <= '0;
    end else begin
      s7_valid_q <= s6_valid_q;
      s7_im_q <= s6_im_q;
      s7_channel_q <= s6_channel_q;
      s7_e_q <= s6_y_q + s6_f_q;
      if (s6_valid_q && s6_im_q) y_q[s6_channel_q].im <= round_sample(s6_y_q);
      if (s6_valid_q && !s6_im_q) y_q[s6_channel_q].re <= round_sample(s6_y_q);
    end
  end

  // stage 7, the error rounded, and the output's decisions kept for its update token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_phase_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        error_q[c] <= '0;
        pending_window_q[c] <= '0;
      end
    end else begin
      if (s7_valid_q && s7_im_q) error_q[s7_channel_q].im <= round_error(s7_e_q);
      if (s7_valid_q && !s7_im_q) error_q[s7_channel_q].re <= round_error(s7_e_q);
      if (compute_valid && !part_im) begin
        pending_window_q[tag_index] <= window_i;
        pending_phase_q[tag_index]  <= tag_i.phase;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) sample_o[c] = y_q[c];
  end

  // update stage 1, e d for every lag of the output's phase
  logic accumulate_valid;
  eq_err_t error_part;
  eq_window_t accumulate_window;

  assign accumulate_valid = tag_i.accumulate && (slot_q || slot_qq);
  assign error_part = part_im ? error_q[tag_index].im : error_q[tag_index].re;
  assign accumulate_window = pending_window_q[tag_index];

  logic u2_valid_q;
  logic u2_im_q;
  index_t u2_channel_q;
  logic u2_phase_q;
  logic u2_bank_q;
  term_t u2_term_q[EqLags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_valid_q <= 1'b0;
      u2_im_q <= 1'b0;
      u2_channel_q <= '0;
      u2_phase_q <= 1'b0;
      u2_bank_q <= 1'b0;
      for (int unsigned lag = 0; lag < EqLags; lag++) u2_term_q[lag] <= '0;
    end else begin
      u2_valid_q <= accumulate_valid;
      u2_im_q <= part_im;
      u2_channel_q <= tag_index;
      u2_phase_q <= pending_phase_q[tag_index];
      u2_bank_q <= acc_active_q[tag_index];
      for (int unsigned lag = 0; lag < EqLags; lag++) begin
        if (!accumulate_window[lag].valid) u2_term_q[lag] <= '0;
        else if (accumulate_window[lag].negative) u2_term_q[lag] <= -term_t'(error_part);
        else u2_term_q[lag] <= term_t'(error_part);
      end
    end
  end

  // block handling, the search sums in the slot's two cycles and the handover in the second
  eq_block_t block_q;
  index_t block_index;
  logic block_valid;
  logic block_frozen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) block_q <= '0;
    else if (slot_i) block_q <= block_i;
  end

  assign block_index  = index_t'(block_q.channel);
  assign block_valid  = block_q.valid && (slot_q || slot_qq);
  assign block_frozen = !acc_active_q[block_index];

  // update stage 2 and the accumulator banks
  index_t u2_index;

  assign u2_index = u2_channel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_active_q <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        acc_q[c][0] <= '0;
        acc_q[c][1] <= '0;
      end
    end else begin
      if (u2_valid_q) begin
        for (int unsigned lag = 0; lag < EqLags; lag++) begin
          int unsigned row;
          row = 32'(u2_phase_q) * EqLags + lag;
          if (u2_im_q) begin
            acc_q[u2_index][u2_bank_q][row].im <=
                add_acc(acc_q[u2_index][u2_bank_q][row].im, u2_term_q[lag]);
          end else begin
            acc_q[u2_index][u2_bank_q][row].re <=
                add_acc(acc_q[u2_index][u2_bank_q][row].re, u2_term_q[lag]);
          end
        end
      end
      if (block_valid && part_im) begin
        if (block_q.clear) begin
          acc_q[block_index][!block_frozen] <= '0;
        end else if (block_q.handover) begin
          acc_q[block_index][block_frozen] <= '0;
          acc_active_q[block_index] <= block_frozen;
        end
      end
    end
  end

  assign acc_active_o = acc_active_q;

  // sums that would leave their width, for the assertions
  logic [EqLags-1:0] acc_wrap;
  logic [EqSearchLags-1:0] search_wrap;

  always_comb begin
    for (int unsigned lag = 0; lag < EqLags; lag++) begin
      eq_sum_t old_sum;
      eq_acc_t part;
      eq_acc_t term;
      eq_acc_t next;
      old_sum = acc_q[u2_index][u2_bank_q][32'(u2_phase_q)*EqLags+lag];
      part = u2_im_q ? old_sum.im : old_sum.re;
      term = EqAccW'(u2_term_q[lag]);
      next = part + term;
      acc_wrap[lag] = (part[EqAccW-1] == term[EqAccW-1]) && (next[EqAccW-1] != part[EqAccW-1]);
    end
    for (int unsigned s = 0; s < EqSearchLags; s++) begin
      eq_search_t part;
      eq_search_t term;
      eq_search_t next;
      part = part_im ? search_q[block_index][s].im : search_q[block_index][s].re;
      term = part_im ? EqSearchW'(acc_q[block_index][block_frozen][search_row(s)].im)
          : EqSearchW'(acc_q[block_index][block_frozen][search_row(s)].re);
      next = part + term;
      search_wrap[s] = (part[EqSearchW-1] == term[EqSearchW-1])
          && (next[EqSearchW-1] != part[EqSearchW-1]);
    end
  end

  // search sums, S += G of the bank the request used, which is still frozen at the take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) search_q[c] <= '0;
    end else if (block_valid) begin
      for (int unsigned s = 0; s < EqSearchLags; s++) begin
        if (block_q.clear || block_q.search == EqSearchClear) begin
          if (part_im) search_q[block_index][s].im <= '0;
          else search_q[block_index][s].re <= '0;
        end else if (block_q.search == EqSearchAdd) begin
          if (part_im) begin
            search_q[block_index][s].im <= add_search(
                search_q[block_index][s].im, acc_q[block_index][block_frozen][search_row(s)].im);
          end else begin
            search_q[block_index][s].re <= add_search(
                search_q[block_index][s].re, acc_q[block_index][block_frozen][search_row(s)].re);
          end
        end
      end
    end
  end

  // engine reads, registered
  index_t read_index;
  logic   read_in_range;
  logic   search_in_range;

  assign read_index = index_t'(acc_channel_i);
  assign read_in_range = 32'(acc_channel_i) < NumChannels && 32'(acc_row_i) < EqRows;
  assign search_in_range = 32'(acc_channel_i) < NumChannels && 32'(search_row_i) < EqSearchLags;

  eq_sum_t acc_read;
  eq_search_sum_t search_read;

  always_comb begin
    acc_read = '0;
    search_read = '0;
    for (int unsigned r = 0; r < EqRows; r++) begin
      if (read_in_range && 32'(acc_row_i) == r) acc_read = acc_q[read_index][acc_bank_i][r];
    end
    for (int unsigned s = 0; s < EqSearchLags; s++) begin
      if (search_in_range && 32'(search_row_i) == s) search_read = search_q[read_index][s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_o <= '0;
      search_o <= '0;
    end else begin
      acc_o <= acc_read;
      search_o <= search_read;
    end
  end

  // assertions
  `CBM_ASSERT_NEVER(a_slot_parts, slot_q && slot_qq, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_compute_and_accumulate, tag_i.compute && tag_i.accumulate, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_block_during_update,
                    block_valid && u2_valid_q && block_index == u2_channel_q, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_handover_and_clear, block_q.valid && block_q.handover && block_q.clear,
                    clk_i, rst_ni)
  `CBM_ASSERT(a_block_range, !block_q.valid || 32'(block_q.channel) < NumChannels, clk_i, rst_ni)
  `CBM_ASSERT(a_tag_range, !(tag_i.compute || tag_i.accumulate) || 32'(tag_i.channel) < NumChannels,
              clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_acc_known, acc_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_search_known, search_o, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_active_known, acc_active_o, clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_acc_wrap, u2_valid_q && (|acc_wrap), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_search_wrap, block_valid && block_q.search == EqSearchAdd && (|search_wrap),
                    clk_i, rst_ni)
  `CBM_COVER(c_block_handover, block_valid && part_im && block_q.handover, clk_i, rst_ni)
  `CBM_COVER(c_search_add, block_valid && block_q.search == EqSearchAdd, clk_i, rst_ni)
  `CBM_COVER(c_search_clear, block_valid && block_q.search == EqSearchClear, clk_i, rst_ni)
  `CBM_COVER(c_accumulate, u2_valid_q, clk_i, rst_ni)
  `CBM_COVER(c_output_saturated, s6_valid_q && (s6_y_q >>> SumFracW) > SampleMax, clk_i, rst_ni)

  if (YTerms5 != 1 || FTerms5 != 1) begin : g_tree_check
    $error("cbm_eq_sum needs a deeper adder tree for this lag count");
  end
  if (ErrShift < 1 || SumFracW < 1) begin : g_fraction_check
    $error("cbm_eq_sum needs more fraction bits in the sums than in the error");
  end

endmodule
