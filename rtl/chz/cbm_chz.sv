`include "cbm_assert.svh"

module cbm_chz
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        soft_rst_i,
    input  chz_cfg_t                    cfg_i,
    input  logic        [     AdcW-1:0] adc_data_i,
    input  logic                        adc_valid_i,
    input  logic                        adc_overrange_i,
    input  frame_t                      frame_i,
    input  logic        [FftIndexW-1:0] frame_phase_i,
    input  ram_req_t                    ram_req_i,
    output ram_rsp_t                    ram_rsp_o,
    output bin_pair_t                   bins_o,
    output chz_events_t                 events_o
);

  localparam int unsigned PositionW = FrameW + FftIndexW;
  localparam logic [PositionW-1:0] PositionOffset = PositionW'(ChzOffsetCycles);

  function automatic logic [FftIndexW-1:0] reverse(logic [FftIndexW-1:0] value);
    for (int position = 0; position < FftIndexW; position++) begin
      reverse[position] = value[FftIndexW-1-position];
    end
  endfunction

  logic flush;

  logic signed [HistW-1:0] sample;
  logic [FftIndexW-1:0] sample_phase;
  logic sample_parity;
  logic sample_kept;
  logic dc_saturation;
  logic dc_overflow;
  logic sample_invalid;
  logic overrange;

  logic signed [WinOutW-1:0] branch[2];
  logic [FftIndexW-1:0] branch_index;
  logic branch_valid;
  logic window_saturation;
  logic window_overflow;

  bin_sample_t bin_even;
  bin_sample_t bin_odd;
  logic [FftIndexW-1:0] bin_index;
  logic bin_valid;
  logic [ChzStages-StageFft1-1:0] fft_saturation;
  logic [ChzStages-StageFft1-1:0] fft_overflow;

  logic [PositionW-1:0] out_position_q;

  // a disabled channelizer keeps its history but drops everything in flight
  assign flush = soft_rst_i || !cfg_i.enable;

  cbm_chz_input u_input (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (soft_rst_i),
      .dc_enable_i     (cfg_i.dc_enable),
      .dc_shift_i      (cfg_i.dc_shift),
      .adc_data_i      (adc_data_i),
      .adc_valid_i     (adc_valid_i),
      .adc_overrange_i (adc_overrange_i),
      .phase_i         (frame_phase_i),
      .parity_i        (frame_i[0]),
      .sample_o        (sample),
      .phase_o         (sample_phase),
      .parity_o        (sample_parity),
      .kept_o          (sample_kept),
      .sample_invalid_o(sample_invalid),
      .overrange_o     (overrange),
      .saturation_o    (dc_saturation),
      .overflow_o      (dc_overflow)
  );

  cbm_chz_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (soft_rst_i),
      .flush_i     (flush),
      .enable_i    (cfg_i.enable),
      .sample_i    (sample),
      .phase_i     (sample_phase),
      .parity_i    (sample_parity),
      .kept_i      (sample_kept),
      .ram_req_i   (ram_req_i),
      .ram_rsp_o   (ram_rsp_o),
      .branch_o    (branch),
      .index_o     (branch_index),
      .valid_o     (branch_valid),
      .saturation_o(window_saturation),
      .overflow_o  (window_overflow)
  );

  cbm_chz_fft u_fft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (soft_rst_i),
      .flush_i     (flush),
      .branch_i    (branch),
      .index_i     (branch_index),
      .valid_i     (branch_valid),
      .bin_even_o  (bin_even),
      .bin_odd_o   (bin_odd),
      .index_o     (bin_index),
      .valid_o     (bin_valid),
      .saturation_o(fft_saturation),
      .overflow_o  (fft_overflow)
  );

  // the pipeline is fixed, so the frame number follows from the shared frame counter, one cycle ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_position_q <= '0;
    end else begin
      out_position_q <= {frame_i, frame_phase_i} - (PositionOffset - 1'b1);
    end
  end

  // bins 2j and 2j+1 leave together, j in four-bit reversed order
  always_comb begin
    bins_o.valid = bin_valid && cfg_i.enable;
    bins_o.frame = out_position_q[PositionW-1:FftIndexW];
    bins_o.bin_even = {reverse(bin_index), 1'b0};
    bins_o.sample_even = bin_even;
    bins_o.sample_odd = bin_odd;
  end

  always_comb begin
    events_o.sample_invalid = sample_invalid;
    events_o.overrange = overrange;
    events_o.saturation[StageDc] = dc_saturation;
    events_o.saturation[StageWindow] = window_saturation;
    events_o.saturation[ChzStages-1:StageFft1] = fft_saturation;
    events_o.overflow[StageDc] = dc_overflow;
    events_o.overflow[StageWindow] = window_overflow;
    events_o.overflow[ChzStages-1:StageFft1] = fft_overflow;
  end

  `CBM_ASSERT(OutputIndexOnGrid, bin_valid |-> (bin_index == out_position_q[FftIndexW-1:0]), clk_i,
              rst_ni)
  `CBM_ASSERT(FrameStartsWhole, $rose(bins_o.valid) |-> (bin_index == '0), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(BinsValidKnown, bins_o.valid, clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(BinsKnown, bins_o.valid ? bins_o : '0, clk_i, rst_ni)
  `CBM_COVER(CoverSoftResetInTraffic, soft_rst_i && bins_o.valid, clk_i, rst_ni)

endmodule
