rtl/assert/rz_key_order_pkg.sv
rtl/assert/rz_greedy_matcher_checker.sv
rtl/assert/rz_iter_matcher_checker.sv
rtl/assert/rz_voq_state_checker.sv
rtl/assert/rz_weight_sorter_checker.sv
rtl/assert/rz_async_engine_checker.sv
rtl/assert/rz_reconfig_seq_checker.sv
rtl/assert/rz_weight_sorter_order_checker.sv
rtl/assert/rz_regs_checker.sv
rtl/assert/rz_binds.sv
