# =============================================================================
# reach.sby : cover traces for the proof antecedents
# =============================================================================
# Every cover must be reached from reset within the depth. An unreached cover
# means a proof above it may hold vacuously, so it fails the run.
#
# The timeouts are wall time and only catch a hung solver. The sequencer
# covers need about 200 processor seconds since its configuration may
# change, and on two cores shared with the N = 64 build that can exceed
# 480 s of wall time.

[tasks]
greedy
iter
async
voq
seq
sorter
regs
flag

[options]
mode cover
~seq: timeout 480
seq: timeout 1800
greedy: depth 32
iter: depth 12
async: depth 36
voq: depth 6
seq: depth 56
sorter: depth 8
regs: depth 8
flag: depth 40

[engines]
greedy: smtbmc yices
iter: smtbmc yices
async: smtbmc yices
voq: smtbmc yices
seq: smtbmc yices
sorter: smtbmc bitwuzla
regs: smtbmc yices
flag: smtbmc yices

[script]
greedy: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_greedy_matcher_formal.sv --top rz_greedy_matcher_formal
iter: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_iter_matcher_formal.sv --top rz_iter_matcher_formal
async: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_async_engine_formal.sv --top rz_async_engine_formal
voq: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_voq_state_formal.sv --top rz_voq_state_formal
seq: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_reconfig_seq_formal.sv --top rz_reconfig_seq_formal
sorter: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rtl/assert/rz_key_order_pkg.sv rz_weight_sorter_formal.sv --top rz_weight_sorter_formal
regs: read_slang -D FORMAL -D CHECK_REACH -f rtl/rz_formal.f rz_regs_formal.sv --top rz_regs_formal
flag: read_slang -D FORMAL -D CHECK_REACH -G FRAME_LEN=6 -f rtl/rz_formal.f rz_voq_flag_formal.sv --top rz_voq_flag_formal
prep

[files]
rtl ../../rtl
greedy: rz_greedy_matcher_formal.sv
iter: rz_iter_matcher_formal.sv
async: rz_async_engine_formal.sv
voq: rz_voq_state_formal.sv
seq: rz_reconfig_seq_formal.sv
sorter: rz_weight_sorter_formal.sv
regs: rz_regs_formal.sv
flag: rz_voq_flag_formal.sv
