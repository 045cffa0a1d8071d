`include "cbm_assert.svh"

module cbm_chz_frame
  import cbm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output frame_t                           frame_o,
    output logic   [$clog2(FrameCycles)-1:0] frame_phase_o
);

  localparam int unsigned CountW = $clog2(FrameCycles);

  frame_t frame_q;
  logic [CountW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == CountW'(FrameCycles - 1)) begin
        frame_q <= frame_q + 1'b1;
      end
    end
  end

  assign frame_o = frame_q;
  assign frame_phase_o = phase_q;

  `CBM_ASSERT(FrameStepsAtWrap, (phase_q == CountW'(FrameCycles - 1)) |=> (frame_q == $past
                                (frame_q) + 1'b1), clk_i, rst_ni)
  `CBM_ASSERT(FrameHoldsInside, (phase_q != CountW'(FrameCycles - 1)) |=> $stable(frame_q), clk_i,
              rst_ni)
  `CBM_ASSERT_KNOWN(FrameKnown, {frame_q, phase_q}, clk_i, rst_ni)

endmodule
