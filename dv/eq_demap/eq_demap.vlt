// =============================================================================
// eq_demap.vlt : lint waivers for the equalizer unit testbench build
// =============================================================================

`verilator_config

// The assertion macros use rst_ni in disable iff, which Verilator counts as
// a synchronous use of an asynchronous reset. At the top level the same net
// is waived at the reset synchronizer. Assertions are not synthesized.
lint_off -rule SYNCASYNCNET

// Only part of the shared package is used by this unit.
lint_off -rule UNUSEDPARAM -file "*rtl/common/zb_pkg.sv"

// The testbench reads case-file fields into integers and narrows them.
lint_off -rule UNUSEDSIGNAL -file "*dv/eq_demap/tb_eq_demap.sv"
