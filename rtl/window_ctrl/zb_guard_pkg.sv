// =============================================================================
// zb_guard_pkg.sv : guard correlator term tags and widths
// =============================================================================

package zb_guard_pkg;

  import zb_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int NumGuards = 7;
  localparam int TermW = 2 * TdW + 1;
  localparam int TrackBinW = 4;
  localparam int PlaceBinW = 5;
  localparam int GuardLenW = 14;
  localparam int StrideLogW = 3;
  localparam int MaxLagSpan = 2;
  localparam int LagSpanW = 2;
  localparam int LagIndexW = 3;
  localparam int TrialShiftW = 4;

  // ===========================================================================
  // Term tags
  // ===========================================================================
  // Each buffer read carries where its term goes: the window sums of the
  // search, a lag trial sum, a tracking bin or a placement bin.
  typedef struct packed {
    logic [NumGuards-1:0]   add;
    logic                   trial;
    logic                   trial_last;
    logic [TrialShiftW-1:0] trial_shift;
    logic [NumGuards-1:0]   main;
    logic [NumGuards-1:0]   ref_sym;
    logic                   last;
    logic                   track;
    logic                   track_first;
    logic                   track_last;
    logic                   track_keep;
    logic [TrackBinW-1:0]   track_bin;
    logic                   place;
    logic                   place_load;
    logic                   place_last;
    logic [PlaceBinW-1:0]   place_bin;
  } zb_guard_tag_t;

endpackage
