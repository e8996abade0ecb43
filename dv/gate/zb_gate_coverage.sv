// =============================================================================
// zb_gate_coverage.sv : empty coverage module for the netlist bench
// =============================================================================

// The cover points of the testbench sample signals inside the RTL top, which
// the netlist does not keep, so the netlist bench takes this module instead.
module zb_tb_coverage;
endmodule
