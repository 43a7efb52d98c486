+incdir+dv/lc_tb
dv/lc_tb/rz_lc_tb_pkg.sv
dv/lc_tb/rz_lc_tb_datapath.sv
dv/lc_tb/rz_lc_tb_scheduler.sv
dv/lc_tb/rz_lc_tb_trace.sv
dv/lc_tb/tb_rz_lc_top.sv
