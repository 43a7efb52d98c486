// =============================================================================
// rz_reconfig_seq_checker.sv : sequencer assertions, bound to rz_reconfig_seq
// =============================================================================

module rz_reconfig_seq_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int COUNT_W = TAG_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    rz_cfg_if.seq cfg,

    // Events and asynchronous link
    rz_event_if.seq events,
    rz_async_if.seq link,

    // Time base and grants
    input logic                           slot_start_o,
    input logic [STAMP_W-1:0]             slot_count_o,
    input logic                           frame_start_o,
    input logic                           snap_pulse,
    input logic [N_PORTS-1:0]             grant_valid_o,
    input logic [N_PORTS-1:0]             serve_req,
    input logic [N_PORTS-1:0][PORT_W-1:0] serve_req_output,
    input logic                           serve_done,

    // Map and busy state
    input logic [N_PORTS-1:0]             conn_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output,
    input logic [N_PORTS-1:0]             in_busy,
    input logic [N_PORTS-1:0]             out_busy,

    // Change sets
    input logic                           load,
    input logic [N_PORTS-1:0]             load_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0] load_output,
    input logic                           connect_take,

    // Fabric commands
    input logic [COUNT_W-1:0]             outstanding,
    input logic                           fab_cmd_valid_o,
    input logic                           fab_cmd_ready_i,
    input logic [N_PORTS-1:0]             fab_cmd_conn_valid_o,
    input logic [N_PORTS-1:0][PORT_W-1:0] fab_cmd_conn_output_o,
    input logic [N_PORTS-1:0]             fab_cmd_in_mask_o,
    input logic [N_PORTS-1:0]             fab_cmd_out_mask_o,
    input logic [  TAG_W-1:0]             fab_cmd_tag_o,

    // Fabric acknowledgments
    input logic             fab_ack_valid_i,
    input logic [TAG_W-1:0] fab_ack_tag_i,
    input logic             mark_all
);

  localparam logic [COUNT_W-1:0] TAG_SPACE = COUNT_W'(1 << TAG_W);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_ni |-> !fab_cmd_valid_o && !slot_start_o
                                                  && !frame_start_o && (grant_valid_o == '0));

  a_reset_cleared :
  assert property (disable iff (1'b0) !rst_ni |=> (serve_req == '0) && !snap_pulse
                                                  && (conn_valid == '0) && (in_busy == '1)
                                                  && (out_busy == '1) && (outstanding == '0));

  // ---------------------------------------------------------------------------
  // Command channel
  // ---------------------------------------------------------------------------
  localparam int FIELDS_W = N_PORTS * (PORT_W + 3) + TAG_W;

  logic                cmd_taken;
  logic                cmd_held_q;
  logic                tag_step_q;
  logic [FIELDS_W-1:0] cmd_fields;
  logic [FIELDS_W-1:0] cmd_fields_q;
  logic [   TAG_W-1:0] tag_next_q;

  assign cmd_taken = fab_cmd_valid_o && fab_cmd_ready_i;
  assign cmd_fields = {
    fab_cmd_conn_valid_o,
    fab_cmd_conn_output_o,
    fab_cmd_in_mask_o,
    fab_cmd_out_mask_o,
    fab_cmd_tag_o
  };

  // The counter clear of the registers relies on this one-cycle lag
  a_command_event_lag :
  assert property (1'b1 |=> events.command == $past(cmd_taken));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_held_q   <= 1'b0;
      tag_step_q   <= 1'b0;
      cmd_fields_q <= '0;
      tag_next_q   <= '0;
    end else begin
      cmd_held_q   <= fab_cmd_valid_o && !fab_cmd_ready_i;
      tag_step_q   <= cmd_taken;
      cmd_fields_q <= cmd_fields;
      tag_next_q   <= fab_cmd_tag_o + 1'b1;
    end
  end

  a_cmd_stable :
  assert property (cmd_held_q |-> fab_cmd_valid_o && (cmd_fields == cmd_fields_q));

  a_cmd_at_boundary :
  assert property (fab_cmd_valid_o && !cmd_held_q |-> slot_start_o);

  a_cmd_tag_step :
  assert property (tag_step_q |-> fab_cmd_tag_o == tag_next_q);

  a_cmd_not_empty :
  assert property (fab_cmd_valid_o |-> (fab_cmd_in_mask_o != '0) || (fab_cmd_out_mask_o != '0));

  a_cmd_ports_busy :
  assert property (fab_cmd_valid_o |-> ((fab_cmd_in_mask_o & ~in_busy) == '0)
                                    && ((fab_cmd_out_mask_o & ~out_busy) == '0));

  a_outstanding_max :
  assert property (outstanding <= TAG_SPACE);

  a_cmd_window :
  assert property (fab_cmd_valid_o |-> outstanding < TAG_SPACE);

  // ---------------------------------------------------------------------------
  // Serve and grants
  // ---------------------------------------------------------------------------
  a_req_legal :
  assert property ((serve_req & ~(conn_valid & ~in_busy)) == '0);

  a_req_cycle :
  assert property ((serve_req != '0) |-> $past(slot_start_o));

  a_done_cycle :
  assert property (serve_done |-> $past(slot_start_o, 2));

  a_grant_cycle :
  assert property ((grant_valid_o != '0) |-> $past(slot_start_o, 2));

  a_grant_requested :
  assert property ((grant_valid_o & ~$past(serve_req)) == '0);

  a_snap_cycle :
  assert property (snap_pulse |-> $past(slot_start_o));

  a_frame_on_slot :
  assert property (frame_start_o |-> slot_start_o);

  // ---------------------------------------------------------------------------
  // Map and change sets are partial permutations
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < N_PORTS; j++) begin : g_output
    localparam logic [PORT_W-1:0] OUTPUT_INDEX = PORT_W'(unsigned'(j));

    logic [N_PORTS-1:0] holder;
    logic [N_PORTS-1:0] claimer;

    for (genvar i = 0; i < N_PORTS; i++) begin : g_input
      assign holder[i]  = conn_valid[i] && (conn_output[i] == OUTPUT_INDEX);
      assign claimer[i] = load_valid[i] && (load_output[i] == OUTPUT_INDEX);
    end

    a_map_permutation :
    assert property ($onehot0(holder));

    a_load_permutation :
    assert property (load |-> $onehot0(claimer));
  end

  // Both ends of a connection change together, so they are busy together.
  for (genvar i = 0; i < N_PORTS; i++) begin : g_pair
    a_pair_busy :
    assert property (conn_valid[i] |-> in_busy[i] == out_busy[conn_output[i]]);
  end

  // ---------------------------------------------------------------------------
  // One connect set per slot
  // ---------------------------------------------------------------------------
  logic connect_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      connect_seen_q <= 1'b0;
    end else if (slot_start_o) begin
      connect_seen_q <= connect_take;
    end else if (connect_take) begin
      connect_seen_q <= 1'b1;
    end
  end

  a_connect_once :
  assert property (connect_take |-> slot_start_o || !connect_seen_q);

  // ---------------------------------------------------------------------------
  // Command map, guard window and busy exit
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < N_PORTS; j++) begin : g_cmd_output
    logic [N_PORTS-1:0] cmd_holder;

    for (genvar i = 0; i < N_PORTS; i++) begin : g_input
      assign cmd_holder[i] = fab_cmd_conn_valid_o[i] && (fab_cmd_conn_output_o[i] == PORT_W'(j));
    end

    a_cmd_map_permutation :
    assert property (fab_cmd_valid_o |-> $onehot0(cmd_holder));
  end

  // Side 0 holds the inputs and side 1 the outputs
  typedef logic [1:0][N_PORTS-1:0] port_bits_t;

  logic       [CFG_W-1:0]                         guard;
  logic                                           accept;
  logic                                           cmd_hold_q;
  logic                                           presented;
  port_bits_t                                     mask;
  port_bits_t                                     busy;
  port_bits_t                                     serve_now;
  port_bits_t                                     this_slot;
  port_bits_t                                     last_slot;
  port_bits_t                                     slot_q;
  port_bits_t                                     last_slot_q;
  logic       [      1:0][N_PORTS-1:0][CFG_W-1:0] passed_q;
  port_bits_t                                     in_guard_q;
  port_bits_t                                     guard_met;

  assign guard = (cfg.cfg.guard_len > CFG_W'(2)) ? cfg.cfg.guard_len - 1'b1 : CFG_W'(1);
  assign accept = fab_cmd_valid_o && fab_cmd_ready_i;
  assign presented = fab_cmd_valid_o && !cmd_hold_q;
  assign mask = {
    {N_PORTS{fab_cmd_valid_o}} & fab_cmd_out_mask_o, {N_PORTS{fab_cmd_valid_o}} & fab_cmd_in_mask_o
  };
  assign busy = {out_busy, in_busy};

  always_comb begin
    serve_now = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (serve_req[i]) begin
        serve_now[0][i]                   = 1'b1;
        serve_now[1][serve_req_output[i]] = 1'b1;
      end
    end
    this_slot = (slot_start_o ? '0 : slot_q) | serve_now;
    last_slot = slot_start_o ? slot_q : last_slot_q;
  end

  // A guard ends at the first boundary whose count since the acceptance
  // reaches max(1, L - 1) for the L active in that cycle, so a new L also
  // governs guards in progress.
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        guard_met[side][p] = slot_start_o &&
                             ((CFG_W + 1)'(passed_q[side][p]) + 1'b1 >= (CFG_W + 1)'(guard));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_hold_q  <= 1'b0;
      slot_q      <= '0;
      last_slot_q <= '0;
      passed_q    <= '0;
      in_guard_q  <= '0;
    end else begin
      cmd_hold_q  <= fab_cmd_valid_o && !fab_cmd_ready_i;
      slot_q      <= this_slot;
      last_slot_q <= last_slot;
      for (int side = 0; side < 2; side++) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (accept && mask[side][p]) begin
            passed_q[side][p]   <= '0;
            in_guard_q[side][p] <= 1'b1;
          end else begin
            if (slot_start_o && (passed_q[side][p] != '1)) begin
              passed_q[side][p] <= passed_q[side][p] + 1'b1;
            end
            if (guard_met[side][p]) begin
              in_guard_q[side][p] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Command window and acknowledgments, ignored before the first acceptance.
  // A resend counts from the first acceptance and retires the window at the
  // boundary after its pulse, or at the boundary of the pulse itself.
  logic               started_q;
  logic               resend_wait_q;
  logic               resend_live;
  logic               resend_boundary;
  logic [COUNT_W-1:0] next_q;
  logic [COUNT_W-1:0] oldest_q;
  logic [COUNT_W-1:0] window;
  logic [  TAG_W-1:0] ack_distance;
  logic               ack_valid;

  assign resend_live     = cfg.resend && started_q;
  assign resend_boundary = slot_start_o && (resend_wait_q || resend_live);
  assign window          = next_q - oldest_q;
  assign ack_distance    = fab_ack_tag_i - oldest_q[TAG_W-1:0];
  assign ack_valid       = fab_ack_valid_i && started_q && (COUNT_W'(ack_distance) < window);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      resend_wait_q <= 1'b0;
      next_q        <= '0;
      oldest_q      <= '0;
    end else begin
      if (accept) begin
        started_q <= 1'b1;
        next_q    <= next_q + 1'b1;
      end
      resend_wait_q <= (resend_wait_q || resend_live) && !slot_start_o;
      if (resend_boundary) begin
        oldest_q <= next_q;
      end else if (ack_valid) begin
        oldest_q <= oldest_q + COUNT_W'(ack_distance) + 1'b1;
      end
    end
  end

  // The counter clear of the registers relies on this one-cycle lag as well
  a_ack_event_lag :
  assert property (1'b1 |=> events.ack == $past(ack_valid));

  // Start phase: the start command is the first one presented, and not
  // before the boundary of slot ACK_TIMEOUT
  logic start_boundary_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_boundary_q <= 1'b0;
    end else if (slot_start_o && (slot_count_o >= STAMP_W'(cfg.cfg.ack_timeout))) begin
      start_boundary_q <= 1'b1;
    end
  end

  a_start_quiet :
  assert property (!started_q && fab_cmd_valid_o |-> start_boundary_q);

  a_start_full :
  assert property (!started_q && fab_cmd_valid_o |-> (fab_cmd_in_mask_o == '1)
                                                  && (fab_cmd_out_mask_o == '1)
                                                  && (fab_cmd_tag_o == '0));

  // Only the start boundary marks every port in the start phase
  a_start_resend_dropped :
  assert property (!started_q && mark_all |-> slot_start_o && !start_boundary_q
                                              && (slot_count_o >= STAMP_W'(cfg.cfg.ack_timeout)));

  // Resend boundary: every port marked and the window emptied, apart from a
  // command accepted in that cycle
  a_resend_mark :
  assert property (resend_boundary |-> mark_all);

  a_resend_retire :
  assert property (resend_boundary |=> (outstanding == COUNT_W'($past(accept))));

  a_window_match :
  assert property (outstanding == window);

  // A port changes when its map entry or partner changes, or at a mark of all
  logic       [N_PORTS-1:0]             partner_valid;
  logic       [N_PORTS-1:0][PORT_W-1:0] partner;
  logic       [N_PORTS-1:0]             conn_valid_q;
  logic       [N_PORTS-1:0][PORT_W-1:0] conn_output_q;
  logic       [N_PORTS-1:0]             partner_valid_q;
  logic       [N_PORTS-1:0][PORT_W-1:0] partner_q;
  logic                                 mark_all_q;
  port_bits_t                           moved;

  always_comb begin
    partner_valid = '0;
    partner       = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (conn_valid[i]) begin
        partner_valid[conn_output[i]] = 1'b1;
        partner[conn_output[i]]       = PORT_W'(i);
      end
    end
    for (int p = 0; p < N_PORTS; p++) begin
      moved[0][p] = mark_all_q || (conn_valid[p] != conn_valid_q[p]) ||
                    (conn_valid[p] && (conn_output[p] != conn_output_q[p]));
      moved[1][p] = mark_all_q || (partner_valid[p] != partner_valid_q[p]) ||
                    (partner_valid[p] && (partner[p] != partner_q[p]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      conn_valid_q    <= '0;
      conn_output_q   <= '0;
      partner_valid_q <= '0;
      partner_q       <= '0;
      mark_all_q      <= 1'b0;
    end else begin
      conn_valid_q    <= conn_valid;
      conn_output_q   <= conn_output;
      partner_valid_q <= partner_valid;
      partner_q       <= partner;
      mark_all_q      <= mark_all;
    end
  end

  // Own command outstanding, acknowledged, unchanged since presentation
  logic       [1:0][N_PORTS-1:0][TAG_W-1:0] tag_q;
  port_bits_t                               own_q;
  port_bits_t                               waiting_clean_q;
  port_bits_t                               acked_q;
  port_bits_t                               clean_q;
  port_bits_t                               exit_due_q;
  port_bits_t                               retired;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        retired[side][p]   = resend_boundary || (ack_valid &&
                             (TAG_W'(tag_q[side][p] - oldest_q[TAG_W-1:0]) <= ack_distance));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q           <= '0;
      own_q           <= '0;
      waiting_clean_q <= '0;
      acked_q         <= '0;
      clean_q         <= '0;
      exit_due_q      <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        for (int p = 0; p < N_PORTS; p++) begin
          exit_due_q[side][p] <= guard_met[side][p] && acked_q[side][p] && clean_q[side][p] &&
                                 !moved[side][p];
          if (presented && mask[side][p]) begin
            waiting_clean_q[side][p] <= !moved[side][p];
          end else if (moved[side][p]) begin
            waiting_clean_q[side][p] <= 1'b0;
          end
          if (accept && mask[side][p]) begin
            tag_q[side][p]     <= fab_cmd_tag_o;
            own_q[side][p]     <= 1'b1;
            acked_q[side][p]   <= 1'b0;
            clean_q[side][p]   <= (presented || waiting_clean_q[side][p]) && !moved[side][p];
          end else begin
            if (own_q[side][p] && retired[side][p]) begin
              own_q[side][p] <= 1'b0;
            end
            if (own_q[side][p] && ack_valid && (fab_ack_tag_i == tag_q[side][p])) begin
              acked_q[side][p] <= 1'b1;
            end
            if (moved[side][p]) begin
              clean_q[side][p] <= 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_guard
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      a_busy_presented :
      assert property (mask[side][p] |-> busy[side][p] && !serve_now[side][p]);

      a_busy_in_guard :
      assert property (in_guard_q[side][p] |-> busy[side][p] && !serve_now[side][p]);

      a_quiet_before_accept :
      assert property (accept && mask[side][p] |-> !last_slot[side][p] && !this_slot[side][p]);

      // An acknowledged, unchanged port leaves at every boundary that meets
      // its guard, late acknowledgments included
      a_busy_exit :
      assert property (exit_due_q[side][p] |-> !busy[side][p] || moved[side][p]);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  rz_mode_e             mode_q;
  logic                 enable_q;
  logic     [CFG_W-1:0] frame_len_q;
  logic     [CFG_W-1:0] guard_len_q;
  logic                 partial_command;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q      <= MODE_GREEDY;
      enable_q    <= 1'b0;
      frame_len_q <= '0;
      guard_len_q <= '0;
    end else begin
      mode_q      <= cfg.cfg.mode;
      enable_q    <= cfg.cfg.enable;
      frame_len_q <= cfg.cfg.frame_len;
      guard_len_q <= cfg.cfg.guard_len;
    end
  end

  assign partial_command = fab_cmd_valid_o && (fab_cmd_in_mask_o != '0)
                        && (fab_cmd_in_mask_o != '1);

  c_cmd_stalled :
  cover property (fab_cmd_valid_o && !fab_cmd_ready_i);

  // Every outstanding command holds ports of its own busy, so the window can
  // fill only when there are as many inputs as tags. Smaller builds leave the
  // point out rather than carry one that can never be hit.
  if (N_PORTS >= int'(TAG_SPACE)) begin : g_window_full
    c_cmd_window_full :
    cover property (outstanding == TAG_SPACE);
  end

  c_partial_command :
  cover property (partial_command);

  c_all_granted :
  cover property (grant_valid_o == '1);

  c_late_matching :
  cover property (events.late_matching);

  c_late_ack :
  cover property (events.late_ack);

  c_ack_timeout :
  cover property (events.ack_timeout);

  c_bad_ack :
  cover property (events.bad_ack);

  c_skipped_acks :
  cover property (events.skipped_acks != '0);

  c_resend :
  cover property (cfg.resend);

  c_resend_at_boundary :
  cover property (slot_start_o && resend_live && !resend_wait_q);

  c_resend_in_start :
  cover property (cfg.resend && !started_q);

  c_mode_switch :
  cover property (enable_q && cfg.cfg.enable && (cfg.cfg.mode != mode_q));

  c_frame_len_change :
  cover property (enable_q && cfg.cfg.enable && (cfg.cfg.frame_len != frame_len_q));

  c_guard_len_change :
  cover property (enable_q && cfg.cfg.enable && (cfg.cfg.guard_len != guard_len_q));

  c_async_entry :
  cover property (link.load_locks);

endmodule
