// =============================================================================
// zb_eq_pkg.sv : equalizer and demapper widths, records and constants
// =============================================================================

package zb_eq_pkg;

  import zb_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int RecipInW = 32;
  localparam int RecipMantW = 18;
  localparam int RecipExpW = 5;
  localparam int RotW = FdW + 5;  // derotated cell, 4 fractional bits
  localparam int RotFracW = 4;
  localparam int ProdW = RotW + HW + 1;  // conj(H) r', 4 fractional bits
  localparam int YW = 16;  // MMSE point, 12 fractional bits
  localparam int YFracW = 12;
  localparam int UW = 22;  // level grid, 14 fractional bits
  localparam int UFracW = 14;
  localparam int KW = 20;  // 1/|H|^2 mantissa times sqrt(E)
  localparam int CsiIntW = 26;  // CSI, 10 fractional bits
  localparam int CsiIntFracW = 10;
  localparam int CsiOutFracW = 4;
  localparam int WW = 30;  // CSI / E, 14 fractional bits
  localparam int WFracW = 14;
  localparam int DW = 25;  // distance difference, 10 fractional bits
  localparam int DFracW = 10;
  localparam int LevelW = 5;  // odd level, +-15
  localparam int SqrtEW = 16;  // sqrt(E), 12 fractional bits
  localparam int SqrtEFracW = 12;
  localparam int InvEW = 21;  // 1/E, 20 fractional bits
  localparam int InvEFracW = 20;
  localparam int LevelStepW = 17;  // 1/sqrt(E), 16 fractional bits
  localparam int XhW = 19;  // hard point component, 16 fractional bits
  localparam int XhFracW = 16;
  localparam int PowerTermFracW = 16;
  localparam int NoiseAccW = 52;
  localparam int CountW = 16;
  localparam int FoldMax = 4;
  localparam int PairW = 2;

  // A cell is taken every fourth clock at most, and each stage window of
  // four steps shares its multipliers between the steps.
  localparam int StepW = 2;
  localparam logic [StepW-1:0] StepLast = '1;

  // The first cell of a MISO pair holds its slot one window longer.
  localparam int CellFifoDepth = BuildLarge ? 9 : 8;
  localparam int BeatFifoDepth = 8;

  // rotated constellations
  localparam int BitsMax = 2 * FoldMax;
  localparam int Candidates = 16;
  localparam int CandPerStep = 4;
  localparam int AngleFracW = 16;  // cos, sin, 1/cos and tan of the angle
  localparam int RotConstW = 18;
  localparam int DistW = UW + 1;  // u minus a rotated level, 14 fractional bits
  localparam int CandMetricW = WW + DW + 1;
  localparam int BlockW = 16;
  localparam int SearchFifoDepth = 4;

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct packed {
    logic [CarW-1:0] car;
    logic [SymW-1:0] sym_idx;
    logic [FrmW-1:0] frame_idx;
    zb_slot_e        slot;
    zb_const_e       cons;          // decision constellation, CONST_CELL if none
    logic            form;          // leaves as an equalized cell
    logic            rotated;
    logic            block_first;   // first cell of an FEC block
    logic            block_joined;  // first delivered cell of a block joined after its start
    logic            block_last;    // last cell of an FEC block
    logic            eos;
    logic            close;         // closing beat of a cut symbol, no cell
    logic            csi_default;   // noise variance from the register before any measurement
    logic            miso;          // cell of a MISO symbol, Large build only
    logic            pair_first;    // waits for its partner in the combiner
    logic            pair_second;
    logic            erased;        // half pair ended by a marker
  } zb_eq_tag_t;

  typedef struct packed {
    zb_eq_tag_t           tag;
    logic signed [YW-1:0] y_re;
    logic signed [YW-1:0] y_im;
    logic signed [UW-1:0] u_re;
    logic signed [UW-1:0] u_im;
    logic [WW-1:0]        w;
    logic [CsiW-1:0]      csi;
  } zb_eq_cell_t;

  // I part of one cell with the Q part of the next
  typedef struct packed {
    zb_eq_cell_t     equalized;
    logic [WW-1:0]   w_q;
    logic [CsiW-1:0] csi_q;
    logic            erased;
  } zb_eq_pair_t;

  // demapper input, LLRs precomputed for rotated cells
  typedef struct packed {
    zb_eq_cell_t                  equalized;
    logic                         rot;
    logic                         erased;
    logic [BitsMax-1:0][LlrW-1:0] llr;
  } zb_eq_dem_t;

  typedef struct packed {
    zb_out_data_t data;
    zb_out_user_t user;
    logic         last;
  } zb_eq_beat_t;

  // ===========================================================================
  // Weighted distance
  // ===========================================================================
  localparam int WeighW = WW + DW;
  localparam int BoothDigits = DW / 2 + 1;
  localparam int BoothRowW = WW + 2;

  // w d summed over radix-4 Booth digits of d. Synthesis maps these rows to
  // about a third fewer cells than the array it builds for a plain product.
  function automatic logic [WeighW-1:0] weigh(input logic [WW-1:0] w, input logic [DW-1:0] d);
    logic [2*BoothDigits:0] padded;
    logic [            2:0] digit;
    logic [  BoothRowW-1:0] row;
    logic                   negative;
    logic [     WeighW-1:0] row_full;
    logic [     WeighW-1:0] sum;
    padded = {(2 * BoothDigits)'(d), 1'b0};
    sum = '0;
    for (int i = 0; i < BoothDigits; i++) begin
      digit = padded[2*i+:3];
      negative = digit[2] && !(digit[1] && digit[0]);
      case (digit)
        3'b001, 3'b010, 3'b101, 3'b110: row = BoothRowW'(w);
        3'b011, 3'b100:                 row = {1'b0, w, 1'b0};
        default:                        row = '0;
      endcase
      row_full = negative ? ~WeighW'(row) : WeighW'(row);
      sum = sum + (row_full << (2 * i)) + (WeighW'(negative) << (2 * i));
    end
    return sum;
  endfunction

  // ===========================================================================
  // Constellation constants
  // ===========================================================================
  function automatic logic decided(zb_const_e cons);
    return cons inside {CONST_BPSK, CONST_QPSK, CONST_16QAM, CONST_64QAM, CONST_256QAM};
  endfunction

  // bits per dimension
  function automatic logic [2:0] dim_bits(zb_const_e cons);
    case (cons)
      CONST_16QAM:  return 3'd2;
      CONST_64QAM:  return 3'd3;
      CONST_256QAM: return 3'd4;
      default:      return 3'd1;
    endcase
  endfunction

  function automatic logic [SqrtEW-1:0] sqrt_e(zb_const_e cons);
    case (cons)
      CONST_QPSK:   return SqrtEW'(5793);
      CONST_16QAM:  return SqrtEW'(12953);
      CONST_64QAM:  return SqrtEW'(26545);
      CONST_256QAM: return SqrtEW'(53405);
      default:      return SqrtEW'(4096);
    endcase
  endfunction

  function automatic logic [InvEW-1:0] inv_e(zb_const_e cons);
    case (cons)
      CONST_QPSK:   return InvEW'(524288);
      CONST_16QAM:  return InvEW'(104858);
      CONST_64QAM:  return InvEW'(24966);
      CONST_256QAM: return InvEW'(6168);
      default:      return InvEW'(1048576);
    endcase
  endfunction

  function automatic logic [LevelStepW-1:0] level_step(zb_const_e cons);
    case (cons)
      CONST_QPSK:   return LevelStepW'(46341);
      CONST_16QAM:  return LevelStepW'(20724);
      CONST_64QAM:  return LevelStepW'(10112);
      CONST_256QAM: return LevelStepW'(5026);
      default:      return LevelStepW'(65536);
    endcase
  endfunction

  // ===========================================================================
  // Rotation constants
  // ===========================================================================
  typedef struct packed {
    logic [RotConstW-1:0] cos_a;
    logic [RotConstW-1:0] sin_a;
    logic [RotConstW-1:0] sec_a;
    logic [RotConstW-1:0] tan_a;
  } zb_rot_const_t;

  function automatic zb_rot_const_t rot_const(zb_const_e cons);
    case (cons)
      CONST_QPSK:   return '{cos_a: 57319, sin_a: 31772, sec_a: 74931, tan_a: 36327};
      CONST_16QAM:  return '{cos_a: 62739, sin_a: 18942, sec_a: 68458, tan_a: 19786};
      CONST_64QAM:  return '{cos_a: 64799, sin_a: 9800, sec_a: 66281, tan_a: 9911};
      CONST_256QAM: return '{cos_a: 65407, sin_a: 4115, sec_a: 65666, tan_a: 4123};
      default:      return '{cos_a: 65536, sin_a: 0, sec_a: 65536, tan_a: 0};
    endcase
  endfunction

  function automatic logic rotatable(zb_const_e cons);
    return cons inside {CONST_QPSK, CONST_16QAM, CONST_64QAM, CONST_256QAM};
  endfunction

endpackage
