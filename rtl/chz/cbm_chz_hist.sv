`include "cbm_assert.svh"

module cbm_chz_hist
  import cbm_pkg::*;
  import cbm_chz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic signed [    HistW-1:0] sample_i,
    input  logic        [FftIndexW-1:0] phase_i,
    input  logic                        parity_i,
    input  logic                        kept_i,
    output logic signed [    HistW-1:0] taps_o  [WinPorts],
    output logic        [FftIndexW-1:0] index_o,
    output logic                        parity_o,
    output logic                        kept_o
);

  // bank 0 collects the frame in progress, banks 1..32 hold the last 32 whole frames
  localparam int unsigned Banks = WinPorts + 1;
  localparam logic [FftIndexW-1:0] LastPhase = FftIndexW'(FrameCycles - 1);

  logic signed [HistW-1:0] bank_q[Banks][FrameCycles];
  logic signed [HistW-1:0] taps_q[WinPorts];
  logic [FftIndexW-1:0] read_phase;
  logic [FftIndexW-1:0] index_q;
  logic frame_parity_q;
  logic parity_q;
  logic frame_kept_q;
  logic kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        bank_q[bank] <= '{default: '0};
      end
    end else if (clear_i) begin
      for (int bank = 0; bank < Banks; bank++) begin
        bank_q[bank] <= '{default: '0};
      end
    end else begin
      bank_q[0][phase_i] <= sample_i;
      if (phase_i == LastPhase) begin
        bank_q[1] <= bank_q[0];
        bank_q[1][LastPhase] <= sample_i;
        for (int bank = 2; bank < Banks; bank++) begin
          bank_q[bank] <= bank_q[bank-1];
        end
      end
    end
  end

  // read block of a frame runs while the next frame is written, newest phase first
  assign read_phase = LastPhase - phase_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q <= '{default: '0};
      index_q <= '0;
      frame_parity_q <= 1'b0;
      frame_kept_q <= 1'b0;
      kept_q <= 1'b0;
      parity_q <= 1'b0;
    end else begin
      for (int port = 0; port < WinPorts; port++) begin
        taps_q[port] <= bank_q[port+1][read_phase];
      end
      index_q <= phase_i;
      if (phase_i == LastPhase) begin
        frame_parity_q <= parity_i;
        frame_kept_q   <= kept_i && !clear_i;
      end
      parity_q <= frame_parity_q;
      kept_q   <= frame_kept_q;
    end
  end

  assign taps_o   = taps_q;
  assign index_o  = index_q;
  assign parity_o = parity_q;

  // a frame whose last sample came before a clear is never read out
  assign kept_o   = kept_q;

  `CBM_ASSERT(IndexFollowsPhase, index_q == $past(phase_i), clk_i, rst_ni)
  `CBM_ASSERT(ParityLatchedAtWrap, (phase_i == LastPhase) |=> (frame_parity_q == $past(parity_i)),
              clk_i, rst_ni)

endmodule
