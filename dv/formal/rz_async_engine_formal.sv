// =============================================================================
// rz_async_engine_formal.sv : asynchronous engine proof harness
// =============================================================================

module rz_async_engine_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and time base
    input rz_cfg_t cfg_i,
    input logic    slot_start_i,

    // VOQ state
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input logic                               done_i,
    input logic    [N_PORTS-1:0]              granted_i,
    input logic    [N_PORTS-1:0][  OCC_W-1:0] occupancy_i,

    // Sequencer
    input logic [N_PORTS-1:0]             conn_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [N_PORTS-1:0]             in_busy_i,
    input logic [N_PORTS-1:0]             out_busy_i,
    input logic                           active_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_async_if #(.N_PORTS(N_PORTS)) link_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  logic active_q;

  assign cfg_bus.cfg              = cfg_i;
  assign cfg_bus.resend           = 1'b0;
  assign cfg_bus.slot_start       = slot_start_i;
  assign cfg_bus.slot_count       = '0;
  assign cfg_bus.frame_start      = 1'b0;

  assign key_bus.key              = key_i;
  assign key_bus.changed          = '0;
  assign key_bus.hold             = 1'b0;
  assign key_bus.backlog_full     = '0;
  assign key_bus.drained          = 1'b0;

  assign serve_bus.req            = conn_valid_i & ~in_busy_i;
  assign serve_bus.req_output     = conn_output_i;
  assign serve_bus.done           = done_i;
  assign serve_bus.granted        = granted_i;
  assign serve_bus.granted_output = conn_output_i;
  assign serve_bus.occupancy      = occupancy_i;

  assign link_bus.conn_valid      = conn_valid_i;
  assign link_bus.conn_output     = conn_output_i;
  assign link_bus.in_busy         = in_busy_i;
  assign link_bus.out_busy        = out_busy_i;
  assign link_bus.active          = active_i;
  assign link_bus.load_locks      = active_i && !active_q;

  rz_async_engine #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .keys  (key_bus.reader),
      .serve (serve_bus.monitor),
      .link  (link_bus.engine),
      .events(event_bus.engine)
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
  // Slot position
  // ---------------------------------------------------------------------------
  localparam int CYCLE_W = $clog2(MIN_SLOT_LEN) + 1;
  localparam logic [CYCLE_W-1:0] CYCLE_IDLE = CYCLE_W'(MIN_SLOT_LEN);

  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle;

  assign cycle = slot_start_i ? '0 : cycle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q  <= CYCLE_IDLE;
      active_q <= 1'b0;
    end else begin
      cycle_q  <= (cycle == CYCLE_IDLE) ? CYCLE_IDLE : cycle + 1'b1;
      active_q <= active_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour guarantees
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification.
  logic    [N_PORTS-1:0]             conn_valid_q;
  logic    [N_PORTS-1:0][PORT_W-1:0] conn_output_q;
  logic    [N_PORTS-1:0]             in_busy_q;
  logic    [N_PORTS-1:0]             out_busy_q;
  rz_cfg_t                           cfg_q;
  logic                              map_shared;

  always_ff @(posedge clk_i) begin
    conn_valid_q  <= conn_valid_i;
    conn_output_q <= conn_output_i;
    in_busy_q     <= in_busy_i;
    out_busy_q    <= out_busy_i;
    cfg_q         <= cfg_i;
  end

  always_comb begin
    map_shared = 1'b0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int k = i + 1; k < N_PORTS; k++) begin
        map_shared |= conn_valid_i[i] && conn_valid_i[k] && (conn_output_i[i] == conn_output_i[k]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Slots last at least MIN_SLOT_LEN cycles (sections 3.1 and 11.3)
      if (slot_start_i) begin
        assume (cycle_q >= CYCLE_W'(MIN_SLOT_LEN - 1));
      end

      // Serve results come in cycle S + 1 = B + 2, and a grant needs one
      // (sections 3.2 and 6). Only connected, unbusy inputs are served (6).
      if (done_i) begin
        assume (cycle == CYCLE_W'(2));
      end
      assume ((granted_i & ~({N_PORTS{done_i}} & conn_valid_i & ~in_busy_i)) == '0);

      // The map is a partial permutation that changes only at boundaries, as
      // do the busy ports (section 10.1)
      assume (!map_shared);
      if (!first_q && !slot_start_i) begin
        assume (conn_valid_i == conn_valid_q);
        assume (conn_output_i == conn_output_q);
        assume (in_busy_i == in_busy_q);
        assume (out_busy_i == out_busy_q);
      end

      // Async mode starts and stops in the cycle after a boundary (sections
      // 3.1, 9.1 and 11.2)
      if (active_i != active_q) begin
        assume (cycle == CYCLE_W'(1));
      end

      // SERVICE_CAP is legal (section 11.3). A new shadow set becomes active
      // in the cycle after a boundary, or at any time while the scheduler is
      // disabled (section 11.2). Changes are left free whenever asynchronous
      // mode is off.
      assume (cfg_i.service_cap >= CFG_W'(1));
      if (!first_q && active_i && (cycle != CYCLE_W'(1))) begin
        assume (cfg_i.service_cap == cfg_q.service_cap);
        assume (cfg_i.threshold == cfg_q.threshold);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lock bookkeeping
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] locked;
  logic [N_PORTS-1:0] reserved;

  assign locked   = u_dut.input_locked_q;
  assign reserved = u_dut.input_reserved_q;

  // Output j is held by input i through a lock or a reservation
  function automatic logic holds(input int i, input logic [PORT_W-1:0] j);
    return (locked[i] && (u_dut.lock_output_q[i] == j)) ||
           (reserved[i] && (u_dut.reserve_output_q[i] == j));
  endfunction

  // ---------------------------------------------------------------------------
  // Lock service
  // ---------------------------------------------------------------------------
  // Grants of the current lock are counted here from the serve results. A lock
  // starts when the input locks or switches to a new output. A check is a
  // serve result for a locked, unbusy input. An empty check leaves its VOQ
  // empty, and a cap check leaves it nonempty with the grants at or above
  // SERVICE_CAP.
  logic [N_PORTS-1:0]             locked_q;
  logic [N_PORTS-1:0][PORT_W-1:0] lock_output_q;
  logic [N_PORTS-1:0]             lock_started;
  logic [N_PORTS-1:0][   CFG_W:0] grants_q;
  logic [N_PORTS-1:0][   CFG_W:0] grants;
  logic [N_PORTS-1:0][   CFG_W:0] checked_grants;
  logic [N_PORTS-1:0]             checked;
  logic [N_PORTS-1:0]             empty_check;
  logic [N_PORTS-1:0]             empty_check_q;
  logic [N_PORTS-1:0]             cap_check_q;
  logic [N_PORTS-1:0]             lowered_check_q;
  logic [N_PORTS-1:0][ CFG_W-1:0] lock_cap_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      lock_started[i] = locked[i] && (!locked_q[i] || (u_dut.lock_output_q[i] != lock_output_q[i]));
      grants[i] = lock_started[i] ? '0 : grants_q[i];
      checked_grants[i] = grants[i] + (CFG_W + 1)'(granted_i[i]);
      checked[i] = done_i && active_i && active_q && locked[i] && !in_busy_i[i];
      empty_check[i] = checked[i] && (occupancy_i[i] == '0);
    end
  end

  // A lock is held to the SERVICE_CAP of its latest check, or of its start
  // before the first one. An idle input follows the active value.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q        <= '0;
      lock_output_q   <= '0;
      grants_q        <= '0;
      empty_check_q   <= '0;
      cap_check_q     <= '0;
      lowered_check_q <= '0;
      lock_cap_q      <= {N_PORTS{CFG_RESET.service_cap}};
    end else begin
      locked_q      <= locked;
      lock_output_q <= u_dut.lock_output_q;
      empty_check_q <= empty_check;
      for (int i = 0; i < N_PORTS; i++) begin
        if (locked[i] && granted_i[i] && (grants[i] != '1)) begin
          grants_q[i] <= grants[i] + 1'b1;
        end else begin
          grants_q[i] <= grants[i];
        end
        cap_check_q[i] <= checked[i] && (occupancy_i[i] != '0) &&
                          (checked_grants[i] >= {1'b0, cfg_i.service_cap});
        lowered_check_q[i] <= checked[i] && (occupancy_i[i] != '0) &&
                              (grants[i] >= {1'b0, cfg_i.service_cap});
        if (!locked[i] || lock_started[i] || checked[i]) begin
          lock_cap_q[i] <= cfg_i.service_cap;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // Every round stage sits at its own cycle of the slot.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_cycle_range : assert ((cycle_q != '0) && (cycle_q <= CYCLE_IDLE));
      a_stage_boundary : assert (u_dut.boundary_delay_q[0] == (cycle == CYCLE_W'(1)));
      a_stage_check : assert (u_dut.boundary_delay_q[1] == (cycle == CYCLE_W'(2)));
      a_stage_request : assert (!u_dut.request_a_q || (cycle == CYCLE_W'(3)));
      a_stage_select : assert (!u_dut.request_b_q || (cycle == CYCLE_W'(4)));
      a_stage_grant : assert (!u_dut.grant_a_q || (cycle == CYCLE_W'(5)));
      a_stage_pick : assert (!u_dut.grant_b_q || (cycle == CYCLE_W'(6)));
      a_stage_lock : assert (!u_dut.lock_stage_q || (cycle == CYCLE_W'(7)));
      a_stage_connect : assert (!u_dut.connect_valid_q || (cycle == CYCLE_W'(8)));
    end
  end

  // Outputs follow the inputs' check results one cycle late, in request_a.
  logic settled;

  assign settled = rst_ni && !first_q && !u_dut.request_a_q;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_input_helper
    always_comb begin
      if (rst_ni && !first_q) begin
        a_reserved_locked : assert (!reserved[i] || locked[i]);
      end
      if (settled && locked[i]) begin
        a_lock_owned :
        assert (u_dut.output_locked_q[u_dut.lock_output_q[i]] &&
                               (u_dut.owner_q[u_dut.lock_output_q[i]] == PORT_W'(i)));
      end
      if (settled && reserved[i]) begin
        a_reserve_owned :
        assert (u_dut.output_reserved_q[u_dut.reserve_output_q[i]] &&
                                  (u_dut.owner_q[u_dut.reserve_output_q[i]] == PORT_W'(i)));
      end
    end
  end

  for (genvar j = 0; j < N_PORTS; j++) begin : g_output_helper
    always_comb begin
      if (rst_ni && !first_q) begin
        a_single_hold : assert (!(u_dut.output_locked_q[j] && u_dut.output_reserved_q[j]));
      end
      if (settled && u_dut.output_locked_q[j]) begin
        a_owner_locked :
        assert (locked[u_dut.owner_q[j]] && (u_dut.lock_output_q[u_dut.owner_q[j]] == PORT_W'(j)));
      end
      if (settled && u_dut.output_reserved_q[j]) begin
        a_owner_reserved :
        assert (reserved[u_dut.owner_q[j]] &&
                                   (u_dut.reserve_output_q[u_dut.owner_q[j]] == PORT_W'(j)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_PERMUTATION
  logic               connect_shared;
  logic [N_PORTS-1:0] connect_used;

  always_comb begin
    connect_shared = 1'b0;
    connect_used   = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (link_bus.connect[i]) begin
        connect_shared |= connect_used[link_bus.connect_output[i]];
        connect_used[link_bus.connect_output[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && link_bus.connect_valid) begin
      a_connect_partial_permutation : assert (!connect_shared);
    end
  end
`endif

`ifdef CHECK_LOCK
  // A connect names an output held by no other input, and the connecting
  // input holds it by a lock.
  for (genvar k = 0; k < N_PORTS; k++) begin : g_connect
    logic held_by_other;

    always_comb begin
      held_by_other = 1'b0;
      for (int i = 0; i < N_PORTS; i++) begin
        if (i != k) begin
          held_by_other |= holds(i, link_bus.connect_output[k]);
        end
      end
    end

    always_comb begin
      if (rst_ni && link_bus.connect_valid && link_bus.connect[k]) begin
        a_connect_not_held_by_other : assert (!held_by_other);
        a_connect_is_lock :
        assert (locked[k] && (u_dut.lock_output_q[k] == link_bus.connect_output[k]));
      end
    end
  end
`endif

`ifdef CHECK_PROGRESS
  for (genvar i = 0; i < N_PORTS; i++) begin : g_progress
    always_comb begin
      if (rst_ni && !first_q) begin
        a_lock_cap_legal : assert (lock_cap_q[i] != '0);
      end
      if (rst_ni && !first_q && locked[i]) begin
        a_count_matches : assert ({1'b0, u_dut.grant_count_q[i]} == grants[i]);
        a_cap_bound : assert (grants[i] < {1'b0, lock_cap_q[i]});
      end
      if (rst_ni && !first_q && cap_check_q[i]) begin
        a_cap_release : assert (event_bus.release_lock[i] && event_bus.cap_expiry[i]);
        a_cap_ended : assert (!locked[i] || lock_started[i]);
      end
      if (rst_ni && !first_q && event_bus.cap_expiry[i]) begin
        a_cap_expiry_cause : assert (cap_check_q[i]);
      end
      if (rst_ni && !first_q && empty_check_q[i]) begin
        a_empty_release : assert (event_bus.release_lock[i]);
        a_empty_ended : assert (!locked[i] || lock_started[i]);
        a_empty_rejoins : assert (u_dut.search_idle_q[i] || u_dut.switch_q[i]);
      end
    end
  end
`endif

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni && !first_q) begin
      c_connect : cover (link_bus.connect_valid && (link_bus.connect != '0));
      c_switch : cover (link_bus.connect_valid && (u_dut.switch_q != '0));
      c_cap_expiry : cover (event_bus.cap_expiry != '0);
      c_lowered_cap_release : cover ((event_bus.cap_expiry & lowered_check_q) != '0);
      c_empty_check : cover (empty_check_q != '0);
    end
  end
`endif

endmodule
