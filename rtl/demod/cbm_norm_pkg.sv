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

endpackage
