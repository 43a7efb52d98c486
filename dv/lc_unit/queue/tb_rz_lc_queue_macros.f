-f dv/gate/lc_macros.f
dv/lc_unit/queue/tb_rz_lc_queue.sv
