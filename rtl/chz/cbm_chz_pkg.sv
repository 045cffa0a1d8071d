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

  // fft
  localparam int unsigned FftW = 26;
  localparam int unsigned TwW = 20;
  localparam int unsigned TwFracW = TwW - 2;
  localparam int unsigned FftGuardW = FftW - BinSampleW;
  localparam int unsigned FftIndexW = 4;

  // coefficient store: one word per read cycle, one coefficient per port
  localparam int unsigned CoefWords = FrameCycles;
  localparam int unsigned CoefWordW = WinPorts * WinCoefW;

  localparam int unsigned AddW = 64;

  // wide adds are written as a parallel prefix so that they do not start out as a ripple carry,
  // although synthesis can still remap one where its layout estimate has room
  function automatic logic [AddW-1:0] add_prefix(logic [AddW-1:0] a, logic [AddW-1:0] b,
                                                 logic carry_in);
    logic [AddW-1:0] generate_bits;
    logic [AddW-1:0] propagate_bits;
    logic [AddW-1:0] generate_next;
    logic [AddW-1:0] propagate_next;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int level = 0; (1 << level) < AddW; level++) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int bit_index = 1 << level; bit_index < AddW; bit_index++) begin
        generate_next[bit_index] = generate_bits[bit_index]
            | (propagate_bits[bit_index] & generate_bits[bit_index-(1<<level)]);
        propagate_next[bit_index] = propagate_bits[bit_index]
            & propagate_bits[bit_index-(1<<level)];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return a ^ b ^ {generate_bits[AddW-2:0], carry_in};
  endfunction

  // one carry-save row: three operands in, sum and carry out
  function automatic logic [2*AddW-1:0] carry_save(logic [AddW-1:0] a, logic [AddW-1:0] b,
                                                   logic [AddW-1:0] c);
    logic [AddW-2:0] carry;
    carry = (a[AddW-2:0] & b[AddW-2:0]) | (a[AddW-2:0] & c[AddW-2:0]) | (b[AddW-2:0] & c[AddW-2:0]);
    return {carry, 1'b0, a ^ b ^ c};
  endfunction

  typedef struct packed {
    logic signed [FftW-1:0] re;
    logic signed [FftW-1:0] im;
  } fft_sample_t;

  typedef struct packed {
    logic signed [TwW-1:0] re;
    logic signed [TwW-1:0] im;
  } twiddle_t;

endpackage
