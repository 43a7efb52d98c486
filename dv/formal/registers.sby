# =============================================================================
# registers.sby : shadow apply, errors, APB response and counters
# =============================================================================
# Every task is a full proof by k-induction, whose depth is the induction
# length in cycles.

[tasks]
apply
status
error_timing
response
counters

[options]
apply: mode prove
status: mode prove
error_timing: mode prove
response: mode prove
counters: mode prove
timeout 480
apply: depth 2
status: depth 2
error_timing: depth 2
response: depth 2
counters: depth 2

[engines]
smtbmc bitwuzla

[script]
apply: read_slang -D FORMAL -D CHECK_APPLY -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
status: read_slang -D FORMAL -D CHECK_STATUS -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
error_timing: read_slang -D FORMAL -D CHECK_APPLY -D CHECK_ERROR_TIMING -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
response: read_slang -D FORMAL -D CHECK_APPLY -D CHECK_RESPONSE -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
counters: read_slang -D FORMAL -D CHECK_APPLY -D CHECK_COUNTERS -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
prep

[files]
rtl ../../rtl
rz_regs_formal.sv
