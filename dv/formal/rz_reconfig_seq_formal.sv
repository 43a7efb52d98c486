// =============================================================================
// rz_reconfig_seq_formal.sv : reconfiguration sequencer proof harness
// =============================================================================

`ifdef CHECK_GUARD
`define TRACK_PORTS
`endif
`ifdef CHECK_PROGRESS
`define TRACK_PORTS
`endif

module rz_reconfig_seq_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input rz_cfg_t cfg_i,
    input logic    resend_i,

    // Serve results, unconstrained
    input logic                           done_i,
    input logic [N_PORTS-1:0]             granted_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] granted_output_i,
    input logic [N_PORTS-1:0][ OCC_W-1:0] occupancy_i,

    // Matchings and connects
    input logic                           greedy_valid_i,
    input logic [N_PORTS-1:0]             greedy_pair_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] greedy_output_i,
    input logic                           iter_valid_i,
    input logic [N_PORTS-1:0]             iter_pair_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] iter_output_i,
    input logic                           connect_valid_i,
    input logic [N_PORTS-1:0]             connect_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] connect_output_i,

    // Fabric driver, unconstrained
    input logic             fab_cmd_ready_i,
    input logic             fab_ack_valid_i,
    input logic [TAG_W-1:0] fab_ack_tag_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) greedy_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) iter_bus ();
  rz_async_if #(.N_PORTS(N_PORTS)) link_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  logic [N_PORTS-1:0]             grant_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] grant_port;
  logic                           slot_start;
  logic [STAMP_W-1:0]             slot_count;
  logic                           frame_start;
  logic                           cmd_valid;
  logic [N_PORTS-1:0]             cmd_conn_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] cmd_conn_output;
  logic [N_PORTS-1:0]             cmd_in_mask;
  logic [N_PORTS-1:0]             cmd_out_mask;
  logic [  TAG_W-1:0]             cmd_tag;

  assign cfg_bus.cfg              = cfg_i;
  assign cfg_bus.resend           = resend_i;

  assign serve_bus.done           = done_i;
  assign serve_bus.granted        = granted_i;
  assign serve_bus.granted_output = granted_output_i;
  assign serve_bus.occupancy      = occupancy_i;

  assign greedy_bus.valid         = greedy_valid_i;
  assign greedy_bus.match_valid   = greedy_pair_i;
  assign greedy_bus.match_output  = greedy_output_i;
  assign iter_bus.valid           = iter_valid_i;
  assign iter_bus.match_valid     = iter_pair_i;
  assign iter_bus.match_output    = iter_output_i;

  assign link_bus.connect_valid   = connect_valid_i;
  assign link_bus.connect         = connect_i;
  assign link_bus.connect_output  = connect_output_i;

  rz_reconfig_seq #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg                  (cfg_bus.seq),
      .serve                (serve_bus.seq),
      .snap                 (snap_bus.seq),
      .greedy_result        (greedy_bus.seq),
      .iter_result          (iter_bus.seq),
      .link                 (link_bus.seq),
      .events               (event_bus.seq),
      .grant_valid_o        (grant_valid),
      .grant_port_o         (grant_port),
      .slot_start_o         (slot_start),
      .slot_count_o         (slot_count),
      .frame_start_o        (frame_start),
      .fab_cmd_valid_o      (cmd_valid),
      .fab_cmd_ready_i      (fab_cmd_ready_i),
      .fab_cmd_conn_valid_o (cmd_conn_valid),
      .fab_cmd_conn_output_o(cmd_conn_output),
      .fab_cmd_in_mask_o    (cmd_in_mask),
      .fab_cmd_out_mask_o   (cmd_out_mask),
      .fab_cmd_tag_o        (cmd_tag),
      .fab_ack_valid_i      (fab_ack_valid_i),
      .fab_ack_tag_i        (fab_ack_tag_i)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start of every trace
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  typedef logic [N_PORTS-1:0][PORT_W-1:0] port_list_t;

  function automatic logic shares_output(input logic [N_PORTS-1:0] pair,
                                         input port_list_t output_of);
    logic [N_PORTS-1:0] used;
    logic               shared;
    used   = '0;
    shared = 1'b0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (pair[i]) begin
        shared |= used[output_of[i]];
        used[output_of[i]] = 1'b1;
      end
    end
    return shared;
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbour guarantees
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification.
  localparam logic [CFG_W-1:0] CONNECT_CYCLE = CFG_W'(8);

  // Cover traces use short slots, frames and timeouts so that they fit the
  // depth and time limit
