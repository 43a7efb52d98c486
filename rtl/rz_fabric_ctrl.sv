// =============================================================================
// rz_fabric_ctrl.sv : fabric commands, acknowledgments and busy ports
// =============================================================================

module rz_fabric_ctrl
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int COUNT_W = TAG_W + 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               slot_start_i,
    input logic               slot_end_i,
    input logic [STAMP_W-1:0] slot_count_i,

    // Active configuration
    input logic [CFG_W-1:0] guard_len_i,
    input logic [CFG_W-1:0] ack_timeout_i,
    input logic             resend_i,

    // Map and its changes at this boundary
    input logic [N_PORTS-1:0]             conn_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [N_PORTS-1:0]             in_change_i,
    input logic [N_PORTS-1:0]             out_change_i,

    // Busy ports
    output logic [N_PORTS-1:0] in_busy_o,
    output logic [N_PORTS-1:0] out_busy_o,
    output logic [N_PORTS-1:0] in_busy_next_o,
    output logic [COUNT_W-1:0] outstanding_o,

    // Fabric driver
    output logic                           fab_cmd_valid_o,
    input  logic                           fab_cmd_ready_i,
    output logic [N_PORTS-1:0]             fab_cmd_conn_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] fab_cmd_conn_output_o,
    output logic [N_PORTS-1:0]             fab_cmd_in_mask_o,
    output logic [N_PORTS-1:0]             fab_cmd_out_mask_o,
    output logic [  TAG_W-1:0]             fab_cmd_tag_o,
    input  logic                           fab_ack_valid_i,
    input  logic [  TAG_W-1:0]             fab_ack_tag_i,

    // Events
    output logic               event_command_o,
    output logic               event_ack_o,
    output logic               event_late_ack_o,
    output logic               event_ack_timeout_o,
    output logic               event_bad_ack_o,
    output logic [COUNT_W-1:0] event_skipped_acks_o
);

  localparam int WIDE_W = CFG_W + 1;
  localparam logic [COUNT_W-1:0] TAG_SPACE = COUNT_W'(1 << TAG_W);
  localparam logic [CFG_W-1:0] GUARD_MIN = CFG_W'(1);

  // ---------------------------------------------------------------------------
  // Tag window
  // ---------------------------------------------------------------------------
  // Tags are kept one bit wider than the channel so that a full window of
  // 64 outstanding commands differs from an empty one.
  logic [COUNT_W-1:0] next_tag_q;
  logic [COUNT_W-1:0] oldest_tag_q;
  logic [COUNT_W-1:0] outstanding;
  logic               cmd_valid_q;
  logic               accept;

  assign outstanding = next_tag_q - oldest_tag_q;
  assign accept      = cmd_valid_q && fab_cmd_ready_i;

  // ---------------------------------------------------------------------------
  // Acknowledgment check
  // ---------------------------------------------------------------------------
  logic               start_phase_q;
  logic               ack_seen;
  logic [  TAG_W-1:0] ack_distance;
  logic               ack_hit;
  logic               ack_bad;
  logic [COUNT_W-1:0] ack_retired;

  // An acknowledgment in an acceptance cycle is checked against the window
  // before that acceptance, so it cannot name the command being accepted.
  assign ack_seen     = fab_ack_valid_i && !start_phase_q;
  assign ack_distance = fab_ack_tag_i - oldest_tag_q[TAG_W-1:0];
  assign ack_hit      = ack_seen && (COUNT_W'(ack_distance) < outstanding);
  assign ack_bad      = ack_seen && !ack_hit;
  assign ack_retired  = ack_hit ? COUNT_W'(ack_distance) + 1'b1 : '0;

  // ---------------------------------------------------------------------------
  // Start command and resend
  // ---------------------------------------------------------------------------
  logic start_marked_q;
  logic resend_q;
  logic resend_live;
  logic resend_mark;
  logic start_due;
  logic mark_all;

  // A resend is dropped until the start command has been accepted. A pulse in
  // a boundary cycle marks that same boundary.
  assign resend_live = resend_i && !start_phase_q;
  assign resend_mark = slot_start_i && (resend_q || resend_live);
  assign start_due = start_phase_q && !start_marked_q && (slot_count_i >= STAMP_W'(ack_timeout_i));
  assign mark_all = resend_mark || (slot_start_i && start_due);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_phase_q  <= 1'b1;
      start_marked_q <= 1'b0;
      resend_q       <= 1'b0;
    end else begin
      if (accept) begin
        start_phase_q <= 1'b0;
      end
      if (slot_start_i && start_due) begin
        start_marked_q <= 1'b1;
      end
      resend_q <= (resend_q || resend_live) && !slot_start_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Busy ports
  // ---------------------------------------------------------------------------
  logic [  CFG_W-1:0] guard;
  logic [N_PORTS-1:0] in_pending;
  logic [N_PORTS-1:0] out_pending;
  logic [N_PORTS-1:0] cmd_in_mask_q;
  logic [N_PORTS-1:0] cmd_out_mask_q;
  logic               present;
  logic               in_late;
  logic               out_late;
  logic [N_PORTS-1:0] unused_out_busy_next;

  assign guard = (guard_len_i <= GUARD_MIN + 1'b1) ? GUARD_MIN : guard_len_i - 1'b1;

  rz_busy_tracker #(
      .N_PORTS(N_PORTS)
  ) u_in_busy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_start_i(slot_start_i),
      .change_i    (in_change_i | {N_PORTS{mark_all}}),
      .present_i   (present),
      .cmd_valid_i (cmd_valid_q),
      .cmd_mask_i  (cmd_in_mask_q),
      .accept_i    (accept),
      .accept_tag_i(next_tag_q[TAG_W-1:0]),
      .ack_i       (ack_hit),
      .ack_tag_i   (fab_ack_tag_i),
      .ack_oldest_i(oldest_tag_q[TAG_W-1:0]),
      .guard_i     (guard),
      .busy_o      (in_busy_o),
      .busy_next_o (in_busy_next_o),
      .pending_o   (in_pending),
      .late_o      (in_late)
  );

  rz_busy_tracker #(
      .N_PORTS(N_PORTS)
  ) u_out_busy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_start_i(slot_start_i),
      .change_i    (out_change_i | {N_PORTS{mark_all}}),
      .present_i   (present),
      .cmd_valid_i (cmd_valid_q),
      .cmd_mask_i  (cmd_out_mask_q),
      .accept_i    (accept),
      .accept_tag_i(next_tag_q[TAG_W-1:0]),
      .ack_i       (ack_hit),
      .ack_tag_i   (fab_ack_tag_i),
      .ack_oldest_i(oldest_tag_q[TAG_W-1:0]),
      .guard_i     (guard),
      .busy_o      (out_busy_o),
      .busy_next_o (unused_out_busy_next),
      .pending_o   (out_pending),
      .late_o      (out_late)
  );

  // ---------------------------------------------------------------------------
  // Command presentation
  // ---------------------------------------------------------------------------
  // Decided in the last cycle of a slot so that the command is registered at
  // the boundary. The window is counted after this cycle's acceptance and
  // acknowledgment, as it stands at the start of the boundary cycle. Nothing
  // goes out in the start phase before the start boundary, so that an
  // acknowledgment left over from before the reset cannot name a new command.
  logic                           pending_any;
  logic [COUNT_W-1:0]             outstanding_after;
  logic [N_PORTS-1:0]             cmd_conn_valid_q;
  logic [N_PORTS-1:0][PORT_W-1:0] cmd_conn_output_q;

  assign pending_any = |{in_pending, out_pending};
  assign outstanding_after = outstanding + COUNT_W'(accept) - ack_retired;
  assign present           = slot_end_i && pending_any && (!cmd_valid_q || fab_cmd_ready_i)
                          && (outstanding_after < TAG_SPACE) && (start_marked_q || !start_phase_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q       <= 1'b0;
      cmd_conn_valid_q  <= '0;
      cmd_conn_output_q <= '0;
      cmd_in_mask_q     <= '0;
      cmd_out_mask_q    <= '0;
      next_tag_q        <= '0;
      oldest_tag_q      <= '0;
    end else begin
      if (present) begin
        cmd_valid_q       <= 1'b1;
        cmd_conn_valid_q  <= conn_valid_i;
        cmd_conn_output_q <= conn_output_i;
        cmd_in_mask_q     <= in_pending;
        cmd_out_mask_q    <= out_pending;
      end else if (accept) begin
        cmd_valid_q <= 1'b0;
      end
      if (accept) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
      // A resend retires every outstanding command. One accepted in the same
      // cycle is not yet outstanding and stays in the window.
      if (resend_mark) begin
        oldest_tag_q <= next_tag_q;
      end else if (ack_hit) begin
        oldest_tag_q <= oldest_tag_q + ack_retired;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledgment timeout
  // ---------------------------------------------------------------------------
  logic [CFG_W-1:0] quiet_q;
  logic             timeout_armed_q;
  logic             timeout;

  assign timeout = slot_start_i && !ack_hit && (outstanding != '0) && timeout_armed_q
                && (WIDE_W'(quiet_q) + 1'b1 >= WIDE_W'(ack_timeout_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q         <= '0;
      timeout_armed_q <= 1'b1;
    end else begin
      if (ack_hit || resend_mark || (outstanding == '0)) begin
        quiet_q <= '0;
      end else if (slot_start_i && (quiet_q != '1)) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (ack_hit || resend_mark) begin
        timeout_armed_q <= 1'b1;
      end else if (timeout) begin
        timeout_armed_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_command_o      <= 1'b0;
      event_ack_o          <= 1'b0;
      event_late_ack_o     <= 1'b0;
      event_ack_timeout_o  <= 1'b0;
      event_bad_ack_o      <= 1'b0;
      event_skipped_acks_o <= '0;
    end else begin
      event_command_o      <= accept;
      event_ack_o          <= ack_hit;
      event_late_ack_o     <= ack_hit && (in_late || out_late);
      event_ack_timeout_o  <= timeout;
      event_bad_ack_o      <= ack_bad;
      event_skipped_acks_o <= ack_hit ? COUNT_W'(ack_distance) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign outstanding_o         = outstanding;
  // No command is offered while the block is in reset, so none can be lost
  assign fab_cmd_valid_o       = cmd_valid_q && rst_ni;
  assign fab_cmd_conn_valid_o  = cmd_conn_valid_q;
  assign fab_cmd_conn_output_o = cmd_conn_output_q;
  assign fab_cmd_in_mask_o     = cmd_in_mask_q;
  assign fab_cmd_out_mask_o    = cmd_out_mask_q;
  assign fab_cmd_tag_o         = next_tag_q[TAG_W-1:0];

endmodule
