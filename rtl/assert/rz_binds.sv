// =============================================================================
// rz_binds.sv : checker binds for simulation
// =============================================================================

bind rz_reconfig_seq rz_reconfig_seq_checker #(.N_PORTS(N_PORTS)) u_reconfig_seq_checker (.*);
bind rz_async_engine rz_async_engine_checker #(.N_PORTS(N_PORTS)) u_async_engine_checker (.*);
