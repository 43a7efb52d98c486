# =============================================================================
# seq_guard.sby : the fabric sees changes only inside the guard window
# =============================================================================
# Full proof by k-induction. The depth is the induction length in cycles.

[options]
mode prove
timeout 480
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_GUARD -f rtl/rz_formal.f rz_reconfig_seq_formal.sv --top rz_reconfig_seq_formal
prep

[files]
rtl ../../rtl
rz_reconfig_seq_formal.sv
