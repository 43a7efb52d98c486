# =============================================================================
# flag_deadline.sby : VOQ flags are set within their window
# =============================================================================
# Full proof by k-induction at N = 4 with SLOT_LEN = 16 and m = 5, the
# shortest legal snapshot lookahead. The tasks set K = 6 (96-cycle frames, up
# to 23 lengthenings of the window), K = 8 (128 cycles, up to 2) and K = 12
# (192 cycles, none). The depth is the induction length in cycles.

[tasks]
shortest
short
long

[options]
mode prove
timeout 480
depth 24

[engines]
smtbmc yices

[script]
shortest: read_slang -D FORMAL -G FRAME_LEN=6 -f rtl/rz_formal.f rz_voq_flag_formal.sv --top rz_voq_flag_formal
short: read_slang -D FORMAL -G FRAME_LEN=8 -f rtl/rz_formal.f rz_voq_flag_formal.sv --top rz_voq_flag_formal
long: read_slang -D FORMAL -G FRAME_LEN=12 -f rtl/rz_formal.f rz_voq_flag_formal.sv --top rz_voq_flag_formal
prep

[files]
rtl ../../rtl
rz_voq_flag_formal.sv
