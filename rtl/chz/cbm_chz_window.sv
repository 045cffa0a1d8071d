`include "cbm_assert.svh"

module cbm_chz_window
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        flush_i,
    input  logic                        enable_i,
    input  logic signed [    HistW-1:0] sample_i,
    input  logic        [FftIndexW-1:0] phase_i,
    input  logic                        parity_i,
    input  logic                        kept_i,
    input  ram_req_t                    ram_req_i,
    output ram_rsp_t                    ram_rsp_o,
    output logic signed [  WinOutW-1:0] branch_o    [2],
    output logic        [FftIndexW-1:0] index_o,
    output logic                        valid_o,
    output logic                        saturation_o,
    output logic                        overflow_o
);

  // products, two adder levels, output register
  localparam int unsigned WinLatency = WinMulStages + 3;
  localparam int unsigned ProdW = WinProductW - WinProdDrop;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = WinTapsPerBranch / GroupSize;
  localparam int unsigned PartW = ProdW + $clog2(GroupSize);
  localparam int unsigned SumW = PartW + $clog2(Groups) + 1;
  // floored products lose half an lsb each on average, which is added back once per branch
  localparam logic signed [SumW-1:0] FloorBias = (WinProdDrop > 0) ? SumW'(WinTapsPerBranch / 2) : '0;

  logic signed [HistW-1:0] taps[WinPorts];
  logic [FftIndexW-1:0] read_index;
  logic read_parity;
  logic read_kept;
  logic signed [WinCoefW-1:0] coef[WinPorts];
  logic coef_valid;

  logic clear_q;
  logic block_ok_q;
  logic read_valid;

  logic [WinProductW-1:0] product[WinPorts];
  logic [WinPorts-1:0] product_valid;
  logic signed [ProdW-1:0] kept_product[WinPorts];
  logic signed [PartW-1:0] part_q[2][Groups];
  logic signed [SumW-1:0] sum_q[2];
  logic signed [WinOutW-1:0] rounded[2];
  logic [1:0] round_saturation;
  logic [1:0] round_overflow;
  logic signed [WinOutW-1:0] branch_q[2];

  logic [FftIndexW-1:0] index_q[WinLatency];
  logic parity_q[WinLatency-1];
  logic [WinLatency-1:0] valid_q;
  logic saturation_q;
  logic overflow_q;

  cbm_chz_hist u_hist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .sample_i(sample_i),
      .phase_i (phase_i),
      .parity_i(parity_i),
      .kept_i(kept_i),
      .taps_o  (taps),
      .index_o (read_index),
      .parity_o(read_parity),
      .kept_o(read_kept)
  );

  cbm_chz_coef u_coef (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .read_index_i(phase_i),
      .ram_req_i   (ram_req_i),
      .ram_rsp_o   (ram_rsp_o),
      .coef_o      (coef),
      .coef_valid_o(coef_valid)
  );

  // a frame is good only if all of its sixteen reads came from the running store after any clear
  assign read_valid = coef_valid && read_kept && !clear_q && !flush_i && ((read_index == '0) || block_ok_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      block_ok_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
      block_ok_q <= read_valid;
    end
  end

  // products, floored to the kept width
  for (genvar port = 0; port < WinPorts; port++) begin : g_product
    cbm_mul_pipe #(
        .AW    (HistW),
        .BW    (WinCoefW),
        .Stages(WinMulStages),
        .Signed(1'b1)
    ) u_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (read_valid),
        .a_i      (taps[port]),
        .b_i      (coef[port]),
        .valid_o  (product_valid[port]),
        .product_o(product[port])
    );

    assign kept_product[port] = product[port][WinProductW-1:WinProdDrop];
  end

  // branch t on even ports, branch t+16 on odd ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < 2; lane++) begin
        part_q[lane] <= '{default: '0};
      end
      sum_q <= '{default: '0};
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int group = 0; group < Groups; group++) begin
          part_q[lane][group] <= PartW'(kept_product[2*GroupSize*group+lane])
              + PartW'(kept_product[2*GroupSize*group+2+lane])
              + PartW'(kept_product[2*GroupSize*group+4+lane])
              + PartW'(kept_product[2*GroupSize*group+6+lane]);
        end
        sum_q[lane] <= SumW'(part_q[lane][0]) + SumW'(part_q[lane][1]) + SumW'(part_q[lane][2])
            + SumW'(part_q[lane][3]) + FloorBias;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_round
    cbm_chz_round #(
        .InW  (SumW),
        .OutW (WinOutW),
        .Shift(WinOutShift - WinProdDrop)
    ) u_round (
        .value_i     (sum_q[lane]),
        .value_o     (rounded[lane]),
        .saturation_o(round_saturation[lane]),
        .overflow_o  (round_overflow[lane])
    );
  end

  // odd frames swap the halves, which is the circular shift by 16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_q <= '{default: '0};
      index_q <= '{default: '0};
      parity_q <= '{default: 1'b0};
      valid_q <= '0;
      saturation_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      branch_q[0] <= parity_q[WinLatency-2] ? rounded[1] : rounded[0];
      branch_q[1] <= parity_q[WinLatency-2] ? rounded[0] : rounded[1];
      index_q[0]  <= read_index;
      parity_q[0] <= read_parity;
      for (int stage = 1; stage < WinLatency - 1; stage++) begin
        parity_q[stage] <= parity_q[stage-1];
      end
      for (int stage = 1; stage < WinLatency; stage++) begin
        index_q[stage] <= index_q[stage-1];
      end
      valid_q <= flush_i ? '0 : {valid_q[WinLatency-2:0], read_valid};
      saturation_q <= !flush_i && valid_q[WinLatency-2] && (|round_saturation);
      overflow_q <= !flush_i && valid_q[WinLatency-2] && (|round_overflow);
    end
  end

  assign branch_o = branch_q;
  assign index_o = index_q[WinLatency-1];
  assign valid_o = valid_q[WinLatency-1];
  assign saturation_o = saturation_q;
  assign overflow_o = overflow_q;

  `CBM_ASSERT(BlockStartsAtZero, $rose(valid_o) |-> (index_o == '0), clk_i, rst_ni)
  `CBM_ASSERT(ProductsInStep, valid_q[WinMulStages-1] |-> (&product_valid), clk_i, rst_ni)
  `CBM_ASSERT_NEVER(ValidWhileFlushed, $past(flush_i) && valid_q[0], clk_i, rst_ni)
  `CBM_COVER(CoverSaturation, saturation_q, clk_i, rst_ni)

endmodule
