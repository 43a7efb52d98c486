// =============================================================================
// rz_voq_state_checker.sv : assertions bound into rz_voq_state
// =============================================================================

module rz_voq_state_checker
  import rz_pkg::*;
#(
    parameter int N_PORTS = 64
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic           [N_PORTS-1:0]                         s_rep_tvalid_i,
    input logic           [N_PORTS-1:0]                         s_rep_tready_o,
    input logic           [N_PORTS-1:0][TDATA_W-1:0]            s_rep_tdata_i,
    input logic           [N_PORTS-1:0]                         rep_resync_o,
    input logic           [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] occupancy,
          rz_cfg_if.unit                                        cfg,
          rz_serve_if.voq                                       serve,
          rz_snap_if.unit                                       snap,
          rz_key_if.voq                                         keys,
          rz_event_if.voq                                       events
);

  localparam int PORT_W = $clog2(N_PORTS);
  localparam int HOLD_MAX = 8;
  localparam int HOLD_W = $clog2(HOLD_MAX + 2);

  localparam logic [HOLD_W-1:0] HOLD_LIMIT = HOLD_W'(unsigned'(HOLD_MAX));

  // ---------------------------------------------------------------------------
  // Sampled history
  // ---------------------------------------------------------------------------
  rz_report_t [N_PORTS-1:0]                         report;
  logic       [N_PORTS-1:0]                         accept;
  logic       [N_PORTS-1:0][N_PORTS-1:0]            arrival_hit;
  logic       [N_PORTS-1:0][N_PORTS-1:0]            decrease_hit;
  logic       [N_PORTS-1:0][N_PORTS-1:0]            arrival_hit_q;
  logic       [N_PORTS-1:0][N_PORTS-1:0]            decrease_hit_q;
  logic       [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] occupancy_q;
  rz_key_t    [N_PORTS-1:0][N_PORTS-1:0]            key_q;
  logic                                             past_valid_q;
  logic       [ HOLD_W-1:0]                         hold_cycles_q;
  logic                                             greedy_snap;
  logic                                             serve_slot;

  assign greedy_snap = snap.snap && (snap.mode == MODE_GREEDY);
  assign serve_slot  = cfg.slot_start && cfg.cfg.enable;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_hit
    assign report[i] = rz_report_t'(s_rep_tdata_i[i]);
    assign accept[i] = s_rep_tvalid_i[i] && s_rep_tready_o[i];
    for (genvar j = 0; j < N_PORTS; j++) begin : g_voq
      assign arrival_hit[i][j]  = accept[i] && !rep_resync_o[i] && report[i].kind == REP_ARRIVAL &&
                                  report[i].port == PORT_FIELD_W'(unsigned'(j));
      assign decrease_hit[i][j] = (accept[i] && !rep_resync_o[i] && report[i].kind == REP_DISCARD &&
                                   report[i].port == PORT_FIELD_W'(unsigned'(j))) ||
                                  (serve.req[i] && serve.req_output[i] == PORT_W'(unsigned'(j)));
    end
  end

  always_ff @(posedge clk_i) begin
    past_valid_q   <= rst_ni;
    arrival_hit_q  <= arrival_hit;
    decrease_hit_q <= decrease_hit;
    occupancy_q    <= occupancy;
    key_q          <= keys.key;
    if (!rst_ni || !keys.hold) begin
      hold_cycles_q <= '0;
    end else if (hold_cycles_q <= HOLD_LIMIT) begin
      hold_cycles_q <= hold_cycles_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-input rules
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] rose_without_arrival;
  logic [N_PORTS-1:0] fell_without_decrease;
  logic [N_PORTS-1:0] empty_key_nonzero;
  logic [N_PORTS-1:0] nonempty_mismatch;
  logic [N_PORTS-1:0][N_PORTS-1:0] key_moved;

  always_comb begin
    rose_without_arrival  = '0;
    fell_without_decrease = '0;
    empty_key_nonzero     = '0;
    nonempty_mismatch     = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        key_moved[i][j] = keys.key[i][j] != key_q[i][j];
        if (occupancy[i][j] > occupancy_q[i][j] && !arrival_hit_q[i][j]) begin
          rose_without_arrival[i] = 1'b1;
        end
        if (occupancy[i][j] < occupancy_q[i][j] && !decrease_hit_q[i][j]) begin
          fell_without_decrease[i] = 1'b1;
        end
        if (!keys.key[i][j].nonempty && keys.key[i][j] != '0) begin
          empty_key_nonzero[i] = 1'b1;
        end
        if (keys.key[i][j].nonempty != (occupancy[i][j] != '0)) begin
          nonempty_mismatch[i] = 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_input
    // Reset and readiness
    a_no_accept_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !s_rep_tready_o[i]);

    a_ready_low_in_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) keys.hold |-> !s_rep_tready_o[i]);

    a_ready_low_on_backlog :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      keys.backlog_full[i] |-> !s_rep_tready_o[i]);

    a_ready_high_otherwise :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !keys.hold && !keys.backlog_full[i] |-> s_rep_tready_o[i]);

    // Line card holds a report until it is taken
    a_report_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_rep_tvalid_i[i] && !s_rep_tready_o[i] |=>
        s_rep_tvalid_i[i] && $stable(
        s_rep_tdata_i[i]
    ));

    // Resync
    a_resync_rises_in_reset_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rep_resync_o[i] |=> !rep_resync_o[i]);

    a_resync_falls_on_resync :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rep_resync_o[i] && !(accept[i] && report[i].kind == REP_RESYNC) |=> rep_resync_o[i]);

    // Serve results
    a_grant_needs_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !serve.req[i] |=> !serve.granted[i]);

    a_no_grant_from_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve.req[i] && !keys.key[i][serve.req_output[i]].nonempty |=> !serve.granted[i]);

    a_granted_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve.req[i] |=> serve.granted_output[i] == $past(
        serve.req_output[i]
    ));

    // Events
    a_event_needs_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !accept[i] |=> !(events.underflow[i] || events.overflow[i] || events.bad_report[i] ||
                       events.stale_grant[i]));

    a_stale_or_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(events.underflow[i] && events.stale_grant[i]));

    // Occupancy moves only with its own reports and serves, so it never wraps
    a_occupancy_no_wrap_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> !rose_without_arrival[i]);

    a_occupancy_no_wrap_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> !fell_without_decrease[i]);

    // Keys
    a_empty_key_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_key_nonzero[i]);

    a_key_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !nonempty_mismatch[i]);

    a_changed_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> keys.changed[i] == key_moved[i]);
  end

  // ---------------------------------------------------------------------------
  // Snapshot hold
  // ---------------------------------------------------------------------------
  a_hold_starts_on_greedy_snap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !keys.hold && !greedy_snap |=> !keys.hold);

  a_hold_follows_greedy_snap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !keys.hold && greedy_snap |=> keys.hold);

  a_hold_ends_after_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys.hold && !keys.drained |=> keys.hold);

  a_hold_released_on_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys.hold && keys.drained |=> !keys.hold);

  a_hold_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_cycles_q <= HOLD_LIMIT);

  a_keys_still_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys.hold |=> $stable(keys.key));

  a_no_serve_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keys.hold |-> serve.req == '0);

  // ---------------------------------------------------------------------------
  // Serve cycle
  // ---------------------------------------------------------------------------
  a_done_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|serve.req) |=> serve.done);

  a_done_only_after_serve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && serve.req == '0 && !$past(
      serve_slot
  ) |=> !serve.done);

  a_grant_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|serve.granted) |-> serve.done);

  // ---------------------------------------------------------------------------
  // Grant after discards
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] served_nonempty;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      logic [OCC_W-1:0] left;
      logic [OCC_W-1:0] count;
      left  = occupancy[i][serve.req_output[i]];
      count = report[i].value[OCC_W-1:0];
      if (accept[i] && !rep_resync_o[i] && (report[i].kind == REP_DISCARD) &&
          (report[i].port == PORT_FIELD_W'(serve.req_output[i]))) begin
        left = (left > count) ? left - count : '0;
      end
      served_nonempty[i] = left != '0;
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_grant_after_discard
    a_grant_after_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve.req[i] |=> serve.granted[i] == $past(
        served_nonempty[i]
    ));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic               frame_slot_q;
  logic [N_PORTS-1:0] resync_q;
  logic               report_stalled;
  logic               report_busy_input;
  logic               resync_ended;
  logic               voq_emptied;
  logic               urgent_key;
  logic               saturated_key;

  always_ff @(posedge clk_i) begin
    resync_q <= rep_resync_o;
    if (!rst_ni) begin
      frame_slot_q <= 1'b0;
    end else if (cfg.slot_start) begin
      frame_slot_q <= cfg.frame_start;
    end
  end

  always_comb begin
    voq_emptied   = 1'b0;
    urgent_key    = 1'b0;
    saturated_key = 1'b0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (past_valid_q && (occupancy_q[i][j] != '0) && (occupancy[i][j] == '0)) begin
          voq_emptied = 1'b1;
        end
        if (keys.key[i][j].urgent) begin
          urgent_key = 1'b1;
        end
        if (keys.key[i][j].saturated) begin
          saturated_key = 1'b1;
        end
      end
    end
  end

  assign report_stalled    = (s_rep_tvalid_i & ~s_rep_tready_o & ~rep_resync_o) != '0;
  assign report_busy_input = (accept & ~rep_resync_o & snap.in_busy) != '0;
  assign resync_ended      = past_valid_q && ((~rep_resync_o & resync_q) != '0);

  c_report_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) report_stalled);

  c_report_busy_input :
  cover property (@(posedge clk_i) disable iff (!rst_ni) report_busy_input);

  c_resync_ended :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resync_ended);

  c_voq_empty_in_frame_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_slot_q && voq_emptied);

  c_urgent_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) urgent_key);

  c_saturated_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_key);

  c_underflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.underflow != '0);

  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.overflow != '0);

  c_bad_report :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.bad_report != '0);

  c_stale_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.stale_grant != '0);

endmodule
