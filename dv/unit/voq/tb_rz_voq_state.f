dv/unit/voq/tb_rz_voq_state.sv
