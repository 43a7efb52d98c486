// =============================================================================
// lc_waivers.vlt : Verilator lint waivers of the line-card manager
// =============================================================================

`verilator_config

// The response latency is a package constant for the checker and the
// testbench; the admission pipeline has it by construction
lint_off -rule UNUSEDPARAM -file "*rtl/rz_lc_pkg.sv" -match "*'ENQ_RSP_LATENCY'*"
