// =============================================================================
// zb_frame_bank.sv : parameter banks, shadow writes and commit check
// =============================================================================

module zb_frame_bank
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // shadow access from the register file
    input  logic                    bank_wr_i,
    input  logic     [RegAddrW-1:0] bank_addr_i,
    input  logic     [        31:0] bank_wdata_i,
    input  logic     [        31:0] bank_wmask_i,
    output logic     [        31:0] bank_rdata_o,
    input  logic                    commit_i,
    // banks and their state
    output zb_bank_t [         1:0] bank_o,
    output logic                    shadow_o,
    output logic                    committed_valid_o,
    output logic                    committed_idx_o,
    output logic     [        31:0] bank_status_o,
    output logic                    commit_done_o,
    output logic                    commit_reject_o
);

  `include "zb_assert.svh"

  localparam logic [RegAddrW-1:0] SegEnd = RegSegBase + RegAddrW'(8 * SegMax);

  zb_bank_t   [1:0] bank_q;
  logic             shadow_q;
  logic             committed_valid_q;
  logic             committed_idx_q;
  logic             rejected_q;
  zb_reject_e       reason_q;
  logic             commit_done_q;
  logic             commit_reject_q;

  // ===========================================================================
  // Register view of one bank
  // ===========================================================================
  function automatic logic [3:0] seg_of(logic [RegAddrW-1:0] offset);
    return 4'((offset - RegSegBase) >> 3);
  endfunction

  function automatic logic [31:0] read_word(zb_bank_t bank, logic [RegAddrW-1:0] offset);
    logic    [31:0] word;
    zb_seg_t        seg;
    word = '0;
    seg  = bank.seg[seg_of(offset)];
    if (offset >= RegSegBase && offset < SegEnd) begin
      if (!offset[2]) begin
        word[CellW-1:0] = seg.start;
      end else begin
        word[SegConsLsb+:3] = seg.cons;
        word[SegRotBit]     = seg.rotated;
        word[SegFecLsb+:16] = seg.fec_cells;
      end
    end else begin
      case (offset)
        RegBankMode: begin
          word[ModeFftLsb+:3]   = bank.fft_size;
          word[ModeGuardLsb+:3] = bank.guard;
          word[ModeMisoBit]     = bank.miso;
          word[ModeExtBit]      = bank.ext;
          word[ModeDxLsb+:2]    = bank.dx;
          word[ModeDyLsb+:2]    = bank.dy;
          word[ModeFcBit]       = bank.fc_present;
          word[ModeNSegLsb+:5]  = bank.n_seg;
        end
        RegBankLen: begin
          word[LenLDataLsb+:SymW] = bank.l_data;
          word[LenNP2Lsb+:8]      = bank.n_p2;
        end
        RegBankCells0: word = {bank.c_data, bank.c_p2};
        RegBankCells1: word = {16'd0, bank.c_fc};
        RegBankFefLen: word = {8'd0, bank.fef_len};
        RegBankFefInt: word = {24'd0, bank.fef_interval};
        RegBankBoost0: word = {bank.boost_cp, bank.boost_sp};
        RegBankBoost1: word = {bank.ti_weight, bank.boost_p2};
        default:       word = '0;
      endcase
    end
    return word;
  endfunction

  function automatic zb_bank_t write_word(zb_bank_t bank, logic [RegAddrW-1:0] offset,
                                          logic [31:0] word);
    zb_bank_t result;
    logic [3:0] index;
    result = bank;
    index  = seg_of(offset);
    if (offset >= RegSegBase && offset < SegEnd) begin
      if (!offset[2]) begin
        result.seg[index].start = word[CellW-1:0];
      end else begin
        result.seg[index].cons      = zb_const_e'(word[SegConsLsb+:3]);
        result.seg[index].rotated   = word[SegRotBit];
        result.seg[index].fec_cells = word[SegFecLsb+:16];
      end
    end else begin
      case (offset)
        RegBankMode: begin
          result.fft_size   = zb_fft_size_e'(word[ModeFftLsb+:3]);
          result.guard      = zb_guard_e'(word[ModeGuardLsb+:3]);
          result.miso       = word[ModeMisoBit];
          result.ext        = word[ModeExtBit];
          result.dx         = zb_dx_e'(word[ModeDxLsb+:2]);
          result.dy         = zb_dy_e'(word[ModeDyLsb+:2]);
          result.fc_present = word[ModeFcBit];
          result.n_seg      = word[ModeNSegLsb+:5];
        end
        RegBankLen: begin
          result.l_data = word[LenLDataLsb+:SymW];
          result.n_p2   = word[LenNP2Lsb+:8];
        end
        RegBankCells0: {result.c_data, result.c_p2} = word;
        RegBankCells1: result.c_fc = word[15:0];
        RegBankFefLen: result.fef_len = word[23:0];
        RegBankFefInt: result.fef_interval = word[7:0];
        RegBankBoost0: {result.boost_cp, result.boost_sp} = word;
        RegBankBoost1: {result.ti_weight, result.boost_p2} = word;
        default: ;
      endcase
    end
    return result;
  endfunction

  // ===========================================================================
  // Commit check
  // ===========================================================================
  function automatic logic pilots_allowed(zb_dx_e dx, zb_dy_e dy);
    case (dy)
      DY_2:    return dx != DX_3;
      DY_4:    return 1'b1;
      DY_16:   return dx == DX_6;
      default: return 1'b0;
    endcase
  endfunction

  // the check reads only the fields it validates
  // verilator lint_off UNUSEDSIGNAL
  function automatic zb_reject_e check(zb_bank_t bank);
    logic segs_ok;
    segs_ok = (bank.seg[0].start == '0);
    for (int i = 0; i < SegMax; i++) begin
      if (5'(i) < bank.n_seg && bank.seg[i].cons > CONST_CELL) begin
        segs_ok = 1'b0;
      end
      if (i > 0 && 5'(i) < bank.n_seg && bank.seg[i].start <= bank.seg[i-1].start) begin
        segs_ok = 1'b0;
      end
    end
    if (bank.fft_size > FFT_32K || (!BuildLarge && bank.fft_size == FFT_32K)) begin
      return REJ_FFT;
    end
    if (bank.guard > GI_1_4) begin
      return REJ_GUARD;
    end
    if (!BuildLarge && bank.miso) begin
      return REJ_MISO;
    end
    if (bank.ext && (!BuildLarge || bank.fft_size < FFT_8K)) begin
      return REJ_EXT;
    end
    if (!pilots_allowed(bank.dx, bank.dy)) begin
      return REJ_PILOTS;
    end
    if (bank.n_p2 != n_p2_of(bank.fft_size)) begin
      return REJ_N_P2;
    end
    if (bank.c_p2 == '0 || bank.c_data == '0 || (bank.fc_present && bank.c_fc == '0)) begin
      return REJ_CELLS;
    end
    if (bank.n_seg == '0 || bank.n_seg > 5'(SegMax)) begin
      return REJ_SEG_NUM;
    end
    if (!segs_ok) begin
      return REJ_SEG_FORM;
    end
    return REJ_NONE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Banks
  // ===========================================================================
  zb_bank_t   shadow_bank;
  zb_reject_e verdict;
  logic       accept;

  assign shadow_bank = bank_q[shadow_q];
  assign verdict     = check(shadow_bank);
  assign accept      = commit_i && (verdict == REJ_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (bank_wr_i) begin
      bank_q[shadow_q] <= write_word(
          shadow_bank,
          bank_addr_i,
          (read_word(
              shadow_bank, bank_addr_i) & ~bank_wmask_i) | (bank_wdata_i & bank_wmask_i)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q          <= 1'b0;
      committed_valid_q <= 1'b0;
      committed_idx_q   <= 1'b0;
      rejected_q        <= 1'b0;
      reason_q          <= REJ_NONE;
      commit_done_q     <= 1'b0;
      commit_reject_q   <= 1'b0;
    end else begin
      commit_done_q   <= accept;
      commit_reject_q <= commit_i && !accept;
      if (commit_i) begin
        rejected_q <= !accept;
        reason_q   <= verdict;
      end
      if (accept) begin
        committed_valid_q <= 1'b1;
        committed_idx_q   <= shadow_q;
        shadow_q          <= !shadow_q;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  zb_fft_size_e committed_fft;
  zb_guard_e    committed_guard;
  logic         committed_miso;

  assign committed_fft   = bank_q[committed_idx_q].fft_size;
  assign committed_guard = bank_q[committed_idx_q].guard;
  assign committed_miso  = bank_q[committed_idx_q].miso;

  always_comb begin
    bank_status_o                           = '0;
    bank_status_o[BankCommittedBit]         = committed_valid_q;
    bank_status_o[BankCommittedIdxBit]      = committed_idx_q;
    bank_status_o[BankRejectedBit]          = rejected_q;
    bank_status_o[BankReasonLsb+:4]         = reason_q;
    bank_status_o[BankCommittedFftLsb+:3]   = committed_valid_q ? committed_fft : '0;
    bank_status_o[BankCommittedGuardLsb+:3] = committed_valid_q ? committed_guard : '0;
    bank_status_o[BankCommittedMisoBit]     = committed_valid_q && committed_miso;
  end

  assign bank_rdata_o      = read_word(shadow_bank, bank_addr_i);
  assign bank_o            = bank_q;
  assign shadow_o          = shadow_q;
  assign committed_valid_o = committed_valid_q;
  assign committed_idx_o   = committed_idx_q;
  assign commit_done_o     = commit_done_q;
  assign commit_reject_o   = commit_reject_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_NEVER(bank_write_and_commit, bank_wr_i && commit_i)
  `ZB_ASSERT(bank_committed_not_shadow, committed_valid_q |-> committed_idx_q != shadow_q)

endmodule
