dv/unit/iter/tb_rz_iter_matcher.sv
