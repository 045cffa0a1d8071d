`include "cbm_assert.svh"

module cbm_tx_interp
  import cbm_pkg::*;
  import cbm_tx_pkg::*;
  import cbm_tx_interp_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  tx_base_t   base_i,
    output tx_interp_t interp_o
);

  localparam int unsigned ProductW = TxBaseW + InterpCoefW;
  localparam int unsigned Groups = 3;
  localparam int unsigned GroupTaps = InterpTaps / Groups;
  localparam int unsigned GroupW = ProductW + 2;
  localparam int unsigned SumW = GroupW + 2;
  localparam int unsigned Shift = InterpCoefFracW + TxBaseFracW - TxInterpFracW;
  localparam int unsigned ScaledW = SumW - Shift;
  localparam int unsigned ActiveDelay = 5;

  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (Shift - 1);
  localparam logic signed [TxInterpW-1:0] SampleMax = {1'b0, {(TxInterpW - 1) {1'b1}}};
  localparam logic signed [TxInterpW-1:0] SampleMin = {1'b1, {(TxInterpW - 1) {1'b0}}};

  // taps, newest first, and the output phase
  logic signed [TxBaseW-1:0] line_q[InterpTaps];
  logic [InterpTaps-1:0] line_active_q;
  logic [3:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < InterpTaps; tap++) begin
        line_q[tap] <= '0;
      end
      line_active_q <= '0;
      phase_q <= '0;
    end else if (clear_i) begin
      for (int tap = 0; tap < InterpTaps; tap++) begin
        line_q[tap] <= '0;
      end
      line_active_q <= '0;
      phase_q <= phase_q + 1'b1;
    end else if (base_i.valid) begin
      line_q[0] <= base_i.sample;
      for (int tap = 1; tap < InterpTaps; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
      line_active_q <= {line_active_q[InterpTaps-2:0], base_i.active};
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // coefficients of this phase
  interp_coef_t coef_q[InterpTaps];
  logic signed [TxBaseW-1:0] operand_q[InterpTaps];
  logic [ActiveDelay-1:0] active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < InterpTaps; tap++) begin
        coef_q[tap] <= '0;
        operand_q[tap] <= '0;
      end
      active_q <= '0;
    end else begin
      for (int tap = 0; tap < InterpTaps; tap++) begin
        coef_q[tap] <= interp_coef(phase_q, tap);
        operand_q[tap] <= line_q[tap];
      end
      active_q <= clear_i ? '0 : {active_q[ActiveDelay-2:0], |line_active_q};
    end
  end

  // products
  logic [ProductW-1:0] product[InterpTaps];
  logic [InterpTaps-1:0] product_valid;

  for (genvar tap = 0; tap < InterpTaps; tap++) begin : g_tap
    cbm_mul_pipe #(
        .AW(TxBaseW),
        .BW(InterpCoefW),
        .Stages(2),
        .Signed(1'b1)
    ) u_product (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (1'b1),
        .a_i      (operand_q[tap]),
        .b_i      (coef_q[tap]),
        .valid_o  (product_valid[tap]),
        .product_o(product[tap])
    );
  end

  // sum in two levels
  logic signed [GroupW-1:0] group_q[Groups];
  logic signed [SumW-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int group = 0; group < Groups; group++) begin
        group_q[group] <= '0;
      end
      sum_q <= '0;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        group_q[group] <= GroupW'(signed'(product[GroupTaps*group])) +
            GroupW'(signed'(product[GroupTaps*group+1])) +
            GroupW'(signed'(product[GroupTaps*group+2]));
      end
      sum_q <= SumW'(group_q[0]) + SumW'(group_q[1]) + SumW'(group_q[2]);
    end
  end

  // round and saturate
  logic signed [ScaledW-1:0] sum_scaled;
  tx_interp_t interp_q;

  assign sum_scaled = ScaledW'((sum_q + Half) >>> Shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_q <= '0;
    end else begin
      interp_q.active <= active_q[ActiveDelay-1] && !clear_i;
      if (!active_q[ActiveDelay-1] || clear_i) begin
        interp_q.sample <= '0;
      end else if (sum_scaled > ScaledW'(SampleMax)) begin
        interp_q.sample <= SampleMax;
      end else if (sum_scaled < ScaledW'(SampleMin)) begin
        interp_q.sample <= SampleMin;
      end else begin
        interp_q.sample <= TxInterpW'(sum_scaled);
      end
    end
  end

  assign interp_o = interp_q;

  `CBM_ASSERT(a_valid_spacing, base_i.valid |-> ##InterpPhases base_i.valid, clk_i, rst_ni)
  `CBM_ASSERT(a_products_valid, &product_valid || !($past(rst_ni, 1) && $past(rst_ni, 2)), clk_i,
              rst_ni)
  `CBM_ASSERT(a_inactive_zero, !interp_o.active |-> interp_o.sample == '0, clk_i, rst_ni)

  if (InterpTaps != Groups * GroupTaps) begin : g_taps_check
    $error("the sum tree takes the taps in groups of three");
  end

endmodule
