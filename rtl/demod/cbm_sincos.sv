module cbm_sincos
  import cbm_sincos_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SinPhaseW-1:0] phase_i,

    output logic signed [SinW-1:0] sin_o,
    output logic signed [SinW-1:0] cos_o
);

  `include "cbm_assert.svh"

  localparam int unsigned IndexLsb = SinFracW;
  localparam int unsigned ProductW = SinDeltaW + SinFracW + 1;
  localparam logic [ProductW-1:0] RoundHalf = ProductW'(1) << SinFracW;

  // table lookups, direct and mirrored
  logic [1:0] quadrant;
  logic [SinIndexW-1:0] index;
  logic [SinFracW-1:0] frac;

  assign quadrant = phase_i[SinPhaseW-1-:2];
  assign index = phase_i[IndexLsb+:SinIndexW];
  assign frac = phase_i[SinFracW-1:0];

  logic [1:0] quadrant_q1;
  logic [SinFracW-1:0] frac_sin_q1;
  logic [SinFracW-1:0] frac_cos_q1;
  logic [SinValueW-1:0] value_sin_q1;
  logic [SinValueW-1:0] value_cos_q1;
  logic [SinDeltaW-1:0] delta_sin_q1;
  logic [SinDeltaW-1:0] delta_cos_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q1 <= '0;
      frac_sin_q1 <= '0;
      frac_cos_q1 <= '0;
      {value_sin_q1, delta_sin_q1} <= '0;
      {value_cos_q1, delta_cos_q1} <= '0;
    end else begin
      quadrant_q1 <= quadrant;
      frac_sin_q1 <= frac;
      frac_cos_q1 <= ~frac;
      {value_sin_q1, delta_sin_q1} <= sin_entry(index);
      {value_cos_q1, delta_cos_q1} <= sin_entry(~index);
    end
  end

  // slope times fraction; the fraction is taken half an LSB up, so the
  // mirrored word lands exactly on the quarter-wave complement
  logic [1:0] quadrant_q2;
  logic [SinValueW-1:0] value_sin_q2;
  logic [SinValueW-1:0] value_cos_q2;
  logic [SinDeltaW-1:0] step_sin_q2;
  logic [SinDeltaW-1:0] step_cos_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q2  <= '0;
      value_sin_q2 <= '0;
      value_cos_q2 <= '0;
      step_sin_q2  <= '0;
      step_cos_q2  <= '0;
    end else begin
      quadrant_q2 <= quadrant_q1;
      value_sin_q2 <= value_sin_q1;
      value_cos_q2 <= value_cos_q1;
      step_sin_q2 <= SinDeltaW'((ProductW'(delta_sin_q1) * ProductW'({frac_sin_q1, 1'b1}) +
                                 RoundHalf) >> (SinFracW + 1));
      step_cos_q2 <= SinDeltaW'((ProductW'(delta_cos_q1) * ProductW'({frac_cos_q1, 1'b1}) +
                                 RoundHalf) >> (SinFracW + 1));
    end
  end

  // interpolated magnitudes
  logic [1:0] quadrant_q3;
  logic [SinValueW-1:0] mag_sin_q3;
  logic [SinValueW-1:0] mag_cos_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q3 <= '0;
      mag_sin_q3  <= '0;
      mag_cos_q3  <= '0;
    end else begin
      quadrant_q3 <= quadrant_q2;
      mag_sin_q3  <= value_sin_q2 + SinValueW'(step_sin_q2);
      mag_cos_q3  <= value_cos_q2 + SinValueW'(step_cos_q2);
    end
  end

  // quadrant folding
  logic signed [SinW-1:0] mag_sin;
  logic signed [SinW-1:0] mag_cos;
  logic signed [SinW-1:0] sin_d;
  logic signed [SinW-1:0] cos_d;
  logic signed [SinW-1:0] sin_q;
  logic signed [SinW-1:0] cos_q;

  assign mag_sin = signed'({1'b0, mag_sin_q3});
  assign mag_cos = signed'({1'b0, mag_cos_q3});

  always_comb begin
    unique case (quadrant_q3)
      2'd0: begin
        sin_d = mag_sin;
        cos_d = mag_cos;
      end
      2'd1: begin
        sin_d = mag_cos;
        cos_d = -mag_sin;
      end
      2'd2: begin
        sin_d = -mag_sin;
        cos_d = -mag_cos;
      end
      default: begin
        sin_d = -mag_cos;
        cos_d = mag_sin;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sin_q <= '0;
      cos_q <= '0;
    end else begin
      sin_q <= sin_d;
      cos_q <= cos_d;
    end
  end

  assign sin_o = sin_q;
  assign cos_o = cos_q;

  localparam logic signed [SinW-1:0] MaxMag = SinW'(SinAmplitude);

  `CBM_ASSERT(a_sin_range, (sin_o <= MaxMag) && (sin_o >= -MaxMag), clk_i, rst_ni)
  `CBM_ASSERT(a_cos_range, (cos_o <= MaxMag) && (cos_o >= -MaxMag), clk_i, rst_ni)
  `CBM_ASSERT_KNOWN(a_out_known, {sin_o, cos_o}, clk_i, rst_ni)

endmodule
