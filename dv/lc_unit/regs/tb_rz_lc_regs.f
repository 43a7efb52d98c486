dv/lc_unit/regs/tb_rz_lc_regs.sv
