package cbm_nco_pkg;

  import cbm_pkg::*;

  // signed time step, value = sec * 10^9 ns + ns + frac * 2^-48 ns, ns below 10^9
  typedef struct packed {
    logic signed [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [NsFracW-1:0] frac;
  } time_step_t;

  // phase error to the loop, signed, 2^-16 ns
  localparam int unsigned PhaseErrW = 40;

  // loop gain word: bits 29:24 shift, bits 23:0 mantissa
  localparam int unsigned GainMantW = 24;
  localparam int unsigned GainShiftW = 6;
  localparam int unsigned GainLift = 12;

  // integrator carries 24 bits below the frequency word
  localparam int unsigned IntegFracW = LoopIntegW - FreqW;

  // cycles from an epoch record to the loop update it causes
  localparam int unsigned RefLatency = 1024;

  // one reference update from the selector to the loop
  typedef struct packed {
    logic valid;
    channel_t channel;
    logic signed [PhaseErrW-1:0] phase_err;
    logic jam_ok;
    time_step_t offset;
  } ref_update_t;

endpackage
