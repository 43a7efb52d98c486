dv/lc_unit/report/tb_rz_lc_report.sv
