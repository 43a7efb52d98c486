// =============================================================================
// rz_binds.sv : checker binds for simulation
// =============================================================================

bind rz_reconfig_seq rz_reconfig_seq_checker #(
    .N_PORTS(N_PORTS)
) u_reconfig_seq_checker (
    .*,
    .serve_req_output(serve.req_output),
    .mark_all(u_fabric_ctrl.mark_all)
);
bind rz_async_engine rz_async_engine_checker #(.N_PORTS(N_PORTS)) u_async_engine_checker (.*);
bind rz_weight_sorter rz_weight_sorter_checker #(
    .N_PORTS(N_PORTS)
) u_rz_weight_sorter_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hold_i(keys.hold),
    .changed_i(keys.changed),
    .backlog_full_i(keys.backlog_full),
    .drained_i(keys.drained),
    .frozen_i(lists.frozen),
    .release_lists_i(lists.release_lists),
    .entry_output_i(lists.entry_output),
    .entry_key_i(lists.entry_key),
    .rank_i(lists.rank),
    .dirty_i(dirty),
    .insert_valid_i(insert_valid),
    .rank_valid_i(rank_valid)
);
bind rz_voq_state rz_voq_state_checker #(.N_PORTS(N_PORTS)) u_voq_state_checker (.*);
bind rz_iter_matcher rz_iter_matcher_checker #(
    .N_PORTS(N_PORTS)
) u_iter_matcher_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .snap_i(snap.snap),
    .mode_i(snap.mode),
    .in_busy_i(snap.in_busy),
    .out_busy_i(snap.out_busy),
    .key_i(keys.key),
    .valid_i(result.valid),
    .match_valid_i(result.match_valid),
    .match_output_i(result.match_output)
);
bind rz_greedy_matcher rz_greedy_matcher_checker #(
    .N_PORTS(N_PORTS)
) u_greedy_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .snap_i(snap.snap),
    .mode_i(snap.mode),
    .in_busy_i(snap.in_busy),
    .out_busy_i(snap.out_busy),
    .frozen_i(lists.frozen),
    .release_i(lists.release_lists),
    .entry_output_i(lists.entry_output),
    .entry_key_i(lists.entry_key),
    .rank_i(lists.rank),
    .valid_i(result.valid),
    .match_valid_i(result.match_valid),
    .match_output_i(result.match_output)
);
bind rz_weight_sorter rz_weight_sorter_order_checker #(
    .N_PORTS(N_PORTS)
) u_weight_sorter_order_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_i(keys.key),
    .frozen_i(lists.frozen),
    .entry_output_i(lists.entry_output),
    .entry_key_i(lists.entry_key)
);
bind rz_regs rz_regs_checker #(
    .N_PORTS(N_PORTS)
) u_regs_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .word_i(paddr_i[APB_ADDR_W-1:2]),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .pwdata_i(pwdata_i),
    .pstrb_i(pstrb_i),
    .prdata_o(prdata_o),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o),
    .frame_start_i(cfg.frame_start),
    .shadow_i(shadow),
    .active_i(cfg.cfg),
    .resend_i(cfg.resend),
    .error_events_i(error_events),
    .err_status_i(err_status),
    .err_irq_en_i(err_irq_en),
    .capture_valid_i(capture_valid),
    .capture_input_i(capture_input),
    .capture_output_i(capture_output),
    .grant_i(serve.granted & {N_PORTS{serve.done}}),
    .matching_i(events.matching),
    .matched_pairs_i(events.matched_pairs),
    .command_i(events.command),
    .ack_i(events.ack),
    .release_lock_i(events.release_lock),
    .cap_expiry_i(events.cap_expiry),
    .counters_i(counter),
    .underflow_i(events.underflow),
    .underflow_output_i(events.underflow_output),
    .overflow_i(events.overflow),
    .bad_report_i(events.bad_report),
    .stale_grant_i(events.stale_grant),
    .late_matching_i(events.late_matching),
    .late_ack_i(events.late_ack),
    .ack_timeout_i(events.ack_timeout),
    .bad_ack_i(events.bad_ack),
    .skipped_acks_i(events.skipped_acks)
);
