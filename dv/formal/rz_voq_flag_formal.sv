// =============================================================================
// rz_voq_flag_formal.sv : VOQ flag deadline proof harness
// =============================================================================

module rz_voq_flag_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS   = 4,
    parameter  int SLOT_LEN  = 16,
    parameter  int FRAME_LEN = 8,
    parameter  int LOOKAHEAD = 5,
    localparam int PORT_W    = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Line card and sequencer of input 0
    input logic               tvalid_i,
    input logic [TDATA_W-1:0] tdata_i,
    input logic               serve_req_i,
    input logic [ PORT_W-1:0] serve_output_i,

    // Active configuration
    input rz_weight_e             weight_i,
    input logic       [CFG_W-1:0] age_limit_i,

    // Sorter choices
    input logic [N_PORTS-1:0] pick_i,
    input logic               freeze_i,
    input logic               release_i,

    // Tracked VOQ and flag, fixed for the trace
    input logic [PORT_W-1:0] track_output_i,
    input logic [       1:0] track_flag_i
);

  localparam int G_BOUND = 3 * N_PORTS + 64;
  localparam int HOLD_MAX = 8;
  localparam int SNAP_SPAN = G_BOUND + HOLD_MAX;
  localparam int D_FLAG = 6 * N_PORTS + 80;
  localparam int D_SNAP = G_BOUND + 16;
  localparam int SNAP_SLOT = FRAME_LEN - LOOKAHEAD;
  localparam int FRAME_CYCLES = FRAME_LEN * SLOT_LEN;
  localparam int SNAP_CYCLE = SNAP_SLOT * SLOT_LEN + 1;
  localparam int LENGTHENINGS = (FRAME_CYCLES >= D_FLAG + SNAP_SPAN) ? 0 :
      (D_FLAG + SNAP_SPAN - FRAME_CYCLES + FRAME_CYCLES - D_SNAP - 1) / (FRAME_CYCLES - D_SNAP);
  localparam int TIME_W = 13;
  localparam int COUNT_W = 6;
  localparam int URGENT = 0;
  localparam int SERVICE_SAT = 1;
  localparam int HEAD_SAT = 2;

  // ---------------------------------------------------------------------------
  // Reset at the start of every trace
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // A later reset restarts every window, so the trace keeps one
  always_comb begin
    assume (rst_ni == !first_q);
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  // Greedy mode, enabled, with the frame opened at the first boundary
  // (sections 3.1 and 7.1)
  logic       [ TIME_W-1:0] frame_cycle_q;
  logic       [STAMP_W-1:0] slot_count_q;
  logic                     skip_q;
  rz_weight_e               weight_q;
  logic                     slot_start;
  logic                     serve_cycle;
  logic                     snap_slot;
  logic                     snap;
  logic                     weight_change;

  assign slot_start    = (frame_cycle_q % TIME_W'(SLOT_LEN)) == '0;
  assign serve_cycle   = (frame_cycle_q % TIME_W'(SLOT_LEN)) == TIME_W'(1);
  assign snap_slot     = frame_cycle_q == TIME_W'(SNAP_CYCLE);
  assign weight_change = weight_i != weight_q;
  assign snap          = snap_slot && !skip_q && !weight_change;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_cycle_q <= '0;
      slot_count_q  <= '0;
      skip_q        <= 1'b0;
      weight_q      <= WEIGHT_LENGTH;
    end else begin
      frame_cycle_q <= (frame_cycle_q == TIME_W'(FRAME_CYCLES - 1)) ? '0 : frame_cycle_q + 1'b1;
      if ((frame_cycle_q % TIME_W'(SLOT_LEN)) == TIME_W'(SLOT_LEN - 1)) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      skip_q   <= (skip_q || weight_change) && !snap_slot;
      weight_q <= weight_i;
    end
  end

  // The weight changes only in the cycle after a frame boundary, and the age
  // limit is legal and constant (sections 11.2 and 11.3)
  always_comb begin
    if (rst_ni) begin
      assume (age_limit_i != '0 && age_limit_i < SAT_AGE);
      if (weight_change) begin
        assume (frame_cycle_q == TIME_W'(1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assume (age_limit_i == $past(age_limit_i));
      assume (track_output_i == $past(track_output_i));
      assume (track_flag_i == $past(track_flag_i));
    end
  end

  always_comb begin
    assume (track_flag_i <= 2'd2);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  // Rows do not share state, so only row 0 is driven and the others idle
  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  rz_cfg_t                            cfg;
  logic    [N_PORTS-1:0]              s_rep_tvalid;
  logic    [N_PORTS-1:0][TDATA_W-1:0] s_rep_tdata;
  logic    [N_PORTS-1:0]              s_rep_tready;
  logic    [N_PORTS-1:0]              rep_resync;
  logic    [N_PORTS-1:0]              serve_req;
  logic    [N_PORTS-1:0][ PORT_W-1:0] serve_output;
  logic    [N_PORTS-1:0]              backlog_full;

  always_comb begin
    cfg             = CFG_RESET;
    cfg.enable      = 1'b1;
    cfg.mode        = MODE_GREEDY;
    cfg.weight      = weight_i;
    cfg.age_limit   = age_limit_i;
    s_rep_tvalid    = '0;
    s_rep_tdata     = '0;
    serve_req       = '0;
    serve_output    = '0;
    s_rep_tvalid[0] = tvalid_i;
    s_rep_tdata[0]  = tdata_i;
    serve_req[0]    = serve_req_i;
    serve_output[0] = serve_output_i;
  end

  assign cfg_bus.cfg          = cfg;
  assign cfg_bus.resend       = 1'b0;
  assign cfg_bus.slot_start   = slot_start;
  assign cfg_bus.slot_count   = slot_count_q;
  assign cfg_bus.frame_start  = slot_start && frame_cycle_q == '0;

  assign serve_bus.req        = serve_req;
  assign serve_bus.req_output = serve_output;

  assign snap_bus.snap        = snap;
  assign snap_bus.mode        = MODE_GREEDY;
  assign snap_bus.in_busy     = '0;
  assign snap_bus.out_busy    = '0;

  assign key_bus.backlog_full = backlog_full;

  rz_voq_state #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_rep_tvalid_i(s_rep_tvalid),
      .s_rep_tready_o(s_rep_tready),
      .s_rep_tdata_i (s_rep_tdata),
      .rep_resync_o  (rep_resync),
      .cfg           (cfg_bus.unit),
      .serve         (serve_bus.voq),
      .snap          (snap_bus.unit),
      .keys          (key_bus.voq),
      .events        (event_bus.voq)
  );

  // ---------------------------------------------------------------------------
  // Line card and serves
  // ---------------------------------------------------------------------------
  // A report is held until it is taken (section 2), and a serve comes only
  // in the serve cycle S = B + 1 (section 3.2)
  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni) && $past(tvalid_i && !s_rep_tready[0])) begin
      assume (tvalid_i && tdata_i == $past(tdata_i));
    end
  end

  always_comb begin
    if (serve_req_i) begin
      assume (serve_cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter backlog and freeze
  // ---------------------------------------------------------------------------
  // One settled dirty entry is reinserted per cycle unless the lists are
  // frozen, and the backlog is full at BACKLOG_LIMIT dirty entries
  // (section 7.2). The lists freeze once within a hold, after the backlog
  // has drained and within HOLD_MAX cycles, and stay frozen for at most
  // G_BOUND cycles (sections 7.1 and 7.3).
  localparam int DIRTY_W = $clog2(N_PORTS + 1);

  logic [N_PORTS-1:0] dirty_q;
  logic [N_PORTS-1:0] settled;
  logic [DIRTY_W-1:0] dirty_count;
  logic               frozen_q;
  logic               hold_served_q;
  logic [ TIME_W-1:0] hold_cycles_q;
  logic [ TIME_W-1:0] frozen_cycles_q;
  logic               hold;
  logic               freeze;

  assign hold    = key_bus.hold;
  assign settled = dirty_q & ~key_bus.changed[0];

  always_comb begin
    dirty_count = '0;
    for (int j = 0; j < N_PORTS; j++) begin
      dirty_count = dirty_count + DIRTY_W'(dirty_q[j]);
    end
    backlog_full    = '0;
    backlog_full[0] = dirty_count >= DIRTY_W'(BACKLOG_LIMIT);
  end

  always_comb begin
    assume ((pick_i & (pick_i - 1'b1)) == '0);
    assume ((pick_i & ~settled) == '0);
    if (frozen_q) begin
      assume (pick_i == '0);
    end else if (settled != '0) begin
      assume (pick_i != '0);
    end
  end

  assign freeze = hold && !frozen_q && !hold_served_q && dirty_q == '0 &&
                  key_bus.changed[0] == '0 && (freeze_i || hold_cycles_q >= TIME_W'(HOLD_MAX - 2));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dirty_q         <= '0;
      frozen_q        <= 1'b0;
      hold_served_q   <= 1'b0;
      hold_cycles_q   <= '0;
      frozen_cycles_q <= '0;
    end else begin
      dirty_q       <= (dirty_q | key_bus.changed[0]) & ~pick_i;
      hold_served_q <= hold && (hold_served_q || freeze);
      hold_cycles_q <= hold ? hold_cycles_q + 1'b1 : '0;
      if (freeze) begin
        frozen_q        <= 1'b1;
        frozen_cycles_q <= '0;
      end else if (frozen_q) begin
        frozen_q        <= !release_i && (frozen_cycles_q < TIME_W'(G_BOUND - 1));
        frozen_cycles_q <= frozen_cycles_q + 1'b1;
      end
    end
  end

  assign key_bus.drained = frozen_q;

  // ---------------------------------------------------------------------------
  // Flag window of the tracked VOQ
  // ---------------------------------------------------------------------------
  logic [STAMP_W-1:0] service_stamp;
  logic [STAMP_W-1:0] head_stamp;
  logic [STAMP_W-1:0] service_age;
  logic [STAMP_W-1:0] head_age;
  logic               condition;
  logic               flag;
  logic               nonempty;
  logic               pending;
  logic               pending_q;
  logic [STAMP_W-1:0] stamp;
  logic [STAMP_W-1:0] stamp_q;
  logic               continued;
  logic [ TIME_W-1:0] since_snap_q;
  logic [ TIME_W-1:0] elapsed_q;
  logic [COUNT_W-1:0] snaps_q;
  logic [ TIME_W-1:0] elapsed;
  logic [COUNT_W-1:0] snaps;
  logic [ TIME_W-1:0] allowed;

  assign service_stamp = u_dut.g_row[0].u_row.service_stamp_q[track_output_i];
  assign head_stamp    = u_dut.g_row[0].u_row.head_stamp_q[track_output_i];
  assign service_age   = slot_count_q - service_stamp;
  assign head_age      = slot_count_q - head_stamp;
  assign nonempty      = u_dut.occupancy[0][track_output_i] != '0;

  always_comb begin
    unique case (track_flag_i)
      2'd0: begin
        condition = service_age >= {1'b0, age_limit_i};
        flag      = u_dut.g_row[0].u_row.urgent_q[track_output_i];
      end
      2'd1: begin
        condition = service_age >= {1'b0, SAT_AGE};
        flag      = u_dut.g_row[0].u_row.service_sat_q[track_output_i];
      end
      default: begin
        condition = head_age >= {1'b0, SAT_AGE};
        flag      = u_dut.g_row[0].u_row.head_sat_q[track_output_i];
      end
    endcase
  end

  assign pending   = rst_ni && nonempty && condition && !flag;

  // A new stamp opens a new window
  assign stamp     = (track_flag_i == 2'd2) ? head_stamp : service_stamp;
  assign continued = pending_q && stamp == stamp_q;

  // Snapshots are counted from SNAP_SPAN cycles before the boundary
  always_comb begin
    if (continued) begin
      elapsed = elapsed_q + 1'b1;
      snaps   = snaps_q + COUNT_W'(snap);
    end else begin
      elapsed = '0;
      snaps   = COUNT_W'(snap) + COUNT_W'(since_snap_q <= TIME_W'(SNAP_SPAN));
    end
    allowed = TIME_W'(D_FLAG);
    if (snaps > COUNT_W'(1)) begin
      allowed = allowed + TIME_W'(snaps - COUNT_W'(1)) * TIME_W'(D_SNAP);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      stamp_q      <= '0;
      elapsed_q    <= '0;
      snaps_q      <= '0;
      since_snap_q <= TIME_W'(FRAME_CYCLES);
    end else begin
      pending_q <= pending;
      stamp_q   <= stamp;
      elapsed_q <= elapsed;
      snaps_q   <= snaps;
      if (snap) begin
        since_snap_q <= TIME_W'(1);
      end else if (since_snap_q < TIME_W'(FRAME_CYCLES)) begin
        since_snap_q <= since_snap_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycles of the window
  // ---------------------------------------------------------------------------
  // Each cycle of the window is a visit (stage 2 does not wait), a wait over
  // a hold or freeze, or a wait for the backlog of unfrozen lists
  logic [TIME_W-1:0] visits_q;
  logic [TIME_W-1:0] frozen_waits_q;
  logic [TIME_W-1:0] backlog_waits_q;
  logic              backlog_wait_q;
  logic [TIME_W-1:0] visits;
  logic [TIME_W-1:0] frozen_waits;
  logic [TIME_W-1:0] backlog_waits;
  logic              backlog_wait;
  logic              after_backlog_wait;
  logic [PORT_W-1:0] distance;
  logic              ready;
  logic [TIME_W-1:0] remaining;
  logic              pause;
  logic [       2:0] sweep_set;
  logic [TIME_W-1:0] span_bound;
  logic [TIME_W-1:0] snap_credit;

  assign pause = u_dut.g_row[0].u_row.pause;
  assign sweep_set = u_dut.g_row[0].u_row.sweep_set;
  assign backlog_wait = pause && !hold && !frozen_q;
  assign visits = continued ? visits_q : '0;
  assign frozen_waits = continued ? frozen_waits_q : '0;
  assign backlog_waits = continued ? backlog_waits_q : '0;
  assign after_backlog_wait = continued && backlog_wait_q;
  assign distance = track_output_i - u_dut.g_row[0].u_row.sweep_ptr_q;
  assign ready              = u_dut.g_row[0].u_row.sweep_valid_q &&
                              u_dut.g_row[0].u_row.sweep_index_q == track_output_i &&
                              sweep_set[2-track_flag_i];
  assign remaining = ready ? TIME_W'(1) : TIME_W'(distance) + TIME_W'(2);

  // Hold and freeze cycles of the counted snapshots, the latest one so far
  always_comb begin
    span_bound = '0;
    if (snaps != '0) begin
      span_bound = TIME_W'(snaps - COUNT_W'(1)) * TIME_W'(SNAP_SPAN);
      if (!snap) begin
        span_bound = span_bound + ((since_snap_q <= TIME_W'(SNAP_SPAN)) ?
                                   since_snap_q - 1'b1 : TIME_W'(SNAP_SPAN));
      end
    end
    snap_credit = snap ? '0 : since_snap_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      visits_q        <= '0;
      frozen_waits_q  <= '0;
      backlog_waits_q <= '0;
      backlog_wait_q  <= 1'b0;
    end else begin
      visits_q        <= visits + TIME_W'(!pause);
      frozen_waits_q  <= frozen_waits + TIME_W'(pause && (hold || frozen_q));
      backlog_waits_q <= backlog_waits + TIME_W'(backlog_wait);
      backlog_wait_q  <= backlog_wait;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties and induction helpers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // A flag whose condition began at the boundary of slot s is set no
      // later than its window after that boundary (section 5.4)
      a_flag_deadline : assert (!pending || elapsed <= allowed);

      // The pass reaches the tracked VOQ within N + 1 cycles without a wait
      a_pass_bound : assert (!pending || visits + remaining <= TIME_W'(N_PORTS + 1));

      // Windows open at slot boundaries only
      a_window_at_boundary : assert (!pending || continued || slot_start);

      // Time base, hold and freeze
      a_counts_small :
      assert (!pending || (visits <= TIME_W'(N_PORTS + 1) && frozen_waits <= elapsed &&
                           backlog_waits <= elapsed));

      // At most LENGTHENINGS + 1 snapshots are counted in a window (section 14.1)
      a_lengthenings : assert (!pending || snaps <= COUNT_W'(LENGTHENINGS + 1));
      a_window_split : assert (!pending || elapsed == visits + frozen_waits + backlog_waits);
      a_frozen_waits : assert (!pending || frozen_waits <= span_bound);
      a_snaps_counted : assert (!pending || since_snap_q > TIME_W'(SNAP_SPAN) || snaps != '0);
      a_snaps_spaced :
      assert (!pending || snaps == '0 ||
              TIME_W'(snaps - COUNT_W'(1)) * TIME_W'(FRAME_CYCLES) + snap_credit <=
              elapsed + TIME_W'(SNAP_SPAN));
      a_backlog_waits :
      assert (!pending || backlog_waits + TIME_W'(!after_backlog_wait) <=
              visits + TIME_W'(snaps) + TIME_W'(1));
      a_backlog_drained : assert (!backlog_wait_q || !backlog_full[0] || hold || frozen_q);

      // Time base, hold and freeze
      a_frame_cycle : assert (frame_cycle_q < TIME_W'(FRAME_CYCLES));
      a_since_snap : assert (since_snap_q != '0 && since_snap_q <= TIME_W'(FRAME_CYCLES));
      a_snap_spacing : assert (!snap || since_snap_q == TIME_W'(FRAME_CYCLES));
      a_hold_quiet : assert (!hold || hold_cycles_q == '0 || key_bus.changed[0] == '0);
      a_hold_drains :
      assert (!hold || hold_cycles_q == '0 || frozen_q || dirty_q == '0 ||
              TIME_W'(dirty_count) + hold_cycles_q <= TIME_W'(N_PORTS));
      a_hold_length : assert (!hold || hold_cycles_q < TIME_W'(HOLD_MAX));
      a_hold_after_snap : assert (!hold || since_snap_q == hold_cycles_q + 1'b1);
      a_frozen_after_snap :
      assert (!frozen_q || since_snap_q <= frozen_cycles_q + TIME_W'(HOLD_MAX));
      a_frozen_length : assert (!frozen_q || frozen_cycles_q < TIME_W'(G_BOUND));
      a_snap_position :
      assert (since_snap_q == TIME_W'(FRAME_CYCLES) ||
              frame_cycle_q == (since_snap_q + TIME_W'(SNAP_CYCLE)) % TIME_W'(FRAME_CYCLES));
      a_no_hold_dirty : assert (!frozen_q || !hold || dirty_q == '0);
    end
  end

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni) begin
      c_flag_set : cover (continued && !pending && nonempty && flag);
      c_backlog_wait : cover (pending && backlog_wait);
      c_snap_in_window : cover (continued && snap);
    end
  end
`endif

endmodule
