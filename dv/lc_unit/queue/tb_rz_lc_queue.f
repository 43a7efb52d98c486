dv/lc_unit/queue/tb_rz_lc_queue.sv
