dv/unit/sorter/tb_rz_weight_sorter.sv
