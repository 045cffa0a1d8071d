module cbm_chz_round #(
    parameter int unsigned InW   = 32,
    parameter int unsigned OutW  = 16,
    parameter int unsigned Shift = 0
) (
    input  logic signed [ InW-1:0] value_i,
    output logic signed [OutW-1:0] value_o,
    output logic                   saturation_o,
    output logic                   overflow_o
);

  localparam int unsigned FloorW = InW - Shift;
  localparam int unsigned RoundW = FloorW + 1;

  logic signed [FloorW-1:0] floor_value;
  logic signed [RoundW-1:0] rounded;
  logic half;
  logic floor_fits;
  logic round_fits;

  assign floor_value = value_i[InW-1:Shift];

  // round half up
  if (Shift > 0) begin : g_half
    assign half = value_i[Shift-1];
  end else begin : g_no_half
    assign half = 1'b0;
  end

  assign rounded = RoundW'(floor_value) + RoundW'(half);

  if (FloorW > OutW) begin : g_narrow
    assign floor_fits = (floor_value[FloorW-1:OutW-1] == '0) || (floor_value[FloorW-1:OutW-1] == '1);
  end else begin : g_wide
    assign floor_fits = 1'b1;
  end
  assign round_fits = (rounded[RoundW-1:OutW-1] == '0) || (rounded[RoundW-1:OutW-1] == '1);

  always_comb begin
    saturation_o = !floor_fits;
    overflow_o   = floor_fits && !round_fits;
    if (!floor_fits) begin
      value_o = floor_value[FloorW-1] ? {1'b1, {(OutW - 1) {1'b0}}} : {1'b0, {(OutW - 1) {1'b1}}};
    end else if (!round_fits) begin
      value_o = {1'b0, {(OutW - 1) {1'b1}}};
    end else begin
      value_o = rounded[OutW-1:0];
    end
  end

endmodule
