// =============================================================================
// gate.vlt : waivers of the netlist bench
// =============================================================================

`verilator_config

// PDK cell and SRAM models and the generated netlist
lint_off -file "*/sg13g2_stdcell/verilog/*"
lint_off -file "*/sg13g2_sram/verilog/*"
lint_off -file "*/zb_gate_netlist.v"
