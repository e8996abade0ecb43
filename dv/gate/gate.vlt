// =============================================================================
// gate.vlt : waivers of the netlist bench
// =============================================================================

`verilator_config

// PDK cell and SRAM models and the generated netlist. The cell models hold
// specify blocks, which Verilator skips, and the netlist needs no timing.
lint_off -file "*/sg13g2_stdcell/verilog/*"
lint_off -file "*/sg13g2_sram/verilog/*"
lint_off -file "*/zb_gate_netlist.v"
lint_off -rule SPECIFYIGN -file "*/sg13g2_stdcell/verilog/*"
lint_off -rule SPECIFYIGN -file "*/sg13g2_sram/verilog/*"

// The wrapper of the netlist and the empty coverage module stand in for the
// RTL top and the coverage module of the bench, so they keep those names.
lint_off -rule DECLFILENAME -file "*dv/gate/zb_gate_top.sv"
lint_off -rule DECLFILENAME -file "*dv/gate/zb_gate_coverage.sv"

