# =============================================================================
# registers.sby : shadow apply, configuration error and ERR_STATUS
# =============================================================================
# The apply and status tasks are full proofs by k-induction, whose depth is
# the induction length in cycles. The error_timing task is a bounded search
# from reset that finds a counterexample, and is listed as a known issue.

[tasks]
apply
status
error_timing

[options]
apply: mode prove
status: mode prove
error_timing: mode bmc
timeout 480
apply: depth 2
status: depth 2
error_timing: depth 8

[engines]
smtbmc bitwuzla

[script]
apply: read_slang -D FORMAL -D CHECK_APPLY -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
status: read_slang -D FORMAL -D CHECK_STATUS -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
error_timing: read_slang -D FORMAL -D CHECK_ERROR_TIMING -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
prep

[files]
rtl ../../rtl
rz_regs_formal.sv
