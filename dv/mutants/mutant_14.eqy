# =============================================================================
# mutant_14.eqy : sorter against mutant 14 at N = 4
# =============================================================================
# Run from a folder that holds the sorter in gold/rtl, the copy with mutant 14
# applied in gate/rtl, and rz_weight_sorter_equiv.sv.

[gold]
read_slang gold/rtl/rz_pkg.sv gold/rtl/rz_key_if.sv gold/rtl/rz_list_if.sv gold/rtl/rz_sort_lane.sv gold/rtl/rz_weight_sorter.sv rz_weight_sorter_equiv.sv --top rz_weight_sorter_equiv
prep -top rz_weight_sorter_equiv

[gate]
read_slang gate/rtl/rz_pkg.sv gate/rtl/rz_key_if.sv gate/rtl/rz_list_if.sv gate/rtl/rz_sort_lane.sv gate/rtl/rz_weight_sorter.sv rz_weight_sorter_equiv.sv --top rz_weight_sorter_equiv
prep -top rz_weight_sorter_equiv

# Cut at registers and ports only, so every partition is one next-state or
# output function of a lane
[match *]
gold-nomatch /.*u_lane\.(?!\w+_q$).*/

[strategy sat]
use sat
depth 2
