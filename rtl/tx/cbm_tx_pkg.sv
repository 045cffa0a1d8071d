package cbm_tx_pkg;

  import cbm_pkg::*;
  import cbm_tx_interp_pkg::*;

  // shaper window and pulse table
  localparam int unsigned TxTerms = 8;
  localparam int unsigned TxTermW = 3;
  localparam int unsigned TxHalfSpan = 4;
  localparam int unsigned TxTableDepth = 512;
  localparam int unsigned TxTableAddrW = 9;
  localparam int unsigned TxDensityW = 7;
  localparam int unsigned TxPointW = 19;
  localparam int unsigned TxPointFracW = 17;
  localparam int unsigned TxSlopeW = 13;
  localparam int unsigned TxSlopeFracW = 18;
  localparam int unsigned TxFracW = 12;

  // symbol times carry 32 fraction bits of a nanosecond, as the period does
  localparam int unsigned TxCenterFracW = TxPeriodFracW;
  localparam int unsigned TxNsFracW = NsW + TxCenterFracW;

  // argument of the pulse: distance in ns, then symbols
  localparam int unsigned TxDistIntW = 13;
  localparam int unsigned TxDistFracW = 16;
  localparam int unsigned TxDistW = TxDistIntW + TxDistFracW;
  localparam int unsigned TxArgIntW = 5;
  localparam int unsigned TxArgFracW = 24;
  localparam int unsigned TxArgW = TxArgIntW + TxArgFracW;

  // baseband and output scaling
  localparam int unsigned TxBaseFracW = 17;
  localparam int unsigned TxInterpFracW = 17;
  localparam int unsigned TxScaledW = 24;
  localparam int unsigned TxScaledFracW = 19;
  localparam int unsigned TxDacShift = 10;
  localparam int unsigned TxLevelFracW = 8;
  localparam int unsigned TxLevelW = DacW + 2 + TxLevelFracW;

  // fixed latencies, in cycles: sample time to shaper output, shaper output to the first
  // interpolated phase, interpolator output to the pins, and the pin delay they add up to
  localparam int unsigned TxBaseDelay = 23;
  localparam int unsigned TxInterpLatency = 7;
  localparam int unsigned TxMixLatency = 7;
  localparam int unsigned TxPinDelay = TxBaseDelay + TxInterpLatency + InterpDelay + TxMixLatency;
  localparam int unsigned TxCarrierDelay = TxMixLatency + 1;

  localparam int unsigned TxQueueDepth = 2;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [TxCenterFracW-1:0] frac;
  } tx_time_t;

  // one latched frame waiting for its symbols
  typedef struct packed {
    timecode_t timecode;
    toa_time_t on_time;
    logic [JamCountW-1:0] jam_count;
    logic [TxPeriodW-1:0] period;
    logic [TxRecipW-1:0] recip;
    logic [EpochLenW-1:0] epoch_len;
  } tx_frame_t;

  // next symbol offered to the shaper
  typedef struct packed {
    logic valid;
    logic bit_value;
    tx_time_t center;
    tx_time_t entry;
    tx_time_t expiry;
    logic [TxRecipW-1:0] recip;
  } tx_symbol_t;

endpackage
