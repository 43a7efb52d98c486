# =============================================================================
# greedy_maximal.sby : greedy matchings are maximal
# =============================================================================
# Full proof by k-induction. The depth is the induction length in cycles and
# covers the matching steps at N = 4 after the busy outputs are cleared.

[options]
mode prove
timeout 480
depth 19

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_MAXIMAL -f rtl/rz_formal.f rz_greedy_matcher_formal.sv --top rz_greedy_matcher_formal
prep

[files]
rtl ../../rtl
rz_greedy_matcher_formal.sv
