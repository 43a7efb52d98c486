# =============================================================================
# mutant_14.sby : sorter against mutant 14 from reset at N = 4
# =============================================================================
# Full proof by k-induction. Run from a folder that holds the sorter in
# gold/rtl and the copy with mutant 14 and renamed modules in mutant/rtl.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL gold/rtl/rz_pkg.sv gold/rtl/rz_key_if.sv gold/rtl/rz_list_if.sv gold/rtl/rz_sort_lane.sv gold/rtl/rz_weight_sorter.sv mutant/rtl/rz_sort_lane.sv mutant/rtl/rz_weight_sorter.sv rz_sorter_mutant_miter.sv --top rz_sorter_mutant_miter
prep -top rz_sorter_mutant_miter

[files]
gold/rtl gold/rtl
mutant/rtl mutant/rtl
rz_sorter_mutant_miter.sv
