dv/tb/rz_tb_pkg.sv
dv/tb/rz_tb_if.sv
dv/tb/rz_tb_test_pkg.sv
dv/tb/rz_tb_reg_test_pkg.sv
dv/tb/rz_tb_flag_test_pkg.sv
dv/tb/rz_tb_seq_test_pkg.sv
dv/tb/rz_tb_err_test_pkg.sv
dv/tb/rz_tb_guard_test_pkg.sv
dv/tb/rz_tb_cap_test_pkg.sv
dv/tb/rz_tb_enable_test_pkg.sv
dv/tb/rz_tb_apb.sv
dv/tb/rz_tb_line_card.sv
dv/tb/rz_tb_fabric.sv
dv/tb/rz_tb_checks.sv
dv/tb/rz_tb_rematch.sv
dv/tb/rz_tb_trace.sv
dv/tb/rz_tb_flag_monitor.sv
dv/tb/tb_rz_top.sv
