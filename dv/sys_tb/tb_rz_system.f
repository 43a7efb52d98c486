-f rtl/rz_lc_files.f
-f rtl/rz_lc_assert.f
dv/tb/rz_tb_pkg.sv
dv/tb/rz_tb_fabric.sv
dv/sys_tb/rz_sys_pkg.sv
dv/sys_tb/rz_sys_apb.sv
dv/sys_tb/rz_sys_line_card.sv
dv/sys_tb/rz_sys_occupancy.sv
dv/sys_tb/tb_rz_system.sv
