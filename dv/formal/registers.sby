# =============================================================================
# registers.sby : shadow apply, configuration error and ERR_STATUS
# =============================================================================
# Every task is a full proof by k-induction, whose depth is the induction
# length in cycles.

[tasks]
apply
status
error_timing

[options]
apply: mode prove
status: mode prove
error_timing: mode prove
timeout 480
apply: depth 2
status: depth 2
error_timing: depth 2

[engines]
smtbmc bitwuzla

[script]
apply: read_slang -D FORMAL -D CHECK_APPLY -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
status: read_slang -D FORMAL -D CHECK_STATUS -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
error_timing: read_slang -D FORMAL -D CHECK_APPLY -D CHECK_ERROR_TIMING -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
prep

[files]
rtl ../../rtl
rz_regs_formal.sv
