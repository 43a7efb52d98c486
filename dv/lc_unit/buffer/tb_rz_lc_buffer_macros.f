-f dv/gate/lc_macros.f
dv/lc_unit/buffer/tb_rz_lc_buffer.sv