`ifdef CHECK_REACH
  localparam logic [CFG_W-1:0] SLOT_MAX = CFG_W'(MIN_SLOT_LEN + 1);
  localparam logic [CFG_W-1:0] K_MAX = CFG_W'(4);
  localparam logic [CFG_W-1:0] ACK_MAX = CFG_W'(3);
`else
  localparam logic [CFG_W-1:0] SLOT_MAX = '1;
  localparam logic [CFG_W-1:0] K_MAX = '1;
  localparam logic [CFG_W-1:0] ACK_MAX = '1;
`endif

  rz_cfg_t cfg_q;
  logic    frame_start_q;

  always_ff @(posedge clk_i) begin
    cfg_q         <= cfg_i;
    frame_start_q <= frame_start;
  end

  always_comb begin
    if (rst_ni) begin
      // A legal configuration (section 11.3). The matcher latency rule is
      // left out because results arrive here at any time.
      assume ((cfg_i.slot_len >= CFG_W'(MIN_SLOT_LEN)) && (cfg_i.slot_len <= SLOT_MAX));
      assume ((cfg_i.frame_len >= CFG_W'(2)) && (cfg_i.frame_len <= K_MAX));
      assume ((cfg_i.guard_len >= CFG_W'(1)) && (cfg_i.guard_len < cfg_i.frame_len));
      assume ((cfg_i.lookahead >= CFG_W'(1)) && (cfg_i.lookahead < cfg_i.frame_len));
      assume ((cfg_i.ack_timeout >= CFG_W'(1)) && (cfg_i.ack_timeout <= ACK_MAX));
      assume (cfg_i.mode <= MODE_ASYNC);

      // The active set changes in the cycle after a frame boundary, or at any
      // time while the scheduler is disabled (section 11.2)
      if (!first_q && !frame_start_q && cfg_q.enable) begin
        assume (cfg_i == cfg_q);
      end

      // Matchings and connect sets are partial permutations (sections 7.3,
      // 8 and 9.3), and connects leave in cycle B + 8 (section 9.3)
      if (greedy_valid_i) begin
        assume (!shares_output(greedy_pair_i, greedy_output_i));
      end
      if (iter_valid_i) begin
        assume (!shares_output(iter_pair_i, iter_output_i));
      end
      if (connect_valid_i) begin
        assume (!shares_output(connect_i, connect_output_i));
        assume (u_dut.u_slot_timer.position_q == CONNECT_CYCLE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port bookkeeping
  // ---------------------------------------------------------------------------
  // Side 0 holds the inputs and side 1 the outputs. Every port of an accepted
  // command counts the boundaries after its acceptance, and its guard ends at
  // the first boundary whose count reaches max(1, L - 1) for the L active in
  // that cycle (section 10.1). Serves are recorded for the current slot and
  // the slot before it.
  localparam int SIDES = 2;
  localparam int COUNT_W = TAG_W + 1;
  localparam int WIDE_W = CFG_W + 1;

  `define IN_TRACK u_dut.u_fabric_ctrl.u_in_busy
  `define OUT_TRACK u_dut.u_fabric_ctrl.u_out_busy

  typedef logic [SIDES-1:0][N_PORTS-1:0] port_bits_t;

  logic                                           accept;
  logic                                           cmd_hold_q;
  logic                                           presented;
  logic       [CFG_W-1:0]                         guard;
  port_bits_t                                     mask;
  port_bits_t                                     busy;
  port_bits_t                                     serve;
  port_bits_t                                     this_slot;
  port_bits_t                                     last_slot;
  port_bits_t                                     slot_q;
  port_bits_t                                     last_slot_q;
  logic       [SIDES-1:0][N_PORTS-1:0][CFG_W-1:0] passed_q;
  port_bits_t                                     in_guard_q;
  port_bits_t                                     guard_met;

  // Tracker state of the unit, by side
  port_bits_t                                     track_busy;
  port_bits_t                                     track_pending;
  port_bits_t                                     track_tag_valid;
  port_bits_t                                     track_acked;
  logic       [SIDES-1:0][N_PORTS-1:0][TAG_W-1:0] track_tag;
  logic       [SIDES-1:0][N_PORTS-1:0][CFG_W-1:0] track_guard;

  assign track_busy = {`OUT_TRACK.busy_q, `IN_TRACK.busy_q};
  assign track_pending = {`OUT_TRACK.pending_q, `IN_TRACK.pending_q};
  assign track_tag_valid = {`OUT_TRACK.tag_valid_q, `IN_TRACK.tag_valid_q};
  assign track_acked = {`OUT_TRACK.acked_q, `IN_TRACK.acked_q};
  assign track_tag = {`OUT_TRACK.tag_q, `IN_TRACK.tag_q};
  assign track_guard = {`OUT_TRACK.guard_q, `IN_TRACK.guard_q};

  assign accept = cmd_valid && fab_cmd_ready_i;
  assign presented = cmd_valid && !cmd_hold_q;
  assign guard = (cfg_i.guard_len > CFG_W'(2)) ? cfg_i.guard_len - 1'b1 : CFG_W'(1);
  assign mask = {{N_PORTS{cmd_valid}} & cmd_out_mask, {N_PORTS{cmd_valid}} & cmd_in_mask};
  assign busy = {link_bus.out_busy, link_bus.in_busy};

  always_comb begin
    serve = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (serve_bus.req[i]) begin
        serve[0][i]                       = 1'b1;
        serve[1][serve_bus.req_output[i]] = 1'b1;
      end
    end
    this_slot = (slot_start ? '0 : slot_q) | serve;
    last_slot = slot_start ? slot_q : last_slot_q;
    for (int side = 0; side < SIDES; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        guard_met[side][p] = slot_start && (WIDE_W'(passed_q[side][p]) + 1'b1 >= WIDE_W'(guard));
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
      cmd_hold_q  <= cmd_valid && !fab_cmd_ready_i;
      slot_q      <= this_slot;
      last_slot_q <= last_slot;
      for (int side = 0; side < SIDES; side++) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (accept && mask[side][p]) begin
            passed_q[side][p]   <= '0;
            in_guard_q[side][p] <= 1'b1;
          end else begin
            if (slot_start && (passed_q[side][p] != '1)) begin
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

  // ---------------------------------------------------------------------------
  // Command window and acknowledgments
  // ---------------------------------------------------------------------------
  // Tags are counted one bit wider than the channel (sections 10.2 and
  // 10.3). Before the first acceptance every acknowledgment and every resend
  // is ignored (sections 10.4 and 12). A resend retires the window at the
  // first boundary after its write, which is the boundary of its pulse when
  // the write completes in the last cycle of a slot (section 10.4).
  logic               started_q;
  logic               resend_wait_q;
  logic               resend_live;
  logic               resend_boundary;
  logic [COUNT_W-1:0] next_q;
  logic [COUNT_W-1:0] oldest_q;
  logic [COUNT_W-1:0] window;
  logic [  TAG_W-1:0] ack_distance;
  logic               ack_valid;

  assign resend_live     = resend_i && started_q;
  assign resend_boundary = slot_start && (resend_wait_q || resend_live);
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
      resend_wait_q <= (resend_wait_q || resend_live) && !slot_start;
      if (resend_boundary) begin
        oldest_q <= next_q;
      end else if (ack_valid) begin
        oldest_q <= oldest_q + COUNT_W'(ack_distance) + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port changes
  // ---------------------------------------------------------------------------
  // A port changes when its map entry or its partner changes, and every port
  // changes at the start command and at a resend (sections 10.1 and 10.4).
  // moved shows the change of the previous cycle.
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
      if (link_bus.conn_valid[i]) begin
        partner_valid[link_bus.conn_output[i]] = 1'b1;
        partner[link_bus.conn_output[i]]       = PORT_W'(i);
      end
    end
    for (int p = 0; p < N_PORTS; p++) begin
      moved[0][p] = mark_all_q || (link_bus.conn_valid[p] != conn_valid_q[p]) ||
                    (link_bus.conn_valid[p] && (link_bus.conn_output[p] != conn_output_q[p]));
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
      conn_valid_q    <= link_bus.conn_valid;
      conn_output_q   <= link_bus.conn_output;
      partner_valid_q <= partner_valid;
      partner_q       <= partner;
      mark_all_q      <= u_dut.u_fabric_ctrl.mark_all;
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledged and unchanged ports
  // ---------------------------------------------------------------------------
  // A port's command carries its changes up to the presentation and stays
  // outstanding until an acknowledgment retires it. Once its own command is
  // acknowledged, the port leaves at the first later boundary whose count
  // reaches max(1, L - 1), in time or late (section 10.1).
  logic       [SIDES-1:0][N_PORTS-1:0][TAG_W-1:0] tag_q;
  port_bits_t                                     own_q;
  port_bits_t                                     waiting_clean_q;
  port_bits_t                                     acked_q;
  port_bits_t                                     clean_q;
  port_bits_t                                     exit_due_q;
  port_bits_t                                     own_ack;
  port_bits_t                                     retired;

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        own_ack[side][p] = own_q[side][p] && ack_valid && (fab_ack_tag_i == tag_q[side][p]);
        retired[side][p] = resend_boundary || (ack_valid &&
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
      for (int side = 0; side < SIDES; side++) begin
        for (int p = 0; p < N_PORTS; p++) begin
          exit_due_q[side][p] <= guard_met[side][p] && acked_q[side][p] && clean_q[side][p] &&
                                 !moved[side][p];
          if (presented && mask[side][p]) begin
            waiting_clean_q[side][p] <= !moved[side][p];
          end else if (moved[side][p]) begin
            waiting_clean_q[side][p] <= 1'b0;
          end
          if (accept && mask[side][p]) begin
            tag_q[side][p]     <= cmd_tag;
            own_q[side][p]     <= 1'b1;
            acked_q[side][p]   <= 1'b0;
            clean_q[side][p]   <= (presented || waiting_clean_q[side][p]) && !moved[side][p];
          end else begin
            if (own_q[side][p] && retired[side][p]) begin
              own_q[side][p] <= 1'b0;
            end
            if (own_ack[side][p]) begin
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

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // Slot position stays below the slot length of the cycle before, which a
  // shorter SLOT_LEN applied while disabled may leave above the new length
  // for one cycle (section 11.2). The staged change set is a partial
  // permutation like its sources.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_position_range :
      assert ((u_dut.u_slot_timer.position_q == '0) ||
              (u_dut.u_slot_timer.position_q < cfg_q.slot_len));
      if (!u_dut.u_slot_timer.boot_q) begin
        a_slot_start_position : assert (slot_start == (u_dut.u_slot_timer.position_q == '0));
      end else begin
        a_boot_position : assert ((u_dut.u_slot_timer.position_q == '0) && !slot_start);
      end
      a_set_partial_permutation :
      assert (!shares_output(u_dut.u_conn_map.set_pair_q, u_dut.u_conn_map.set_output_q));
      a_map_partial_permutation :
      assert (!shares_output(link_bus.conn_valid, link_bus.conn_output));
    end
  end

`ifdef TRACK_PORTS
  // Serves come only in cycle B + 1, for connected, unbusy inputs, and
  // commands are presented at boundaries
  always_comb begin
    if (rst_ni && !first_q) begin
      a_serve_cycle :
      assert ((u_dut.serve_ready_q == '0) || (u_dut.u_slot_timer.position_q == CFG_W'(1)));
      a_serve_legal :
      assert ((u_dut.serve_ready_q & ~(link_bus.conn_valid & ~link_bus.in_busy)) == '0);
      a_hold : assert (cmd_hold_q == (u_dut.u_fabric_ctrl.cmd_valid_q && !presented));
      a_presented : assert (!presented || slot_start);
    end
  end

  // Both ends of a connection share their tracking
  for (genvar i = 0; i < N_PORTS; i++) begin : g_pair
    logic [PORT_W-1:0] j;

    assign j = link_bus.conn_output[i];

    always_comb begin
      if (rst_ni && !first_q && link_bus.conn_valid[i]) begin
        a_pair_busy : assert (track_busy[0][i] == track_busy[1][j]);
        a_pair_pending : assert (track_pending[0][i] == track_pending[1][j]);
        if (!track_pending[0][i]) begin
          a_pair_command : assert (mask[0][i] == mask[1][j]);
          if (!mask[0][i]) begin
            a_pair_tag_valid : assert (track_tag_valid[0][i] == track_tag_valid[1][j]);
            a_pair_acked : assert (track_acked[0][i] == track_acked[1][j]);
            a_pair_tag : assert (track_tag[0][i] == track_tag[1][j]);
            a_pair_guard : assert (track_guard[0][i] == track_guard[1][j]);
          end
        end
      end
    end
  end

  // Pending and presented ports are busy and unserved, and guard counts
  // follow the unit's trackers
  for (genvar side = 0; side < SIDES; side++) begin : g_side_helper
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_comb begin
        if (rst_ni && !first_q) begin
          a_pending_busy : assert (!track_pending[side][p] || track_busy[side][p]);
          a_command_busy : assert (!mask[side][p] || track_busy[side][p]);
          a_guard_busy : assert (!in_guard_q[side][p] || track_busy[side][p]);
          a_passed_counts : assert (track_guard[side][p] == passed_q[side][p]);
          if (track_pending[side][p] || mask[side][p]) begin
            a_pending_quiet : assert (!slot_q[side][p]);
          end
          if (mask[side][p] && !slot_start) begin
            a_command_quiet : assert (!last_slot_q[side][p]);
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_PROGRESS
  // The command window and the port tags match the unit's
  always_comb begin
    if (rst_ni && !first_q) begin
      a_next_tag : assert (u_dut.u_fabric_ctrl.next_tag_q == next_q);
      a_oldest_tag : assert (u_dut.u_fabric_ctrl.oldest_tag_q == oldest_q);
      a_started : assert (u_dut.u_fabric_ctrl.start_phase_q == !started_q);
      a_resend_wait : assert (u_dut.u_fabric_ctrl.resend_q == resend_wait_q);
      a_window : assert (window <= COUNT_W'(1 << TAG_W));
      a_window_open : assert (!u_dut.u_fabric_ctrl.cmd_valid_q || (window < COUNT_W'(1 << TAG_W)));
    end
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_tag_helper
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_comb begin
        if (rst_ni && !first_q) begin
          if (own_q[side][p]) begin
            a_own_in_window :
            assert (COUNT_W'(TAG_W'(tag_q[side][p] - oldest_q[TAG_W-1:0])) < window);
          end
          a_tag : assert (track_tag[side][p] == tag_q[side][p]);
          if (own_q[side][p]) begin
            a_own_tracked :
            assert (track_busy[side][p] && track_tag_valid[side][p] && !track_acked[side][p] &&
                    !acked_q[side][p]);
          end
          if (acked_q[side][p] && clean_q[side][p] && !moved[side][p]) begin
            a_acked_tracked :
            assert (track_acked[side][p] && (track_tag_valid[side][p] == track_busy[side][p]));
          end
          if (mask[side][p] && waiting_clean_q[side][p] && !moved[side][p]) begin
            a_waiting_settled : assert (!track_pending[side][p]);
          end
          if (clean_q[side][p] && !moved[side][p]) begin
            a_clean_settled : assert (!track_pending[side][p] && !mask[side][p]);
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_PERMUTATION
  always_comb begin
    if (rst_ni && !first_q) begin
      a_command_partial_permutation :
      assert (!shares_output(
          u_dut.u_fabric_ctrl.cmd_conn_valid_q, u_dut.u_fabric_ctrl.cmd_conn_output_q
      ));
      if (cmd_valid) begin
        a_command_map_permutation : assert (!shares_output(cmd_conn_valid, cmd_conn_output));
      end
    end
  end
`endif

`ifdef CHECK_GUARD
  // Busy and unserved from presentation to the end of the guard, and no
  // serve in the slot before acceptance or in its own slot
  for (genvar side = 0; side < SIDES; side++) begin : g_guard
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_comb begin
        if (rst_ni && !first_q) begin
          if (mask[side][p]) begin
            a_busy_presented : assert (busy[side][p] && !serve[side][p]);
          end
          if (in_guard_q[side][p]) begin
            a_busy_in_guard : assert (busy[side][p] && !serve[side][p]);
          end
          if (accept && mask[side][p]) begin
            a_quiet_before : assert (!last_slot[side][p] && !this_slot[side][p]);
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_PROGRESS
  // An acknowledged, unchanged port leaves the busy state at every boundary
  // whose count reaches max(1, L - 1) for the L active there (sections 10.1
  // and 14.4)
  for (genvar side = 0; side < SIDES; side++) begin : g_exit
    for (genvar p = 0; p < N_PORTS; p++) begin : g_port
      always_comb begin
        if (rst_ni && !first_q && exit_due_q[side][p]) begin
          a_busy_exit : assert (!busy[side][p] || moved[side][p]);
        end
      end
    end
  end
`endif

`ifdef CHECK_REACH
  // Configuration steps at a frame boundary of a running scheduler, and the
  // guard each port had at its acceptance
  logic                                           config_step;
  logic       [CFG_W-1:0]                         guard_before;
  logic       [SIDES-1:0][N_PORTS-1:0][CFG_W-1:0] accept_guard_q;
  port_bits_t                                     shortened;
  port_bits_t                                     lengthened;

  assign config_step  = frame_start_q && cfg_q.enable;
  assign guard_before = (cfg_q.guard_len > CFG_W'(2)) ? cfg_q.guard_len - 1'b1 : CFG_W'(1);

  always_ff @(posedge clk_i) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        if (accept && mask[side][p]) begin
          accept_guard_q[side][p] <= guard;
        end
      end
    end
  end

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int p = 0; p < N_PORTS; p++) begin
        shortened[side][p]  = exit_due_q[side][p] && !busy[side][p] &&
                              (passed_q[side][p] < accept_guard_q[side][p]);
        lengthened[side][p] = in_guard_q[side][p] && acked_q[side][p] && busy[side][p] &&
                              !slot_start && (passed_q[side][p] >= accept_guard_q[side][p]);
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      c_full_map : cover (link_bus.conn_valid == '1);
      c_command_accepted : cover (accept && (cmd_conn_valid != '0));
      c_guard_exit : cover ((exit_due_q != '0) && ((exit_due_q & busy) == '0));
      c_guard_lowered : cover (config_step && (guard < guard_before) && (in_guard_q != '0));
      c_guard_raised : cover (config_step && (guard > guard_before) && (in_guard_q != '0));
      c_guard_shortened : cover (shortened != '0);
      c_guard_lengthened : cover (lengthened != '0);
      c_frame_len_changed : cover (config_step && (cfg_i.frame_len != cfg_q.frame_len));
      c_slot_len_changed : cover (config_step && (cfg_i.slot_len != cfg_q.slot_len));
    end
  end
`endif

endmodule

`undef IN_TRACK
`undef OUT_TRACK
`undef TRACK_PORTS
