// =============================================================================
// zb_pkg.sv : shared widths, enums, descriptor and stream types
// =============================================================================

package zb_pkg;

  // ===========================================================================
  // Build
  // ===========================================================================
`ifdef ZB_SMALL
  localparam bit BuildLarge = 1'b0;
  localparam int FftLog2Max = 14;
  localparam int KMax = 13633;
`else
  localparam bit BuildLarge = 1'b1;
  localparam int FftLog2Max = 15;
  localparam int KMax = 27841;
`endif
  localparam int FftNMax = 1 << FftLog2Max;
  localparam int FftLog2Min = 10;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int InW = 12;  // s_axis component
  localparam int TdW = 14;  // time-domain component
  localparam int FdW = 16;  // carrier stream component
  localparam int CsW = 12;  // cell store component
  localparam int HW = 16;  // channel estimate component
  localparam int LlrW = 16;
  localparam int CsiW = 16;
  localparam int PhaseW = 16;  // full turn = 2**PhaseW
  localparam int SidxW = 32;  // time-domain sample index
  localparam int CarW = 15;  // active carrier index
  localparam int SymW = 12;  // symbol index in frame
  localparam int FrmW = 8;  // frame index
  localparam int CellW = 22;  // cell index in frame
  localparam int SeqW = 8;  // running symbol sequence number
  localparam int NcoW = 32;  // NCO frequency word, cycles per sample * 2**32
  localparam int RatioW = 32;  // resampler ratio, unsigned Q4.28
  localparam int RatioFracW = 28;
  localparam int MoveW = 16;  // window move in samples
  localparam int MetricW = 16;
  localparam int PowW = 32;  // power and error sums
  localparam int ApbAddrW = 20;
  localparam int ApbDataW = 32;
  localparam int TblAddrW = 14;  // word address inside one table window
  localparam int SegMax = 16;  // cell segments per bank
  localparam int FiTaps = 8;  // frequency interpolation taps
  localparam int P1Len = 2048;  // P1 samples on air
  localparam int P1SearchMax = 32;  // integer offset search, P1 carriers
  localparam int PhaseHist = 32;  // symbols of common phase kept

  // ===========================================================================
  // Modes
  // ===========================================================================
  typedef enum logic [2:0] {
    FFT_1K  = 3'd0,
    FFT_2K  = 3'd1,
    FFT_4K  = 3'd2,
    FFT_8K  = 3'd3,
    FFT_16K = 3'd4,
    FFT_32K = 3'd5
  } zb_fft_size_e;

  typedef enum logic [2:0] {
    GI_1_128  = 3'd0,
    GI_1_32   = 3'd1,
    GI_1_16   = 3'd2,
    GI_19_256 = 3'd3,
    GI_1_8    = 3'd4,
    GI_19_128 = 3'd5,
    GI_1_4    = 3'd6
  } zb_guard_e;

  typedef enum logic [1:0] {
    DX_3  = 2'd0,
    DX_6  = 2'd1,
    DX_12 = 2'd2,
    DX_24 = 2'd3
  } zb_dx_e;

  typedef enum logic [1:0] {
    DY_2  = 2'd0,
    DY_4  = 2'd1,
    DY_16 = 2'd2
  } zb_dy_e;

  // slots of the symbol plan; P1 and FEF slots only move the window timer
  typedef enum logic [2:0] {
    SLOT_P1   = 3'd0,
    SLOT_P2   = 3'd1,
    SLOT_DATA = 3'd2,
    SLOT_FC   = 3'd3,
    SLOT_FEF  = 3'd4
  } zb_slot_e;

  typedef enum logic [2:0] {
    CONST_BPSK   = 3'd0,
    CONST_QPSK   = 3'd1,
    CONST_16QAM  = 3'd2,
    CONST_64QAM  = 3'd3,
    CONST_256QAM = 3'd4,
    CONST_CELL   = 3'd5   // equalized-cell form
  } zb_const_e;

  typedef enum logic [2:0] {
    CAR_DATA = 3'd0,
    CAR_SCAT = 3'd1,
    CAR_CONT = 3'd2,
    CAR_EDGE = 3'd3,
    CAR_P2   = 3'd4,
    CAR_RES  = 3'd5
  } zb_car_class_e;

  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_EOF  = 2'd1,  // frame ended early
    MARK_DROP = 2'd2   // rest of frame dropped on input overflow
  } zb_mark_e;

  typedef enum logic [1:0] {
    S1_T2_SISO = 2'd0,
    S1_T2_MISO = 2'd1,
    S1_FEF     = 2'd2,
    S1_OTHER   = 2'd3
  } zb_s1_kind_e;

  // ===========================================================================
  // Symbol descriptor
  // ===========================================================================
  typedef struct packed {
    zb_slot_e         slot;
    logic [SymW-1:0]  sym_idx;     // first P2 is symbol 0
    logic [FrmW-1:0]  frame_idx;
    zb_fft_size_e     fft_size;
    zb_guard_e        guard;
    zb_dx_e           dx;
    zb_dy_e           dy;
    logic             miso;
    logic             ext;
    logic             last;        // last symbol of the frame
    logic             bank;        // parameter bank in use
    logic             bank_valid;  // a committed bank matches the frame
    logic             deliver;     // cells of this symbol leave on m_axis
    logic [CellW-1:0] cell_base;   // frame-cell index of the first data cell
    logic [SeqW-1:0]  seq;         // running count of computed symbols
  } zb_sym_desc_t;

  // ===========================================================================
  // Streams
  // ===========================================================================
  typedef struct packed {
    logic signed [InW-1:0] re;
    logic signed [InW-1:0] im;
  } zb_in_sample_t;

  typedef struct packed {
    logic signed [TdW-1:0] re;
    logic signed [TdW-1:0] im;
    logic [SidxW-1:0]      idx;
  } zb_td_t;

  typedef struct packed {
    logic [SidxW-1:0]        start;  // sample index of the first FFT input
    logic signed [MoveW-1:0] move;   // window offset from the phase reference
    zb_sym_desc_t            desc;
  } zb_win_cmd_t;

  typedef struct packed {
    logic signed [FdW-1:0]   re;
    logic signed [FdW-1:0]   im;
    logic [CarW-1:0]         car;   // active carrier index from 0
    logic                    sos;
    logic                    eos;
    zb_mark_e                mark;  // marker beats carry no carrier
    logic signed [MoveW-1:0] move;  // window offset from the phase reference
    zb_sym_desc_t            desc;
  } zb_fd_beat_t;

  // class of a taken carrier beat, one clock after the beat
  typedef struct packed {
    logic cont;     // on the continual pilot list of a data symbol
    logic sym_ref;  // pilot reference bit of the symbol
  } zb_car_tag_t;

  typedef struct packed {
    logic signed [FdW-1:0] re;     // cell as stored, not derotated
    logic signed [FdW-1:0] im;
    logic signed [HW-1:0]  h1_re;
    logic signed [HW-1:0]  h1_im;
    logic signed [HW-1:0]  h2_re;
    logic signed [HW-1:0]  h2_im;
    logic [PhaseW-1:0]     phase;  // common phase of the cell's symbol
    logic [CarW-1:0]       car;
    logic                  sos;
    logic                  eos;
    zb_mark_e              mark;
    zb_sym_desc_t          desc;
  } zb_cell_beat_t;

  localparam int OutUserW = 64;

  typedef struct packed {
    logic [3:0]      rsvd;
    logic            csi_default;  // CSI from NOISE_VAR before any measured symbol
    logic            aborted;      // terminating beat after a soft reset
    logic            erased;
    logic            cell_form;    // tdata holds an equalized cell
    logic [1:0]      pair;         // bit-pair position in the cell
    zb_slot_e        slot;
    logic [FrmW-1:0] frame_idx;
    logic [SymW-1:0] sym_idx;
    logic [CarW-1:0] car;
    logic [CsiW-1:0] csi;
  } zb_out_user_t;

  typedef struct packed {
    logic signed [LlrW-1:0] llr_q;
    logic signed [LlrW-1:0] llr_i;
  } zb_out_data_t;

  // ===========================================================================
  // Events between units
  // ===========================================================================
  typedef struct packed {
    logic [SidxW-1:0]         end_idx;   // index of the first sample after P1
    logic [2:0]               s1;
    logic [3:0]               s2;
    logic signed [7:0]        int_off;   // P1 carriers
    logic signed [PhaseW-1:0] frac_off;  // correlator angle over 1024 samples
    logic [MetricW-1:0]       metric;
    logic                     ok;        // both decodes above threshold
  } zb_p1_res_t;

  typedef struct packed {
    zb_guard_e        guard;
    logic             found;
    logic [SidxW-1:0] grid_start;  // start of the first symbol after P1
    logic [SymW-1:0]  first_sym;   // first symbol whose slot the timer runs
  } zb_guard_res_t;

  // one slot boundary of the window timer
  typedef struct packed {
    logic [SidxW-1:0] start;
    zb_sym_desc_t     desc;
  } zb_tick_t;

  // differential phase sum of one symbol against the previous one
  typedef struct packed {
    logic signed [PowW-1:0] re;
    logic signed [PowW-1:0] im;
    logic [PowW-1:0]        norm;   // sum of the term amplitudes
    logic [PowW-1:0]        total;  // sum of the band sum amplitudes
    logic [SeqW-1:0]        seq;
  } zb_diff_t;

  // common phase of one symbol, accumulated from the first symbol of the run
  typedef struct packed {
    logic [PhaseW-1:0] phase;
    logic [SeqW-1:0]   seq;
  } zb_cpe_t;

  // per-symbol error and signal power at the equalizer output
  typedef struct packed {
    logic [PowW-1:0] err;
    logic [PowW-1:0] sig;
    logic [15:0]     cells;
    logic [SymW-1:0] sym_idx;
    logic [FrmW-1:0] frame_idx;
  } zb_err_t;

  // ===========================================================================
  // Table write bus
  // ===========================================================================
  typedef enum logic [3:0] {
    TBL_NONE     = 4'd0,
    TBL_P1_CDS   = 4'd1,  // P1 carrier distribution, 1 bit per carrier
    TBL_P1_MSS   = 4'd2,  // P1 scrambling, 384 bits
    TBL_P1_S1    = 4'd3,  // 8 patterns of 64 bits
    TBL_P1_S2    = 4'd4,  // 16 patterns of 256 bits
    TBL_CAR_REF  = 4'd5,  // pilot carrier reference bits, 1 per carrier
    TBL_SYM_REF  = 4'd6,  // pilot symbol reference bits, 1 per symbol
    TBL_CP_POS   = 4'd7,  // continual pilot carriers, sorted list
    TBL_RES_POS  = 4'd8,  // reserved carriers, sorted list
    TBL_FI_TAPS  = 4'd9,  // frequency interpolation taps
    TBL_MISO_REF = 4'd10  // second-group pilot sign bits
  } zb_tbl_e;

  typedef struct packed {
    zb_tbl_e             tbl;
    logic                bank;
    logic [TblAddrW-1:0] addr;
    logic [31:0]         data;
  } zb_tbl_wr_t;

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================
  typedef struct packed {
    logic [CellW-1:0] start;      // first frame cell of the segment
    zb_const_e        cons;
    logic             rotated;
    logic [15:0]      fec_cells;  // FEC block length in cells
  } zb_seg_t;

  typedef struct packed {
    zb_fft_size_e         fft_size;
    zb_guard_e            guard;
    logic                 miso;
    logic                 ext;
    zb_dx_e               dx;
    zb_dy_e               dy;
    logic [7:0]           n_p2;
    logic [SymW-1:0]      l_data;
    logic                 fc_present;
    logic [15:0]          c_p2;          // data cells per P2 symbol
    logic [15:0]          c_data;        // data cells per data symbol
    logic [15:0]          c_fc;          // data cells per frame-closing symbol
    logic [23:0]          fef_len;       // samples
    logic [7:0]           fef_interval;  // T2 frames between FEFs, 0 none
    logic [15:0]          boost_sp;      // pilot amplitudes, unsigned Q2.14
    logic [15:0]          boost_cp;
    logic [15:0]          boost_p2;
    logic [15:0]          ti_weight;     // Dy 16 recursive average weight, Q0.16
    logic [4:0]           n_seg;
    zb_seg_t [SegMax-1:0] seg;
  } zb_bank_t;

  typedef struct packed {
    logic                   run;
    logic                   hold_loops;
    logic                   hold_noise;
    logic                   hold_window;
    logic                   cell_form;
    logic [MetricW-1:0]     p1_threshold;    // normalized, Q0.16
    logic [MetricW-1:0]     s_threshold;     // S1/S2 decode metric, Q0.16
    logic [5:0]             p1_range;        // integer search, P1 carriers
    logic [RatioW-1:0]      ratio;           // resampler nominal ratio
    logic signed [NcoW-1:0] nco_freq;        // host carrier offset
    logic [PowW-1:0]        noise_var;       // host noise variance
    logic [15:0]            l1pre_cells;     // default BPSK cells in P2
    logic [7:0]             guard_syms;      // symbols tried before giving up
    logic [3:0]             p1_miss_max;
    logic [7:0]             win_advance;     // FFT window moved into the guard, samples
    logic [7:0]             dp_interval;     // symbols between delay-profile jobs
    logic [MetricW-1:0]     dp_threshold;    // path level against the strongest, Q0.16
    logic [7:0]             loss_syms;       // weak guard symbols before lock is lost
    logic [MetricW-1:0]     loss_threshold;  // normalised correlation, Q4.12
    zb_bank_t [1:0]         bank;
  } zb_cfg_t;

  // ===========================================================================
  // Window control and tracking status
  // ===========================================================================
  typedef struct packed {
    logic                     lost;           // pulse, guard metric weak for loss_syms symbols
    logic                     profile_done;   // pulse, a delay profile placed the window
    logic                     profile_abort;  // pulse, a P1 aborted a profile job
    logic signed [MoveW-1:0]  fine_timing;    // guard peak against the window, samples
    logic signed [PhaseW-1:0] frac_off;       // cyclic-prefix correlation phase
    logic [MetricW-1:0]       guard_metric;
    logic signed [MoveW-1:0]  path_first;     // earliest path against the grid, samples
    logic signed [MoveW-1:0]  path_last;      // latest path against the grid, samples
  } zb_win_stat_t;

  // time-interpolated grid value of the channel estimator, for the delay profile
  typedef struct packed {
    logic signed [HW-1:0] re;
    logic signed [HW-1:0] im;
    logic                 first;         // grid index 0 of a symbol
    logic [CarW-1:0]      grid_last;     // last grid index of the symbol
    logic [1:0]           spacing_log2;  // grid spacing 3 * 2**spacing_log2 carriers
    zb_sym_desc_t         desc;
  } zb_dp_tap_t;

  // aux transform of the P1 detector, lent to window control
  typedef struct packed {
    logic                    req;
    logic                    clr;
    logic                    flush;
    logic                    load_valid;
    logic [9:0]              load_pos;
    logic signed [1:0][15:0] load_re;
    logic signed [1:0][15:0] load_im;
    logic                    start;
    logic                    rd_valid;
    logic [9:0]              rd_bin;
  } zb_aux_req_t;

  // path arc of a delay profile, in scan positions from ref_bin
  typedef struct packed {
    logic signed [11:0] arc_first;  // earliest hit of the reading
    logic signed [11:0] arc_last;   // latest hit of the reading
    logic signed [11:0] arc_peak;   // peak of the earliest path
    logic signed [25:0] ref_bin;
    logic signed [3:0]  bin_log2;   // one bin is 2**bin_log2 / 3 samples
    logic [13:0]        guard;
    logic               miso;       // profiled symbol is a MISO symbol
  } zb_dp_res_t;

  typedef struct packed {
    logic               gnt;
    logic               recall;    // pulse, a P1 peak took the transform back
    logic               done;
    logic               rd_valid;
    logic signed [15:0] rd_re;
    logic signed [15:0] rd_im;
  } zb_aux_rsp_t;

  typedef struct packed {
    logic              int_slip;  // pulse, residual integer carrier offset seen
    logic signed [7:0] int_off;   // data carriers
  } zb_track_stat_t;

  // ===========================================================================
  // Mode helpers
  // ===========================================================================
  function automatic int unsigned fft_log2(zb_fft_size_e size);
    return 10 + int'(size);
  endfunction

  function automatic logic [CarW:0] fft_carriers(zb_fft_size_e size, logic ext);
    case (size)
      FFT_1K:  return (CarW + 1)'(853);
      FFT_2K:  return (CarW + 1)'(1705);
      FFT_4K:  return (CarW + 1)'(3409);
      FFT_8K:  return ext ? (CarW + 1)'(6913) : (CarW + 1)'(6817);
      FFT_16K: return ext ? (CarW + 1)'(13921) : (CarW + 1)'(13633);
      default: return ext ? (CarW + 1)'(27841) : (CarW + 1)'(27265);
    endcase
  endfunction

  // guard samples for N = 2**log2
  function automatic logic [13:0] guard_len(zb_fft_size_e size, zb_guard_e guard);
    logic [15:0] n;
    n = 16'(1) << (10 + int'(size));
    case (guard)
      GI_1_128:  return 14'(n >> 7);
      GI_1_32:   return 14'(n >> 5);
      GI_1_16:   return 14'(n >> 4);
      GI_19_256: return 14'((n >> 8) * 16'd19);
      GI_1_8:    return 14'(n >> 3);
      GI_19_128: return 14'((n >> 7) * 16'd19);
      default:   return 14'(n >> 2);
    endcase
  endfunction

  function automatic zb_s1_kind_e s1_kind(logic [2:0] s1);
    case (s1)
      3'd0:    return S1_T2_SISO;
      3'd1:    return S1_T2_MISO;
      3'd2:    return S1_FEF;
      default: return S1_OTHER;
    endcase
  endfunction

  // S2 bits 3:1 give FFT size and guard group, bit 0 marks mixed frames
  function automatic zb_fft_size_e s2_fft(logic [2:0] s2_mode);
    case (s2_mode)
      3'd0:    return FFT_2K;
      3'd1:    return FFT_8K;
      3'd2:    return FFT_4K;
      3'd3:    return FFT_1K;
      3'd4:    return FFT_16K;
      3'd5:    return FFT_32K;
      3'd6:    return FFT_8K;
      default: return FFT_32K;
    endcase
  endfunction

  // guards that window control tests for an S2 code, bit i for zb_guard_e i
  function automatic logic [6:0] s2_guard_mask(logic [2:0] s2_mode);
    case (s2_mode)
      3'd1:    return 7'b1010110;
      3'd5:    return 7'b0010110;
      3'd6:    return 7'b0101001;
      3'd7:    return 7'b0101001;
      default: return 7'b1111111;
    endcase
  endfunction

endpackage
