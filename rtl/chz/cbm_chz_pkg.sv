package cbm_chz_pkg;

  import cbm_pkg::*;

  // stage numbering of the event vectors
  localparam int unsigned StageDc = 0;
  localparam int unsigned StageWindow = 1;
  localparam int unsigned StageFft1 = 2;

  // dc removal
  localparam int unsigned DcFracW = 24;
  localparam int unsigned DcAccW = 40;

  // window products and branch sums
  localparam int unsigned WinTapsPerBranch = ProtoTaps / NumBins;
  localparam int unsigned WinPorts = 2 * WinTapsPerBranch;
  localparam int unsigned WinProductW = WinCoefW + HistW;
  localparam int unsigned WinProdDrop = 10;
  localparam int unsigned WinOutShift = 15;
  localparam int unsigned WinOutW = 22;
  localparam int unsigned WinMulStages = 2;

  // fft
  localparam int unsigned FftW = 26;
  localparam int unsigned TwW = 20;
  localparam int unsigned TwFracW = TwW - 2;
  localparam int unsigned FftGuardW = FftW - BinSampleW;
  localparam int unsigned FftIndexW = 4;

  // twiddle product: multiplier stages, then one for the sum and rounding
  localparam int unsigned CmulStages = 2;
  localparam int unsigned CmulLatency = CmulStages + 1;

  // coefficient store: one word per read cycle, one coefficient per port
  localparam int unsigned CoefWords = FrameCycles;
  localparam int unsigned CoefWordW = WinPorts * WinCoefW;

  typedef struct packed {
    logic signed [FftW-1:0] re;
    logic signed [FftW-1:0] im;
  } fft_sample_t;

  typedef struct packed {
    logic signed [TwW-1:0] re;
    logic signed [TwW-1:0] im;
  } twiddle_t;

  // cycles from the last sample of a frame at the ports to that frame's first bin pair
  localparam int unsigned ChzInputLatency = 4;
  localparam int unsigned ChzWindowLatency = 5 + WinMulStages;
  localparam int unsigned ChzSplitLatency = 1 + CmulLatency;
  localparam int unsigned ChzSdfLatency = (8 + 1 + CmulLatency) + (4 + 1 + CmulLatency)
      + (2 + 1 + CmulLatency) + (1 + 1);
  localparam int unsigned ChzOutputLatency = 1;
  localparam int unsigned ChzLatency = ChzInputLatency + ChzWindowLatency + ChzSplitLatency
      + ChzSdfLatency + ChzOutputLatency;

  // cycles from a sample on the ports to the first bin pair of the frame it ends, which the
  // sequencer's slot grid must follow
  localparam int unsigned ChzOffsetCycles = cbm_pkg::FrameCycles - 1 + ChzLatency;

endpackage
