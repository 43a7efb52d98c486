// =============================================================================
// lc_waivers.vlt : Verilator lint waivers of the line-card manager
// =============================================================================

`verilator_config

// The response latency is a package constant for the checker and the
// testbench; the admission pipeline has it by construction
lint_off -rule UNUSEDPARAM -file "*rtl/rz_lc_pkg.sv" -match "*'ENQ_RSP_LATENCY'*"

// The ownership view of the buffer is read only by the checkers and the
// formal harness
lint_off -rule UNUSEDSIGNAL -file "*rtl/rz_lc_buffer.sv" -match "*'owned'*"
