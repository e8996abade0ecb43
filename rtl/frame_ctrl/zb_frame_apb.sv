// =============================================================================
// zb_frame_apb.sv : APB4 slave, address decode and control registers
// =============================================================================

module zb_frame_apb
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // APB4
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic    [ApbAddrW-1:0] paddr_i,
    input  logic    [ApbDataW-1:0] pwdata_i,
    input  logic    [         3:0] pstrb_i,
    output logic                   pready_o,
    output logic    [ApbDataW-1:0] prdata_o,
    output logic                   pslverr_o,
    // read-back
    input  logic    [        31:0] status_i,
    input  logic    [        31:0] bank_status_i,
    input  logic    [        31:0] irq_status_i,
    input  logic    [        31:0] p1_last_i       [           3],
    input  logic    [        31:0] cnt_i           [      NumCnt],
    input  logic    [        31:0] mer_last_i,
    input  logic    [        31:0] mer_ptr_i,
    input  logic    [        31:0] mer_hist_i      [MerHistDepth],
    input  logic    [        31:0] bank_rdata_i,
    input  logic    [        31:0] stat_i          [     NumStat],
    input  logic                   shadow_busy_i,
    // register outputs
    output zb_cfg_t                cfg_o,
    output logic                   soft_rst_o,
    output logic    [  NumIrq-1:0] irq_mask_o,
    // commands
    output logic                   irq_clear_o,
    output logic    [  NumIrq-1:0] irq_clear_bits_o,
    output logic                   cnt_clear_o,
    output logic                   commit_o,
    output logic                   bank_wr_o,
    output logic    [RegAddrW-1:0] bank_addr_o,
    output logic    [        31:0] bank_wdata_o,
    output logic    [        31:0] bank_wmask_o,
    output logic                   tbl_req_o,
    output zb_tbl_e                tbl_id_o,
    output logic    [TblAddrW-1:0] tbl_word_o,
    output logic    [        31:0] tbl_data_o,
    output logic                   apb_err_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Decode
  // ===========================================================================
  typedef enum logic [4:0] {
    DEC_NONE,
    DEC_ID,
    DEC_CTRL,
    DEC_STATUS,
    DEC_IRQ_STATUS,
    DEC_IRQ_MASK,
    DEC_CNT_CLEAR,
    DEC_BANK_STATUS,
    DEC_P1_THRESH,
    DEC_P1_RANGE,
    DEC_P1_LAST,
    DEC_RATIO,
    DEC_NCO_FREQ,
    DEC_NOISE_VAR,
    DEC_L1PRE,
    DEC_ACQ,
    DEC_WIN_ADVANCE,
    DEC_DP_CFG,
    DEC_LOSS_CFG,
    DEC_STAT,
    DEC_CNT,
    DEC_MER_LAST,
    DEC_MER_PTR,
    DEC_MER_HIST,
    DEC_BANK,
    DEC_COMMIT,
    DEC_TABLE
  } zb_dec_e;

  localparam int WinW = ApbAddrW - 16;

  logic    [    WinW-1:0] window;
  logic    [        15:0] offset;
  logic    [RegAddrW-1:0] reg_offset;
  zb_dec_e                dec;
  logic    [         3:0] dec_index;
  logic                   dec_read_only;
  zb_tbl_e                tbl_id;
  logic    [TblAddrW-1:0] tbl_word;

  // control register state
  logic                   run_q;
  logic                   soft_rst_q;
  logic                   hold_loops_q;
  logic                   hold_noise_q;
  logic                   hold_window_q;
  logic                   cell_form_q;
  logic    [        31:0] irq_mask_q;
  logic    [ MetricW-1:0] p1_threshold_q;
  logic    [ MetricW-1:0] s_threshold_q;
  logic    [         5:0] p1_range_q;
  logic    [  RatioW-1:0] ratio_q;
  logic    [    NcoW-1:0] nco_freq_q;
  logic    [    PowW-1:0] noise_var_q;
  logic    [        15:0] l1pre_cells_q;
  logic    [         7:0] guard_syms_q;
  logic    [         3:0] p1_miss_max_q;
  logic    [         7:0] win_advance_q;
  logic    [         7:0] dp_interval_q;
  logic    [ MetricW-1:0] dp_threshold_q;
  logic    [         7:0] loss_syms_q;
  logic    [ MetricW-1:0] loss_threshold_q;
  logic    [        31:0] dp_word;
  logic    [        31:0] loss_word;
  logic    [        31:0] ctrl_word;
  logic    [        31:0] ctrl_next;
  logic    [         5:0] range_next;
  logic    [        31:0] thresh_word;
  logic    [        31:0] thresh_next;
  logic    [        31:0] acq_word;
  logic    [        11:0] acq_next;

  assign window     = paddr_i[ApbAddrW-1:16];
  assign offset     = {paddr_i[15:2], 2'b00};
  assign reg_offset = offset[RegAddrW-1:0];
  assign tbl_id     = zb_tbl_e'(window);
  assign tbl_word   = paddr_i[TblAddrW+1:2];

  // byte lanes inside a word are not decoded
  logic unused_paddr;
  assign unused_paddr = ^paddr_i[1:0];

  always_comb begin
    dec = DEC_NONE;
    dec_index = '0;
    if (window != '0) begin
      if ({1'b0, tbl_word} < tbl_words(tbl_id)) begin
        dec = DEC_TABLE;
      end
    end else if (offset[15:RegAddrW] == '0) begin
      case (reg_offset)
        RegId:         dec = DEC_ID;
        RegCtrl:       dec = DEC_CTRL;
        RegStatus:     dec = DEC_STATUS;
        RegIrqStatus:  dec = DEC_IRQ_STATUS;
        RegIrqMask:    dec = DEC_IRQ_MASK;
        RegCntClear:   dec = DEC_CNT_CLEAR;
        RegBankStatus: dec = DEC_BANK_STATUS;
        RegP1Thresh:   dec = DEC_P1_THRESH;
        RegP1Range:    dec = DEC_P1_RANGE;
        RegP1Last0:    dec = DEC_P1_LAST;
        RegP1Last1: begin
          dec = DEC_P1_LAST;
          dec_index = 4'd1;
        end
        RegP1Last2: begin
          dec = DEC_P1_LAST;
          dec_index = 4'd2;
        end
        RegRatio:      dec = DEC_RATIO;
        RegNcoFreq:    dec = DEC_NCO_FREQ;
        RegNoiseVar:   dec = DEC_NOISE_VAR;
        RegL1Pre:      dec = DEC_L1PRE;
        RegAcq:        dec = DEC_ACQ;
        RegWinAdvance: dec = DEC_WIN_ADVANCE;
        RegDpCfg:      dec = DEC_DP_CFG;
        RegLossCfg:    dec = DEC_LOSS_CFG;
        RegWinTiming:  dec = DEC_STAT;
        RegWinMetric: begin
          dec = DEC_STAT;
          dec_index = 4'd1;
        end
        RegWinPaths: begin
          dec = DEC_STAT;
          dec_index = 4'd2;
        end
        RegTrackStat: begin
          dec = DEC_STAT;
          dec_index = 4'd3;
        end
        RegMerLast:    dec = DEC_MER_LAST;
        RegMerPtr:     dec = DEC_MER_PTR;
        RegBankCommit: dec = DEC_COMMIT;
        default: begin
          if (reg_offset >= RegCntBase && reg_offset < RegCntBase + RegAddrW'(4 * NumCnt)) begin
            dec = DEC_CNT;
            dec_index = 4'((reg_offset - RegCntBase) >> 2);
          end else if (reg_offset >= RegMerHist &&
                       reg_offset < RegMerHist + RegAddrW'(4 * MerHistDepth)) begin
            dec = DEC_MER_HIST;
            dec_index = 4'((reg_offset - RegMerHist) >> 2);
          end else if (reg_offset >= RegBankMode && reg_offset < RegBankCommit) begin
            dec = DEC_BANK;
          end else if (reg_offset >= RegSegBase &&
                       reg_offset < RegSegBase + RegAddrW'(8 * SegMax)) begin
            dec = DEC_BANK;
          end
        end
      endcase
    end
  end

  always_comb begin
    case (dec)
      DEC_ID, DEC_STATUS, DEC_BANK_STATUS, DEC_P1_LAST, DEC_STAT, DEC_CNT, DEC_MER_LAST,
          DEC_MER_PTR, DEC_MER_HIST:
      dec_read_only = 1'b1;
      default: dec_read_only = 1'b0;
    endcase
  end

  // ===========================================================================
  // Transfer and errors
  // ===========================================================================
  logic        ready_q;
  logic        access;
  logic        error;
  logic        write;
  logic [31:0] byte_mask;
  logic        shadow_target;

  assign access = psel_i && penable_i && ready_q;

  assign byte_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};

  assign shadow_target = (dec == DEC_BANK) || (dec == DEC_COMMIT) ||
      ((dec == DEC_TABLE) && !tbl_is_p1(
      tbl_id
  ));

  always_comb begin
    error = 1'b0;
    if (dec == DEC_NONE) begin
      error = 1'b1;
    end else if (!pwrite_i) begin
      error = (dec == DEC_TABLE);
    end else begin
      if (dec_read_only) begin
        error = 1'b1;
      end
      if ((dec == DEC_TABLE) && (pstrb_i != 4'hF)) begin
        error = 1'b1;
      end
      if ((dec == DEC_TABLE) && tbl_is_p1(tbl_id) && run_q) begin
        error = 1'b1;
      end
      if (shadow_target && shadow_busy_i) begin
        error = 1'b1;
      end
    end
  end

  assign write = access && pwrite_i && !error;

  // A transfer waits one cycle after reset because read data is captured a
  // cycle ahead, and a setup phase held in reset was never captured.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= psel_i;
    end
  end

  assign pready_o  = ready_q;
  assign pslverr_o = access && error;
  assign apb_err_o = access && error;

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [31:0] read_data;
  logic [31:0] id_word;
  logic [31:0] prdata_q;

  assign id_word = {IdMagic, IdVersion, 4'(FftLog2Max), 3'b000, BuildLarge};

  always_comb begin
    read_data = '0;
    case (dec)
      DEC_ID:          read_data = id_word;
      DEC_CTRL:        read_data = ctrl_word;
      DEC_STATUS:      read_data = status_i;
      DEC_IRQ_STATUS:  read_data = irq_status_i;
      DEC_IRQ_MASK:    read_data = irq_mask_q;
      DEC_BANK_STATUS: read_data = bank_status_i;
      DEC_P1_THRESH:   read_data = thresh_word;
      DEC_P1_RANGE:    read_data = 32'(p1_range_q);
      DEC_P1_LAST:     read_data = p1_last_i[dec_index[1:0]];
      DEC_RATIO:       read_data = ratio_q;
      DEC_NCO_FREQ:    read_data = nco_freq_q;
      DEC_NOISE_VAR:   read_data = noise_var_q;
      DEC_L1PRE:       read_data = 32'(l1pre_cells_q);
      DEC_ACQ:         read_data = acq_word;
      DEC_WIN_ADVANCE: read_data = 32'(win_advance_q);
      DEC_DP_CFG:      read_data = dp_word;
      DEC_LOSS_CFG:    read_data = loss_word;
      DEC_STAT:        read_data = stat_i[dec_index[1:0]];
      DEC_CNT:         read_data = cnt_i[dec_index];
      DEC_MER_LAST:    read_data = mer_last_i;
      DEC_MER_PTR:     read_data = mer_ptr_i;
      DEC_MER_HIST:    read_data = mer_hist_i[dec_index];
      DEC_BANK:        read_data = bank_rdata_i;
      default:         read_data = '0;
    endcase
    if (error) begin
      read_data = '0;
    end
  end

  // capture in every selected cycle, so the access phase returns registered data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (psel_i) begin
      prdata_q <= read_data;
    end
  end

  assign prdata_o = prdata_q;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  always_comb begin
    ctrl_word                    = '0;
    ctrl_word[CtrlRunBit]        = run_q;
    ctrl_word[CtrlSoftRstBit]    = soft_rst_q;
    ctrl_word[CtrlHoldLoopsBit]  = hold_loops_q;
    ctrl_word[CtrlHoldNoiseBit]  = hold_noise_q;
    ctrl_word[CtrlHoldWindowBit] = hold_window_q;
    ctrl_word[CtrlCellFormBit]   = cell_form_q;
  end

  always_comb begin
    thresh_word                       = '0;
    thresh_word[P1ThreshLsb+:MetricW] = p1_threshold_q;
    thresh_word[SThreshLsb+:MetricW]  = s_threshold_q;
    acq_word                          = '0;
    acq_word[AcqGuardSymsLsb+:8]      = guard_syms_q;
    acq_word[AcqMissMaxLsb+:4]        = p1_miss_max_q;
    dp_word                           = '0;
    dp_word[DpIntervalLsb+:8]         = dp_interval_q;
    dp_word[DpThreshLsb+:MetricW]     = dp_threshold_q;
    loss_word                         = '0;
    loss_word[LossSymsLsb+:8]         = loss_syms_q;
    loss_word[LossThreshLsb+:MetricW] = loss_threshold_q;
  end

  assign ctrl_next   = merge(ctrl_word, pwdata_i, byte_mask) & CtrlWritable;
  assign thresh_next = merge(thresh_word, pwdata_i, byte_mask);
  assign acq_next    = 12'(merge(acq_word, pwdata_i, byte_mask));
  assign range_next = 6'(merge(32'(p1_range_q), pwdata_i, byte_mask));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q            <= ResetCtrl[CtrlRunBit];
      soft_rst_q       <= ResetCtrl[CtrlSoftRstBit];
      hold_loops_q     <= ResetCtrl[CtrlHoldLoopsBit];
      hold_noise_q     <= ResetCtrl[CtrlHoldNoiseBit];
      hold_window_q    <= ResetCtrl[CtrlHoldWindowBit];
      cell_form_q      <= ResetCtrl[CtrlCellFormBit];
      irq_mask_q       <= ResetIrqMask;
      p1_threshold_q   <= ResetP1Thresh[15:0];
      s_threshold_q    <= ResetP1Thresh[31:16];
      p1_range_q       <= ResetP1Range[5:0];
      ratio_q          <= ResetRatio;
      nco_freq_q       <= ResetNcoFreq;
      noise_var_q      <= ResetNoiseVar;
      l1pre_cells_q    <= ResetL1Pre[15:0];
      guard_syms_q     <= ResetAcq[7:0];
      p1_miss_max_q    <= ResetAcq[11:8];
      win_advance_q    <= ResetWinAdvance[7:0];
      dp_interval_q    <= ResetDpCfg[DpIntervalLsb+:8];
      dp_threshold_q   <= ResetDpCfg[DpThreshLsb+:MetricW];
      loss_syms_q      <= ResetLossCfg[LossSymsLsb+:8];
      loss_threshold_q <= ResetLossCfg[LossThreshLsb+:MetricW];
    end else if (write) begin
      case (dec)
        DEC_CTRL: begin
          run_q         <= ctrl_next[CtrlRunBit];
          soft_rst_q    <= ctrl_next[CtrlSoftRstBit];
          hold_loops_q  <= ctrl_next[CtrlHoldLoopsBit];
          hold_noise_q  <= ctrl_next[CtrlHoldNoiseBit];
          hold_window_q <= ctrl_next[CtrlHoldWindowBit];
          cell_form_q   <= ctrl_next[CtrlCellFormBit];
        end
        DEC_IRQ_MASK: begin
          irq_mask_q <= merge(irq_mask_q, pwdata_i, byte_mask) &
              {{(32 - NumIrq) {1'b0}}, {NumIrq{1'b1}}};
        end
        DEC_P1_THRESH: begin
          p1_threshold_q <= thresh_next[P1ThreshLsb+:MetricW];
          s_threshold_q  <= thresh_next[SThreshLsb+:MetricW];
        end
        DEC_P1_RANGE: begin
          // the search covers at most 32 carriers each side
          p1_range_q <= (range_next > 6'(P1SearchMax)) ? 6'(P1SearchMax) : range_next;
        end
        DEC_RATIO:     ratio_q <= merge(ratio_q, pwdata_i, byte_mask);
        DEC_NCO_FREQ:  nco_freq_q <= merge(nco_freq_q, pwdata_i, byte_mask);
        DEC_NOISE_VAR: noise_var_q <= merge(noise_var_q, pwdata_i, byte_mask);
        DEC_L1PRE:     l1pre_cells_q <= 16'(merge(32'(l1pre_cells_q), pwdata_i, byte_mask));
        DEC_ACQ: begin
          guard_syms_q  <= acq_next[AcqGuardSymsLsb+:8];
          p1_miss_max_q <= acq_next[AcqMissMaxLsb+:4];
        end
        DEC_WIN_ADVANCE: begin
          win_advance_q <= 8'(merge(32'(win_advance_q), pwdata_i, byte_mask));
        end
        DEC_DP_CFG: begin
          dp_interval_q  <= 8'(merge(dp_word, pwdata_i, byte_mask) >> DpIntervalLsb);
          dp_threshold_q <= MetricW'(merge(dp_word, pwdata_i, byte_mask) >> DpThreshLsb);
        end
        DEC_LOSS_CFG: begin
          loss_syms_q      <= 8'(merge(loss_word, pwdata_i, byte_mask) >> LossSymsLsb);
          loss_threshold_q <= MetricW'(merge(loss_word, pwdata_i, byte_mask) >> LossThreshLsb);
        end
        default:       ;
      endcase
    end
  end

  // banks are added by the bank registers
  always_comb begin
    cfg_o                = '0;
    cfg_o.run            = run_q;
    cfg_o.hold_loops     = hold_loops_q;
    cfg_o.hold_noise     = hold_noise_q;
    cfg_o.hold_window    = hold_window_q;
    cfg_o.cell_form      = cell_form_q;
    cfg_o.p1_threshold   = p1_threshold_q;
    cfg_o.s_threshold    = s_threshold_q;
    cfg_o.p1_range       = p1_range_q;
    cfg_o.ratio          = ratio_q;
    cfg_o.nco_freq       = nco_freq_q;
    cfg_o.noise_var      = noise_var_q;
    cfg_o.l1pre_cells    = l1pre_cells_q;
    cfg_o.guard_syms     = guard_syms_q;
    cfg_o.p1_miss_max    = p1_miss_max_q;
    cfg_o.win_advance    = win_advance_q;
    cfg_o.dp_interval    = dp_interval_q;
    cfg_o.dp_threshold   = dp_threshold_q;
    cfg_o.loss_syms      = loss_syms_q;
    cfg_o.loss_threshold = loss_threshold_q;
  end

  assign soft_rst_o       = soft_rst_q;
  assign irq_mask_o       = NumIrq'(irq_mask_q);

  // ===========================================================================
  // Commands to the other blocks
  // ===========================================================================
  assign irq_clear_o      = write && (dec == DEC_IRQ_STATUS);
  assign irq_clear_bits_o = NumIrq'(pwdata_i & byte_mask);
  assign cnt_clear_o      = write && (dec == DEC_CNT_CLEAR) && pwdata_i[0] && pstrb_i[0];
  assign commit_o         = write && (dec == DEC_COMMIT) && pwdata_i[0] && pstrb_i[0];
  assign bank_wr_o        = write && (dec == DEC_BANK);
  assign bank_addr_o      = reg_offset;
  assign bank_wdata_o     = pwdata_i;
  assign bank_wmask_o     = byte_mask;
  assign tbl_req_o        = write && (dec == DEC_TABLE);
  assign tbl_id_o         = tbl_id;
  assign tbl_word_o       = tbl_word;
  assign tbl_data_o       = pwdata_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(apb_penable_after_setup, psel_i && penable_i |-> $past(psel_i))
  `ZB_ASSERT(apb_hold_addr, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i))
  `ZB_ASSERT(apb_hold_wdata, psel_i && !penable_i && pwrite_i |=> $stable(pwdata_i))
  `ZB_ASSERT(apb_access_follows, psel_i && !penable_i |=> psel_i && penable_i)
  `ZB_ASSERT(apb_stay_until_ready, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `ZB_ASSERT_NEVER(apb_error_without_access, pslverr_o && !(psel_i && penable_i && pready_o))
  `ZB_ASSERT_KNOWN(apb_ready_known, pready_o)

  // wait states only for a transfer held across reset
  `ZB_ASSERT(apb_ready_after_setup, psel_i && !penable_i |=> pready_o)
  `ZB_ASSERT(apb_one_wait, psel_i && penable_i && !pready_o |=> pready_o)

  // a refused transfer has no effect and reads 0
  `ZB_ASSERT_NEVER(apb_error_command,
                   pslverr_o && (commit_o || bank_wr_o || tbl_req_o || irq_clear_o || cnt_clear_o))
  `ZB_ASSERT(apb_error_no_write,
             pslverr_o |=> $stable(cfg_o) && $stable(soft_rst_o) && $stable(irq_mask_o))
  `ZB_ASSERT(apb_error_read_zero, pslverr_o && !pwrite_i |-> prdata_o == '0)

  // refused transfers
  logic apb_done;
  assign apb_done = psel_i && penable_i && pready_o;

  `ZB_ASSERT(apb_table_read_error, apb_done && window != '0 && !pwrite_i |-> pslverr_o)
  `ZB_ASSERT(apb_read_only_error, apb_done && dec_read_only && pwrite_i |-> pslverr_o)
  `ZB_ASSERT(apb_table_strobe_error,
             apb_done && window != '0 && pwrite_i && pstrb_i != 4'hF |-> pslverr_o)
  `ZB_ASSERT(apb_p1_table_run_error,
             apb_done && dec == DEC_TABLE && tbl_is_p1(tbl_id) && pwrite_i && run_q |-> pslverr_o)
  `ZB_ASSERT(apb_shadow_busy_error,
             apb_done && shadow_target && pwrite_i && shadow_busy_i |-> pslverr_o)

endmodule
