// =============================================================================
// tb_frame_pkg.sv : frame testbench log, register header and APB host
// =============================================================================

package tb_frame_pkg;
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;

  // ===========================================================================
  // Error log
  // ===========================================================================
  class tb_log;
    static int    errors = 0;
    static string section = "";

    static function void check(input bit cond, input string msg);
      if (!cond) begin
        errors++;
        $display("%t FAIL [%s] %s", $time, section, msg);
      end
    endfunction
  endclass

  // ===========================================================================
  // Register header
  // ===========================================================================
  // The header is read at run time, so a stale or hand-edited header fails
  // here rather than in software.
  class tb_header;
    static int unsigned value[string];
    static bit          checked[string];

    static function int unsigned field_mask(input int lsb, input int width);
      return 32'(((64'd1 << width) - 1) << lsb);
    endfunction

    static task automatic load(input string path);
      int          fd;
      string       line;
      string       name;
      string       text;
      int          count;
      int unsigned number;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_log::check(1'b0, {"cannot open ", path});
        return;
      end
      while (!$feof(
          fd
      )) begin
        line = "";
        void'($fgets(line, fd));
        name  = "";
        text  = "";
        count = $sscanf(line, "#define %s %s", name, text);
        // function-like macros are built from the plain ones and are not checked
        if (count != 2 || name.len() < 3 || name.substr(0, 2) != "ZB_") continue;
        if (text.len() > 0 && (text[text.len()-1] == "u" || text[text.len()-1] == "U")) begin
          text = text.substr(0, text.len() - 2);
        end
        if (text.len() > 2 && text.substr(0, 1) == "0x") begin
          void'($sscanf(text.substr(2, text.len() - 1), "%h", number));
        end else if (text.len() > 0 && text[0] >= "0" && text[0] <= "9") begin
          void'($sscanf(text, "%d", number));
        end else begin
          continue;
        end
        value[name] = number;
      end
      $fclose(fd);
    endtask

    static function int unsigned get(input string name);
      if (!value.exists(name)) begin
        tb_log::check(1'b0, {"header lacks ", name});
        return 0;
      end
      return value[name];
    endfunction

    static function void hchk(input string name, input longint unsigned rtl);
      int unsigned number;
      number = get(name);
      checked[name] = 1'b1;
      tb_log::check(number == 32'(rtl), $sformatf(
                    "header %s = 0x%08x, RTL gives 0x%08x", name, number, 32'(rtl)));
    endfunction

    static function logic [31:0] field(input logic [31:0] word, input string name);
      return (word & get({name, "_MASK"})) >> get({name, "_SHIFT"});
    endfunction

    static task automatic check_all();

      // offsets
      hchk("ZB_REG_ID", 64'(RegId));
      hchk("ZB_REG_CTRL", 64'(RegCtrl));
      hchk("ZB_REG_STATUS", 64'(RegStatus));
      hchk("ZB_REG_IRQ_STATUS", 64'(RegIrqStatus));
      hchk("ZB_REG_IRQ_MASK", 64'(RegIrqMask));
      hchk("ZB_REG_CNT_CLEAR", 64'(RegCntClear));
      hchk("ZB_REG_BANK_STATUS", 64'(RegBankStatus));
      hchk("ZB_REG_P1_THRESH", 64'(RegP1Thresh));
      hchk("ZB_REG_P1_RANGE", 64'(RegP1Range));
      hchk("ZB_REG_P1_LAST0", 64'(RegP1Last0));
      hchk("ZB_REG_P1_LAST1", 64'(RegP1Last1));
      hchk("ZB_REG_P1_LAST2", 64'(RegP1Last2));
      hchk("ZB_REG_RATIO", 64'(RegRatio));
      hchk("ZB_REG_NCO_FREQ", 64'(RegNcoFreq));
      hchk("ZB_REG_NOISE_VAR", 64'(RegNoiseVar));
      hchk("ZB_REG_L1PRE", 64'(RegL1Pre));
      hchk("ZB_REG_ACQ", 64'(RegAcq));
      hchk("ZB_REG_WIN_ADVANCE", 64'(RegWinAdvance));
      hchk("ZB_REG_DP_CFG", 64'(RegDpCfg));
      hchk("ZB_REG_LOSS_CFG", 64'(RegLossCfg));
      hchk("ZB_REG_WIN_TIMING", 64'(RegWinTiming));
      hchk("ZB_REG_WIN_METRIC", 64'(RegWinMetric));
      hchk("ZB_REG_WIN_PATHS", 64'(RegWinPaths));
      hchk("ZB_REG_TRACK_STAT", 64'(RegTrackStat));
      hchk("ZB_REG_MER_LAST", 64'(RegMerLast));
      hchk("ZB_REG_MER_PTR", 64'(RegMerPtr));
      hchk("ZB_REG_MER_HIST0", 64'(RegMerHist));
      hchk("ZB_REG_BANK_MODE", 64'(RegBankMode));
      hchk("ZB_REG_BANK_LEN", 64'(RegBankLen));
      hchk("ZB_REG_BANK_CELLS0", 64'(RegBankCells0));
      hchk("ZB_REG_BANK_CELLS1", 64'(RegBankCells1));
      hchk("ZB_REG_BANK_FEF_LEN", 64'(RegBankFefLen));
      hchk("ZB_REG_BANK_FEF_INT", 64'(RegBankFefInt));
      hchk("ZB_REG_BANK_BOOST0", 64'(RegBankBoost0));
      hchk("ZB_REG_BANK_BOOST1", 64'(RegBankBoost1));
      hchk("ZB_REG_BANK_COMMIT", 64'(RegBankCommit));
      hchk("ZB_REG_SEG_START0", 64'(RegSegBase));
      hchk("ZB_REG_SEG_FORM0", 64'(RegSegBase + 4));
      hchk("ZB_MER_HIST_DEPTH", 64'(MerHistDepth));
      hchk("ZB_SEG_MAX", 64'(SegMax));
      hchk("ZB_SEG_STRIDE", 64'(8));

      // counters
      hchk("ZB_REG_CNT_OVERFLOW", 64'(RegCntBase + 4 * CNT_OVERFLOW));
      hchk("ZB_REG_CNT_P1_LOW", 64'(RegCntBase + 4 * CNT_P1_LOW));
      hchk("ZB_REG_CNT_P1_MISS", 64'(RegCntBase + 4 * CNT_P1_MISS));
      hchk("ZB_REG_CNT_GUARD_FAIL", 64'(RegCntBase + 4 * CNT_GUARD_FAIL));
      hchk("ZB_REG_CNT_UNSUPPORTED", 64'(RegCntBase + 4 * CNT_UNSUPPORTED));
      hchk("ZB_REG_CNT_SAT", 64'(RegCntBase + 4 * CNT_SAT));
      hchk("ZB_REG_CNT_COMMIT_REJECT", 64'(RegCntBase + 4 * CNT_COMMIT_REJECT));
      hchk("ZB_REG_CNT_PARAM_NEEDED", 64'(RegCntBase + 4 * CNT_PARAM_NEEDED));
      hchk("ZB_REG_CNT_APB_ERR", 64'(RegCntBase + 4 * CNT_APB_ERR));
      hchk("ZB_REG_CNT_FRAMES", 64'(RegCntBase + 4 * CNT_FRAMES));
      hchk("ZB_REG_CNT_LOSS", 64'(RegCntBase + 4 * CNT_LOSS));
      hchk("ZB_REG_CNT_INT_SLIP", 64'(RegCntBase + 4 * CNT_INT_SLIP));
      hchk("ZB_REG_CNT_FEF", 64'(RegCntBase + 4 * CNT_FEF));
      hchk("ZB_REG_CNT_PROFILES", 64'(RegCntBase + 4 * CNT_PROFILES));
      hchk("ZB_REG_CNT_PROFILE_ABORT", 64'(RegCntBase + 4 * CNT_PROFILE_ABORT));

      // ID
      hchk("ZB_ID_LARGE_MASK", 64'(32'h1));
      hchk("ZB_ID_LARGE_SHIFT", 64'(0));
      hchk("ZB_ID_FFTMAX_MASK", 64'(field_mask(4, 4)));
      hchk("ZB_ID_FFTMAX_SHIFT", 64'(4));
      hchk("ZB_ID_VERSION_MASK", 64'(field_mask(8, 8)));
      hchk("ZB_ID_VERSION_SHIFT", 64'(8));
      hchk("ZB_ID_MAGIC_MASK", 64'(field_mask(16, 16)));
      hchk("ZB_ID_MAGIC_SHIFT", 64'(16));
      hchk("ZB_ID_MAGIC", 64'(IdMagic));
      hchk("ZB_ID_VERSION", 64'(IdVersion));
      hchk("ZB_ID_RESET_LARGE", 64'({IdMagic, IdVersion, 4'd15, 4'd1}));
      hchk("ZB_ID_RESET_SMALL", 64'({IdMagic, IdVersion, 4'd14, 4'd0}));

      // CTRL
      hchk("ZB_CTRL_RUN", 64'(1 << CtrlRunBit));
      hchk("ZB_CTRL_SOFT_RST", 64'(1 << CtrlSoftRstBit));
      hchk("ZB_CTRL_HOLD_LOOPS", 64'(1 << CtrlHoldLoopsBit));
      hchk("ZB_CTRL_HOLD_NOISE", 64'(1 << CtrlHoldNoiseBit));
      hchk("ZB_CTRL_HOLD_WINDOW", 64'(1 << CtrlHoldWindowBit));
      hchk("ZB_CTRL_CELL_FORM", 64'(1 << CtrlCellFormBit));
      hchk("ZB_CTRL_RESET", 64'(ResetCtrl));

      // STATUS
      hchk("ZB_STATUS_LOCK", 64'(1 << StatusLockBit));
      hchk("ZB_STATUS_STATE_MASK", 64'(field_mask(StatusStateLsb, 2)));
      hchk("ZB_STATUS_STATE_SHIFT", 64'(StatusStateLsb));
      hchk("ZB_STATUS_PARAM_NEEDED", 64'(1 << StatusParamNeededBit));
      hchk("ZB_STATUS_SOFT_RST", 64'(1 << StatusSoftRstBit));
      hchk("ZB_STATUS_ACTIVE_BANK", 64'(1 << StatusActiveBankBit));
      hchk("ZB_STATUS_ACTIVE_VALID", 64'(1 << StatusActiveValidBit));
      hchk("ZB_STATUS_SHADOW_BANK", 64'(1 << StatusShadowBankBit));
      hchk("ZB_STATUS_SHADOW_BUSY", 64'(1 << StatusShadowBusyBit));
      hchk("ZB_STATUS_FEF", 64'(1 << StatusFefBit));
      hchk("ZB_STATUS_FFT_MASK", 64'(field_mask(StatusFftLsb, 3)));
      hchk("ZB_STATUS_FFT_SHIFT", 64'(StatusFftLsb));
      hchk("ZB_STATUS_GUARD_MASK", 64'(field_mask(StatusGuardLsb, 3)));
      hchk("ZB_STATUS_GUARD_SHIFT", 64'(StatusGuardLsb));
      hchk("ZB_STATUS_MISO", 64'(1 << StatusMisoBit));
      hchk("ZB_STATUS_FRAME_MASK", 64'(field_mask(StatusFrameLsb, FrmW)));
      hchk("ZB_STATUS_FRAME_SHIFT", 64'(StatusFrameLsb));
      hchk("ZB_STATE_IDLE", 64'(FS_IDLE));
      hchk("ZB_STATE_SEARCH", 64'(FS_SEARCH));
      hchk("ZB_STATE_GUARD", 64'(FS_GUARD));
      hchk("ZB_STATE_TRACK", 64'(FS_TRACK));

      // interrupts
      hchk("ZB_IRQ_OVERFLOW", 64'(1 << IRQ_OVERFLOW));
      hchk("ZB_IRQ_P1_LOW", 64'(1 << IRQ_P1_LOW));
      hchk("ZB_IRQ_P1_MISS", 64'(1 << IRQ_P1_MISS));
      hchk("ZB_IRQ_GUARD_FAIL", 64'(1 << IRQ_GUARD_FAIL));
      hchk("ZB_IRQ_UNSUPPORTED", 64'(1 << IRQ_UNSUPPORTED));
      hchk("ZB_IRQ_SAT", 64'(1 << IRQ_SAT));
      hchk("ZB_IRQ_COMMIT_REJECT", 64'(1 << IRQ_COMMIT_REJECT));
      hchk("ZB_IRQ_PARAM_NEEDED", 64'(1 << IRQ_PARAM_NEEDED));
      hchk("ZB_IRQ_APB_ERR", 64'(1 << IRQ_APB_ERR));
      hchk("ZB_IRQ_LOCK_GAINED", 64'(1 << IRQ_LOCK_GAINED));
      hchk("ZB_IRQ_LOCK_LOST", 64'(1 << IRQ_LOCK_LOST));
      hchk("ZB_IRQ_COMMIT_DONE", 64'(1 << IRQ_COMMIT_DONE));
      hchk("ZB_IRQ_LOSS", 64'(1 << IRQ_LOSS));
      hchk("ZB_IRQ_INT_SLIP", 64'(1 << IRQ_INT_SLIP));
      hchk("ZB_IRQ_ALL", 64'((1 << NumIrq) - 1));
      hchk("ZB_IRQ_MASK_RESET", 64'(ResetIrqMask));
      hchk("ZB_CNT_CLEAR_ALL", 64'(1));
      hchk("ZB_BANK_COMMIT_GO", 64'(1));

      // BANK_STATUS and reject codes
      hchk("ZB_BANK_COMMITTED", 64'(1 << BankCommittedBit));
      hchk("ZB_BANK_COMMITTED_IDX", 64'(1 << BankCommittedIdxBit));
      hchk("ZB_BANK_REJECTED", 64'(1 << BankRejectedBit));
      hchk("ZB_BANK_REASON_MASK", 64'(field_mask(BankReasonLsb, 4)));
      hchk("ZB_BANK_REASON_SHIFT", 64'(BankReasonLsb));
      hchk("ZB_BANK_COMMITTED_FFT_MASK", 64'(field_mask(BankCommittedFftLsb, 3)));
      hchk("ZB_BANK_COMMITTED_FFT_SHIFT", 64'(BankCommittedFftLsb));
      hchk("ZB_BANK_COMMITTED_GUARD_MASK", 64'(field_mask(BankCommittedGuardLsb, 3)));
      hchk("ZB_BANK_COMMITTED_GUARD_SHIFT", 64'(BankCommittedGuardLsb));
      hchk("ZB_BANK_COMMITTED_MISO", 64'(1 << BankCommittedMisoBit));
      hchk("ZB_REJ_NONE", 64'(REJ_NONE));
      hchk("ZB_REJ_FFT", 64'(REJ_FFT));
      hchk("ZB_REJ_GUARD", 64'(REJ_GUARD));
      hchk("ZB_REJ_MISO", 64'(REJ_MISO));
      hchk("ZB_REJ_EXT", 64'(REJ_EXT));
      hchk("ZB_REJ_PILOTS", 64'(REJ_PILOTS));
      hchk("ZB_REJ_N_P2", 64'(REJ_N_P2));
      hchk("ZB_REJ_CELLS", 64'(REJ_CELLS));
      hchk("ZB_REJ_SEG_NUM", 64'(REJ_SEG_NUM));
      hchk("ZB_REJ_SEG_FORM", 64'(REJ_SEG_FORM));

      // P1 registers
      hchk("ZB_P1_THRESH_P1_MASK", 64'(field_mask(P1ThreshLsb, MetricW)));
      hchk("ZB_P1_THRESH_P1_SHIFT", 64'(P1ThreshLsb));
      hchk("ZB_P1_THRESH_S_MASK", 64'(field_mask(SThreshLsb, MetricW)));
      hchk("ZB_P1_THRESH_S_SHIFT", 64'(SThreshLsb));
      hchk("ZB_P1_THRESH_RESET", 64'(ResetP1Thresh));
      hchk("ZB_P1_RANGE_MASK", 64'(field_mask(0, 6)));
      hchk("ZB_P1_RANGE_MAX", 64'(P1SearchMax));
      hchk("ZB_P1_RANGE_RESET", 64'(ResetP1Range));
      hchk("ZB_P1_LAST0_S1_MASK", 64'(field_mask(P1LastS1Lsb, 3)));
      hchk("ZB_P1_LAST0_S1_SHIFT", 64'(P1LastS1Lsb));
      hchk("ZB_P1_LAST0_S2_MASK", 64'(field_mask(P1LastS2Lsb, 4)));
      hchk("ZB_P1_LAST0_S2_SHIFT", 64'(P1LastS2Lsb));
      hchk("ZB_P1_LAST0_INT_MASK", 64'(field_mask(P1LastIntLsb, 8)));
      hchk("ZB_P1_LAST0_INT_SHIFT", 64'(P1LastIntLsb));
      hchk("ZB_P1_LAST0_METRIC_MASK", 64'(field_mask(P1LastMetricLsb, MetricW)));
      hchk("ZB_P1_LAST0_METRIC_SHIFT", 64'(P1LastMetricLsb));
      hchk("ZB_P1_LAST1_FRAC_MASK", 64'(field_mask(P1LastFracLsb, PhaseW)));
      hchk("ZB_P1_LAST1_FRAC_SHIFT", 64'(P1LastFracLsb));
      hchk("ZB_P1_LAST1_OK", 64'(1 << P1LastOkBit));
      hchk("ZB_P1_LAST1_VALID", 64'(32'h1 << P1LastValidBit));

      // front end, noise and acquisition
      hchk("ZB_RATIO_RESET", 64'(ResetRatio));
      hchk("ZB_NCO_FREQ_RESET", 64'(ResetNcoFreq));
      hchk("ZB_NOISE_VAR_RESET", 64'(ResetNoiseVar));
      hchk("ZB_L1PRE_MASK", 64'(field_mask(0, 16)));
      hchk("ZB_L1PRE_RESET", 64'(ResetL1Pre));
      hchk("ZB_ACQ_GUARD_SYMS_MASK", 64'(field_mask(AcqGuardSymsLsb, 8)));
      hchk("ZB_ACQ_GUARD_SYMS_SHIFT", 64'(AcqGuardSymsLsb));
      hchk("ZB_ACQ_MISS_MAX_MASK", 64'(field_mask(AcqMissMaxLsb, 4)));
      hchk("ZB_ACQ_MISS_MAX_SHIFT", 64'(AcqMissMaxLsb));
      hchk("ZB_ACQ_RESET", 64'(ResetAcq));
      hchk("ZB_WIN_ADVANCE_MASK", 64'(field_mask(0, 8)));
      hchk("ZB_WIN_ADVANCE_SHIFT", 64'(0));
      hchk("ZB_WIN_ADVANCE_RESET", 64'(ResetWinAdvance));

      // window control and tracking settings and status
      hchk("ZB_DP_CFG_INTERVAL_MASK", 64'(field_mask(DpIntervalLsb, 8)));
      hchk("ZB_DP_CFG_INTERVAL_SHIFT", 64'(DpIntervalLsb));
      hchk("ZB_DP_CFG_THRESH_MASK", 64'(field_mask(DpThreshLsb, MetricW)));
      hchk("ZB_DP_CFG_THRESH_SHIFT", 64'(DpThreshLsb));
      hchk("ZB_DP_CFG_RESET", 64'(ResetDpCfg));
      hchk("ZB_LOSS_CFG_SYMS_MASK", 64'(field_mask(LossSymsLsb, 8)));
      hchk("ZB_LOSS_CFG_SYMS_SHIFT", 64'(LossSymsLsb));
      hchk("ZB_LOSS_CFG_THRESH_MASK", 64'(field_mask(LossThreshLsb, MetricW)));
      hchk("ZB_LOSS_CFG_THRESH_SHIFT", 64'(LossThreshLsb));
      hchk("ZB_LOSS_CFG_RESET", 64'(ResetLossCfg));
      hchk("ZB_WIN_TIMING_FINE_MASK", 64'(field_mask(WinFineLsb, MoveW)));
      hchk("ZB_WIN_TIMING_FINE_SHIFT", 64'(WinFineLsb));
      hchk("ZB_WIN_TIMING_FRAC_MASK", 64'(field_mask(WinFracLsb, PhaseW)));
      hchk("ZB_WIN_TIMING_FRAC_SHIFT", 64'(WinFracLsb));
      hchk("ZB_WIN_METRIC_GUARD_MASK", 64'(field_mask(WinGuardLsb, MetricW)));
      hchk("ZB_WIN_METRIC_GUARD_SHIFT", 64'(WinGuardLsb));
      hchk("ZB_WIN_PATHS_FIRST_MASK", 64'(field_mask(WinFirstLsb, MoveW)));
      hchk("ZB_WIN_PATHS_FIRST_SHIFT", 64'(WinFirstLsb));
      hchk("ZB_WIN_PATHS_LAST_MASK", 64'(field_mask(WinLastLsb, MoveW)));
      hchk("ZB_WIN_PATHS_LAST_SHIFT", 64'(WinLastLsb));
      hchk("ZB_TRACK_STAT_INT_MASK", 64'(field_mask(TrackIntLsb, 8)));
      hchk("ZB_TRACK_STAT_INT_SHIFT", 64'(TrackIntLsb));

      // MER
      hchk("ZB_MER_VALUE_MASK", 64'(field_mask(MerValueLsb, 16)));
      hchk("ZB_MER_VALUE_SHIFT", 64'(MerValueLsb));
      hchk("ZB_MER_SYM_MASK", 64'(field_mask(MerSymLsb, SymW)));
      hchk("ZB_MER_SYM_SHIFT", 64'(MerSymLsb));
      hchk("ZB_MER_FRAME_MASK", 64'(field_mask(MerFrameLsb, 4)));
      hchk("ZB_MER_FRAME_SHIFT", 64'(MerFrameLsb));
      hchk("ZB_MER_PTR_MASK", 64'(field_mask(0, 4)));

      // shadow bank fields
      hchk("ZB_MODE_FFT_MASK", 64'(field_mask(ModeFftLsb, 3)));
      hchk("ZB_MODE_FFT_SHIFT", 64'(ModeFftLsb));
      hchk("ZB_MODE_GUARD_MASK", 64'(field_mask(ModeGuardLsb, 3)));
      hchk("ZB_MODE_GUARD_SHIFT", 64'(ModeGuardLsb));
      hchk("ZB_MODE_MISO", 64'(1 << ModeMisoBit));
      hchk("ZB_MODE_EXT", 64'(1 << ModeExtBit));
      hchk("ZB_MODE_DX_MASK", 64'(field_mask(ModeDxLsb, 2)));
      hchk("ZB_MODE_DX_SHIFT", 64'(ModeDxLsb));
      hchk("ZB_MODE_DY_MASK", 64'(field_mask(ModeDyLsb, 2)));
      hchk("ZB_MODE_DY_SHIFT", 64'(ModeDyLsb));
      hchk("ZB_MODE_FC", 64'(1 << ModeFcBit));
      hchk("ZB_MODE_NSEG_MASK", 64'(field_mask(ModeNSegLsb, 5)));
      hchk("ZB_MODE_NSEG_SHIFT", 64'(ModeNSegLsb));
      hchk("ZB_LEN_LDATA_MASK", 64'(field_mask(LenLDataLsb, SymW)));
      hchk("ZB_LEN_LDATA_SHIFT", 64'(LenLDataLsb));
      hchk("ZB_LEN_NP2_MASK", 64'(field_mask(LenNP2Lsb, 8)));
      hchk("ZB_LEN_NP2_SHIFT", 64'(LenNP2Lsb));
      hchk("ZB_CELLS0_P2_MASK", 64'(field_mask(0, 16)));
      hchk("ZB_CELLS0_P2_SHIFT", 64'(0));
      hchk("ZB_CELLS0_DATA_MASK", 64'(field_mask(16, 16)));
      hchk("ZB_CELLS0_DATA_SHIFT", 64'(16));
      hchk("ZB_CELLS1_FC_MASK", 64'(field_mask(0, 16)));
      hchk("ZB_CELLS1_FC_SHIFT", 64'(0));
      hchk("ZB_FEF_LEN_MASK", 64'(field_mask(0, 24)));
      hchk("ZB_FEF_INT_MASK", 64'(field_mask(0, 8)));
      hchk("ZB_BOOST0_SP_MASK", 64'(field_mask(0, 16)));
      hchk("ZB_BOOST0_SP_SHIFT", 64'(0));
      hchk("ZB_BOOST0_CP_MASK", 64'(field_mask(16, 16)));
      hchk("ZB_BOOST0_CP_SHIFT", 64'(16));
      hchk("ZB_BOOST1_P2_MASK", 64'(field_mask(0, 16)));
      hchk("ZB_BOOST1_P2_SHIFT", 64'(0));
      hchk("ZB_BOOST1_TI_MASK", 64'(field_mask(16, 16)));
      hchk("ZB_BOOST1_TI_SHIFT", 64'(16));
      hchk("ZB_SEG_START_MASK", 64'(field_mask(0, CellW)));
      hchk("ZB_SEG_CONS_MASK", 64'(field_mask(SegConsLsb, 3)));
      hchk("ZB_SEG_CONS_SHIFT", 64'(SegConsLsb));
      hchk("ZB_SEG_ROTATED", 64'(1 << SegRotBit));
      hchk("ZB_SEG_FEC_MASK", 64'(field_mask(SegFecLsb, 16)));
      hchk("ZB_SEG_FEC_SHIFT", 64'(SegFecLsb));

      // mode codes
      hchk("ZB_FFT_1K", 64'(FFT_1K));
      hchk("ZB_FFT_2K", 64'(FFT_2K));
      hchk("ZB_FFT_4K", 64'(FFT_4K));
      hchk("ZB_FFT_8K", 64'(FFT_8K));
      hchk("ZB_FFT_16K", 64'(FFT_16K));
      hchk("ZB_FFT_32K", 64'(FFT_32K));
      hchk("ZB_GI_1_128", 64'(GI_1_128));
      hchk("ZB_GI_1_32", 64'(GI_1_32));
      hchk("ZB_GI_1_16", 64'(GI_1_16));
      hchk("ZB_GI_19_256", 64'(GI_19_256));
      hchk("ZB_GI_1_8", 64'(GI_1_8));
      hchk("ZB_GI_19_128", 64'(GI_19_128));
      hchk("ZB_GI_1_4", 64'(GI_1_4));
      hchk("ZB_DX_3", 64'(DX_3));
      hchk("ZB_DX_6", 64'(DX_6));
      hchk("ZB_DX_12", 64'(DX_12));
      hchk("ZB_DX_24", 64'(DX_24));
      hchk("ZB_DY_2", 64'(DY_2));
      hchk("ZB_DY_4", 64'(DY_4));
      hchk("ZB_DY_16", 64'(DY_16));
      hchk("ZB_CONST_BPSK", 64'(CONST_BPSK));
      hchk("ZB_CONST_QPSK", 64'(CONST_QPSK));
      hchk("ZB_CONST_16QAM", 64'(CONST_16QAM));
      hchk("ZB_CONST_64QAM", 64'(CONST_64QAM));
      hchk("ZB_CONST_256QAM", 64'(CONST_256QAM));
      hchk("ZB_CONST_CELL", 64'(CONST_CELL));

      // table windows
      hchk("ZB_TBL_P1_CDS", 64'(TBL_P1_CDS));
      hchk("ZB_TBL_P1_MSS", 64'(TBL_P1_MSS));
      hchk("ZB_TBL_P1_S1", 64'(TBL_P1_S1));
      hchk("ZB_TBL_P1_S2", 64'(TBL_P1_S2));
      hchk("ZB_TBL_CAR_REF", 64'(TBL_CAR_REF));
      hchk("ZB_TBL_SYM_REF", 64'(TBL_SYM_REF));
      hchk("ZB_TBL_CP_POS", 64'(TBL_CP_POS));
      hchk("ZB_TBL_RES_POS", 64'(TBL_RES_POS));
      hchk("ZB_TBL_FI_TAPS", 64'(TBL_FI_TAPS));
      hchk("ZB_TBL_MISO_REF", 64'(TBL_MISO_REF));
      hchk("ZB_TBL_WORDS_P1_CDS", 64'(tbl_words(TBL_P1_CDS)));
      hchk("ZB_TBL_WORDS_P1_MSS", 64'(tbl_words(TBL_P1_MSS)));
      hchk("ZB_TBL_WORDS_P1_S1", 64'(tbl_words(TBL_P1_S1)));
      hchk("ZB_TBL_WORDS_P1_S2", 64'(tbl_words(TBL_P1_S2)));
      hchk("ZB_TBL_WORDS_SYM_REF", 64'(tbl_words(TBL_SYM_REF)));
      hchk("ZB_TBL_WORDS_CP_POS", 64'(tbl_words(TBL_CP_POS)));
      hchk("ZB_TBL_WORDS_RES_POS", 64'(tbl_words(TBL_RES_POS)));
      hchk("ZB_TBL_WORDS_FI_TAPS", 64'(tbl_words(TBL_FI_TAPS)));
      if (BuildLarge) begin
        hchk("ZB_TBL_WORDS_CAR_REF_LARGE", 64'(tbl_words(TBL_CAR_REF)));
        hchk("ZB_TBL_WORDS_MISO_REF_LARGE", 64'(tbl_words(TBL_MISO_REF)));
        hchk("ZB_TBL_WORDS_CAR_REF_SMALL", 64'((13633 + 31) / 32));
        hchk("ZB_TBL_WORDS_MISO_REF_SMALL", 64'((13633 + 31) / 32));
      end else begin
        hchk("ZB_TBL_WORDS_CAR_REF_SMALL", 64'(tbl_words(TBL_CAR_REF)));
        hchk("ZB_TBL_WORDS_MISO_REF_SMALL", 64'(tbl_words(TBL_MISO_REF)));
        hchk("ZB_TBL_WORDS_CAR_REF_LARGE", 64'((27841 + 31) / 32));
        hchk("ZB_TBL_WORDS_MISO_REF_LARGE", 64'((27841 + 31) / 32));
      end

      // every plain define must have been compared
      foreach (value[key]) begin
        if (!checked.exists(key)) begin
          $display("HEADER: %s has no RTL counterpart in the check", key);
          tb_log::errors++;
        end
      end
    endtask

  endclass

  // ===========================================================================
  // APB host
  // ===========================================================================
  class tb_apb_host;
    virtual tb_frame_apb_if vif;
    int errors_expected = 0;

    function new(virtual tb_frame_apb_if bus);
      vif = bus;
    endfunction

    task automatic xfer(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                        output int waits);
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : 32'hDEAD_BEEF;
      vif.pstrb   = write ? strb : 4'h0;
      vif.pprot   = 3'b010;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waits       = 0;
      #1;
      while (!vif.pready) begin
        @(negedge vif.clk);
        #1;
        waits++;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(posedge vif.clk);
      #1;
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
    endtask

    task automatic wr(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                      input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit          slverr;
      int          waits;
      xfer(1'b1, addr, data, strb, rdata, slverr, waits);
      tb_log::check(!slverr, $sformatf("write 0x%05x got PSLVERR", addr));
      tb_log::check(waits == 0, $sformatf("write 0x%05x waited %0d", addr, waits));
    endtask

    task automatic wr_err(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                          input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit          slverr;
      int          waits;
      xfer(1'b1, addr, data, strb, rdata, slverr, waits);
      errors_expected++;
      tb_log::check(slverr, $sformatf("write 0x%05x expected PSLVERR", addr));
      tb_log::check(rdata == 0, $sformatf("write 0x%05x error returned data", addr));
    endtask

    task automatic rd(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
      bit slverr;
      int waits;
      xfer(1'b0, addr, '0, 4'h0, data, slverr, waits);
      tb_log::check(!slverr, $sformatf("read 0x%05x got PSLVERR", addr));
      tb_log::check(waits == 0, $sformatf("read 0x%05x waited %0d", addr, waits));
    endtask

    task automatic rd_err(input logic [ApbAddrW-1:0] addr);
      logic [31:0] data;
      bit          slverr;
      int          waits;
      xfer(1'b0, addr, '0, 4'h0, data, slverr, waits);
      errors_expected++;
      tb_log::check(slverr, $sformatf("read 0x%05x expected PSLVERR", addr));
      tb_log::check(data == 0, $sformatf("read 0x%05x error returned 0x%08x", addr, data));
    endtask

    task automatic rd_chk(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1, input string what = "");
      logic [31:0] data;
      rd(addr, data);
      tb_log::check(
          (data & mask) == (expected & mask), $sformatf(
          "read 0x%05x %s: 0x%08x, expected 0x%08x under 0x%08x", addr, what, data, expected, mask
          ));
    endtask

    // register by header name
    task automatic wr_reg(input string name, input logic [31:0] data);
      wr(ApbAddrW'(tb_header::get(name)), data);
    endtask

    task automatic rd_reg(input string name, output logic [31:0] data);
      rd(ApbAddrW'(tb_header::get(name)), data);
    endtask

    task automatic chk_reg(input string name, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input string what = "");
      rd_chk(ApbAddrW'(tb_header::get(name)), expected, mask, {name, " ", what});
    endtask
  endclass

endpackage
