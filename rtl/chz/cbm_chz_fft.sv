`include "cbm_assert.svh"

module cbm_chz_fft
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  flush_i,
    input  logic signed [            WinOutW-1:0] branch_i    [2],
    input  logic        [          FftIndexW-1:0] index_i,
    input  logic                                  valid_i,
    output bin_sample_t                           bin_even_o,
    output bin_sample_t                           bin_odd_o,
    output logic        [          FftIndexW-1:0] index_o,
    output logic                                  valid_o,
    output logic        [ChzStages-StageFft1-1:0] saturation_o,
    output logic        [ChzStages-StageFft1-1:0] overflow_o
);

  localparam int unsigned FftStages = ChzStages - StageFft1;
  localparam int unsigned SdfStages = FftStages - 1;
  localparam int unsigned SplitW = WinOutW + 1;

  logic signed [SplitW-1:0] sum_q;
  logic signed [SplitW-1:0] diff_q;
  logic [FftIndexW-1:0] split_index_q;
  twiddle_t split_twiddle;
  logic split_valid_q;
  fft_sample_t sum_delay_q[CmulLatency];
  fft_sample_t diff_sample;

  // split_var: each element has its own driver, the array is not a loop
  fft_sample_t lane_data[2][SdfStages+1]  /* verilator split_var */;
  logic [FftIndexW-1:0] lane_index[2][SdfStages+1]  /* verilator split_var */;
  logic lane_valid[2][SdfStages+1]  /* verilator split_var */;
  logic [SdfStages-1:0] lane_saturation[2];
  logic [SdfStages-1:0] lane_overflow[2];
  logic split_saturation;
  logic split_overflow;

  bin_sample_t round_out[2];
  logic [1:0] out_saturation[2];
  logic [1:0] out_overflow[2];
  bin_sample_t bin_q[2];
  logic [FftIndexW-1:0] index_q;
  logic valid_q;
  logic out_saturation_q;
  logic out_overflow_q;

  cbm_chz_twiddle u_split_twiddle (
      .index_i  (index_i),
      .twiddle_o(split_twiddle)
  );

  // first stage splits even bins (sum) from odd bins (difference times w^t)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      diff_q <= '0;
      split_index_q <= '0;
      split_valid_q <= 1'b0;
      sum_delay_q <= '{default: '0};
    end else begin
      sum_q <= SplitW'(branch_i[0]) + SplitW'(branch_i[1]);
      diff_q <= SplitW'(branch_i[0]) - SplitW'(branch_i[1]);
      split_index_q <= index_i;
      split_valid_q <= valid_i && !flush_i;
      sum_delay_q[0].re <= FftW'(sum_q);
      sum_delay_q[0].im <= '0;
      for (int stage = 1; stage < CmulLatency; stage++) begin
        sum_delay_q[stage] <= sum_delay_q[stage-1];
      end
    end
  end

  assign diff_sample.re = FftW'(diff_q);
  assign diff_sample.im = '0;

  cbm_chz_cmul u_split_cmul (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .twiddle_i   (split_twiddle),
      .data_i      (diff_sample),
      .index_i     (split_index_q),
      .valid_i     (split_valid_q),
      .data_o      (lane_data[1][0]),
      .index_o     (lane_index[1][0]),
      .valid_o     (lane_valid[1][0]),
      .saturation_o(split_saturation),
      .overflow_o  (split_overflow)
  );

  assign lane_data[0][0]  = sum_delay_q[CmulLatency-1];
  assign lane_index[0][0] = lane_index[1][0];
  assign lane_valid[0][0] = lane_valid[1][0];

  // two sixteen-point single-path delay feedback pipelines, one per lane
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    for (genvar stage = 0; stage < SdfStages; stage++) begin : g_stage
      cbm_chz_sdf #(
          .Delay   ((FrameCycles / 2) >> stage),
          .Multiply(stage < SdfStages - 1)
      ) u_sdf (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear_i     (clear_i),
          .flush_i     (flush_i),
          .data_i      (lane_data[lane][stage]),
          .index_i     (lane_index[lane][stage]),
          .valid_i     (lane_valid[lane][stage]),
          .data_o      (lane_data[lane][stage+1]),
          .index_o     (lane_index[lane][stage+1]),
          .valid_o     (lane_valid[lane][stage+1]),
          .saturation_o(lane_saturation[lane][stage]),
          .overflow_o  (lane_overflow[lane][stage])
      );
    end

    cbm_chz_round #(
        .InW  (FftW),
        .OutW (BinSampleW),
        .Shift(FftGuardW)
    ) u_round_re (
        .value_i     (lane_data[lane][SdfStages].re),
        .value_o     (round_out[lane].re),
        .saturation_o(out_saturation[lane][0]),
        .overflow_o  (out_overflow[lane][0])
    );

    cbm_chz_round #(
        .InW  (FftW),
        .OutW (BinSampleW),
        .Shift(FftGuardW)
    ) u_round_im (
        .value_i     (lane_data[lane][SdfStages].im),
        .value_o     (round_out[lane].im),
        .saturation_o(out_saturation[lane][1]),
        .overflow_o  (out_overflow[lane][1])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q <= '{default: '0};
      index_q <= '0;
      valid_q <= 1'b0;
      out_saturation_q <= 1'b0;
      out_overflow_q <= 1'b0;
    end else begin
      bin_q <= round_out;
      index_q <= lane_index[0][SdfStages];
      valid_q <= lane_valid[0][SdfStages] && !flush_i;
      out_saturation_q <= !flush_i && lane_valid[0][SdfStages]
          && (|{out_saturation[0], out_saturation[1]});
      out_overflow_q <= !flush_i && lane_valid[0][SdfStages] && (|{out_overflow[0], out_overflow[1]});
    end
  end

  assign bin_even_o = bin_q[0];
  assign bin_odd_o = bin_q[1];
  assign index_o = index_q;
  assign valid_o = valid_q;

  // the output rounding counts as part of the last stage
  always_comb begin
    saturation_o[0] = split_saturation;
    overflow_o[0]   = split_overflow;
    for (int stage = 0; stage < SdfStages; stage++) begin
      saturation_o[stage+1] = lane_saturation[0][stage] || lane_saturation[1][stage];
      overflow_o[stage+1]   = lane_overflow[0][stage] || lane_overflow[1][stage];
    end
    saturation_o[FftStages-1] = saturation_o[FftStages-1] || out_saturation_q;
    overflow_o[FftStages-1]   = overflow_o[FftStages-1] || out_overflow_q;
  end

  `CBM_ASSERT(LanesInStep, lane_valid[0][SdfStages] == lane_valid[1][SdfStages], clk_i, rst_ni)
  `CBM_ASSERT(LaneIndexInStep, lane_index[0][SdfStages] == lane_index[1][SdfStages], clk_i, rst_ni)

endmodule
