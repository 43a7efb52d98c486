// =============================================================================
// rz_reconfig_seq.sv : reconfiguration sequencer
// =============================================================================

module rz_reconfig_seq
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Unit connections
    rz_cfg_if.seq   cfg,
    rz_serve_if.seq serve,
    rz_snap_if.seq  snap,
    rz_match_if.seq greedy_result,
    rz_match_if.seq iter_result,
    rz_async_if.seq link,
    rz_event_if.seq events,

    // Grants and time base
    output logic [N_PORTS-1:0]             grant_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] grant_port_o,
    output logic                           slot_start_o,
    output logic [STAMP_W-1:0]             slot_count_o,
    output logic                           frame_start_o,

    // Fabric driver
    output logic                           fab_cmd_valid_o,
    input  logic                           fab_cmd_ready_i,
    output logic [N_PORTS-1:0]             fab_cmd_conn_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] fab_cmd_conn_output_o,
    output logic [N_PORTS-1:0]             fab_cmd_in_mask_o,
    output logic [N_PORTS-1:0]             fab_cmd_out_mask_o,
    output logic [  TAG_W-1:0]             fab_cmd_tag_o,
    input  logic                           fab_ack_valid_i,
    input  logic [  TAG_W-1:0]             fab_ack_tag_i
);

  localparam int PAIRS_W = PORT_W + 1;
  localparam int COUNT_W = TAG_W + 1;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  logic slot_start;
  logic slot_end;
  logic frame_start;
  logic slot_live;
  logic snap_pulse;

  rz_slot_timer u_slot_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (cfg.cfg.enable),
      .mode_i       (cfg.cfg.mode),
      .slot_len_i   (cfg.cfg.slot_len),
      .frame_len_i  (cfg.cfg.frame_len),
      .lookahead_i  (cfg.cfg.lookahead),
      .weight_i     (cfg.cfg.weight),
      .slot_start_o (slot_start),
      .slot_count_o (slot_count_o),
      .frame_start_o(frame_start),
      .slot_end_o   (slot_end),
      .slot_live_o  (slot_live),
      .snap_o       (snap_pulse)
  );

  // The reset gates keep these outputs low from the first cycle of a reset,
  // one cycle before the synchronous reset reaches the registers.
  assign slot_start_o    = slot_start && rst_ni;
  assign frame_start_o   = frame_start && rst_ni;
  assign cfg.slot_start  = slot_start_o;
  assign cfg.slot_count  = slot_count_o;
  assign cfg.frame_start = frame_start_o;

  // ---------------------------------------------------------------------------
  // Frame matching
  // ---------------------------------------------------------------------------
  logic                               awaiting_q;
  logic                               delivered_q;
  rz_mode_e                           snap_mode_q;
  logic                               result_valid;
  logic     [N_PORTS-1:0]             result_pair;
  logic     [N_PORTS-1:0][PORT_W-1:0] result_output;
  logic                               match_take;
  logic                               late_matching;

  always_comb begin
    if (snap_mode_q == MODE_ITER) begin
      result_valid  = iter_result.valid;
      result_pair   = iter_result.match_valid;
      result_output = iter_result.match_output;
    end else begin
      result_valid  = greedy_result.valid;
      result_pair   = greedy_result.match_valid;
      result_output = greedy_result.match_output;
    end
  end

  // A result in the frame boundary cycle is late and is not taken.
  assign match_take    = awaiting_q && !delivered_q && !frame_start && result_valid;
  assign late_matching = frame_start && awaiting_q && !delivered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awaiting_q  <= 1'b0;
      delivered_q <= 1'b0;
      snap_mode_q <= MODE_GREEDY;
    end else if (snap_pulse) begin
      awaiting_q  <= 1'b1;
      delivered_q <= 1'b0;
      snap_mode_q <= cfg.cfg.mode;
    end else if (frame_start) begin
      awaiting_q  <= 1'b0;
      delivered_q <= 1'b0;
    end else if (match_take) begin
      delivered_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Connection map
  // ---------------------------------------------------------------------------
  logic                           link_active;
  logic                           connect_take;
  logic                           load;
  logic [N_PORTS-1:0]             load_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] load_output;
  logic [N_PORTS-1:0]             conn_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] conn_output;
  logic [N_PORTS-1:0]             conn_valid_next;
  logic                           apply_frame;
  logic [PAIRS_W-1:0]             apply_pairs;
  logic [N_PORTS-1:0]             in_change;
  logic [N_PORTS-1:0]             out_change;

  assign link_active  = slot_live && (cfg.cfg.mode == MODE_ASYNC);
  assign connect_take = link_active && link.connect_valid;
  assign load         = match_take || connect_take;
  assign load_valid   = match_take ? result_pair : link.connect;
  assign load_output  = match_take ? result_output : link.connect_output;

  rz_conn_map #(
      .N_PORTS(N_PORTS)
  ) u_conn_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_start_i     (slot_start),
      .frame_start_i    (frame_start),
      .load_i           (load),
      .load_frame_i     (match_take),
      .load_valid_i     (load_valid),
      .load_output_i    (load_output),
      .conn_valid_o     (conn_valid),
      .conn_output_o    (conn_output),
      .conn_valid_next_o(conn_valid_next),
      .apply_frame_o    (apply_frame),
      .apply_pairs_o    (apply_pairs),
      .in_change_o      (in_change),
      .out_change_o     (out_change)
  );

  // ---------------------------------------------------------------------------
  // Fabric commands and busy ports
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] in_busy;
  logic [N_PORTS-1:0] out_busy;
  logic [N_PORTS-1:0] in_busy_next;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [COUNT_W-1:0] outstanding;
  // verilator lint_on UNUSEDSIGNAL
  logic               event_command;
  logic               event_ack;
  logic               event_late_ack;
  logic               event_ack_timeout;
  logic               event_bad_ack;
  logic [COUNT_W-1:0] event_skipped_acks;

  rz_fabric_ctrl #(
      .N_PORTS(N_PORTS)
  ) u_fabric_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_start_i         (slot_start),
      .slot_end_i           (slot_end),
      .slot_count_i         (slot_count_o),
      .guard_len_i          (cfg.cfg.guard_len),
      .ack_timeout_i        (cfg.cfg.ack_timeout),
      .resend_i             (cfg.resend),
      .conn_valid_i         (conn_valid),
      .conn_output_i        (conn_output),
      .in_change_i          (in_change),
      .out_change_i         (out_change),
      .in_busy_o            (in_busy),
      .out_busy_o           (out_busy),
      .in_busy_next_o       (in_busy_next),
      .outstanding_o        (outstanding),
      .fab_cmd_valid_o      (fab_cmd_valid_o),
      .fab_cmd_ready_i      (fab_cmd_ready_i),
      .fab_cmd_conn_valid_o (fab_cmd_conn_valid_o),
      .fab_cmd_conn_output_o(fab_cmd_conn_output_o),
      .fab_cmd_in_mask_o    (fab_cmd_in_mask_o),
      .fab_cmd_out_mask_o   (fab_cmd_out_mask_o),
      .fab_cmd_tag_o        (fab_cmd_tag_o),
      .fab_ack_valid_i      (fab_ack_valid_i),
      .fab_ack_tag_i        (fab_ack_tag_i),
      .event_command_o      (event_command),
      .event_ack_o          (event_ack),
      .event_late_ack_o     (event_late_ack),
      .event_ack_timeout_o  (event_ack_timeout),
      .event_bad_ack_o      (event_bad_ack),
      .event_skipped_acks_o (event_skipped_acks)
  );

  // ---------------------------------------------------------------------------
  // Serve and grants
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] serve_ready_q;
  logic [N_PORTS-1:0] serve_req;
  logic               serve_done;

  // Requests are formed from the post-boundary map and busy state and gated in
  // the serve cycle by enable, which a frame boundary may just have cleared.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      serve_ready_q <= '0;
    end else begin
      serve_ready_q <= {N_PORTS{slot_start}} & conn_valid_next & ~in_busy_next;
    end
  end

  assign serve_req        = serve_ready_q & {N_PORTS{slot_live}};
  assign serve_done       = serve.done;
  assign serve.req        = serve_req;
  assign serve.req_output = conn_output;
  assign grant_valid_o    = serve.granted & {N_PORTS{serve_done && rst_ni}};
  assign grant_port_o     = serve.granted_output;

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  assign snap.snap        = snap_pulse;
  assign snap.mode        = cfg.cfg.mode;
  assign snap.in_busy     = in_busy;
  assign snap.out_busy    = out_busy;

  // ---------------------------------------------------------------------------
  // Asynchronous engine link
  // ---------------------------------------------------------------------------
  logic link_active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= link_active;
    end
  end

  assign link.conn_valid  = conn_valid;
  assign link.conn_output = conn_output;
  assign link.in_busy     = in_busy;
  assign link.out_busy    = out_busy;
  assign link.active      = link_active;
  assign link.load_locks  = link_active && !link_active_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic matching_q;
  logic late_matching_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      matching_q      <= 1'b0;
      late_matching_q <= 1'b0;
    end else begin
      matching_q      <= apply_frame;
      late_matching_q <= late_matching;
    end
  end

  assign events.frame         = frame_start_o;
  assign events.matching      = matching_q;
  assign events.matched_pairs = matching_q ? apply_pairs : '0;
  assign events.late_matching = late_matching_q;
  assign events.command       = event_command;
  assign events.ack           = event_ack;
  assign events.late_ack      = event_late_ack;
  assign events.ack_timeout   = event_ack_timeout;
  assign events.bad_ack       = event_bad_ack;
  assign events.skipped_acks  = event_skipped_acks;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^serve.occupancy;

endmodule
