dv/unit/async/tb_rz_async_engine.sv
