dv/unit/greedy/rz_greedy_ref_pkg.sv
dv/unit/greedy/tb_rz_greedy_matcher.sv
