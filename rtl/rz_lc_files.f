rtl/rz_lc_pkg.sv
rtl/rz_lc_cfg_if.sv
rtl/rz_lc_alloc_if.sv
rtl/rz_lc_enq_if.sv
rtl/rz_lc_deq_if.sv
rtl/rz_lc_depart_if.sv
rtl/rz_lc_qstat_if.sv
rtl/rz_lc_grant_if.sv
rtl/rz_lc_pg_if.sv
rtl/rz_lc_flush_if.sv
rtl/rz_lc_event_if.sv
rtl/rz_lc_ram.sv
rtl/rz_lc_regfile.sv
rtl/rz_lc_admit.sv
rtl/rz_lc_buffer.sv
rtl/rz_lc_queue.sv
rtl/rz_lc_dequeue.sv
rtl/rz_lc_report.sv
rtl/rz_lc_regs.sv
rtl/rz_lc_top.sv
