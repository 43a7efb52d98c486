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
  // Flag deadline
  // ---------------------------------------------------------------------------
  // The checker keeps its own stamps and reads the flags from the keys. The
  // urgent flag is always visible, SS_SAT only on an urgent key and HS_SAT
  // only on a nonurgent key under age weight, so a late flag is reported when
  // it is visible.
  localparam int FLAGS = 3;
  localparam int URGENT = 0;
  localparam int SERVICE_SAT = 1;
  localparam int HEAD_SAT = 2;
  localparam int D_FLAG = 6 * N_PORTS + 80;
  localparam int G_BOUND = 3 * N_PORTS + 64;
  localparam int SNAP_SPAN = G_BOUND + HOLD_MAX;
  localparam int D_SNAP = G_BOUND + 16;
  localparam int WINDOW_W = 32;
  localparam int COUNT_W = 8;
  localparam int DIRTY_W = $clog2(N_PORTS + 1);

  logic [N_PORTS-1:0][N_PORTS-1:0][STAMP_W-1:0] service_stamp_q;
  logic [N_PORTS-1:0][N_PORTS-1:0][STAMP_W-1:0] head_stamp_q;
  logic [N_PORTS-1:0][N_PORTS-1:0]              service_write;
  logic [N_PORTS-1:0][N_PORTS-1:0]              head_write;
  logic [N_PORTS-1:0][N_PORTS-1:0][STAMP_W-1:0] head_value;

  // Stamp writes of section 5.1, with the discard, serve, arrival order
  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        logic             hit;
        logic [OCC_W-1:0] count;
        logic [OCC_W-1:0] left;
        logic             served;

        hit   = accept[i] && !rep_resync_o[i] && report[i].port == PORT_FIELD_W'(unsigned'(j));
        count = report[i].value[OCC_W-1:0];
        left  = occupancy[i][j];
        if (hit && report[i].kind == REP_DISCARD) begin
          left = (left > count) ? left - count : '0;
        end
        served = serve.req[i] && serve.req_output[i] == PORT_W'(unsigned'(j)) && left != '0;
        if (served) begin
          left = left - 1'b1;
        end
        service_write[i][j] = (served && left != '0) ||
                              (hit && report[i].kind == REP_ARRIVAL && count != '0 && left == '0);
        head_write[i][j] = (hit && report[i].kind == REP_ARRIVAL && count != '0 && left == '0) ||
                           (hit && report[i].kind == REP_HEAD && left != '0);
        head_value[i][j] = (report[i].kind == REP_HEAD) ? report[i].value : cfg.slot_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      // Cleared row by row to stay within Verilator's replication limit at N = 64
      for (int i = 0; i < N_PORTS; i++) begin
        service_stamp_q[i] <= '0;
        head_stamp_q[i]    <= '0;
      end
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        for (int j = 0; j < N_PORTS; j++) begin
          if (service_write[i][j]) begin
            service_stamp_q[i][j] <= cfg.slot_count;
          end
          if (head_write[i][j]) begin
            head_stamp_q[i][j] <= head_value[i][j];
          end
        end
      end
    end
  end

  // Sorter backlog of section 7.2, for the backpressure it allows. A full
  // backlog beyond this model lengthens the flag window, because the VOQ unit
  // testbench drives backlog_full at random. At the top level the sorter
  // checker asserts backlog_full against the sorter's own dirty count.
  logic [N_PORTS-1:0][ N_PORTS-1:0] dirty_q;
  logic [N_PORTS-1:0][   DIRTY_W:0] dirty_count;
  logic [N_PORTS-1:0]               backlog_excess;
  logic [N_PORTS-1:0][WINDOW_W-1:0] excess_total_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      dirty_count[i] = '0;
      for (int j = 0; j < N_PORTS; j++) begin
        dirty_count[i] = dirty_count[i] + (DIRTY_W + 1)'(dirty_q[i][j]);
      end
      backlog_excess[i] = keys.backlog_full[i] &&
                          (dirty_count[i] < (DIRTY_W + 1)'(unsigned'(BACKLOG_LIMIT)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dirty_q        <= '0;
      excess_total_q <= '0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        logic [N_PORTS-1:0] settled;
        logic [N_PORTS-1:0] pick;
        settled = dirty_q[i] & ~keys.changed[i];
        pick    = '0;
        if (!keys.drained) begin
          for (int j = N_PORTS - 1; j >= 0; j--) begin
            if (settled[j]) begin
              pick = '0;
              pick[j] = 1'b1;
            end
          end
        end
        dirty_q[i] <= (dirty_q[i] | keys.changed[i]) & ~pick;
        excess_total_q[i] <= excess_total_q[i] + WINDOW_W'(backlog_excess[i]);
      end
    end
  end

  // Cycles since the slot boundary and since the last greedy snapshot
  logic [WINDOW_W-1:0] since_boundary_q;
  logic [WINDOW_W-1:0] since_snap_q;
  logic [WINDOW_W-1:0] since_boundary;

  assign since_boundary = cfg.slot_start ? '0 : since_boundary_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_boundary_q <= '0;
      since_snap_q     <= WINDOW_W'(unsigned'(SNAP_SPAN + 1));
    end else begin
      since_boundary_q <= since_boundary + 1'b1;
      if (greedy_snap) begin
        since_snap_q <= WINDOW_W'(1);
      end else if (since_snap_q <= WINDOW_W'(unsigned'(SNAP_SPAN))) begin
        since_snap_q <= since_snap_q + 1'b1;
      end
    end
  end

  // One window per VOQ and flag
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0]               open_q;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][WINDOW_W-1:0] elapsed_q;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][ COUNT_W-1:0] snaps_q;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][WINDOW_W-1:0] excess_base_q;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0]               open;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][WINDOW_W-1:0] elapsed;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][ COUNT_W-1:0] snaps;
  logic [N_PORTS-1:0][N_PORTS-1:0][FLAGS-1:0][WINDOW_W-1:0] excess_base;
  logic [N_PORTS-1:0]                                       flag_late;

  always_comb begin
    flag_late = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        logic               key_urgent;
        logic               key_saturated;
        logic               key_by_stamp;
        logic [STAMP_W-1:0] service_age;
        logic [STAMP_W-1:0] head_age;
        logic [  FLAGS-1:0] condition;
        logic [  FLAGS-1:0] visible;
        logic [  FLAGS-1:0] seen;

        key_urgent             = keys.key[i][j].urgent;
        key_saturated          = keys.key[i][j].saturated;
        key_by_stamp           = keys.key[i][j].by_stamp;
        service_age            = cfg.slot_count - service_stamp_q[i][j];
        head_age               = cfg.slot_count - head_stamp_q[i][j];

        condition[URGENT]      = service_age >= {1'b0, cfg.cfg.age_limit};
        condition[SERVICE_SAT] = service_age >= {1'b0, SAT_AGE};
        condition[HEAD_SAT]    = head_age >= {1'b0, SAT_AGE};
        visible[URGENT]        = 1'b1;
        visible[SERVICE_SAT]   = key_urgent;
        visible[HEAD_SAT]      = !key_urgent && cfg.cfg.weight == WEIGHT_AGE;
        seen[URGENT]           = key_urgent;
        seen[SERVICE_SAT]      = key_urgent && key_saturated;
        seen[HEAD_SAT]         = !key_urgent && key_by_stamp && key_saturated;

        for (int f = 0; f < FLAGS; f++) begin
          logic [WINDOW_W-1:0] allowed;

          // A window opens at the boundary of the slot in which its
          // condition begins
          open[i][j][f] = (occupancy[i][j] != '0) && condition[f] && !(visible[f] && seen[f]);
          if (open_q[i][j][f]) begin
            elapsed[i][j][f]     = elapsed_q[i][j][f] + 1'b1;
            snaps[i][j][f]       = snaps_q[i][j][f] + COUNT_W'(greedy_snap);
            excess_base[i][j][f] = excess_base_q[i][j][f];
          end else begin
            elapsed[i][j][f] = since_boundary;
            snaps[i][j][f]   = COUNT_W'(greedy_snap) +
                               COUNT_W'(since_snap_q <= since_boundary + WINDOW_W'(unsigned'(SNAP_SPAN)));
            excess_base[i][j][f] = excess_total_q[i];
          end

          allowed = WINDOW_W'(unsigned'(D_FLAG)) + excess_total_q[i] - excess_base[i][j][f];
          if (snaps[i][j][f] > COUNT_W'(1)) begin
            allowed = allowed + WINDOW_W'(snaps[i][j][f] - COUNT_W'(1)) * WINDOW_W'(unsigned'(D_SNAP));
          end
          if (open[i][j][f] && visible[f] && elapsed[i][j][f] > allowed) begin
            flag_late[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < N_PORTS; i++) begin
        open_q[i] <= '0;
      end
    end else begin
      open_q        <= open;
      elapsed_q     <= elapsed;
      snaps_q       <= snaps;
      excess_base_q <= excess_base;
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_flag_deadline
    a_flag_deadline :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flag_late[i]);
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
