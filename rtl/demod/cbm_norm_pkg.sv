package cbm_norm_pkg;
  import cbm_pkg::*;

  // power normalization shared by the timing and carrier loops
  localparam int unsigned PowerFracW = 4;
  localparam int unsigned PowerAvgW = 2 * DemodW + 1 + PowerFracW;
  localparam int unsigned NormExpW = 6;
  localparam int unsigned RecipIndexW = 4;
  localparam int unsigned RecipW = 8;
  localparam int unsigned RecipFracW = 8;

  typedef struct packed {
    logic [NormExpW-1:0] exponent;
    logic [RecipW-1:0] recip;
  } norm_scale_t;

  // reciprocal of the power mantissa 1.f, for the middle of each sixteenth
  function automatic logic [RecipW-1:0] reciprocal(input logic [RecipIndexW-1:0] index);
    case (index)
      4'd0: return 8'd248;
      4'd1: return 8'd234;
      4'd2: return 8'd221;
      4'd3: return 8'd210;
      4'd4: return 8'd200;
      4'd5: return 8'd191;
      4'd6: return 8'd182;
      4'd7: return 8'd174;
      4'd8: return 8'd167;
      4'd9: return 8'd161;
      4'd10: return 8'd155;
      4'd11: return 8'd149;
      4'd12: return 8'd144;
      4'd13: return 8'd139;
      4'd14: return 8'd134;
      default: return 8'd130;
    endcase
  endfunction

  function automatic logic [NormExpW-1:0] floor_log2(input logic [PowerAvgW-1:0] average);
    logic [NormExpW-1:0] result;
    result = '0;
    for (int unsigned i = PowerFracW; i < PowerAvgW; i++) begin
      if (average[i]) result = NormExpW'(i - PowerFracW);
    end
    return result;
  endfunction

  // exponent of the average's integer part and the reciprocal of its mantissa
  function automatic norm_scale_t power_scale(input logic [PowerAvgW-1:0] average);
    norm_scale_t scale;
    scale.exponent = floor_log2(average);
    scale.recip = reciprocal(RecipIndexW'(average >> scale.exponent));
    return scale;
  endfunction

  // normalized detector output, signed Q3.12
  localparam int unsigned NormW = 16;
  localparam int unsigned NormFracW = 12;

  // v * 2^12 / 2^(E + 8) for a product v of a detector output and the reciprocal, rounded
  // to nearest with halves up and saturated
  // The product is shifted to one bit below the result and limited before the half is
  // added, so that the rounding adder is only 18 bits wide. The upper limit is one below
  // the largest even value so that the rounded result still fits.
  function automatic logic signed [NormW-1:0] normalize(input logic signed [63:0] product,
                                                        input logic [NormExpW-1:0] exponent);
    logic signed [63:0] halves;
    logic signed [NormW+1:0] limited;
    halves = (product <<< NormFracW) >>> (32'(exponent) + RecipFracW - 1);
    if (halves > 64'sd65534) limited = (NormW + 2)'(65534);
    else if (halves < -64'sd65536) limited = -(NormW + 2)'(65536);
    else limited = halves[NormW+1:0];
    return NormW'((limited + (NormW + 2)'(1)) >>> 1);
  endfunction

  // soft symbol level, a slower average of the same power
  localparam int unsigned LevelFracW = 6;
  localparam int unsigned LevelAvgW = 2 * DemodW + 1 + LevelFracW;
  localparam int unsigned AmpW = 9;
  localparam int unsigned AmpShiftW = 5;

  typedef struct packed {
    logic [AmpShiftW-1:0] shift;
    logic [AmpW-1:0] amp;
  } amp_scale_t;

  // 448 / sqrt(mantissa), indexed by the exponent's parity and the four bits below the
  // leading one
  function automatic logic [AmpW-1:0] amplitude(input logic [RecipIndexW:0] index);
    case (index)
      5'd0: return 9'd441;
      5'd1: return 9'd428;
      5'd2: return 9'd417;
      5'd3: return 9'd406;
      5'd4: return 9'd396;
      5'd5: return 9'd386;
      5'd6: return 9'd378;
      5'd7: return 9'd370;
      5'd8: return 9'd362;
      5'd9: return 9'd355;
      5'd10: return 9'd348;
      5'd11: return 9'd342;
      5'd12: return 9'd336;
      5'd13: return 9'd330;
      5'd14: return 9'd324;
      5'd15: return 9'd319;
      5'd16: return 9'd312;
      5'd17: return 9'd303;
      5'd18: return 9'd295;
      5'd19: return 9'd287;
      5'd20: return 9'd280;
      5'd21: return 9'd273;
      5'd22: return 9'd267;
      5'd23: return 9'd261;
      5'd24: return 9'd256;
      5'd25: return 9'd251;
      5'd26: return 9'd246;
      5'd27: return 9'd242;
      5'd28: return 9'd237;
      5'd29: return 9'd233;
      5'd30: return 9'd229;
      default: return 9'd226;
    endcase
  endfunction

  function automatic logic [NormExpW-1:0] level_log2(input logic [LevelAvgW-1:0] level);
    logic [NormExpW-1:0] result;
    result = '0;
    for (int unsigned i = LevelFracW; i < LevelAvgW; i++) begin
      if (level[i]) result = NormExpW'(i - LevelFracW);
    end
    return result;
  endfunction

  // amplitude and right shift that bring a symbol to 16 * 28 / sqrt(level)
  function automatic amp_scale_t level_scale(input logic [LevelAvgW-1:0] level);
    logic [NormExpW-1:0] exponent;
    logic [RecipIndexW-1:0] index;
    amp_scale_t scale;
    exponent = level_log2(level);
    index = RecipIndexW'(level >> (exponent + NormExpW'(LevelFracW - RecipIndexW)));
    scale.amp = amplitude({exponent[0], index});
    scale.shift = AmpShiftW'(exponent >> 1);
    return scale;
  endfunction

endpackage
