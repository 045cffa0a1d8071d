module cbm_eq_engine
  import cbm_pkg::*;
  import cbm_eq_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic clk_i,
    input logic rst_ni,

    input eq_request_t request_i,
    input gen_t gen_i[NumChannels],

    output channel_t acc_channel_o,
    output logic acc_bank_o,
    output logic [EqRowIndexW-1:0] acc_row_o,
    input eq_sum_t acc_i,
    output logic [EqSearchIndexW-1:0] search_row_o,
    input eq_search_sum_t search_i,

    output logic tap_write_o,
    output channel_t tap_channel_o,
    output logic [EqRowIndexW-1:0] tap_row_o,
    output eq_coef_t tap_h_o,
    output eq_ref_t tap_f_o,

    output eq_result_t result_o[NumChannels],
    input logic [NumChannels-1:0] take_i,

    input logic [NumChannels-1:0] applied_on_i,
    input ram_req_t table_req_i,
    output ram_rsp_t table_rsp_o,
    output logic [NumChannels-1:0] table_change_o
);

  `include "cbm_assert.svh"

  function automatic int unsigned max_of(input int unsigned first, input int unsigned second);
    return (first > second) ? first : second;
  endfunction

  // number formats
  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned RowW = EqRowIndexW;
  localparam int unsigned PointW = $clog2(EqTablePoints);
  localparam int unsigned PointShift = EqDelayFracW - EqTableStepShift;
  localparam int unsigned DeltaW = PointShift;
  localparam int unsigned IndexCalcW = PointW + 3;
  localparam int unsigned FineFracW = EqDelayFracW + EqTableSlopeFracW;
  localparam int unsigned FineShift = FineFracW - EqTableValueFracW;
  localparam int unsigned FineW = max_of(EqTableValueW + FineShift, DeltaW + EqTableSlopeW) + 1;
  localparam int unsigned MulAW = max_of(
      max_of(EqGainW, EqAmpW), max_of(EqTableValueW, max_of(EqThreshW + 1, DeltaW))
  );
  localparam int unsigned MulW = max_of(
      max_of(FineW, EqSearchW + 1), max_of(max_of(EqAccW, EqGainW), EqAmpW)
  );
  localparam int unsigned MulStages = 3;
  localparam int unsigned ProductW = MulAW + MulW;
  localparam int unsigned GradTermW = max_of(EqTableValueW, EqTableSlopeW) + EqAccW;
  localparam int unsigned GradW = GradTermW + $clog2(EqRows);
  localparam int unsigned CorrW = DeltaW + MulW + 1;
  localparam int unsigned DelayProductW = EqGainW + MulW + 1;
  localparam int unsigned GainPowerW = 2 * max_of(EqGainW, EqAmpW);
  localparam int unsigned Pairs = EqRows / 2;
  localparam int unsigned PairW = $clog2(Pairs + 4);
  localparam int unsigned TapLead = (MulStages + 3) / 3;
  localparam int unsigned CountW = 6;
  localparam int unsigned ServiceW = $clog2(EqEngineCycles + 1) + 1;
  localparam int unsigned ServiceCycles = 1 + (3 * EqRows + 1) + (MulStages + 1) + 3 + (EqRows + 1)
      + (2 + 3 * (Pairs + TapLead)) + (MulStages + 2);
  localparam logic [EqDelayW-1:0] DelayMin = EqDelayW'(EqSearchLagFirst << (EqDelayFracW - 1));
  localparam logic [EqDelayW-1:0] DelayMax = EqDelayW'(EqSearchLagLast << (EqDelayFracW - 1));
  localparam logic signed [RowW+1:0] HalfFirst = (RowW + 2)'(EqSearchLagFirst);
  localparam logic signed [RowW+1:0] HalfLast = (RowW + 2)'(EqSearchLagLast);

  typedef logic signed [MulAW-1:0] coef_t;
  typedef logic signed [MulW-1:0] operand_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [GradW-1:0] grad_t;
  typedef logic signed [EqTableValueW-1:0] value_t;
  typedef logic signed [EqTableSlopeW-1:0] slope_t;
  typedef logic signed [DeltaW-1:0] delta_t;
  typedef logic signed [FineW-1:0] fine_t;

  typedef enum logic [3:0] {
    OpNone = 4'd0,
    OpPower = 4'd1,
    OpAmpPower = 4'd2,
    OpTauRe = 4'd3,
    OpTauIm = 4'd4,
    OpGrid = 4'd5,
    OpDelay = 4'd6,
    OpAhead = 4'd7,
    OpBehind = 4'd8,
    OpSquare = 4'd9,
    OpThreshold = 4'd10,
    OpRef = 4'd11,
    OpInterp = 4'd12,
    OpTap = 4'd13
  } op_e;

  typedef struct packed {
    op_e op;
    logic [RowW-1:0] row;
    logic used;
    logic negative;
    logic used_second;
    value_t value;
    value_t value_second;
  } tag_t;

  typedef enum logic [3:0] {
    StIdle = 4'd0,
    StGrad = 4'd1,
    StDrain = 4'd2,
    StUpdate = 4'd3,
    StScan = 4'd4,
    StEval = 4'd5,
    StRef = 4'd6,
    StTap = 4'd7,
    StFinish = 4'd8
  } state_e;

  // where a row reads the table
  typedef struct packed {
    logic [PointW-1:0] point;
    logic used;
    logic negative;
    logic [PointW-1:0] grid_point;
    logic search;
    logic [EqSearchIndexW-1:0] search_index;
  } row_info_t;

  // per delay, the point offsets on either side of zero and the half-symbol bounds, so a row
  // needs only a short subtraction in the cycle of its read
  typedef struct packed {
    logic [IndexCalcW-1:0] ahead;
    logic [IndexCalcW-1:0] behind;
    logic [RowW+1:0] zero_half;
    logic [RowW+1:0] window_half;
  } delay_points_t;

  function automatic delay_points_t delay_points(input logic [EqDelayW-1:0] delay);
    delay_points_t points;
    logic [EqDelayW+1:0] wide;
    wide = (EqDelayW + 2)'(delay);
    points.ahead = IndexCalcW'((wide + (EqDelayW + 2)'(2 ** (PointShift - 1) - 1)) >> PointShift);
    points.behind = IndexCalcW'((wide + (EqDelayW + 2)'(2 ** (PointShift - 1))) >> PointShift);
    points.zero_half = (RowW + 2)'((wide + (EqDelayW + 2)'(2 ** (EqDelayFracW - 1) - 1)) >>
                                   (EqDelayFracW - 1));
    points.window_half = (RowW + 2)'((wide + (EqDelayW + 2)'(EqWindow << EqDelayFracW)) >>
                                     (EqDelayFracW - 1));
    return points;
  endfunction

  function automatic row_info_t row_info(input logic [RowW-1:0] row, input delay_points_t points);
    row_info_t info;
    logic phase;
    logic signed [RowW+1:0] half;
    logic [RowW+1:0] half_size;
    logic signed [IndexCalcW:0] grid;
    logic signed [IndexCalcW:0] point;
    phase = 32'(row) >= EqLags;
    half = phase ? (RowW + 2)'(2 * (32'(row) - EqLags) + 1) : (RowW + 2)'(2 * 32'(row));
    half = half + (RowW + 2)'(2 * EqLagMin);
    half_size = half[RowW+1] ? (RowW + 2)'(-half) : (RowW + 2)'(half);
    grid = (IndexCalcW + 1)'(half) <<< (EqTableStepShift - 1);
    info.negative = half < $signed(points.zero_half);
    point = info.negative ? (IndexCalcW + 1)'(points.behind) - grid :
        grid - (IndexCalcW + 1)'(points.ahead);
    info.point = PointW'(point);
    info.used = (point < (IndexCalcW + 1)'(EqTablePoints)) && (half <= $signed(points.window_half));
    info.grid_point = PointW'(half_size << (EqTableStepShift - 1));
    info.search = (half >= HalfFirst) && (half <= HalfLast);
    info.search_index = info.search ? EqSearchIndexW'(half - HalfFirst) : '0;
    return info;
  endfunction

  function automatic logic [RowW-1:0] lag_row(input logic [EqSearchLagW-1:0] lag);
    logic [RowW-1:0] row;
    row = RowW'(lag >> 1) + RowW'(-EqLagMin);
    if (lag[0]) begin
      row = row + RowW'(EqLags);
    end
    return row;
  endfunction

  // request queue, one entry per channel
  eq_request_t request_q;
  eq_request_t head;
  logic queue_empty;
  logic pop;
  logic head_stale;
  logic finish;

  cbm_eq_engine_queue #(
      .NumChannels(NumChannels)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request_i),
      .gen_i(gen_i),
      .pop_i(pop),
      .head_o(head),
      .empty_o(queue_empty),
      .head_stale_o(head_stale),
      .done_i(finish),
      .done_channel_i(request_q.channel)
  );

  // sequencer state
  state_e state_d, state_q;
  logic [RowW:0] row_d, row_q;
  logic [1:0] sub_d, sub_q;
  logic [CountW-1:0] count_d, count_q;
  logic [PairW-1:0] period_d, period_q;
  logic [EqDelayW-1:0] delay_read_d, delay_read_q;
  logic signed [EqGainW-1:0] form_gain_re_d, form_gain_re_q, form_gain_im_d, form_gain_im_q;
  logic [ServiceW-1:0] service_q;
  logic stale_q;
  logic channel_stale;
  logic update_kind, form_kind, window_end;
  logic [EqDelayW-1:0] head_delay;

  assign update_kind = request_q.kind == EqRequestUpdate;
  assign form_kind = request_q.kind == EqRequestForm;
  assign channel_stale = request_q.gen != gen_i[IndexW'(request_q.channel)];
  assign head_delay = (head.estimate.delay < DelayMin) ? DelayMin :
      (head.estimate.delay > DelayMax) ? DelayMax : head.estimate.delay;

  // offsets of the table points, the same for every row on one side of zero
  delay_points_t delay_points_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delay_points_q <= '0;
    end else begin
      delay_points_q <= delay_points(delay_read_d);
    end
  end

  delta_t delta_ahead, delta_behind;

  assign delta_ahead  = -delta_t'(delay_read_q[DeltaW-1:0]);
  assign delta_behind = delta_t'(delay_read_q[DeltaW-1:0]);

  // table port and the row being read
  logic table_read;
  logic table_grid;
  logic [RowW-1:0] read_row;
  row_info_t read_info;
  value_t table_value;
  slope_t table_slope;

  assign read_info = row_info(read_row, delay_points_q);

  cbm_eq_table #(
      .NumChannels(NumChannels)
  ) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_i(table_read),
      .read_channel_i(IndexW'(request_q.channel)),
      .read_point_i(table_grid ? read_info.grid_point : read_info.point),
      .read_value_o(table_value),
      .read_slope_o(table_slope),
      .applied_on_i(applied_on_i),
      .table_req_i(table_req_i),
      .table_rsp_o(table_rsp_o),
      .table_change_o(table_change_o)
  );

  // context of the previous cycle's reads
  logic context_used_q, context_negative_q, context_search_q;
  logic last_tap;

  // latched words and sums for the later products of a row
  value_t word_value_q, grid_value_q;
  slope_t word_slope_q;
  logic word_used_q, word_negative_q;
  eq_sum_t acc_q;

  // pulse at the tap's argument
  fine_t fine;
  logic fine_used;

  // search and update units
  logic search_start, search_sample, search_scan, search_peak;
  logic update_round;
  logic signed [MulW-1:0] scan_re, scan_im, noise;
  logic noise_valid;
  logic [EqSearchLagW-1:0] peak_lag;
  logic search_done, search_start_track, search_memory_valid;
  logic [EqSearchLagW-1:0] search_memory_lag;
  logic [EqDelayW-1:0] search_delay;
  logic signed [EqGainW-1:0] search_gain_re, search_gain_im;
  operand_t ahead_re, ahead_im, behind_re, behind_im, gradient_re, gradient_im;
  logic signed [EqAmpW-1:0] update_amp;
  logic update_amp_ready;
  logic signed [EqGainW-1:0] update_gain_re, update_gain_im;
  logic update_gain_saturation;
  logic [EqDelayW-1:0] update_delay;
  logic update_delay_limit;
  logic update_low;
  logic update_ready;

  // estimate state of the request
  logic request_tracking;
  logic update_end;
  logic warm;

  assign request_tracking = (request_q.estimate.echo == EchoTracking) ||
      (request_q.estimate.echo == EchoLimit);

  // issue of one product pair per cycle
  tag_t issue_tag;
  coef_t issue_a0, issue_a1;
  operand_t issue_b0, issue_b1;
  logic signed [EqAmpW-1:0] form_amp;
  logic [PairW-1:0] tap_pair;
  logic tap_slot_k1, tap_slot_k2;

  assign form_amp = form_kind ? request_q.estimate.amp : update_amp;
  assign tap_pair = period_q - PairW'(TapLead);

  always_comb begin
    state_d = state_q;
    row_d = row_q;
    sub_d = sub_q;
    count_d = count_q;
    period_d = period_q;
    delay_read_d = delay_read_q;
    form_gain_re_d = form_gain_re_q;
    form_gain_im_d = form_gain_im_q;
    pop = 1'b0;
    table_read = 1'b0;
    table_grid = 1'b0;
    read_row = RowW'(row_q);
    acc_row_o = RowW'(row_q);
    search_row_o = read_info.search_index;
    search_start = 1'b0;
    search_sample = 1'b0;
    search_scan = 1'b0;
    search_peak = 1'b0;
    update_round = 1'b0;
    issue_tag = '0;
    issue_tag.op = OpNone;
    issue_a0 = '0;
    issue_b0 = '0;
    issue_a1 = '0;
    issue_b1 = '0;
    tap_slot_k1 = 1'b0;
    tap_slot_k2 = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (!queue_empty) begin
          pop = 1'b1;
          if (!head_stale) begin
            state_d = (head.kind == EqRequestForm) ? StRef : StGrad;
            row_d = '0;
            sub_d = '0;
            count_d = '0;
            delay_read_d = head_delay;
            search_start = 1'b1;
          end
        end
      end

      StGrad: begin
        if (update_kind) begin
          // three cycles a row: point at the delay, grid point, grid products
          unique case (sub_q)
            2'd0: begin
              if (32'(row_q) < EqRows) begin
                table_read = 1'b1;
                sub_d = 2'd1;
              end else begin
                state_d = StDrain;
                count_d = '0;
              end
              if (row_q == '0) begin
                issue_tag.op = OpPower;
                issue_a0 = coef_t'(request_q.estimate.gain_re);
                issue_b0 = operand_t'(request_q.estimate.gain_re);
                issue_a1 = coef_t'(request_q.estimate.gain_im);
                issue_b1 = operand_t'(request_q.estimate.gain_im);
              end else begin
                issue_tag.op = OpGrid;
                issue_a0 = coef_t'(grid_value_q);
                issue_b0 = operand_t'(acc_q.re);
              end
            end
            2'd1: begin
              table_read = 1'b1;
              table_grid = 1'b1;
              issue_tag.op = OpTauRe;
              issue_tag.used = context_used_q;
              issue_tag.negative = context_negative_q;
              issue_a0 = coef_t'(table_value);
              issue_b0 = operand_t'(acc_i.re);
              issue_a1 = coef_t'(table_slope);
              issue_b1 = operand_t'(acc_i.re);
              sub_d = 2'd2;
            end
            default: begin
              issue_tag.op = OpTauIm;
              issue_tag.used = word_used_q;
              issue_tag.negative = word_negative_q;
              issue_a0 = coef_t'(word_value_q);
              issue_b0 = operand_t'(acc_q.im);
              issue_a1 = coef_t'(word_slope_q);
              issue_b1 = operand_t'(acc_q.im);
              sub_d = 2'd0;
              row_d = row_q + 1'b1;
            end
          endcase
        end else begin
          // one cycle a row: grid point and the search sums
          if (32'(row_q) < EqRows) begin
            table_read = 1'b1;
            table_grid = 1'b1;
            row_d = row_q + 1'b1;
          end else begin
            state_d = StDrain;
            count_d = '0;
          end
          if (row_q != '0) begin
            issue_tag.op = OpGrid;
            issue_a0 = coef_t'(table_value);
            issue_b0 = operand_t'(acc_i.re);
            search_sample = window_end && context_search_q;
          end
        end
      end

      StDrain: begin
        if (count_q == '0 && update_kind) begin
          issue_tag.op = OpAmpPower;
          issue_a0 = coef_t'(request_q.estimate.amp);
          issue_b0 = operand_t'(request_q.estimate.amp);
        end
        count_d = count_q + 1'b1;
        if (count_q == CountW'(MulStages)) begin
          state_d = StUpdate;
          count_d = '0;
        end
      end

      StUpdate: begin
        count_d = count_q + 1'b1;
        if (count_q == '0) begin
          update_round = 1'b1;
        end
        if (update_kind) begin
          if (count_q == CountW'(1)) begin
            issue_tag.op = OpDelay;
            issue_a0 = coef_t'(request_q.estimate.gain_re);
            issue_b0 = gradient_re;
            issue_a1 = coef_t'(request_q.estimate.gain_im);
            issue_b1 = gradient_im;
          end else if (count_q == CountW'(2)) begin
            issue_tag.op = OpAhead;
            issue_a0 = coef_t'(delta_ahead);
            issue_b0 = ahead_re;
            issue_a1 = coef_t'(delta_ahead);
            issue_b1 = ahead_im;
            state_d = StRef;
            row_d = '0;
          end
        end else if (count_q == CountW'(1)) begin
          state_d = window_end ? StScan : StRef;
          row_d   = '0;
          count_d = '0;
        end
      end

      StScan: begin
        count_d = count_q + 1'b1;
        if (32'(count_q) < EqSearchLags) begin
          acc_row_o = lag_row(EqSearchLagW'(count_q) + EqSearchLagW'(EqSearchLagFirst));
          search_row_o = EqSearchIndexW'(count_q);
        end
        search_scan = (count_q >= CountW'(1)) && (32'(count_q) <= EqSearchLags);
        if (count_q >= CountW'(3)) begin
          issue_tag.op = OpSquare;
          issue_a0 = coef_t'(scan_re);
          issue_b0 = scan_re;
          issue_a1 = coef_t'(scan_im);
          issue_b1 = scan_im;
        end
        if (32'(count_q) == EqSearchLags + 2) begin
          state_d = StEval;
          count_d = '0;
        end
      end

      StEval: begin
        acc_row_o = lag_row(peak_lag);
        search_row_o = EqSearchIndexW'(peak_lag - EqSearchLagW'(EqSearchLagFirst));
        unique case (count_q)
          CountW'(0): begin
            if (noise_valid) begin
              count_d = CountW'(1);
            end
          end
          CountW'(1): begin
            search_peak = 1'b1;
            issue_tag.op = OpThreshold;
            issue_a0 = coef_t'({1'b0, request_q.threshold});
            issue_b0 = noise;
            count_d = CountW'(2);
          end
          default: begin
            if (search_done) begin
              state_d = StRef;
              row_d   = '0;
              count_d = '0;
            end
          end
        endcase
      end

      StRef: begin
        table_grid = 1'b1;
        if (32'(row_q) < EqRows) begin
          table_read = 1'b1;
          row_d = row_q + 1'b1;
        end
        if (row_q != '0) begin
          issue_tag.op = OpRef;
          issue_tag.row = RowW'(row_q - 1'b1);
          issue_a0 = coef_t'(form_amp);
          issue_b0 = operand_t'(table_value);
        end else if (update_kind) begin
          issue_tag.op = OpBehind;
          issue_a0 = coef_t'(delta_behind);
          issue_b0 = behind_re;
          issue_a1 = coef_t'(delta_behind);
          issue_b1 = behind_im;
        end
        if (32'(row_q) == EqRows) begin
          // the estimate that the taps are formed from
          state_d = StTap;
          count_d = '0;
          row_d = '0;
          period_d = '0;
          sub_d = '0;
          unique case (request_q.kind)
            EqRequestUpdate: begin
              delay_read_d   = update_delay;
              form_gain_re_d = update_end ? '0 : update_gain_re;
              form_gain_im_d = update_end ? '0 : update_gain_im;
            end
            EqRequestSearch: begin
              delay_read_d   = search_start_track ? search_delay : delay_read_q;
              form_gain_re_d = search_start_track ? search_gain_re : '0;
              form_gain_im_d = search_start_track ? search_gain_im : '0;
            end
            default: begin
              form_gain_re_d = request_tracking ? request_q.estimate.gain_re : '0;
              form_gain_im_d = request_tracking ? request_q.estimate.gain_im : '0;
            end
          endcase
        end
      end

      StTap: begin
        // two rows every three cycles, after a two-cycle lead of reads
        if (count_q < CountW'(2)) begin
          count_d = count_q + 1'b1;
          table_read = 1'b1;
          read_row = RowW'(count_q);
        end else begin
          unique case (sub_q)
            2'd0: begin
              if (32'(period_q) < Pairs) begin
                issue_tag.op = OpInterp;
                issue_tag.row = RowW'({period_q, 1'b0});
                issue_tag.used = word_used_q;
                issue_tag.used_second = context_used_q;
                issue_tag.value = word_value_q;
                issue_tag.value_second = table_value;
                issue_a0 = word_negative_q ? coef_t'(delta_behind) : coef_t'(delta_ahead);
                issue_b0 = operand_t'(word_slope_q);
                issue_a1 = context_negative_q ? coef_t'(delta_behind) : coef_t'(delta_ahead);
                issue_b1 = operand_t'(table_slope);
              end
              sub_d = 2'd1;
            end
            2'd1: begin
              if (32'(period_q) + 1 < Pairs) begin
                table_read = 1'b1;
                read_row   = RowW'({period_q + 1'b1, 1'b0});
              end
              tap_slot_k1 = 32'(period_q) >= TapLead;
              sub_d = 2'd2;
            end
            default: begin
              if (32'(period_q) + 1 < Pairs) begin
                table_read = 1'b1;
                read_row   = RowW'({period_q + 1'b1, 1'b1});
              end
              tap_slot_k2 = 32'(period_q) >= TapLead;
              sub_d = 2'd0;
              period_d = period_q + 1'b1;
              if (32'(period_q) == Pairs - 1 + TapLead) begin
                state_d = StFinish;
              end
            end
          endcase
          if (tap_slot_k1 || tap_slot_k2) begin
            issue_tag.op = OpTap;
            issue_tag.row = RowW'({tap_pair, tap_slot_k2});
            issue_tag.used = fine_used;
            issue_a0 = coef_t'(form_gain_re_q);
            issue_b0 = operand_t'(fine);
            issue_a1 = coef_t'(form_gain_im_q);
            issue_b1 = operand_t'(fine);
          end
        end
      end

      StFinish: begin
        if (last_tap) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // The sequencer and the point offsets address the pulse table's RAM, so they take the reset
  // at an edge. An asynchronous clear would change its read request between edges and let a
  // waiting table write start inside the macro's setup window.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      request_q <= '0;
      row_q <= '0;
      sub_q <= '0;
      count_q <= '0;
      period_q <= '0;
      delay_read_q <= '0;
      form_gain_re_q <= '0;
      form_gain_im_q <= '0;
      service_q <= '0;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      row_q <= row_d;
      sub_q <= sub_d;
      count_q <= count_d;
      period_q <= period_d;
      delay_read_q <= delay_read_d;
      form_gain_re_q <= form_gain_re_d;
      form_gain_im_q <= form_gain_im_d;
      if (pop) begin
        request_q <= head;
        service_q <= ServiceW'(1);
        stale_q   <= 1'b0;
      end else if (state_q != StIdle) begin
        service_q <= service_q + 1'b1;
        stale_q   <= stale_q || channel_stale;
      end
    end
  end

  // read context and latched operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_used_q <= 1'b0;
      context_negative_q <= 1'b0;
      context_search_q <= 1'b0;
      word_value_q <= '0;
      word_slope_q <= '0;
      word_used_q <= 1'b0;
      word_negative_q <= 1'b0;
      grid_value_q <= '0;
      acc_q <= '0;
    end else begin
      context_used_q <= read_info.used;
      context_negative_q <= read_info.negative;
      context_search_q <= read_info.search;
      if (state_q == StGrad && update_kind && sub_q == 2'd1) begin
        word_value_q <= table_value;
        word_slope_q <= table_slope;
        word_used_q <= context_used_q;
        word_negative_q <= context_negative_q;
        acc_q <= acc_i;
      end
      if (state_q == StGrad && update_kind && sub_q == 2'd2) begin
        grid_value_q <= table_value;
      end
      if (state_q == StTap && ((count_q == CountW'(1)) || (count_q >= CountW'(2) && sub_q == 2'd2)))
      begin
        word_value_q <= table_value;
        word_slope_q <= table_slope;
        word_used_q <= context_used_q;
        word_negative_q <= context_negative_q;
      end
    end
  end

  // multipliers
  product_t product0, product1;
  tag_t done_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic product_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  cbm_eq_engine_mul #(
      .AW    (MulAW),
      .BW    (MulW),
      .Stages(MulStages),
      .TagW  ($bits(tag_t))
  ) u_mul (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(issue_tag.op != OpNone),
      .tag_i(issue_tag),
      .a0_i(issue_a0),
      .b0_i(issue_b0),
      .a1_i(issue_a1),
      .b1_i(issue_b1),
      .valid_o(product_valid),
      .tag_o(done_tag),
      .product0_o(product0),
      .product1_o(product1)
  );

  // gradient sums
  grad_t value_sum_re, value_sum_im;
  grad_t ahead_sum_re, ahead_sum_im, behind_sum_re, behind_sum_im;
  grad_t amp_gradient;
  logic signed [CorrW-1:0] correction_re, correction_im;
  logic signed [DelayProductW-1:0] delay_product;
  logic [GainPowerW-1:0] gain_power, amp_power;
  logic power_valid, delay_valid, correction_valid;

  cbm_eq_engine_sums #(
      .ProductW(ProductW),
      .GradW(GradW),
      .CorrW(CorrW),
      .DelayProductW(DelayProductW),
      .GainPowerW(GainPowerW)
  ) u_sums (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(pop),
      .gain_power_i(done_tag.op == OpPower),
      .amp_power_i(done_tag.op == OpAmpPower),
      .point_re_i(done_tag.op == OpTauRe),
      .point_im_i(done_tag.op == OpTauIm),
      .grid_i(done_tag.op == OpGrid),
      .delay_i(done_tag.op == OpDelay),
      .correction_i(done_tag.op == OpAhead || done_tag.op == OpBehind),
      .correction_last_i(done_tag.op == OpBehind),
      .used_i(done_tag.used),
      .negative_i(done_tag.negative),
      .product0_i(product0),
      .product1_i(product1),
      .value_sum_re_o(value_sum_re),
      .value_sum_im_o(value_sum_im),
      .ahead_sum_re_o(ahead_sum_re),
      .ahead_sum_im_o(ahead_sum_im),
      .behind_sum_re_o(behind_sum_re),
      .behind_sum_im_o(behind_sum_im),
      .amp_gradient_o(amp_gradient),
      .correction_re_o(correction_re),
      .correction_im_o(correction_im),
      .delay_product_o(delay_product),
      .gain_power_o(gain_power),
      .amp_power_o(amp_power),
      .power_valid_o(power_valid),
      .delay_valid_o(delay_valid),
      .correction_valid_o(correction_valid)
  );

  // reference rows, pulse at the taps' arguments and the tap store write
  logic tap_write;

  cbm_eq_engine_form #(
      .ProductW(ProductW),
      .FineW(FineW)
  ) u_form (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ref_i(done_tag.op == OpRef),
      .interp_i(done_tag.op == OpInterp),
      .tap_i(done_tag.op == OpTap),
      .row_i(done_tag.row),
      .used_i(done_tag.used),
      .used_second_i(done_tag.used_second),
      .value_i(done_tag.value),
      .value_second_i(done_tag.value_second),
      .product0_i(product0),
      .product1_i(product1),
      .fine_pair_i(tap_pair[0]),
      .fine_second_i(tap_slot_k2),
      .fine_o(fine),
      .fine_used_o(fine_used),
      .tap_write_o(tap_write),
      .tap_row_o(tap_row_o),
      .tap_h_o(tap_h_o),
      .tap_f_o(tap_f_o),
      .last_o(last_tap)
  );

  assign tap_write_o = tap_write && !stale_q && !channel_stale;
  assign tap_channel_o = request_q.channel;
  assign acc_channel_o = request_q.channel;
  assign acc_bank_o = request_q.bank;

  // search evaluation
  cbm_eq_engine_search #(
      .MulW(MulW),
      .ProductW(ProductW)
  ) u_search (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(search_start),
      .acc_i(acc_i),
      .search_i(search_i),
      .sample_i(search_sample),
      .scan_i(search_scan),
      .peak_sample_i(search_peak),
      .square_valid_i(done_tag.op == OpSquare),
      .square_re_i(product0),
      .square_im_i(product1),
      .threshold_valid_i(done_tag.op == OpThreshold),
      .threshold_product_i(product0),
      .memory_valid_i(request_q.track.memory_valid),
      .memory_lag_i(request_q.track.memory_lag),
      .scan_re_o(scan_re),
      .scan_im_o(scan_im),
      .noise_o(noise),
      .noise_valid_o(noise_valid),
      .peak_lag_o(peak_lag),
      .done_o(search_done),
      .start_track_o(search_start_track),
      .memory_valid_o(search_memory_valid),
      .memory_lag_o(search_memory_lag),
      .delay_o(search_delay),
      .gain_re_o(search_gain_re),
      .gain_im_o(search_gain_im)
  );

  // block update
  cbm_eq_engine_update #(
      .MulW(MulW),
      .GradW(GradW),
      .CorrW(CorrW),
      .DelayProductW(DelayProductW),
      .GainPowerW(GainPowerW)
  ) u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(search_start),
      .gain_re_i(request_q.estimate.gain_re),
      .gain_im_i(request_q.estimate.gain_im),
      .delay_i(delay_read_q),
      .amp_i(request_q.estimate.amp),
      .step_gain_i(request_q.step_gain),
      .step_delay_i(request_q.step_delay),
      .step_ref_i(request_q.step_ref),
      .floor_i(request_q.floor),
      .value_sum_re_i(value_sum_re),
      .value_sum_im_i(value_sum_im),
      .slope_ahead_re_i(ahead_sum_re),
      .slope_ahead_im_i(ahead_sum_im),
      .slope_behind_re_i(behind_sum_re),
      .slope_behind_im_i(behind_sum_im),
      .amp_gradient_i(amp_gradient),
      .correction_re_i(correction_re),
      .correction_im_i(correction_im),
      .delay_product_i(delay_product),
      .gain_power_i(gain_power),
      .amp_power_i(amp_power),
      .round_i(update_round),
      .power_valid_i(power_valid),
      .delay_valid_i(delay_valid),
      .correction_valid_i(correction_valid),
      .ahead_op_re_o(ahead_re),
      .ahead_op_im_o(ahead_im),
      .behind_op_re_o(behind_re),
      .behind_op_im_o(behind_im),
      .delay_op_re_o(gradient_re),
      .delay_op_im_o(gradient_im),
      .amp_o(update_amp),
      .amp_ready_o(update_amp_ready),
      .gain_re_o(update_gain_re),
      .gain_im_o(update_gain_im),
      .gain_saturation_o(update_gain_saturation),
      .delay_o(update_delay),
      .delay_limit_o(update_delay_limit),
      .low_o(update_low),
      .ready_o(update_ready)
  );

  // results held until taken
  logic complete;

  assign finish   = (state_q == StFinish) && last_tap;
  assign complete = finish && !stale_q && !channel_stale;

  cbm_eq_engine_result #(
      .NumChannels(NumChannels)
  ) u_result (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request_q),
      .amp_i(update_amp),
      .gain_re_i(update_gain_re),
      .gain_im_i(update_gain_im),
      .gain_saturation_i(update_gain_saturation),
      .delay_i(update_delay),
      .delay_limit_i(update_delay_limit),
      .low_i(update_low),
      .start_track_i(search_start_track),
      .memory_valid_i(search_memory_valid),
      .memory_lag_i(search_memory_lag),
      .start_delay_i(search_delay),
      .start_gain_re_i(search_gain_re),
      .start_gain_im_i(search_gain_im),
      .warm_o(warm),
      .window_end_o(window_end),
      .track_end_o(update_end),
      .complete_i(complete),
      .take_i(take_i),
      .gen_i(gen_i),
      .result_o(result_o)
  );

  // assertions
  `CBM_ASSERT_NEVER(a_service_time, finish && 32'(service_q) + 1 > ServiceCycles, clk_i, rst_ni)
  `CBM_COVER(c_longest_service, finish && 32'(service_q) + 1 == ServiceCycles, clk_i, rst_ni)

  if (ServiceCycles > EqEngineCycles) begin : g_service_check
    $error("cbm_eq_engine: a request takes %0d cycles", ServiceCycles);
  end
  logic form_ready;

  assign form_ready = (!update_kind || update_ready) && (!window_end || search_done);

  `CBM_ASSERT_NEVER(a_form_not_ready, state_q == StRef && 32'(row_q) == EqRows && !form_ready,
                    clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_tap_write_idle, tap_write && !(state_q == StTap || state_q == StFinish),
                    clk_i, rst_ni)
  `CBM_ASSERT_NEVER(a_amp_not_ready,
                    state_q == StRef && row_q != '0 && !form_kind && !update_amp_ready, clk_i,
                    rst_ni)
  `CBM_ASSERT_NEVER(a_request_invalid, state_q != StIdle && !request_q.valid, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_tap_write_known, tap_write_o, clk_i, rst_ni)
  `CBM_COVER(c_update_done, finish && update_kind, clk_i, rst_ni)
  `CBM_COVER(c_window_end, finish && window_end, clk_i, rst_ni)
  `CBM_COVER(c_warm_block, finish && warm, clk_i, rst_ni)
  `CBM_COVER(c_stale_drop, finish && (stale_q || channel_stale), clk_i, rst_ni)

endmodule
