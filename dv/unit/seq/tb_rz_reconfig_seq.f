dv/unit/seq/rz_seq_model_pkg.sv
dv/unit/seq/tb_rz_reconfig_seq.sv
