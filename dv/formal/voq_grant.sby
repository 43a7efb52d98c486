# =============================================================================
# voq_grant.sby : no grant goes to an empty VOQ
# =============================================================================
# Full proof by k-induction over unbounded report and serve stimulus. The
# depth is the induction length in cycles.

[options]
mode prove
timeout 480
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_GRANT -f rtl/rz_formal.f rz_voq_state_formal.sv --top rz_voq_state_formal
prep

[files]
rtl ../../rtl
rz_voq_state_formal.sv
