package cbm_refsel_pkg;

  // cycle count behind the fixed update latency
  localparam int unsigned SelCycleW = 16;

  // cycles between two updates that the discipline loop can take
  localparam int unsigned LoopUpdateSpacing = 64;

  // steps of one record's service
  typedef enum logic [3:0] {
    SelIdle,
    SelQuality,
    SelProduct,
    SelAlign,
    SelChoose,
    SelOffset,
    SelPair,
    SelStep,
    SelOutlier,
    SelReference,
    SelSettle,
    SelScan,
    SelDecide
  } sel_state_e;

endpackage
