// =============================================================================
// zb_ce_pkg.sv : channel estimator types and geometry helpers
// =============================================================================

package zb_ce_pkg;

  import zb_pkg::*;

  // ===========================================================================
  // Cell store
  // ===========================================================================
  localparam int Slots = 4;
  localparam int EntryW = 3;  // ring entry count, twice the slot count
  localparam int SlotWords = (KMax + 1) / 2;
  localparam int StoreWords = Slots * SlotWords;
  localparam int WordW = $clog2(SlotWords);
  localparam int StoreAddrW = $clog2(StoreWords);
  localparam int CellBits = 2 * CsW;
  localparam int StoreWordW = 2 * CellBits;
  localparam logic signed [CsW-1:0] CsFlag = -(CsW'(1) << (CsW - 1));
  localparam int CsShift = FdW - CsW;

  // ===========================================================================
  // Pilot store and grid
  // ===========================================================================
  localparam int GridMax = (KMax - 1) / 3 + 1;
  localparam int GridW = $clog2(GridMax);
  localparam int PilotWordW = 2 * HW + SymW;
  localparam int RecipW = 18;  // mantissa of zb_recip
  localparam logic [15:0] AmpMin = 16'd8192;
  localparam int TapPhases = 27;
  localparam int TapP2Base = 24;
  localparam int TapPhaseW = 5;

  typedef logic [1:0] zb_ce_slot_t;
  typedef logic [EntryW-1:0] zb_ce_entry_idx_t;

  typedef struct packed {
    logic signed [CsW-1:0] im;
    logic signed [CsW-1:0] re;
  } zb_ce_cell_t;

  typedef struct packed {
    logic signed [HW-1:0] im;
    logic signed [HW-1:0] re;
  } zb_ce_h_t;

  typedef struct packed {
    zb_ce_h_t        value;
    logic [SymW-1:0] sym;
  } zb_ce_pilot_t;

  // one taken carrier-stream beat with its class
  typedef struct packed {
    zb_mark_e                mark;
    logic                    sos;
    logic                    eos;
    logic [CarW-1:0]         car;
    zb_car_class_e           car_class;
    logic                    ref_bit;
    logic                    miso_bit;
    logic signed [FdW-1:0]   re;
    logic signed [FdW-1:0]   im;
    logic signed [MoveW-1:0] move;
    zb_sym_desc_t            desc;
  } zb_ce_item_t;

  // one ring entry as the writer left it
  typedef struct packed {
    logic                    marker;
    zb_mark_e                mark;
    logic                    complete;
    logic                    phase_valid;
    logic [PhaseW-1:0]       phase;
    logic signed [MoveW-1:0] move;
    zb_sym_desc_t            desc;
  } zb_ce_entry_t;

  // where a grid carrier finds its future occurrence
  typedef struct packed {
    logic              valid;
    zb_ce_slot_t       slot;
    logic [SymW-1:0]   sym;
    logic [PhaseW-1:0] phase;
  } zb_ce_future_t;

  // symbol context latched by the reader for time and frequency interpolation
  typedef struct packed {
    zb_ce_slot_t         slot;
    zb_sym_desc_t        desc;
    logic [PhaseW-1:0]   phase;
    logic [CarW-1:0]     last_car;
    logic [GridW-1:0]    grid_last;
    logic                last_on_grid;
    logic [4:0]          spacing;
    logic [1:0]          spacing_log2;  // log2 of spacing / 3
    logic [1:0]          dx_log2;       // log2 of Dx / 3
    logic [3:0]          dy_mask;
    logic                recursive;
    logic [RecipW-1:0]   recip;
    logic [1:0]          recip_exp;     // exponent of zb_recip - 12
    logic                seeded;
    logic [SymW-1:0]     run_start;
    logic [15:0]         ti_weight;
    logic [PhaseW-1:0]   ramp_step;     // centring phase per carrier, 0 for none
    zb_ce_future_t [3:0] future;        // indexed by (g - l) mod Dy
  } zb_ce_sym_t;

  // ===========================================================================
  // Geometry helpers
  // ===========================================================================
  // (K - 1) / 3 is an integer for every carrier set
  function automatic logic [GridW-1:0] grid_last_p2(zb_fft_size_e size, logic ext);
    case (size)
      FFT_1K:  return GridW'(284);
      FFT_2K:  return GridW'(568);
      FFT_4K:  return GridW'(1136);
      FFT_8K:  return ext ? GridW'(2304) : GridW'(2272);
      FFT_16K: return ext ? GridW'(4640) : GridW'(4544);
      default: return ext ? GridW'(9280) : GridW'(9088);
    endcase
  endfunction

  function automatic logic [1:0] dx_log2(zb_dx_e dx);
    case (dx)
      DX_3:    return 2'd0;
      DX_6:    return 2'd1;
      DX_12:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [3:0] dy_mask(zb_dy_e dy);
    case (dy)
      DY_2:    return 4'd1;
      DY_4:    return 4'd3;
      default: return 4'd15;
    endcase
  endfunction

  function automatic logic [4:0] dx_value(zb_dx_e dx);
    return 5'd3 << dx_log2(dx);
  endfunction

  // a data symbol with a grid point that has neither a usable past nor a future
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic orphan_of(zb_ce_sym_t sym);
    // verilator lint_on UNUSEDSIGNAL
    logic [SymW:0] age;
    logic found;
    age   = {1'b0, sym.desc.sym_idx - sym.run_start};
    found = 1'b0;
    for (int j = 1; j < 16; j++) begin
      if ((4'(j) <= sym.dy_mask) && ((age + (SymW + 1)'(j)) <= (SymW + 1)'(sym.dy_mask)) &&
          (sym.recursive || !sym.future[j%4].valid)) begin
        found = 1'b1;
      end
    end
    return (sym.desc.slot == SLOT_DATA) && !sym.seeded && found;
  endfunction

endpackage
