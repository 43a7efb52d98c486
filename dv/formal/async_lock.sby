# =============================================================================
# async_lock.sby : a held output is connected to no other input
# =============================================================================
# Full proof by k-induction. The depth is the induction length in cycles.

[options]
mode prove
timeout 480
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_LOCK -f rtl/rz_formal.f rz_async_engine_formal.sv --top rz_async_engine_formal
prep

[files]
rtl ../../rtl
rz_async_engine_formal.sv
