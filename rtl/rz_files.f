rtl/rz_pkg.sv
rtl/rz_cfg_if.sv
rtl/rz_serve_if.sv
rtl/rz_key_if.sv
rtl/rz_list_if.sv
rtl/rz_snap_if.sv
rtl/rz_match_if.sv
rtl/rz_async_if.sv
rtl/rz_event_if.sv
rtl/rz_voq_row.sv
rtl/rz_voq_state.sv
rtl/rz_sort_lane.sv
rtl/rz_weight_sorter.sv
rtl/rz_greedy_node.sv
rtl/rz_greedy_lane.sv
rtl/rz_greedy_matcher.sv
rtl/rz_iter_tree.sv
rtl/rz_iter_select.sv
rtl/rz_iter_matcher.sv
rtl/rz_rr_arbiter.sv
rtl/rz_async_engine.sv
rtl/rz_slot_timer.sv
rtl/rz_conn_map.sv
rtl/rz_busy_tracker.sv
rtl/rz_fabric_ctrl.sv
rtl/rz_reconfig_seq.sv
rtl/rz_regs.sv
rtl/rz_top.sv
