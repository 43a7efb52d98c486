rtl/assert/rz_lc_admit_checker.sv
rtl/assert/rz_lc_buffer_checker.sv
rtl/assert/rz_lc_regfile_checker.sv
rtl/assert/rz_lc_queue_checker.sv
rtl/assert/rz_lc_dequeue_checker.sv
rtl/assert/rz_lc_report_checker.sv
rtl/assert/rz_lc_regs_checker.sv
rtl/assert/rz_lc_top_checker.sv
