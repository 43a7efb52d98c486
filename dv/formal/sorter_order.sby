# =============================================================================
# sorter_order.sby : sorted lists name every output once
# =============================================================================
# Full proof by k-induction. The depth is the induction length in cycles.

[options]
mode prove
timeout 480
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_ORDER -f rtl/rz_formal.f rtl/assert/rz_key_order_pkg.sv rz_weight_sorter_formal.sv --top rz_weight_sorter_formal
prep

[files]
rtl ../../rtl
rz_weight_sorter_formal.sv
