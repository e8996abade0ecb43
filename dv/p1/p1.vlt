// =============================================================================
// p1.vlt : lint waivers for the P1 detector unit testbench build
// =============================================================================

`verilator_config

// The assertion macros use rst_ni in disable iff, which Verilator counts as
// a synchronous use of an asynchronous reset. At the top level the same net
// is waived at the reset synchronizer. Assertions are not synthesized.
lint_off -rule SYNCASYNCNET

// Only part of the shared packages is used by this unit.
lint_off -rule UNUSEDPARAM -file "*rtl/common/zb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fft/zb_fft_pkg.sv"
