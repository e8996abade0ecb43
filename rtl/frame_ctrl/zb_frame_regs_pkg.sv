// =============================================================================
// zb_frame_regs_pkg.sv : register addresses, fields and reset values
// =============================================================================

package zb_frame_regs_pkg;

  import zb_pkg::*;

  localparam int RegAddrW = 12;  // byte offset inside the register window

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam logic [RegAddrW-1:0] RegId = 12'h000;
  localparam logic [RegAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [RegAddrW-1:0] RegStatus = 12'h008;
  localparam logic [RegAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [RegAddrW-1:0] RegIrqMask = 12'h010;
  localparam logic [RegAddrW-1:0] RegCntClear = 12'h014;
  localparam logic [RegAddrW-1:0] RegBankStatus = 12'h018;
  localparam logic [RegAddrW-1:0] RegP1Thresh = 12'h020;
  localparam logic [RegAddrW-1:0] RegP1Range = 12'h024;
  localparam logic [RegAddrW-1:0] RegP1Last0 = 12'h028;
  localparam logic [RegAddrW-1:0] RegP1Last1 = 12'h02C;
  localparam logic [RegAddrW-1:0] RegP1Last2 = 12'h030;
  localparam logic [RegAddrW-1:0] RegRatio = 12'h040;
  localparam logic [RegAddrW-1:0] RegNcoFreq = 12'h044;
  localparam logic [RegAddrW-1:0] RegNoiseVar = 12'h048;
  localparam logic [RegAddrW-1:0] RegL1Pre = 12'h04C;
  localparam logic [RegAddrW-1:0] RegAcq = 12'h050;
  localparam logic [RegAddrW-1:0] RegWinAdvance = 12'h054;
  localparam logic [RegAddrW-1:0] RegDpCfg = 12'h058;
  localparam logic [RegAddrW-1:0] RegLossCfg = 12'h05C;
  localparam logic [RegAddrW-1:0] RegWinTiming = 12'h060;
  localparam logic [RegAddrW-1:0] RegWinMetric = 12'h064;
  localparam logic [RegAddrW-1:0] RegWinPaths = 12'h068;
  localparam logic [RegAddrW-1:0] RegTrackStat = 12'h06C;
  localparam logic [RegAddrW-1:0] RegCntBase = 12'h080;
  localparam logic [RegAddrW-1:0] RegMerLast = 12'h0C0;
  localparam logic [RegAddrW-1:0] RegMerPtr = 12'h0C4;
  localparam logic [RegAddrW-1:0] RegMerHist = 12'h100;
  localparam logic [RegAddrW-1:0] RegBankMode = 12'h200;
  localparam logic [RegAddrW-1:0] RegBankLen = 12'h204;
  localparam logic [RegAddrW-1:0] RegBankCells0 = 12'h208;
  localparam logic [RegAddrW-1:0] RegBankCells1 = 12'h20C;
  localparam logic [RegAddrW-1:0] RegBankFefLen = 12'h210;
  localparam logic [RegAddrW-1:0] RegBankFefInt = 12'h214;
  localparam logic [RegAddrW-1:0] RegBankBoost0 = 12'h218;
  localparam logic [RegAddrW-1:0] RegBankBoost1 = 12'h21C;
  localparam logic [RegAddrW-1:0] RegBankCommit = 12'h220;
  localparam logic [RegAddrW-1:0] RegSegBase = 12'h280;  // start, then form, per segment

  localparam int MerHistDepth = 16;

  // ===========================================================================
  // Counters
  // ===========================================================================
  typedef enum logic [3:0] {
    CNT_OVERFLOW      = 4'd0,
    CNT_P1_LOW        = 4'd1,
    CNT_P1_MISS       = 4'd2,
    CNT_GUARD_FAIL    = 4'd3,
    CNT_UNSUPPORTED   = 4'd4,
    CNT_SAT           = 4'd5,
    CNT_COMMIT_REJECT = 4'd6,
    CNT_PARAM_NEEDED  = 4'd7,
    CNT_APB_ERR       = 4'd8,
    CNT_FRAMES        = 4'd9,
    CNT_LOSS          = 4'd10,
    CNT_INT_SLIP      = 4'd11,
    CNT_FEF           = 4'd12,
    CNT_PROFILES      = 4'd13,
    CNT_PROFILE_ABORT = 4'd14
  } zb_cnt_e;

  localparam int NumCnt = 15;

  // ===========================================================================
  // Interrupt bits
  // ===========================================================================
  typedef enum logic [3:0] {
    IRQ_OVERFLOW      = 4'd0,
    IRQ_P1_LOW        = 4'd1,
    IRQ_P1_MISS       = 4'd2,
    IRQ_GUARD_FAIL    = 4'd3,
    IRQ_UNSUPPORTED   = 4'd4,
    IRQ_SAT           = 4'd5,
    IRQ_COMMIT_REJECT = 4'd6,
    IRQ_PARAM_NEEDED  = 4'd7,
    IRQ_APB_ERR       = 4'd8,
    IRQ_LOCK_GAINED   = 4'd9,
    IRQ_LOCK_LOST     = 4'd10,
    IRQ_COMMIT_DONE   = 4'd11,
    IRQ_LOSS          = 4'd12,
    IRQ_INT_SLIP      = 4'd13
  } zb_irq_e;

  localparam int NumIrq = 14;

  // ===========================================================================
  // Frame states, as seen in STATUS
  // ===========================================================================
  typedef enum logic [1:0] {
    FS_IDLE   = 2'd0,
    FS_SEARCH = 2'd1,
    FS_GUARD  = 2'd2,
    FS_TRACK  = 2'd3
  } zb_frame_state_e;

  // ===========================================================================
  // Commit reject reasons, as seen in BANK_STATUS
  // ===========================================================================
  typedef enum logic [3:0] {
    REJ_NONE     = 4'd0,
    REJ_FFT      = 4'd1,  // FFT size unknown or not in this build
    REJ_GUARD    = 4'd2,  // guard code unknown
    REJ_MISO     = 4'd3,  // MISO in the Small build
    REJ_EXT      = 4'd4,  // extended carriers in the Small build or below 8K
    REJ_PILOTS   = 4'd5,  // Dx and Dy combination not allowed
    REJ_N_P2     = 4'd6,  // P2 count differs from the FFT size
    REJ_CELLS    = 4'd7,  // zero cell count
    REJ_SEG_NUM  = 4'd8,  // segment count 0 or above 16
    REJ_SEG_FORM = 4'd9   // first start not 0, starts not rising, bad form
  } zb_reject_e;

  // ===========================================================================
  // Field positions
  // ===========================================================================
  // ID
  localparam logic [15:0] IdMagic = 16'h5A42;
  localparam logic [7:0] IdVersion = 8'h01;

  // CTRL
  localparam int CtrlRunBit = 0;
  localparam int CtrlSoftRstBit = 1;
  localparam int CtrlHoldLoopsBit = 2;
  localparam int CtrlHoldNoiseBit = 3;
  localparam int CtrlHoldWindowBit = 4;
  localparam int CtrlCellFormBit = 5;
  localparam logic [31:0] CtrlWritable = 32'h0000_003F;

  // STATUS
  localparam int StatusLockBit = 0;
  localparam int StatusStateLsb = 1;  // 2 bits
  localparam int StatusParamNeededBit = 3;
  localparam int StatusSoftRstBit = 4;
  localparam int StatusActiveBankBit = 5;
  localparam int StatusActiveValidBit = 6;
  localparam int StatusShadowBankBit = 7;
  localparam int StatusShadowBusyBit = 8;
  localparam int StatusFefBit = 9;
  localparam int StatusFftLsb = 12;  // 3 bits
  localparam int StatusGuardLsb = 16;  // 3 bits
  localparam int StatusMisoBit = 19;
  localparam int StatusFrameLsb = 24;  // 8 bits

  // BANK_STATUS
  localparam int BankCommittedBit = 0;
  localparam int BankCommittedIdxBit = 1;
  localparam int BankRejectedBit = 2;
  localparam int BankReasonLsb = 4;  // 4 bits
  localparam int BankCommittedFftLsb = 8;  // 3 bits
  localparam int BankCommittedGuardLsb = 12;  // 3 bits
  localparam int BankCommittedMisoBit = 15;

  // P1_THRESH, P1_RANGE, ACQ
  localparam int P1ThreshLsb = 0;
  localparam int SThreshLsb = 16;
  localparam int AcqGuardSymsLsb = 0;  // 8 bits
  localparam int AcqMissMaxLsb = 8;  // 4 bits

  // DP_CFG, LOSS_CFG
  localparam int DpIntervalLsb = 0;  // 8 bits
  localparam int DpThreshLsb = 16;  // 16 bits
  localparam int LossSymsLsb = 0;  // 8 bits
  localparam int LossThreshLsb = 16;  // 16 bits

  // WIN_TIMING, WIN_METRIC, WIN_PATHS, TRACK_STAT
  localparam int WinFineLsb = 0;  // 16 bits, signed
  localparam int WinFracLsb = 16;  // 16 bits, signed
  localparam int WinGuardLsb = 0;  // 16 bits
  localparam int WinFirstLsb = 0;  // 16 bits, signed
  localparam int WinLastLsb = 16;  // 16 bits, signed
  localparam int TrackIntLsb = 0;  // 8 bits, signed
  localparam int NumStat = 4;  // status words from window control and tracking

  // P1_LAST0, P1_LAST1, P1_LAST2 (end index)
  localparam int P1LastS1Lsb = 0;  // 3 bits
  localparam int P1LastS2Lsb = 4;  // 4 bits
  localparam int P1LastIntLsb = 8;  // 8 bits, signed
  localparam int P1LastMetricLsb = 16;  // 16 bits
  localparam int P1LastFracLsb = 0;  // 16 bits, signed
  localparam int P1LastOkBit = 16;
  localparam int P1LastValidBit = 31;

  // MER_LAST and history entries
  localparam int MerValueLsb = 0;  // 16 bits, Q8.8 dB
  localparam int MerSymLsb = 16;  // 12 bits
  localparam int MerFrameLsb = 28;  // 4 low bits of the frame index

  // BANK_MODE
  localparam int ModeFftLsb = 0;  // 3 bits
  localparam int ModeGuardLsb = 4;  // 3 bits
  localparam int ModeMisoBit = 8;
  localparam int ModeExtBit = 9;
  localparam int ModeDxLsb = 12;  // 2 bits
  localparam int ModeDyLsb = 16;  // 2 bits
  localparam int ModeFcBit = 20;
  localparam int ModeNSegLsb = 24;  // 5 bits

  // BANK_LEN
  localparam int LenLDataLsb = 0;  // 12 bits
  localparam int LenNP2Lsb = 16;  // 8 bits

  // SEG_FORM
  localparam int SegConsLsb = 0;  // 3 bits
  localparam int SegRotBit = 4;
  localparam int SegFecLsb = 16;  // 16 bits

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam logic [31:0] ResetCtrl = 32'h0000_0000;
  localparam logic [31:0] ResetIrqMask = 32'h0000_0000;
  localparam logic [31:0] ResetP1Thresh = 32'h8000_7333;
  localparam logic [31:0] ResetP1Range = 32'h0000_0008;
  localparam logic [31:0] ResetRatio = 32'h1004_1893;  // 1.001
  localparam logic [31:0] ResetNcoFreq = 32'h0000_0000;
  localparam logic [31:0] ResetNoiseVar = 32'h0002_8F5C;
  localparam logic [31:0] ResetL1Pre = 32'h0000_0730;  // 1840 cells
  localparam logic [31:0] ResetAcq = 32'h0000_0304;
  localparam logic [31:0] ResetWinAdvance = 32'h0000_00FF;
  localparam logic [31:0] ResetDpCfg = 32'h0800_0008;
  localparam logic [31:0] ResetLossCfg = 32'h2400_0002;

  // ===========================================================================
  // Table windows
  // ===========================================================================
  // words accepted in each window, indexed by table id
  function automatic logic [TblAddrW:0] tbl_words(zb_tbl_e tbl);
    case (tbl)
      TBL_P1_CDS:   return (TblAddrW + 1)'(27);
      TBL_P1_MSS:   return (TblAddrW + 1)'(12);
      TBL_P1_S1:    return (TblAddrW + 1)'(16);
      TBL_P1_S2:    return (TblAddrW + 1)'(128);
      TBL_CAR_REF:  return (TblAddrW + 1)'((KMax + 31) / 32);
      TBL_SYM_REF:  return (TblAddrW + 1)'(128);
      TBL_CP_POS:   return (TblAddrW + 1)'(1024);
      TBL_RES_POS:  return (TblAddrW + 1)'(512);
      TBL_FI_TAPS:  return (TblAddrW + 1)'(256);
      TBL_MISO_REF: return (TblAddrW + 1)'((KMax + 31) / 32);
      default:      return '0;
    endcase
  endfunction

  // P1 tables have one bank and are locked while the receiver runs
  function automatic logic tbl_is_p1(zb_tbl_e tbl);
    return (tbl == TBL_P1_CDS) || (tbl == TBL_P1_MSS) || (tbl == TBL_P1_S1) || (tbl == TBL_P1_S2);
  endfunction

  // P2 symbols per frame for each FFT size
  function automatic logic [7:0] n_p2_of(zb_fft_size_e size);
    case (size)
      FFT_1K:  return 8'd16;
      FFT_2K:  return 8'd8;
      FFT_4K:  return 8'd4;
      FFT_8K:  return 8'd2;
      default: return 8'd1;
    endcase
  endfunction

endpackage
