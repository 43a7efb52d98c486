// =============================================================================
// rz_busy_tracker.sv : per-port busy state and command tags
// =============================================================================

module rz_busy_tracker
  import rz_pkg::*;
#(
    parameter int N_PORTS = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_start_i,

    // Changes at this boundary
    input logic [N_PORTS-1:0] change_i,

    // Command channel
    input logic               present_i,
    input logic               cmd_valid_i,
    input logic [N_PORTS-1:0] cmd_mask_i,
    input logic               accept_i,
    input logic [  TAG_W-1:0] accept_tag_i,

    // Valid acknowledgment, tags relative to the oldest outstanding command
    input logic             ack_i,
    input logic [TAG_W-1:0] ack_tag_i,
    input logic [TAG_W-1:0] ack_oldest_i,

    // Guard in boundaries, max(1, L - 1)
    input logic [CFG_W-1:0] guard_i,

    output logic [N_PORTS-1:0] busy_o,
    output logic [N_PORTS-1:0] busy_next_o,
    output logic [N_PORTS-1:0] pending_o,
    output logic               late_o
);

  localparam int WIDE_W = CFG_W + 1;

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0]            busy_q;
  logic [N_PORTS-1:0]            pending_q;
  logic [N_PORTS-1:0]            tag_valid_q;
  logic [N_PORTS-1:0]            acked_q;
  logic [N_PORTS-1:0][TAG_W-1:0] tag_q;
  logic [N_PORTS-1:0][CFG_W-1:0] guard_q;

  // ---------------------------------------------------------------------------
  // Per-port decisions
  // ---------------------------------------------------------------------------
  logic [  TAG_W-1:0]            ack_distance;
  logic [N_PORTS-1:0]            awaiting;
  logic [N_PORTS-1:0]            hit;
  logic [N_PORTS-1:0]            skip;
  logic [N_PORTS-1:0]            guard_done;
  logic [N_PORTS-1:0]            leave;
  logic [N_PORTS-1:0]            in_command;

  assign ack_distance = ack_tag_i - ack_oldest_i;
  assign in_command   = {N_PORTS{cmd_valid_i}} & cmd_mask_i;

  // guard_done counts the boundary of this cycle, which serves both the leave
  // test at a boundary and the late test of an acknowledgment in that cycle.
  always_comb begin
    for (int p = 0; p < N_PORTS; p++) begin
      awaiting[p] = tag_valid_q[p] && !acked_q[p];
      hit[p] = ack_i && awaiting[p] && (tag_q[p] == ack_tag_i);
      skip[p] = ack_i && awaiting[p] && ((tag_q[p] - ack_oldest_i) < ack_distance);
      guard_done[p] = WIDE_W'(guard_q[p]) + WIDE_W'(slot_start_i) >= WIDE_W'(guard_i);
      leave[p]      = slot_start_i && busy_q[p] && !pending_q[p] && !in_command[p]
                   && tag_valid_q[p] && acked_q[p] && guard_done[p];
    end
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] change;

  assign change = {N_PORTS{slot_start_i}} & change_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= '1;
      pending_q   <= '0;
      tag_valid_q <= '0;
      acked_q     <= '0;
      tag_q       <= '0;
      guard_q     <= '0;
    end else begin
      for (int p = 0; p < N_PORTS; p++) begin
        if (change[p]) begin
          busy_q[p] <= 1'b1;
        end else if (leave[p]) begin
          busy_q[p] <= 1'b0;
        end

        if (change[p]) begin
          pending_q[p] <= 1'b1;
        end else if (present_i) begin
          pending_q[p] <= 1'b0;
        end

        if (accept_i && cmd_mask_i[p]) begin
          tag_valid_q[p] <= 1'b1;
          tag_q[p]       <= accept_tag_i;
          acked_q[p]     <= 1'b0;
          guard_q[p]     <= '0;
        end else begin
          if (leave[p] || skip[p]) begin
            tag_valid_q[p] <= 1'b0;
          end
          if (hit[p]) begin
            acked_q[p] <= 1'b1;
          end
          if (slot_start_i && (guard_q[p] != '1)) begin
            guard_q[p] <= guard_q[p] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign busy_o      = busy_q;
  assign busy_next_o = (busy_q & ~leave) | change;
  assign pending_o   = pending_q;
  assign late_o      = |(hit & guard_done);

endmodule
