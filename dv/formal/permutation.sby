# =============================================================================
# permutation.sby : every matching and map is a partial permutation
# =============================================================================
# Full proofs by k-induction. The depth is the induction length in cycles.

[tasks]
greedy
iter
async
seq

[options]
mode prove
timeout 480
greedy: depth 19
iter: depth 8
async: depth 12
seq: depth 4

[engines]
greedy: smtbmc yices
iter: smtbmc yices
async: smtbmc yices
seq: smtbmc bitwuzla

[script]
greedy: read_slang -D FORMAL -D CHECK_PERMUTATION -f rtl/rz_formal.f rz_greedy_matcher_formal.sv --top rz_greedy_matcher_formal
iter: read_slang -D FORMAL -D CHECK_PERMUTATION -f rtl/rz_formal.f rz_iter_matcher_formal.sv --top rz_iter_matcher_formal
async: read_slang -D FORMAL -D CHECK_PERMUTATION -f rtl/rz_formal.f rz_async_engine_formal.sv --top rz_async_engine_formal
seq: read_slang -D FORMAL -D CHECK_PERMUTATION -f rtl/rz_formal.f rz_reconfig_seq_formal.sv --top rz_reconfig_seq_formal
prep

[files]
rtl ../../rtl
greedy: rz_greedy_matcher_formal.sv
iter: rz_iter_matcher_formal.sv
async: rz_async_engine_formal.sv
seq: rz_reconfig_seq_formal.sv
