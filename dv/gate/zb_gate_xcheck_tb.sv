// =============================================================================
// zb_gate_xcheck_tb.sv : netlist leaves reset with known outputs
// =============================================================================

`timescale 1ns / 10ps

`include "zb_ofdm_regs.svh"

module zb_gate_xcheck_tb;

  localparam realtime ClkHalf = 7.8125;  // 64 MHz
  localparam int ResetCycles = 8;
  localparam int SettleCycles = 8;  // both reset synchronizers of the top
  localparam int CheckCycles = 64;
  localparam int ApbWaitLimit = 64;

  int    errors;
  string reads;

  // ports, idle inputs and checks of the netlist
  `include "zb_gate_ports.svh"

  // ===========================================================================
  // Netlist
  // ===========================================================================
  zb_gate_netlist u_dut (
      `include "zb_gate_conn.svh"
  );

  initial begin
    clk_i = 1'b0;
    forever #(ClkHalf) clk_i = ~clk_i;
  end

  // ===========================================================================
  // APB read of the status register
  // ===========================================================================
`ifdef ZB_GATE_APB
  task automatic read_status();
    int waits;

    @(negedge clk_i);
    psel_i   = 1'b1;
    pwrite_i = 1'b0;
    paddr_i  = `ZB_REG_STATUS;
    pstrb_i  = '0;
    pprot_i  = '0;
    @(negedge clk_i);
    penable_i = 1'b1;
    waits     = 0;
    forever begin
      @(posedge clk_i);
      #1;
      if ($isunknown(pready_o)) break;
      if (pready_o || waits == ApbWaitLimit) break;
      waits++;
    end
    if (pready_o !== 1'b1) begin
      $display("STATUS read: PREADY %b after %0d wait states", pready_o, waits);
      errors++;
    end else if ($isunknown(prdata_o) || $isunknown(pslverr_o)) begin
      $display("STATUS read: PRDATA %h, PSLVERR %b", prdata_o, pslverr_o);
      errors++;
    end else begin
      $display("STATUS read: %h after %0d wait states", prdata_o, waits);
    end
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
  endtask
`endif

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Every register and SRAM word starts at X, since the netlist has no
  // initial values. Reset falls 1 ns in, so the asynchronous clears act
  // before the first clock edge.
  initial begin
    errors = 0;
    reads  = "";
    drive_inputs(1'b1);
    #1;
    drive_inputs(1'b0);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    drive_inputs(1'b1);
    repeat (SettleCycles) @(negedge clk_i);

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk_i);
      errors += unknown_outputs();
    end

`ifdef ZB_GATE_APB
    read_status();
    reads = ", STATUS read";
    repeat (2) @(negedge clk_i);
    errors += unknown_outputs();
`endif

    if (errors == 0) begin
      $display("GATE XCHECK PASS %0d outputs known over %0d cycles%s", CheckedOutputs, CheckCycles,
               reads);
    end else begin
      $display("GATE XCHECK FAIL %0d unknown samples", errors);
    end
    $finish;
  end

endmodule
