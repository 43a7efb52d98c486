dv/lc_unit/admit/tb_rz_lc_admit.sv
