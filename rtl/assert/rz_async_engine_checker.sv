// =============================================================================
// rz_async_engine_checker.sv : async engine ownership and connect assertions
// =============================================================================

module rz_async_engine_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
          rz_cfg_if.unit                                cfg,
          rz_serve_if.monitor                           serve,
          rz_async_if.engine                            link,
          rz_event_if.engine                            events,
    input logic               [N_PORTS-1:0]             input_locked_q,
    input logic               [N_PORTS-1:0]             input_reserved_q,
    input logic               [N_PORTS-1:0][PORT_W-1:0] lock_output_q,
    input logic               [N_PORTS-1:0][PORT_W-1:0] reserve_output_q,
    input logic               [N_PORTS-1:0][ CFG_W-1:0] grant_count_q,
    input logic               [N_PORTS-1:0]             output_locked_q,
    input logic               [N_PORTS-1:0]             output_reserved_q,
    input logic               [N_PORTS-1:0][PORT_W-1:0] owner_q,
    input logic                                         check_stage,
    input logic                                         request_a_q,
    input logic                                         lock_stage_q,
    input logic               [N_PORTS-1:0]             switch_q,
    input logic               [N_PORTS-1:0]             grant_valid
);

  localparam int COUNT_W = PORT_W + 1;
  localparam int CYCLE_W = 8;

  // ---------------------------------------------------------------------------
  // Owner counts
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][COUNT_W-1:0] lock_holders;
  logic [N_PORTS-1:0][COUNT_W-1:0] reserve_holders;
  logic [N_PORTS-1:0][COUNT_W-1:0] connect_holders;

  always_comb begin
    lock_holders    = '0;
    reserve_holders = '0;
    connect_holders = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (input_locked_q[i] && lock_output_q[i] == PORT_W'(j)) begin
          lock_holders[j] = lock_holders[j] + 1'b1;
        end
        if (input_reserved_q[i] && reserve_output_q[i] == PORT_W'(j)) begin
          reserve_holders[j] = reserve_holders[j] + 1'b1;
        end
        if (link.connect[i] && link.connect_output[i] == PORT_W'(j)) begin
          connect_holders[j] = connect_holders[j] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot position
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] slot_cycle_q;
  logic [CYCLE_W-1:0] slot_cycle;
  logic               connect_seen_q;
  logic               round_started_q;

  assign slot_cycle = cfg.slot_start ? '0 : slot_cycle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_cycle_q    <= '1;
      connect_seen_q  <= 1'b0;
      round_started_q <= 1'b0;
    end else begin
      if (slot_cycle != '1) slot_cycle_q <= slot_cycle + 1'b1;
      else slot_cycle_q <= slot_cycle;
      if (cfg.slot_start) begin
        connect_seen_q  <= 1'b0;
        round_started_q <= 1'b0;
      end else begin
        if (link.connect_valid) connect_seen_q <= 1'b1;
        if (check_stage) round_started_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine inputs
  // ---------------------------------------------------------------------------
  a_serve_done_at_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_stage |-> serve.done)
  else $error("round started without a serve result");

  a_check_in_slot_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_stage |-> slot_cycle == 8'd2)
  else $error("check stage outside cycle B+2");

  for (genvar i = 0; i < N_PORTS; i++) begin : g_input
    // A locked input that is not busy must be connected to its lock output,
    // because the check reads the lock VOQ from the serve of the connection.
    a_locked_input_connected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_stage && input_locked_q[i] && !link.in_busy[i]
      |-> link.conn_valid[i] && link.conn_output[i] == lock_output_q[i])
    else $error("locked input %0d not connected to its lock output", i);

    a_reserved_is_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      input_reserved_q[i] |-> input_locked_q[i])
    else $error("input %0d reserved without a lock", i);

    a_cap_expiry_is_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      events.cap_expiry[i] |-> events.release_lock[i])
    else $error("cap expiry of input %0d without a release", i);

    a_connect_input_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link.connect_valid && link.connect[i] |-> !link.in_busy[i])
    else $error("connect names busy input %0d", i);

    // A switch may name a reserved output that became busy after its
    // reservation, when the output's kept partner moved away.
    a_connect_output_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link.connect_valid && link.connect[i] && !switch_q[i]
      |-> !link.out_busy[link.connect_output[i]])
    else $error("new lock of input %0d names a busy output", i);
  end

  // ---------------------------------------------------------------------------
  // Output ownership
  // ---------------------------------------------------------------------------
  // Check results reach the outputs one cycle after the inputs, so the
  // ownership properties skip that cycle.
  for (genvar j = 0; j < N_PORTS; j++) begin : g_output
    a_locked_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni || request_a_q)
      lock_holders[j] == COUNT_W'(output_locked_q[j]))
    else $error("output %0d has %0d lock holders", j, lock_holders[j]);

    a_reserved_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni || request_a_q)
      reserve_holders[j] == COUNT_W'(output_reserved_q[j]))
    else $error("output %0d has %0d reservation holders", j, reserve_holders[j]);

    a_locked_owner_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni || request_a_q)
      output_locked_q[j] |-> input_locked_q[owner_q[j]]
                             && lock_output_q[owner_q[j]] == PORT_W'(j))
    else $error("locked output %0d owner mismatch", j);

    a_reserved_owner_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni || request_a_q)
      output_reserved_q[j] |-> input_reserved_q[owner_q[j]]
                               && reserve_output_q[owner_q[j]] == PORT_W'(j))
    else $error("reserved output %0d owner mismatch", j);

    a_locked_or_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(output_locked_q[j] && output_reserved_q[j]))
    else $error("output %0d both locked and reserved", j);

    a_round_grant_free_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_stage_q && grant_valid[j]
      |-> !output_locked_q[j] && !output_reserved_q[j] && !link.out_busy[j])
    else $error("output %0d granted while locked, reserved or busy", j);

    a_connect_partial_permutation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link.connect_valid |-> connect_holders[j] <= COUNT_W'(1))
    else $error("output %0d named by %0d connects", j, connect_holders[j]);
  end

  for (genvar k = 0; k < N_PORTS; k++) begin : g_serve
    a_locked_output_serves_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve.done && serve.granted[k] && output_locked_q[serve.granted_output[k]]
      |-> owner_q[serve.granted_output[k]] == PORT_W'(k))
    else $error("locked output served input %0d", k);
  end

  // ---------------------------------------------------------------------------
  // Connect timing
  // ---------------------------------------------------------------------------
  a_connect_by_b8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link.connect_valid |-> slot_cycle <= 8'd8 && slot_cycle != '1)
  else $error("connect_valid in cycle B+%0d", slot_cycle);

  a_connect_once_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link.connect_valid |-> !connect_seen_q)
  else $error("second connect_valid in one slot");

  a_connect_every_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_cycle == 8'd9 && round_started_q && link.active |-> connect_seen_q)
  else $error("active slot ended its round without connect_valid");

  // ---------------------------------------------------------------------------
  // Held outputs and lock service
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < N_PORTS; k++) begin : g_connect_hold
    logic held_by_other;

    always_comb begin
      held_by_other = 1'b0;
      for (int i = 0; i < N_PORTS; i++) begin
        if (i != k) begin
          held_by_other |= (input_locked_q[i] && (lock_output_q[i] == link.connect_output[k])) ||
                           (input_reserved_q[i] && (reserve_output_q[i] == link.connect_output[k]));
        end
      end
    end

    a_connect_not_held_by_other :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link.connect_valid && link.connect[k] |-> !held_by_other);

    a_connect_is_lock :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      link.connect_valid && link.connect[k]
      |-> input_locked_q[k] && (lock_output_q[k] == link.connect_output[k]));
  end

  // Grants of the current lock, counted from the serve results. A lock starts
  // when the input locks or switches to a new output.
  logic [N_PORTS-1:0]             was_locked_q;
  logic [N_PORTS-1:0][PORT_W-1:0] was_output_q;
  logic [N_PORTS-1:0][   CFG_W:0] lock_grants_q;
  logic [N_PORTS-1:0][   CFG_W:0] lock_grants;
  logic [N_PORTS-1:0]             lock_started;
  logic [N_PORTS-1:0]             lock_checked;
  logic [N_PORTS-1:0][   CFG_W:0] checked_grants;
  logic [N_PORTS-1:0]             empty_check_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      lock_started[i] = input_locked_q[i] &&
                        (!was_locked_q[i] || (lock_output_q[i] != was_output_q[i]));
      lock_grants[i] = lock_started[i] ? '0 : lock_grants_q[i];
      lock_checked[i] = check_stage && serve.done && input_locked_q[i] && !link.in_busy[i];
      checked_grants[i] = lock_grants[i] + (CFG_W + 1)'(serve.granted[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      was_locked_q  <= '0;
      was_output_q  <= '0;
      lock_grants_q <= '0;
      empty_check_q <= '0;
    end else begin
      was_locked_q <= input_locked_q;
      was_output_q <= lock_output_q;
      for (int i = 0; i < N_PORTS; i++) begin
        lock_grants_q[i] <= lock_grants[i] +
                            (CFG_W + 1)'(input_locked_q[i] && serve.done && serve.granted[i]);
        empty_check_q[i] <= serve.done && link.active && !link.load_locks && input_locked_q[i] &&
                            !link.in_busy[i] && (serve.occupancy[i] == '0);
      end
    end
  end

  // SERVICE_CAP may change at any frame boundary, so each lock is held to the
  // cap of its latest check, or of its start before the first one. An idle
  // input follows the active cap.
  logic [N_PORTS-1:0][CFG_W-1:0] lock_cap_q;
  logic [N_PORTS-1:0]            cap_due_q;
  logic [N_PORTS-1:0]            cap_lowered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_cap_q    <= {N_PORTS{CFG_RESET.service_cap}};
      cap_due_q     <= '0;
      cap_lowered_q <= '0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (!input_locked_q[i] || lock_started[i] || lock_checked[i]) begin
          lock_cap_q[i] <= cfg.cfg.service_cap;
        end
        cap_due_q[i] <= lock_checked[i] && (serve.occupancy[i] != '0) &&
                        (checked_grants[i] >= {1'b0, cfg.cfg.service_cap});
        cap_lowered_q[i] <= lock_checked[i] && (serve.occupancy[i] != '0) &&
                            (lock_grants[i] >= {1'b0, cfg.cfg.service_cap});
      end
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_lock_service
    a_lock_within_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      input_locked_q[i] |-> lock_grants[i] < {1'b0, lock_cap_q[i]})
    else $error("input %0d locked with %0d grants under a cap of %0d", i, lock_grants[i],
                lock_cap_q[i]);

    a_grant_count_within_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_count_q[i] != $past(grant_count_q[i]) && grant_count_q[i] != '0
      |-> grant_count_q[i] < lock_cap_q[i])
    else $error("input %0d grant count %0d not below its cap of %0d", i, grant_count_q[i],
                lock_cap_q[i]);

    a_cap_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_due_q[i] |-> events.release_lock[i] && events.cap_expiry[i]
                       && (!input_locked_q[i] || (lock_output_q[i] != was_output_q[i])))
    else $error("input %0d kept its lock at or above SERVICE_CAP", i);

    a_cap_expiry_due :
    assert property (@(posedge clk_i) disable iff (!rst_ni) events.cap_expiry[i] |-> cap_due_q[i])
    else $error("cap expiry of input %0d below SERVICE_CAP or with an empty VOQ", i);

    a_release_has_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      events.release_lock[i] |-> cap_due_q[i] || empty_check_q[i])
    else $error("release of input %0d with a nonempty VOQ below SERVICE_CAP", i);

    a_empty_lock_released :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      empty_check_q[i] |-> events.release_lock[i]
                           && (!input_locked_q[i] || (lock_output_q[i] != was_output_q[i])));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic kept_connection;

  assign kept_connection = link.active && ((link.conn_valid & ~input_locked_q) != '0);

  c_async_reservation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) input_reserved_q != '0);

  c_async_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.release_lock != '0);

  c_async_cap_expiry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.cap_expiry != '0);

  c_async_lowered_cap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (events.cap_expiry & cap_lowered_q) != '0);

  c_async_kept_connection :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kept_connection);

endmodule
