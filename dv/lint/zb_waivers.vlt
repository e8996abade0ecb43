// =============================================================================
// zb_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// Every module's reset drives asynchronous reset pins and also the disable
// iff of the assertion macros, which Verilator counts as a synchronous use.
// The assertions are not synthesized, so the net is asynchronous only.
lint_off -rule SYNCASYNCNET

// Package constants serve every unit, the Small build and the header
// checks, so a build that leaves one unused is expected.
lint_off -rule UNUSEDPARAM -file "*rtl/common/zb_pkg.sv"
