// =============================================================================
// zb_tb_apb_test.sv : register map, access outcomes and bank commits
// =============================================================================

`include "zb_ofdm_regs.svh"

module zb_tb_apb_test
  import zb_pkg::*;
#(
    parameter int          TesterId    = 2,
    parameter int unsigned ErrorsShown = 20
) (
    input logic clk_i,
    input logic irq_i
);

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_e;

  localparam addr_t AddrId = ApbAddrW'(`ZB_REG_ID);
  localparam addr_t AddrCtrl = ApbAddrW'(`ZB_REG_CTRL);
  localparam addr_t AddrStatus = ApbAddrW'(`ZB_REG_STATUS);
  localparam addr_t AddrIrqStatus = ApbAddrW'(`ZB_REG_IRQ_STATUS);
  localparam addr_t AddrIrqMask = ApbAddrW'(`ZB_REG_IRQ_MASK);
  localparam addr_t AddrCntClear = ApbAddrW'(`ZB_REG_CNT_CLEAR);
  localparam addr_t AddrBankStatus = ApbAddrW'(`ZB_REG_BANK_STATUS);
  localparam addr_t AddrBankMode = ApbAddrW'(`ZB_REG_BANK_MODE);
  localparam addr_t AddrBankLen = ApbAddrW'(`ZB_REG_BANK_LEN);
  localparam addr_t AddrBankCells0 = ApbAddrW'(`ZB_REG_BANK_CELLS0);
  localparam addr_t AddrBankCells1 = ApbAddrW'(`ZB_REG_BANK_CELLS1);
  localparam addr_t AddrBankCommit = ApbAddrW'(`ZB_REG_BANK_COMMIT);
  localparam addr_t AddrSegStart0 = ApbAddrW'(`ZB_REG_SEG_START0);
  localparam addr_t AddrSegForm0 = ApbAddrW'(`ZB_REG_SEG_FORM0);
  localparam addr_t AddrP1Range = ApbAddrW'(`ZB_REG_P1_RANGE);
  localparam addr_t AddrNcoFreq = ApbAddrW'(`ZB_REG_NCO_FREQ);
  localparam addr_t AddrCntApbErr = ApbAddrW'(`ZB_REG_CNT_APB_ERR);
  localparam addr_t AddrCntCommitReject = ApbAddrW'(`ZB_REG_CNT_COMMIT_REJECT);
  localparam data_t CtrlRun = `ZB_CTRL_RUN;
  localparam data_t IrqApbErr = `ZB_IRQ_APB_ERR;
  localparam data_t IrqCommitReject = `ZB_IRQ_COMMIT_REJECT;
  localparam data_t IrqCommitDone = `ZB_IRQ_COMMIT_DONE;
  localparam data_t IrqAll = `ZB_IRQ_ALL;
  localparam data_t CntClearAll = `ZB_CNT_CLEAR_ALL;
  localparam data_t StatusShadowBank = `ZB_STATUS_SHADOW_BANK;
  localparam int unsigned P1RangeMax = `ZB_P1_RANGE_MAX;
  localparam int unsigned SegStride = `ZB_SEG_STRIDE;
  localparam int unsigned SegCount = `ZB_SEG_MAX;
  localparam int unsigned MerDepth = `ZB_MER_HIST_DEPTH;
  localparam int unsigned TableIds = 10;
  localparam int unsigned WindowIds = 16;
  localparam int unsigned MapBytes = 'h400;  // offsets swept for holes
`ifdef ZB_SMALL
  localparam data_t IdReset = `ZB_ID_RESET_SMALL;
  localparam int unsigned CarRefWords = `ZB_TBL_WORDS_CAR_REF_SMALL;
  localparam int unsigned MisoRefWords = `ZB_TBL_WORDS_MISO_REF_SMALL;
  localparam bit Large = 1'b0;
`else
  localparam data_t IdReset = `ZB_ID_RESET_LARGE;
  localparam int unsigned CarRefWords = `ZB_TBL_WORDS_CAR_REF_LARGE;
  localparam int unsigned MisoRefWords = `ZB_TBL_WORDS_MISO_REF_LARGE;
  localparam bit Large = 1'b1;
`endif

  int unsigned errors;
  int unsigned slave_errors;  // transfers expected to end with PSLVERR

  initial begin
    errors       = 0;
    slave_errors = 0;
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] apb test: %s", $time, msg);
  endfunction

  function automatic addr_t table_addr(input int unsigned id, input int unsigned word);
    return ApbAddrW'((id << 16) | (word << 2));
  endfunction

  function automatic int unsigned table_words(input int unsigned id);
    case (id)
      `ZB_TBL_P1_CDS:   return `ZB_TBL_WORDS_P1_CDS;
      `ZB_TBL_P1_MSS:   return `ZB_TBL_WORDS_P1_MSS;
      `ZB_TBL_P1_S1:    return `ZB_TBL_WORDS_P1_S1;
      `ZB_TBL_P1_S2:    return `ZB_TBL_WORDS_P1_S2;
      `ZB_TBL_CAR_REF:  return CarRefWords;
      `ZB_TBL_SYM_REF:  return `ZB_TBL_WORDS_SYM_REF;
      `ZB_TBL_CP_POS:   return `ZB_TBL_WORDS_CP_POS;
      `ZB_TBL_RES_POS:  return `ZB_TBL_WORDS_RES_POS;
      `ZB_TBL_FI_TAPS:  return `ZB_TBL_WORDS_FI_TAPS;
      `ZB_TBL_MISO_REF: return MisoRefWords;
      default:          return 0;
    endcase
  endfunction

  // ===========================================================================
  // Register map from the header
  // ===========================================================================
  // Every register of the header with its access type, its reset define (0
  // where the header gives none and the specification says 0) and the bits
  // that its field defines cover.
  string   map_name [$];
  addr_t   map_addr [$];
  access_e map_kind [$];
  data_t   map_reset[$];
  data_t   map_bits [$];

  function automatic void add(input string name, input addr_t addr, input access_e kind,
                              input data_t reset, input data_t bits);
    map_name.push_back(name);
    map_addr.push_back(addr);
    map_kind.push_back(kind);
    map_reset.push_back(reset);
    map_bits.push_back(bits);
  endfunction

  function automatic void build_map();
    if (map_name.size() != 0) return;

    // control, status and interrupts
    add("ID", AddrId, ACC_RO, IdReset,
        `ZB_ID_LARGE_MASK | `ZB_ID_FFTMAX_MASK | `ZB_ID_VERSION_MASK | `ZB_ID_MAGIC_MASK);
    add("CTRL", AddrCtrl, ACC_RW, `ZB_CTRL_RESET,
        `ZB_CTRL_RUN | `ZB_CTRL_SOFT_RST | `ZB_CTRL_HOLD_LOOPS | `ZB_CTRL_HOLD_NOISE |
        `ZB_CTRL_HOLD_WINDOW | `ZB_CTRL_CELL_FORM);
    add("STATUS", AddrStatus, ACC_RO, '0,
        `ZB_STATUS_LOCK | `ZB_STATUS_STATE_MASK | `ZB_STATUS_PARAM_NEEDED | `ZB_STATUS_SOFT_RST |
        `ZB_STATUS_ACTIVE_BANK | `ZB_STATUS_ACTIVE_VALID | `ZB_STATUS_SHADOW_BANK |
        `ZB_STATUS_SHADOW_BUSY | `ZB_STATUS_FFT_MASK | `ZB_STATUS_GUARD_MASK | `ZB_STATUS_MISO |
        `ZB_STATUS_FRAME_MASK);
    add("IRQ_STATUS", AddrIrqStatus, ACC_W1C, '0, IrqAll);
    add("IRQ_MASK", AddrIrqMask, ACC_RW, `ZB_IRQ_MASK_RESET, IrqAll);
    add("CNT_CLEAR", AddrCntClear, ACC_WO, '0, CntClearAll);
    add("BANK_STATUS", AddrBankStatus, ACC_RO, '0,
        `ZB_BANK_COMMITTED | `ZB_BANK_COMMITTED_IDX | `ZB_BANK_REJECTED | `ZB_BANK_REASON_MASK |
        `ZB_BANK_COMMITTED_FFT_MASK | `ZB_BANK_COMMITTED_GUARD_MASK | `ZB_BANK_COMMITTED_MISO);

    // P1
    add("P1_THRESH", ApbAddrW'(`ZB_REG_P1_THRESH), ACC_RW, `ZB_P1_THRESH_RESET,
        `ZB_P1_THRESH_P1_MASK | `ZB_P1_THRESH_S_MASK);
    add("P1_RANGE", AddrP1Range, ACC_RW, `ZB_P1_RANGE_RESET, `ZB_P1_RANGE_MASK);
    add("P1_LAST0", ApbAddrW'(`ZB_REG_P1_LAST0), ACC_RO, '0,
        `ZB_P1_LAST0_S1_MASK | `ZB_P1_LAST0_S2_MASK | `ZB_P1_LAST0_INT_MASK |
        `ZB_P1_LAST0_METRIC_MASK);
    add("P1_LAST1", ApbAddrW'(`ZB_REG_P1_LAST1), ACC_RO, '0,
        `ZB_P1_LAST1_FRAC_MASK | `ZB_P1_LAST1_OK | `ZB_P1_LAST1_VALID);
    add("P1_LAST2", ApbAddrW'(`ZB_REG_P1_LAST2), ACC_RO, '0, '1);

    // front end, noise and acquisition (no field define means the whole word)
    add("RATIO", ApbAddrW'(`ZB_REG_RATIO), ACC_RW, `ZB_RATIO_RESET, '1);
    add("NCO_FREQ", AddrNcoFreq, ACC_RW, `ZB_NCO_FREQ_RESET, '1);
    add("NOISE_VAR", ApbAddrW'(`ZB_REG_NOISE_VAR), ACC_RW, `ZB_NOISE_VAR_RESET, '1);
    add("L1PRE", ApbAddrW'(`ZB_REG_L1PRE), ACC_RW, `ZB_L1PRE_RESET, `ZB_L1PRE_MASK);
    add("ACQ", ApbAddrW'(`ZB_REG_ACQ), ACC_RW, `ZB_ACQ_RESET,
        `ZB_ACQ_GUARD_SYMS_MASK | `ZB_ACQ_MISS_MAX_MASK);
    add("WIN_ADVANCE", ApbAddrW'(`ZB_REG_WIN_ADVANCE), ACC_RW, `ZB_WIN_ADVANCE_RESET,
        `ZB_WIN_ADVANCE_MASK);

`ifdef ZB_REG_DP_CFG
    // window control and pilot tracking settings and status
    add("DP_CFG", ApbAddrW'(`ZB_REG_DP_CFG), ACC_RW, `ZB_DP_CFG_RESET,
        `ZB_DP_CFG_INTERVAL_MASK | `ZB_DP_CFG_THRESH_MASK);
    add("LOSS_CFG", ApbAddrW'(`ZB_REG_LOSS_CFG), ACC_RW, `ZB_LOSS_CFG_RESET,
        `ZB_LOSS_CFG_SYMS_MASK | `ZB_LOSS_CFG_THRESH_MASK);
    add("WIN_TIMING", ApbAddrW'(`ZB_REG_WIN_TIMING), ACC_RO, '0,
        `ZB_WIN_TIMING_FINE_MASK | `ZB_WIN_TIMING_FRAC_MASK);
    add("WIN_METRIC", ApbAddrW'(`ZB_REG_WIN_METRIC), ACC_RO, '0, `ZB_WIN_METRIC_GUARD_MASK);
    add("WIN_PATHS", ApbAddrW'(`ZB_REG_WIN_PATHS), ACC_RO, '0,
        `ZB_WIN_PATHS_FIRST_MASK | `ZB_WIN_PATHS_LAST_MASK);
    add("TRACK_STAT", ApbAddrW'(`ZB_REG_TRACK_STAT), ACC_RO, '0, `ZB_TRACK_STAT_INT_MASK);
    add("CNT_LOSS", ApbAddrW'(`ZB_REG_CNT_LOSS), ACC_RO, '0, '1);
    add("CNT_INT_SLIP", ApbAddrW'(`ZB_REG_CNT_INT_SLIP), ACC_RO, '0, '1);
    add("CNT_FEF", ApbAddrW'(`ZB_REG_CNT_FEF), ACC_RO, '0, '1);
    add("CNT_PROFILES", ApbAddrW'(`ZB_REG_CNT_PROFILES), ACC_RO, '0, '1);
    add("CNT_PROFILE_ABORT", ApbAddrW'(`ZB_REG_CNT_PROFILE_ABORT), ACC_RO, '0, '1);
`endif

    // counters
    add("CNT_OVERFLOW", ApbAddrW'(`ZB_REG_CNT_OVERFLOW), ACC_RO, '0, '1);
    add("CNT_P1_LOW", ApbAddrW'(`ZB_REG_CNT_P1_LOW), ACC_RO, '0, '1);
    add("CNT_P1_MISS", ApbAddrW'(`ZB_REG_CNT_P1_MISS), ACC_RO, '0, '1);
    add("CNT_GUARD_FAIL", ApbAddrW'(`ZB_REG_CNT_GUARD_FAIL), ACC_RO, '0, '1);
    add("CNT_UNSUPPORTED", ApbAddrW'(`ZB_REG_CNT_UNSUPPORTED), ACC_RO, '0, '1);
    add("CNT_SAT", ApbAddrW'(`ZB_REG_CNT_SAT), ACC_RO, '0, '1);
    add("CNT_COMMIT_REJECT", AddrCntCommitReject, ACC_RO, '0, '1);
    add("CNT_PARAM_NEEDED", ApbAddrW'(`ZB_REG_CNT_PARAM_NEEDED), ACC_RO, '0, '1);
    add("CNT_APB_ERR", AddrCntApbErr, ACC_RO, '0, '1);
    add("CNT_FRAMES", ApbAddrW'(`ZB_REG_CNT_FRAMES), ACC_RO, '0, '1);

    // MER
    add("MER_LAST", ApbAddrW'(`ZB_REG_MER_LAST), ACC_RO, '0,
        `ZB_MER_VALUE_MASK | `ZB_MER_SYM_MASK | `ZB_MER_FRAME_MASK);
    add("MER_PTR", ApbAddrW'(`ZB_REG_MER_PTR), ACC_RO, '0, `ZB_MER_PTR_MASK);
    for (int i = 0; i < MerDepth; i++)
    add($sformatf("MER_HIST%0d", i), ApbAddrW'(`ZB_REG_MER_HIST0 + 4 * i), ACC_RO, '0,
        `ZB_MER_VALUE_MASK | `ZB_MER_SYM_MASK | `ZB_MER_FRAME_MASK);

    // shadow bank
    add("BANK_MODE", AddrBankMode, ACC_RW, '0,
        `ZB_MODE_FFT_MASK | `ZB_MODE_GUARD_MASK | `ZB_MODE_MISO | `ZB_MODE_EXT | `ZB_MODE_DX_MASK |
        `ZB_MODE_DY_MASK | `ZB_MODE_FC | `ZB_MODE_NSEG_MASK);
    add("BANK_LEN", AddrBankLen, ACC_RW, '0, `ZB_LEN_LDATA_MASK | `ZB_LEN_NP2_MASK);
    add("BANK_CELLS0", AddrBankCells0, ACC_RW, '0, `ZB_CELLS0_P2_MASK | `ZB_CELLS0_DATA_MASK);
    add("BANK_CELLS1", AddrBankCells1, ACC_RW, '0, `ZB_CELLS1_FC_MASK);
    add("BANK_FEF_LEN", ApbAddrW'(`ZB_REG_BANK_FEF_LEN), ACC_RW, '0, `ZB_FEF_LEN_MASK);
    add("BANK_FEF_INT", ApbAddrW'(`ZB_REG_BANK_FEF_INT), ACC_RW, '0, `ZB_FEF_INT_MASK);
    add("BANK_BOOST0", ApbAddrW'(`ZB_REG_BANK_BOOST0), ACC_RW, '0,
        `ZB_BOOST0_SP_MASK | `ZB_BOOST0_CP_MASK);
    add("BANK_BOOST1", ApbAddrW'(`ZB_REG_BANK_BOOST1), ACC_RW, '0,
        `ZB_BOOST1_P2_MASK | `ZB_BOOST1_TI_MASK);
    add("BANK_COMMIT", AddrBankCommit, ACC_WO, '0, `ZB_BANK_COMMIT_GO);
    for (int i = 0; i < SegCount; i++) begin
      add($sformatf("SEG_START%0d", i), ApbAddrW'(`ZB_REG_SEG_START0 + SegStride * i), ACC_RW, '0,
          `ZB_SEG_START_MASK);
      add($sformatf("SEG_FORM%0d", i), ApbAddrW'(`ZB_REG_SEG_FORM0 + SegStride * i), ACC_RW, '0,
          `ZB_SEG_CONS_MASK | `ZB_SEG_ROTATED | `ZB_SEG_FEC_MASK);
    end
  endfunction

  function automatic int find(input addr_t addr);
    foreach (map_addr[i]) if (map_addr[i] == addr) return i;
    return -1;
  endfunction

  // ===========================================================================
  // Checked transfers
  // ===========================================================================
  task automatic write_error(input addr_t addr, input data_t data);
    zb_tb_top.u_apb.write_error(addr, data);
    slave_errors++;
  endtask

  task automatic read_error(input addr_t addr);
    zb_tb_top.u_apb.read_error(addr);
    slave_errors++;
  endtask

  task automatic strobe_error(input addr_t addr, input data_t data, input logic [3:0] strobe);
    zb_tb_top.u_apb.write_strobe(addr, data, strobe, 1'b1);
    slave_errors++;
  endtask

  task automatic check_irq(input logic expected, input string step);
    repeat (2) @(posedge clk_i);
    if (irq_i !== expected) fail($sformatf("irq_o %b %s, expected %b", irq_i, step, expected));
  endtask

  task automatic expect_reg(input addr_t addr, input data_t expected, input data_t mask,
                            input string step);
    data_t value;
    zb_tb_top.u_apb.read_value(addr, value);
    if ((value & mask) !== (expected & mask))
      fail($sformatf(
           "%s: %05h reads %08h, expected %08h under %08h", step, addr, value, expected, mask));
  endtask

  // Every register of the header at its reset value. Reset tests call this
  // after rst_ni, so it must not write.
  task automatic check_reset_values(input string step);
    data_t value;
    build_map();
    foreach (map_addr[i]) begin
      zb_tb_top.u_apb.read_value(map_addr[i], value);
      if (value !== map_reset[i])
        fail($sformatf(
             "%s: %s at %05h reads %08h, header reset %08h",
             step,
             map_name[i],
             map_addr[i],
             value,
             map_reset[i]
             ));
    end
  endtask

  task automatic snapshot(output data_t values[$]);
    data_t value;
    values = {};
    foreach (map_addr[i]) begin
      value = '0;
      if (map_kind[i] != ACC_WO) zb_tb_top.u_apb.read_value(map_addr[i], value);
      values.push_back(value);
    end
  endtask

  // Registers that a failed transfer may change are left out.
  task automatic compare_snapshot(input data_t earlier[$], input string step);
    data_t later[$];
    snapshot(later);
    foreach (map_addr[i]) begin
      if (map_addr[i] == AddrIrqStatus || map_addr[i] == AddrCntApbErr) continue;
      if (later[i] !== earlier[i])
        fail($sformatf("%s: %s changed from %08h to %08h", step, map_name[i], earlier[i], later[i]
             ));
    end
  endtask

  // ===========================================================================
  // Register map test
  // ===========================================================================
  task automatic run_map();
    data_t value;
    data_t earlier[$];
    data_t expected;
    int    index;

    zb_tb_top.u_apb.lock(TesterId);
    build_map();

    // reset values at the header addresses
    check_reset_values("reset value");

    // PADDR[1:0] is ignored
    for (int low = 1; low < 4; low++) zb_tb_top.u_apb.read(AddrId | ApbAddrW'(low), IdReset, '1);

    // RW bits are the field bits of the header, other bits read 0
    foreach (map_addr[i]) begin
      if (map_kind[i] != ACC_RW) continue;
      expected = map_bits[i];
      if (map_addr[i] == AddrP1Range) expected = P1RangeMax;
      zb_tb_top.u_apb.write(map_addr[i], '1);
      zb_tb_top.u_apb.read_value(map_addr[i], value);
      if (value !== expected)
        fail($sformatf(
             "%s: all ones read back as %08h, header fields %08h", map_name[i], value, expected));
      zb_tb_top.u_apb.write(map_addr[i], '0);
      zb_tb_top.u_apb.read_value(map_addr[i], value);
      if (value !== '0) fail($sformatf("%s: zero read back as %08h", map_name[i], value));
      zb_tb_top.u_apb.write(map_addr[i], map_reset[i]);
    end
    zb_tb_top.u_apb.write(AddrP1Range, 32'd31);
    zb_tb_top.u_apb.read(AddrP1Range, 32'd31, '1);
    zb_tb_top.u_apb.write(AddrP1Range, `ZB_P1_RANGE_RESET);

    // RO registers refuse every write and keep their value
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    snapshot(earlier);
    foreach (map_addr[i]) begin
      if (map_kind[i] != ACC_RO || map_addr[i] == AddrCntApbErr) continue;
      write_error(map_addr[i], ~earlier[i]);
      zb_tb_top.u_apb.write_strobe(map_addr[i], ~earlier[i], 4'h1, 1'b1);
      slave_errors++;
    end
    compare_snapshot(earlier, "after writes to RO registers");

    // WO registers read as 0
    foreach (map_addr[i]) if (map_kind[i] == ACC_WO) zb_tb_top.u_apb.read(map_addr[i], '0, '1);

    // every other word of the register window is unmapped
    snapshot(earlier);
    for (int offset = 0; offset < MapBytes; offset += 4) begin
      if (find(ApbAddrW'(offset)) >= 0) continue;
      read_error(ApbAddrW'(offset));
      write_error(ApbAddrW'(offset), '1);
    end
    read_error(20'h00400);
    write_error(20'h0fffc, '1);
    for (int id = TableIds + 1; id < WindowIds; id++) begin
      read_error(table_addr(id, 0));
      write_error(table_addr(id, 0), '0);
    end
    compare_snapshot(earlier, "after unmapped transfers");

    index = find(AddrCntApbErr);
    zb_tb_top.u_apb.read(AddrCntApbErr, slave_errors, '1);
    $display("[%0t] apb test: %0d registers checked, %0d transfers ended with PSLVERR", $time,
             map_addr.size(), slave_errors);
    if (index < 0) fail("CNT_APB_ERR missing from the map");
    zb_tb_top.u_apb.unlock(TesterId);
  endtask

  // ===========================================================================
  // Registers added to the specification after the first header
  // ===========================================================================
  // Offsets, resets and fields as the interface specification gives them
  // (sections 6.2 to 6.5), so the run does not depend on the header. Where
  // the header defines them, it must agree.
  task automatic spec_reg(input string name, input addr_t addr, input access_e kind,
                          input data_t reset, input data_t bits);
    data_t value;
    data_t earlier;
    zb_tb_top.u_apb.read_value(addr, value);
    if (value !== reset)
      fail($sformatf("%s at %05h reads %08h after reset, specified %08h", name, addr, value, reset
           ));
    if (kind == ACC_RW) begin
      zb_tb_top.u_apb.write(addr, '1);
      expect_reg(addr, bits, '1, {name, " written with all ones"});
      zb_tb_top.u_apb.write(addr, '0);
      expect_reg(addr, '0, '1, {name, " written with zero"});
      zb_tb_top.u_apb.write(addr, reset);
    end else begin
      zb_tb_top.u_apb.read_value(addr, earlier);
      write_error(addr, ~earlier);
      expect_reg(addr, earlier, '1, {name, " after a refused write"});
    end
  endtask

  task automatic run_update();
    data_t irq_bits;

    zb_tb_top.u_apb.lock(TesterId);
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    spec_reg("DP_CFG", 20'h058, ACC_RW, 32'h0800_0008, 32'hffff_00ff);
    spec_reg("LOSS_CFG", 20'h05c, ACC_RW, 32'h2400_0002, 32'hffff_00ff);
    spec_reg("WIN_TIMING", 20'h060, ACC_RO, '0, '1);
    spec_reg("WIN_METRIC", 20'h064, ACC_RO, '0, '1);
    spec_reg("WIN_PATHS", 20'h068, ACC_RO, '0, '1);
    spec_reg("TRACK_STAT", 20'h06c, ACC_RO, '0, '1);
    spec_reg("CNT_LOSS", 20'h0a8, ACC_RO, '0, '1);
    spec_reg("CNT_INT_SLIP", 20'h0ac, ACC_RO, '0, '1);
    spec_reg("CNT_FEF", 20'h0b0, ACC_RO, '0, '1);
    spec_reg("CNT_PROFILES", 20'h0b4, ACC_RO, '0, '1);
    spec_reg("CNT_PROFILE_ABORT", 20'h0b8, ACC_RO, '0, '1);

    // IRQ bits 12 (LOSS) and 13 (INT_SLIP), STATUS bit 9 (FEF) clear at rest
    zb_tb_top.u_apb.write(AddrIrqMask, '1);
    zb_tb_top.u_apb.read_value(AddrIrqMask, irq_bits);
    if (irq_bits !== 32'h0000_3fff)
      fail($sformatf("IRQ_MASK written with all ones reads %08h, specified 00003fff", irq_bits));
    zb_tb_top.u_apb.write(AddrIrqMask, '0);
    expect_reg(AddrStatus, '0, 32'h0000_0200, "STATUS.FEF at rest");
    zb_tb_top.u_apb.read(AddrCntApbErr, slave_errors, '1);

`ifdef ZB_REG_DP_CFG
    // the header, once it has them, must give the same values
    if (`ZB_REG_DP_CFG != 'h058 || `ZB_REG_LOSS_CFG != 'h05c || `ZB_REG_WIN_TIMING != 'h060 ||
        `ZB_REG_WIN_METRIC != 'h064 || `ZB_REG_WIN_PATHS != 'h068 || `ZB_REG_TRACK_STAT != 'h06c ||
        `ZB_REG_CNT_LOSS != 'h0a8 || `ZB_REG_CNT_INT_SLIP != 'h0ac || `ZB_REG_CNT_FEF != 'h0b0 ||
        `ZB_REG_CNT_PROFILES != 'h0b4 || `ZB_REG_CNT_PROFILE_ABORT != 'h0b8 ||
        `ZB_DP_CFG_RESET != 32'h0800_0008 || `ZB_LOSS_CFG_RESET != 32'h2400_0002 ||
        `ZB_STATUS_FEF != 32'h0000_0200 || `ZB_IRQ_ALL != 32'h0000_3fff)
      fail("header offsets, resets or bits differ from the specification");
`else
    fail("header defines none of the registers added to the specification");
`endif

    $display("[%0t] apb test: added registers checked", $time);
    zb_tb_top.u_apb.unlock(TesterId);
  endtask

  // ===========================================================================
  // APB error test
  // ===========================================================================
  task automatic run();
    data_t ctrl;
    data_t status;
    int unsigned words;

    zb_tb_top.u_apb.lock(TesterId);
    build_map();

    // clean start with only APB_ERR enabled
    zb_tb_top.u_apb.read(AddrId, IdReset, '1);
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqAll);
    zb_tb_top.u_apb.write(AddrIrqMask, IrqApbErr);
    check_irq(1'b0, "before any error");
    zb_tb_top.u_apb.read_value(AddrCtrl, ctrl);
    zb_tb_top.u_apb.read_value(AddrStatus, status);

    // read-only registers
    write_error(AddrId, ~IdReset);
    check_irq(1'b1, "after the first PSLVERR");
    write_error(AddrStatus, '1);
    write_error(AddrBankStatus, '1);
    write_error(AddrCntApbErr, '0);
    zb_tb_top.u_apb.read(AddrId, IdReset, '1);

    // unmapped offsets, window ids above 10
    read_error(20'h00038);
    write_error(20'h00038, '1);
    read_error(20'h003fc);
    read_error(table_addr(11, 0));
    write_error(table_addr(15, 1), '0);

    // every table is write-only, full words, inside its size
    for (int id = 1; id <= TableIds; id++) begin
      words = table_words(id);
      read_error(table_addr(id, 0));
      read_error(table_addr(id, words - 1));
      strobe_error(table_addr(id, 0), '0, 4'h3);
      strobe_error(table_addr(id, 0), '0, 4'h0);
      strobe_error(table_addr(id, 1), '0, 4'h8);
      write_error(table_addr(id, words), '0);
      write_error(table_addr(id, 'h3fff), '0);
      zb_tb_top.u_apb.write(table_addr(id, words - 1), '0);
      zb_tb_top.u_apb.write(table_addr(id, 0), '0);
    end

    // P1 tables only while stopped
    zb_tb_top.u_apb.write(AddrCtrl, ctrl | CtrlRun);
    for (int id = `ZB_TBL_P1_CDS; id <= `ZB_TBL_P1_S2; id++) begin
      write_error(table_addr(id, 0), '0);
      write_error(table_addr(id, table_words(id) - 1), '0);
    end
    zb_tb_top.u_apb.write(table_addr(`ZB_TBL_CAR_REF, 0), '0);
    zb_tb_top.u_apb.write(AddrCtrl, ctrl);
    zb_tb_top.u_apb.write(table_addr(`ZB_TBL_P1_CDS, 0), '0);

    // byte strobes, undefined bits, clamped and write-only fields
    zb_tb_top.u_apb.write(AddrNcoFreq, 32'h11223344);
    zb_tb_top.u_apb.write_strobe(AddrNcoFreq, 32'haabbccdd, 4'b0010, 1'b0);
    zb_tb_top.u_apb.read(AddrNcoFreq, 32'h1122cc44, '1);
    zb_tb_top.u_apb.write_strobe(AddrNcoFreq, 32'h55667788, 4'b0000, 1'b0);
    zb_tb_top.u_apb.read(AddrNcoFreq, 32'h1122cc44, '1);
    zb_tb_top.u_apb.write_strobe(AddrNcoFreq, 32'h55667788, 4'b1001, 1'b0);
    zb_tb_top.u_apb.read(AddrNcoFreq, 32'h5522cc88, '1);
    zb_tb_top.u_apb.write(AddrNcoFreq, '0);
    zb_tb_top.u_apb.write(AddrCtrl, ctrl | 32'hffff_ffc0);
    zb_tb_top.u_apb.read(AddrCtrl, ctrl, '1);
    zb_tb_top.u_apb.write(AddrP1Range, 32'd63);
    zb_tb_top.u_apb.read(AddrP1Range, P1RangeMax, '1);
    zb_tb_top.u_apb.read(AddrCntClear, '0, '1);
    zb_tb_top.u_apb.read(AddrBankCommit, '0, '1);
    zb_tb_top.u_apb.read(AddrStatus, status, '1);

    // every error counted, sticky bit and interrupt
    zb_tb_top.u_apb.read(AddrCntApbErr, slave_errors, '1);
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, IrqAll);
    check_irq(1'b1, "with APB_ERR set");
    sticky_and_mask();
    zb_tb_top.u_apb.write(AddrCntClear, 32'h0000_0000);
    zb_tb_top.u_apb.read(AddrCntApbErr, slave_errors, '1);
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    zb_tb_top.u_apb.read(AddrCntApbErr, '0, '1);

    $display("[%0t] apb test: %0d transfers ended with PSLVERR as expected", $time, slave_errors);
    zb_tb_top.u_apb.unlock(TesterId);
  endtask

  // W1C and mask rules on APB_ERR, with the bit set on entry
  task automatic sticky_and_mask();
    // a write of 0 changes nothing
    zb_tb_top.u_apb.write(AddrIrqStatus, '0);
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, IrqAll);

    // masked off, the bit stays and irq_o falls
    zb_tb_top.u_apb.write(AddrIrqMask, '0);
    check_irq(1'b0, "with APB_ERR masked");
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, IrqAll);
    zb_tb_top.u_apb.write(AddrIrqMask, ~IrqApbErr);
    check_irq(1'b0, "with every other bit enabled");
    zb_tb_top.u_apb.write(AddrIrqMask, '1);
    zb_tb_top.u_apb.read(AddrIrqMask, IrqAll, '1);
    check_irq(1'b1, "with every bit enabled");

    // a clear of another bit leaves it, its own clear drops it and irq_o
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqAll & ~IrqApbErr);
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, IrqAll);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqApbErr);
    zb_tb_top.u_apb.read(AddrIrqStatus, '0, '1);
    check_irq(1'b0, "after APB_ERR was cleared");

    // a masked event sets the bit, enabling it raises irq_o
    zb_tb_top.u_apb.write(AddrIrqMask, '0);
    write_error(AddrId, '0);
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, '1);
    check_irq(1'b0, "with a masked APB_ERR");
    zb_tb_top.u_apb.write(AddrIrqMask, IrqApbErr);
    check_irq(1'b1, "after APB_ERR was enabled");
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqApbErr);
    check_irq(1'b0, "after the last clear");
    zb_tb_top.u_apb.write(AddrIrqMask, '0);
  endtask

  // ===========================================================================
  // Bank commit test
  // ===========================================================================
  // A valid 1K bank, guard 1/8, (Dx, Dy) = (3, 4), one QPSK segment.
  localparam data_t BaseMode = (`ZB_FFT_1K << `ZB_MODE_FFT_SHIFT) |
      (`ZB_GI_1_8 << `ZB_MODE_GUARD_SHIFT) | (`ZB_DX_3 << `ZB_MODE_DX_SHIFT) |
      (`ZB_DY_4 << `ZB_MODE_DY_SHIFT) | (1 << `ZB_MODE_NSEG_SHIFT);
  localparam data_t BaseLen = (8 << `ZB_LEN_LDATA_SHIFT) | (16 << `ZB_LEN_NP2_SHIFT);
  localparam data_t BaseCells0 = (568 << `ZB_CELLS0_P2_SHIFT) | (700 << `ZB_CELLS0_DATA_SHIFT);
  localparam data_t BaseForm0 = `ZB_CONST_QPSK << `ZB_SEG_CONS_SHIFT;

  int unsigned rejects;

  function automatic data_t with_field(input data_t word, input data_t mask, input int shift,
                                       input int unsigned value);
    return (word & ~mask) | ((data_t'(value) << shift) & mask);
  endfunction

  task automatic write_bank(input data_t mode, input data_t len, input data_t cells0,
                            input data_t cells1, input data_t start1, input data_t form0);
    zb_tb_top.u_apb.write(AddrBankMode, mode);
    zb_tb_top.u_apb.write(AddrBankLen, len);
    zb_tb_top.u_apb.write(AddrBankCells0, cells0);
    zb_tb_top.u_apb.write(AddrBankCells1, cells1);
    zb_tb_top.u_apb.write(AddrSegStart0, '0);
    zb_tb_top.u_apb.write(AddrSegForm0, form0);
    zb_tb_top.u_apb.write(AddrSegStart0 + ApbAddrW'(SegStride), start1);
    zb_tb_top.u_apb.write(AddrSegForm0 + ApbAddrW'(SegStride), BaseForm0);
  endtask

  // One rejected commit: reason, kept banks, counter, sticky bit, interrupt.
  task automatic reject(input string what, input int unsigned reason, input data_t mode,
                        input data_t len, input data_t cells0, input data_t cells1,
                        input data_t start1, input data_t form0, input data_t committed);
    data_t status_before;
    data_t bank_status;
    data_t keep;

    keep = `ZB_BANK_COMMITTED | `ZB_BANK_COMMITTED_IDX | `ZB_BANK_COMMITTED_FFT_MASK |
        `ZB_BANK_COMMITTED_GUARD_MASK | `ZB_BANK_COMMITTED_MISO;
    write_bank(mode, len, cells0, cells1, start1, form0);
    zb_tb_top.u_apb.read_value(AddrStatus, status_before);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqCommitReject);
    check_irq(1'b0, {"before the rejected commit of ", what});
    zb_tb_top.u_apb.write(AddrBankCommit, `ZB_BANK_COMMIT_GO);
    rejects++;

    zb_tb_top.u_apb.read_value(AddrBankStatus, bank_status);
    if ((bank_status & `ZB_BANK_REJECTED) == 0 ||
        ((bank_status & `ZB_BANK_REASON_MASK) >> `ZB_BANK_REASON_SHIFT) != reason ||
        (bank_status & keep) != (committed & keep))
      fail($sformatf(
           "commit of %s: BANK_STATUS %08h, expected rejected with reason %0d over %08h",
           what,
           bank_status,
           reason,
           committed & keep
           ));
    expect_reg(AddrStatus, status_before, StatusShadowBank, {"shadow bank after ", what});
    expect_reg(AddrBankMode, mode, '1, {"shadow BANK_MODE after ", what});
    expect_reg(AddrBankLen, len, '1, {"shadow BANK_LEN after ", what});
    expect_reg(AddrCntCommitReject, rejects, '1, {"CNT_COMMIT_REJECT after ", what});
    expect_reg(AddrIrqStatus, IrqCommitReject, IrqCommitReject, {"IRQ_STATUS after ", what});
    check_irq(1'b1, {"after the rejected commit of ", what});
  endtask

  task automatic accept(input string what, input data_t mode, input data_t len, input data_t cells0,
                        input data_t cells1, input int unsigned index, input data_t other_mode);
    data_t status_before;
    data_t expected;

    write_bank(mode, len, cells0, cells1, '0, BaseForm0);
    zb_tb_top.u_apb.read_value(AddrStatus, status_before);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqCommitDone | IrqCommitReject);
    zb_tb_top.u_apb.write(AddrBankCommit, `ZB_BANK_COMMIT_GO);

    expected = `ZB_BANK_COMMITTED | (index != 0 ? `ZB_BANK_COMMITTED_IDX : '0) |
        (((mode & `ZB_MODE_FFT_MASK) >> `ZB_MODE_FFT_SHIFT) << `ZB_BANK_COMMITTED_FFT_SHIFT) |
        (((mode & `ZB_MODE_GUARD_MASK) >> `ZB_MODE_GUARD_SHIFT) << `ZB_BANK_COMMITTED_GUARD_SHIFT) |
        ((mode & `ZB_MODE_MISO) != 0 ? `ZB_BANK_COMMITTED_MISO : '0);
    expect_reg(AddrBankStatus, expected, '1, {"BANK_STATUS after accepting ", what});
    expect_reg(AddrStatus, status_before ^ StatusShadowBank, StatusShadowBank, {
               "shadow bank flip after ", what});
    expect_reg(AddrIrqStatus, IrqCommitDone, IrqCommitDone | IrqCommitReject, {
               "IRQ_STATUS after accepting ", what});
    expect_reg(AddrCntCommitReject, rejects, '1, {"CNT_COMMIT_REJECT after accepting ", what});
    // the registers now show the other bank as it was last written
    expect_reg(AddrBankMode, other_mode, '1, {"BANK_MODE of the new shadow bank after ", what});
  endtask

  task automatic run_commit();
    data_t mode;
    data_t committed;
    data_t bad;
    data_t second_mode;
    data_t second_len;

    zb_tb_top.u_apb.lock(TesterId);
    rejects = 0;
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqAll);
    zb_tb_top.u_apb.write(AddrIrqMask, IrqCommitReject);
    committed = '0;

    // each reason alone, nothing committed yet
    mode = BaseMode;
    reject("FFT code 6", `ZB_REJ_FFT, with_field(mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, 6),
           BaseLen, BaseCells0, '0, '0, BaseForm0, committed);
    reject("FFT code 7", `ZB_REJ_FFT, with_field(mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, 7),
           BaseLen, BaseCells0, '0, '0, BaseForm0, committed);
    reject("guard code 7", `ZB_REJ_GUARD, with_field(
           mode, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, 7), BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    reject("EXT at 1K", `ZB_REJ_EXT, mode | `ZB_MODE_EXT, BaseLen, BaseCells0, '0, '0, BaseForm0,
           committed);
    if (!Large) begin
      reject("32K in Small", `ZB_REJ_FFT, with_field(
             mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, `ZB_FFT_32K), with_field(
             BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 1), BaseCells0, '0, '0, BaseForm0,
             committed);
      reject("MISO in Small", `ZB_REJ_MISO, mode | `ZB_MODE_MISO, BaseLen, BaseCells0, '0, '0,
             BaseForm0, committed);
      reject("EXT at 8K in Small", `ZB_REJ_EXT, with_field(
             mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, `ZB_FFT_8K) | `ZB_MODE_EXT, with_field(
             BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 2), BaseCells0, '0, '0, BaseForm0,
             committed);
    end
    reject("(Dx, Dy) = (3, 2)", `ZB_REJ_PILOTS, with_field(
           mode, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, `ZB_DY_2), BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    reject("(Dx, Dy) = (3, 16)", `ZB_REJ_PILOTS, with_field(
           mode, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, `ZB_DY_16), BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    bad = with_field(mode, `ZB_MODE_DX_MASK, `ZB_MODE_DX_SHIFT, `ZB_DX_24);
    reject("(Dx, Dy) = (24, 16)", `ZB_REJ_PILOTS, with_field(
           bad, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, `ZB_DY_16), BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    reject("DY code 3", `ZB_REJ_PILOTS, with_field(mode, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, 3),
           BaseLen, BaseCells0, '0, '0, BaseForm0, committed);
    reject("NP2 15 at 1K", `ZB_REJ_N_P2, mode, with_field(
           BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 15), BaseCells0, '0, '0, BaseForm0,
           committed);
    reject("NP2 2 at 16K", `ZB_REJ_N_P2, with_field(
           mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, `ZB_FFT_16K), with_field(
           BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 2), BaseCells0, '0, '0, BaseForm0,
           committed);
    reject("P2 cells 0", `ZB_REJ_CELLS, mode, BaseLen, BaseCells0 & ~`ZB_CELLS0_P2_MASK, '0, '0,
           BaseForm0, committed);
    reject("data cells 0", `ZB_REJ_CELLS, mode, BaseLen, BaseCells0 & ~`ZB_CELLS0_DATA_MASK, '0, '0,
           BaseForm0, committed);
    reject("FC set with FC cells 0", `ZB_REJ_CELLS, mode | `ZB_MODE_FC, BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    reject("NSEG 0", `ZB_REJ_SEG_NUM, with_field(mode, `ZB_MODE_NSEG_MASK, `ZB_MODE_NSEG_SHIFT, 0),
           BaseLen, BaseCells0, '0, '0, BaseForm0, committed);
    reject("NSEG 17", `ZB_REJ_SEG_NUM, with_field(mode, `ZB_MODE_NSEG_MASK, `ZB_MODE_NSEG_SHIFT, 17
           ), BaseLen, BaseCells0, '0, '0, BaseForm0, committed);
    reject("constellation code 6", `ZB_REJ_SEG_FORM, mode, BaseLen, BaseCells0, '0, '0,
           (6 << `ZB_SEG_CONS_SHIFT), committed);
    reject("constellation code 7", `ZB_REJ_SEG_FORM, mode, BaseLen, BaseCells0, '0, '0,
           (7 << `ZB_SEG_CONS_SHIFT), committed);
    bad = with_field(mode, `ZB_MODE_NSEG_MASK, `ZB_MODE_NSEG_SHIFT, 2);
    reject("segment starts not rising", `ZB_REJ_SEG_FORM, bad, BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);
    zb_tb_top.u_apb.write(AddrSegStart0, 32'd4);
    zb_tb_top.u_apb.write(AddrBankCommit, `ZB_BANK_COMMIT_GO);
    rejects++;
    expect_reg(AddrBankStatus, `ZB_BANK_REJECTED | (`ZB_REJ_SEG_FORM << `ZB_BANK_REASON_SHIFT), '1,
               "SEG_START0 not 0");

    // the first reason of the table wins
    bad = with_field(mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, 6);
    bad = with_field(bad, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, 7);
    reject("FFT 6, guard 7 and NSEG 0", `ZB_REJ_FFT, with_field(
           bad, `ZB_MODE_NSEG_MASK, `ZB_MODE_NSEG_SHIFT, 0), BaseLen, '0, '0, '0, BaseForm0,
           committed);
    bad = with_field(mode, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, 7);
    reject("guard 7 and DY code 3", `ZB_REJ_GUARD, with_field(
           bad, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, 3), BaseLen, BaseCells0, '0, '0, BaseForm0,
           committed);
    reject("DY code 3 and NP2 15", `ZB_REJ_PILOTS, with_field(
           mode, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, 3), with_field(
           BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 15), BaseCells0, '0, '0, BaseForm0,
           committed);
    reject("cells 0 and NSEG 0", `ZB_REJ_CELLS, with_field(
           mode, `ZB_MODE_NSEG_MASK, `ZB_MODE_NSEG_SHIFT, 0), BaseLen, '0, '0, '0, BaseForm0,
           committed);

    // masked, a rejected commit leaves irq_o low and still sets the bit
    zb_tb_top.u_apb.write(AddrIrqMask, IrqCommitDone);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqCommitReject);
    zb_tb_top.u_apb.write(AddrBankCommit, `ZB_BANK_COMMIT_GO);
    rejects++;
    check_irq(1'b0, "after a masked rejected commit");
    expect_reg(AddrIrqStatus, IrqCommitReject, IrqCommitReject, "masked rejected commit");

    // accepted into bank 0, the registers then show the untouched bank 1
    zb_tb_top.u_apb.write(AddrIrqMask, IrqCommitDone);
    accept("the 1K bank", BaseMode, BaseLen, BaseCells0, '0, 0, '0);
    check_irq(1'b1, "after the accepted commit");
    committed = `ZB_BANK_COMMITTED |
        (`ZB_FFT_1K << `ZB_BANK_COMMITTED_FFT_SHIFT) | (`ZB_GI_1_8 << `ZB_BANK_COMMITTED_GUARD_SHIFT);

    // a rejected commit of bank 1 keeps bank 0 committed
    zb_tb_top.u_apb.write(AddrIrqMask, IrqCommitReject);
    reject("guard code 7 in bank 1", `ZB_REJ_GUARD, with_field(
           mode, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, 7), BaseLen, BaseCells0, '0, '0,
           BaseForm0, committed);

    // bank 1 accepted with another mode, the registers show bank 0 again
    if (Large) begin
      second_mode = with_field(mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, `ZB_FFT_32K);
      second_mode =
          with_field(second_mode, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, `ZB_GI_1_128);
      second_mode = second_mode | `ZB_MODE_MISO | `ZB_MODE_EXT;
      second_len = with_field(BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 1);
    end else begin
      second_mode = with_field(mode, `ZB_MODE_FFT_MASK, `ZB_MODE_FFT_SHIFT, `ZB_FFT_16K);
      second_mode = with_field(second_mode, `ZB_MODE_GUARD_MASK, `ZB_MODE_GUARD_SHIFT, `ZB_GI_1_4);
      second_len  = with_field(BaseLen, `ZB_LEN_NP2_MASK, `ZB_LEN_NP2_SHIFT, 1);
    end
    second_mode = with_field(second_mode, `ZB_MODE_DX_MASK, `ZB_MODE_DX_SHIFT, `ZB_DX_6);
    second_mode = with_field(second_mode, `ZB_MODE_DY_MASK, `ZB_MODE_DY_SHIFT, `ZB_DY_16);
    accept("a second mode into bank 1", second_mode, second_len, BaseCells0, '0, 1, BaseMode);
    zb_tb_top.u_apb.read(AddrBankLen, BaseLen, '1);

    // CNT_CLEAR clears the reject count, the bits clear on W1C
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    zb_tb_top.u_apb.read(AddrCntCommitReject, '0, '1);
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqCommitDone | IrqCommitReject);
    zb_tb_top.u_apb.read(AddrIrqStatus, '0, IrqCommitDone | IrqCommitReject);
    zb_tb_top.u_apb.write(AddrIrqMask, '0);

    $display("[%0t] apb test: %0d commits rejected as expected", $time, rejects);
    zb_tb_top.u_apb.unlock(TesterId);
  endtask

endmodule
