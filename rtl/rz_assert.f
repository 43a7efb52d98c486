rtl/assert/rz_async_engine_checker.sv
rtl/assert/rz_reconfig_seq_checker.sv
rtl/assert/rz_binds.sv
