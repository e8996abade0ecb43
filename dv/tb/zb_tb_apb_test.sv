// =============================================================================
// zb_tb_apb_test.sv : APB error outcomes and register access rules
// =============================================================================

`include "zb_ofdm_regs.svh"

module zb_tb_apb_test
  import zb_pkg::*;
#(
    parameter int          TesterId    = 2,
    parameter int unsigned ErrorsShown = 10
) (
    input logic clk_i,
    input logic irq_i
);

  localparam logic [ApbAddrW-1:0] AddrId = ApbAddrW'(`ZB_REG_ID);
  localparam logic [ApbAddrW-1:0] AddrCtrl = ApbAddrW'(`ZB_REG_CTRL);
  localparam logic [ApbAddrW-1:0] AddrStatus = ApbAddrW'(`ZB_REG_STATUS);
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = ApbAddrW'(`ZB_REG_IRQ_STATUS);
  localparam logic [ApbAddrW-1:0] AddrIrqMask = ApbAddrW'(`ZB_REG_IRQ_MASK);
  localparam logic [ApbAddrW-1:0] AddrCntClear = ApbAddrW'(`ZB_REG_CNT_CLEAR);
  localparam logic [ApbAddrW-1:0] AddrBankStatus = ApbAddrW'(`ZB_REG_BANK_STATUS);
  localparam logic [ApbAddrW-1:0] AddrBankCommit = ApbAddrW'(`ZB_REG_BANK_COMMIT);
  localparam logic [ApbAddrW-1:0] AddrP1Range = ApbAddrW'(`ZB_REG_P1_RANGE);
  localparam logic [ApbAddrW-1:0] AddrNcoFreq = ApbAddrW'(`ZB_REG_NCO_FREQ);
  localparam logic [ApbAddrW-1:0] AddrCntApbErr = ApbAddrW'(`ZB_REG_CNT_APB_ERR);
  localparam logic [ApbDataW-1:0] CtrlRun = `ZB_CTRL_RUN;
  localparam logic [ApbDataW-1:0] IrqApbErr = `ZB_IRQ_APB_ERR;
  localparam logic [ApbDataW-1:0] IrqAll = `ZB_IRQ_ALL;
  localparam logic [ApbDataW-1:0] CntClearAll = `ZB_CNT_CLEAR_ALL;
  localparam int unsigned P1CdsWords = `ZB_TBL_WORDS_P1_CDS;
  localparam int unsigned P1MssWords = `ZB_TBL_WORDS_P1_MSS;
  localparam int unsigned P1RangeMax = `ZB_P1_RANGE_MAX;
`ifdef ZB_SMALL
  localparam logic [ApbDataW-1:0] IdReset = `ZB_ID_RESET_SMALL;
`else
  localparam logic [ApbDataW-1:0] IdReset = `ZB_ID_RESET_LARGE;
`endif

  // unmapped offsets inside the register window
  localparam logic [ApbAddrW-1:0] Unmapped0 = 20'h00038;
  localparam logic [ApbAddrW-1:0] Unmapped1 = 20'h003fc;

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

  function automatic logic [ApbAddrW-1:0] table_addr(input int unsigned id,
                                                     input int unsigned word);
    return ApbAddrW'((id << 16) | (word << 2));
  endfunction

  // ===========================================================================
  // Accesses that must end with PSLVERR
  // ===========================================================================
  task automatic write_error(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    zb_tb_top.u_apb.write_error(addr, data);
    slave_errors++;
  endtask

  task automatic read_error(input logic [ApbAddrW-1:0] addr);
    zb_tb_top.u_apb.read_error(addr);
    slave_errors++;
  endtask

  task automatic check_irq(input logic expected, input string step);
    repeat (2) @(posedge clk_i);
    if (irq_i !== expected) fail($sformatf("irq_o %b %s, expected %b", irq_i, step, expected));
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic run();
    logic [ApbDataW-1:0] ctrl;
    logic [ApbDataW-1:0] status;

    zb_tb_top.u_apb.lock(TesterId);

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

    // unmapped offsets and table ids
    read_error(Unmapped0);
    write_error(Unmapped0, '1);
    read_error(Unmapped1);
    read_error(table_addr(11, 0));
    write_error(table_addr(15, 1), '0);

    // tables are write-only, full words, inside their size
    read_error(table_addr(`ZB_TBL_P1_CDS, 0));
    zb_tb_top.u_apb.write_strobe(table_addr(`ZB_TBL_P1_CDS, 0), '0, 4'h3, 1'b1);
    slave_errors++;
    write_error(table_addr(`ZB_TBL_P1_CDS, P1CdsWords), '0);
    write_error(table_addr(`ZB_TBL_P1_MSS, P1MssWords), '0);

    // P1 tables only while stopped
    zb_tb_top.u_apb.write(AddrCtrl, ctrl | CtrlRun);
    write_error(table_addr(`ZB_TBL_P1_CDS, 0), '0);
    write_error(table_addr(`ZB_TBL_P1_S2, 0), '0);
    zb_tb_top.u_apb.write(AddrCtrl, ctrl);
    zb_tb_top.u_apb.write(table_addr(`ZB_TBL_P1_CDS, 0), '0);

    // byte strobes, undefined bits, clamped and write-only fields
    zb_tb_top.u_apb.write(AddrNcoFreq, 32'h11223344);
    zb_tb_top.u_apb.write_strobe(AddrNcoFreq, 32'haabbccdd, 4'b0010, 1'b0);
    zb_tb_top.u_apb.read(AddrNcoFreq, 32'h1122cc44, '1);
    zb_tb_top.u_apb.write_strobe(AddrNcoFreq, 32'h55667788, 4'b0000, 1'b0);
    zb_tb_top.u_apb.read(AddrNcoFreq, 32'h1122cc44, '1);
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
    zb_tb_top.u_apb.read(AddrIrqStatus, IrqApbErr, IrqApbErr);
    check_irq(1'b1, "with APB_ERR set");
    zb_tb_top.u_apb.write(AddrIrqStatus, IrqApbErr);
    zb_tb_top.u_apb.read(AddrIrqStatus, '0, IrqApbErr);
    check_irq(1'b0, "after APB_ERR was cleared");
    zb_tb_top.u_apb.write(AddrCntClear, CntClearAll);
    zb_tb_top.u_apb.read(AddrCntApbErr, '0, '1);

    $display("[%0t] apb test: %0d transfers ended with PSLVERR as expected", $time, slave_errors);
    zb_tb_top.u_apb.unlock(TesterId);
  endtask

endmodule
