package cbm_timing_pkg;
  import cbm_pkg::*;

  // loop correction, in symbols with a fixed point
  localparam int unsigned CorrW = 42;
  localparam int unsigned CorrFracW = 40;

  // header carried with a slot past the interpolator
  typedef struct packed {
    logic slot;
    channel_t channel;
    logic channel_reset;
    gen_t gen;
  } timing_header_t;

endpackage
