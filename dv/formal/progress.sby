# =============================================================================
# progress.sby : lock release and busy exit bounds
# =============================================================================
# Full proofs by k-induction. The depth is the induction length in cycles.

[tasks]
async
seq

[options]
mode prove
timeout 480
async: depth 12
seq: depth 4

[engines]
async: smtbmc yices
seq: smtbmc bitwuzla

[script]
async: read_slang -D FORMAL -D CHECK_PROGRESS -f rtl/rz_formal.f rz_async_engine_formal.sv --top rz_async_engine_formal
seq: read_slang -D FORMAL -D CHECK_PROGRESS -f rtl/rz_formal.f rz_reconfig_seq_formal.sv --top rz_reconfig_seq_formal
prep

[files]
rtl ../../rtl
async: rz_async_engine_formal.sv
seq: rz_reconfig_seq_formal.sv
