// =============================================================================
// zb_pilot_track_pkg.sv : pilot tracking types
// =============================================================================

package zb_pilot_track_pkg;

  // beats of the integer check drop 4 LSBs, its amplitude sums are exact
  // for 1024 pilots
  localparam int CpBeatDrop = 4;
  localparam int CpLevelW = zb_pkg::FdW - CpBeatDrop + 10;

  // slope in 2^-16 samples of drift per symbol, up to 32 samples
  localparam int SlopeW = zb_pkg::PhaseW + 6;

  // how the common phase of a symbol is formed
  typedef enum logic [1:0] {
    KIND_FIRST = 2'd0,  // no previous symbol, phase 0
    KIND_CP    = 2'd1,  // continual pilot sum against the previous symbol
    KIND_DIFF  = 2'd2   // differential sum from the channel estimator
  } zb_cpe_kind_e;

endpackage
