// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// APB4 addresses are byte addresses of word registers; bits 1:0 carry nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/rz_regs.sv" -match "*'paddr_i'[1:0]*"
