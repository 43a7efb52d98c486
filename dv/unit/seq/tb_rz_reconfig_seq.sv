// =============================================================================
// tb_rz_reconfig_seq.sv : reconfiguration sequencer unit testbench
// =============================================================================

module tb_rz_reconfig_seq;
  import rz_pkg::*;
  import rz_seq_model_pkg::*;

  parameter int N_PORTS = 16;

  localparam int PORT_W = $clog2(N_PORTS);
  localparam longint WATCHDOG_IDLE = 70000;
  localparam longint CYCLE_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit connections
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) greedy_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) iter_bus ();
  rz_async_if #(.N_PORTS(N_PORTS)) async_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  logic [N_PORTS-1:0]             grant_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] grant_port;
  logic                           slot_start;
  logic [STAMP_W-1:0]             slot_count;
  logic                           frame_start;
  logic                           cmd_valid;
  logic                           cmd_ready;
  logic [N_PORTS-1:0]             cmd_conn_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] cmd_conn_output;
  logic [N_PORTS-1:0]             cmd_in_mask;
  logic [N_PORTS-1:0]             cmd_out_mask;
  logic [  TAG_W-1:0]             cmd_tag;
  logic                           ack_valid;
  logic [  TAG_W-1:0]             ack_tag;

  rz_reconfig_seq #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg                  (cfg_bus.seq),
      .serve                (serve_bus.seq),
      .snap                 (snap_bus.seq),
      .greedy_result        (greedy_bus.seq),
      .iter_result          (iter_bus.seq),
      .link                 (async_bus.seq),
      .events               (event_bus.seq),
      .grant_valid_o        (grant_valid),
      .grant_port_o         (grant_port),
      .slot_start_o         (slot_start),
      .slot_count_o         (slot_count),
      .frame_start_o        (frame_start),
      .fab_cmd_valid_o      (cmd_valid),
      .fab_cmd_ready_i      (cmd_ready),
      .fab_cmd_conn_valid_o (cmd_conn_valid),
      .fab_cmd_conn_output_o(cmd_conn_output),
      .fab_cmd_in_mask_o    (cmd_in_mask),
      .fab_cmd_out_mask_o   (cmd_out_mask),
      .fab_cmd_tag_o        (cmd_tag),
      .fab_ack_valid_i      (ack_valid),
      .fab_ack_tag_i        (ack_tag)
  );

  // ---------------------------------------------------------------------------
  // Scenario knobs
  // ---------------------------------------------------------------------------
  string       scenario;
  string       seed_name;
  int unsigned seed;
  int          stall_percent;
  int          long_stall_percent;
  int          ack_late_percent;
  int          ack_lost_percent;
  int          ack_bad_percent;
  int          ack_at_accept_percent;
  int          ack_delay_slots;
  int          match_late_percent;
  int          match_edge_percent;
  int          match_keep_percent;
  int          spurious_percent;
  int          connect_percent;
  int          connect_same_percent;
  int          arrival_percent;
  bit          ready_block;
  bit          pin_zero;

  function automatic void default_knobs();
    stall_percent         = 0;
    long_stall_percent    = 0;
    ack_late_percent      = 0;
    ack_lost_percent      = 0;
    ack_bad_percent       = 0;
    ack_at_accept_percent = 0;
    ack_delay_slots       = 0;
    match_late_percent    = 0;
    match_edge_percent    = 20;
    match_keep_percent    = 30;
    spurious_percent      = 0;
    connect_percent       = 60;
    connect_same_percent  = 25;
    arrival_percent       = 20;
    ready_block           = 1'b0;
    pin_zero              = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register unit stand-in
  // ---------------------------------------------------------------------------
  // Active values follow the shadow at a frame boundary, or at once while the
  // active enable is clear.
  rz_cfg_t cfg_shadow;
  rz_cfg_t cfg_active;
  logic    resend_pulse;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_active <= CFG_RESET;
    end else if ((frame_start || !cfg_active.enable) && (cfg_active != cfg_shadow)) begin
      cfg_active <= cfg_shadow;
    end
  end

  assign cfg_bus.cfg    = cfg_active;
  assign cfg_bus.resend = resend_pulse;

  // ---------------------------------------------------------------------------
  // VOQ state stand-in
  // ---------------------------------------------------------------------------
  rz_rng                           voq_rng;
  int                              occupancy          [N_PORTS][N_PORTS];
  logic                            voq_done;
  logic  [N_PORTS-1:0]             voq_granted;
  logic  [N_PORTS-1:0][PORT_W-1:0] voq_granted_output;

  always @(posedge clk) begin
    if (!rst_n) begin
      voq_done    <= 1'b0;
      voq_granted <= '0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        for (int j = 0; j < N_PORTS; j++) begin
          if (voq_rng.chance(arrival_percent) && voq_rng.chance(25)) occupancy[i][j] += 1;
        end
      end
      voq_done <= (serve_bus.req != '0);
      for (int i = 0; i < N_PORTS; i++) begin
        if (serve_bus.req != '0) begin
          int target;
          target = int'(serve_bus.req_output[i]);
          voq_granted_output[i] <= serve_bus.req_output[i];
          if (serve_bus.req[i] && (occupancy[i][target] > 0)) begin
            voq_granted[i] <= 1'b1;
            occupancy[i][target] -= 1;
          end else begin
            voq_granted[i] <= 1'b0;
          end
        end else begin
          // Noise while done is low must never reach the grant outputs
          voq_granted[i]        <= voq_rng.chance(10);
          voq_granted_output[i] <= PORT_W'(voq_rng.below(N_PORTS));
        end
      end
    end
  end

  assign serve_bus.done           = voq_done;
  assign serve_bus.granted        = voq_granted;
  assign serve_bus.granted_output = voq_granted_output;
  assign serve_bus.occupancy      = '0;

  // ---------------------------------------------------------------------------
  // Frame matcher stand-ins
  // ---------------------------------------------------------------------------
  rz_rng                              match_rng;
  bit                                 match_pending;
  longint                             match_due;
  rz_mode_e                           match_mode;
  logic     [N_PORTS-1:0]             match_pair;
  logic     [N_PORTS-1:0][PORT_W-1:0] match_output;
  longint                             now;
  int                                 cover_match_edge;
  int                                 cover_match_late_sent;

  // Random partial permutation over the ports that are free at the snapshot
  function automatic void build_matching();
    bit [N_PORTS-1:0] output_taken;
    output_taken = snap_bus.out_busy;
    match_pair   = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      int current;
      if (snap_bus.in_busy[i] || !match_rng.chance(70)) continue;
      current = int'(async_bus.conn_output[i]);
      if (async_bus.conn_valid[i] && !output_taken[current] && match_rng.chance(
              match_keep_percent
          )) begin
        match_pair[i]         = 1'b1;
        match_output[i]       = PORT_W'(current);
        output_taken[current] = 1'b1;
      end else begin
        int start;
        start = match_rng.below(N_PORTS);
        for (int k = 0; k < N_PORTS; k++) begin
          int j;
          j = (start + k) % N_PORTS;
          if (!output_taken[j]) begin
            match_pair[i]   = 1'b1;
            match_output[i] = PORT_W'(j);
            output_taken[j] = 1'b1;
            break;
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    greedy_bus.valid <= 1'b0;
    iter_bus.valid   <= 1'b0;
    if (!rst_n) begin
      match_pending <= 1'b0;
    end else begin
      if (snap_bus.snap) begin
        longint budget;
        // Delivery at S + delay is in time while delay <= m x SLOT_LEN - 2
        budget = longint'(cfg_active.lookahead) * longint'(cfg_active.slot_len);
        build_matching();
        match_mode    <= snap_bus.mode;
        match_pending <= 1'b1;
        if (match_rng.chance(match_late_percent)) begin
          match_due <= now + budget - 1 + longint'(match_rng.below(int'(cfg_active.slot_len) - 2));
          cover_match_late_sent++;
        end else if (match_rng.chance(match_edge_percent)) begin
          match_due <= now + budget - 2;
          cover_match_edge++;
        end else begin
          match_due <= now + 1 + longint'(match_rng.below(int'(budget) - 2));
        end
      end else if (match_pending && (now + 1 == match_due)) begin
        match_pending <= 1'b0;
        if (match_mode == MODE_ITER) begin
          iter_bus.valid <= 1'b1;
        end else begin
          greedy_bus.valid <= 1'b1;
        end
        greedy_bus.match_valid  <= match_pair;
        greedy_bus.match_output <= match_output;
        iter_bus.match_valid    <= match_pair;
        iter_bus.match_output   <= match_output;
      end else if (match_rng.chance(spurious_percent)) begin
        // A pulse with no snapshot behind it, or on the other matcher
        if (match_rng.chance(50)) begin
          greedy_bus.valid <= 1'b1;
        end else begin
          iter_bus.valid <= 1'b1;
        end
        greedy_bus.match_valid <= '0;
        iter_bus.match_valid   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Asynchronous engine stand-in
  // ---------------------------------------------------------------------------
  rz_rng async_rng;
  int    slot_offset;
  int    connect_offset;
  int    cover_connect_same;

  always @(posedge clk) begin
    async_bus.connect_valid <= 1'b0;
    if (!rst_n) begin
      slot_offset    <= 0;
      connect_offset <= -1;
    end else begin
      int offset;
      offset = slot_start ? 0 : slot_offset + 1;
      slot_offset <= offset;
      if (slot_start) begin
        connect_offset <= async_rng.chance(connect_percent) ? int'(async_rng.range(2, 8)) : -1;
      end
      if ((offset + 1 == connect_offset) && (async_bus.active || async_rng.chance(5))) begin
        bit [N_PORTS-1:0] output_taken;
        output_taken = async_bus.out_busy;
        async_bus.connect_valid <= 1'b1;
        async_bus.connect       <= '0;
        for (int i = 0; i < N_PORTS; i++) begin
          int current;
          if (async_bus.in_busy[i] || !async_rng.chance(30)) continue;
          current = int'(async_bus.conn_output[i]);
          if (pin_zero && (i == 0)) begin
            // Input 0 only ever connects to output 0, so its tag goes stale
            if (!output_taken[0]) begin
              async_bus.connect[0]        <= 1'b1;
              async_bus.connect_output[0] <= '0;
              output_taken[0] = 1'b1;
            end
          end else if (async_bus.conn_valid[i] && !output_taken[current] && async_rng.chance(
                  connect_same_percent
              )) begin
            async_bus.connect[i]        <= 1'b1;
            async_bus.connect_output[i] <= PORT_W'(current);
            output_taken[current] = 1'b1;
            cover_connect_same++;
          end else begin
            int j;
            j = async_rng.below(N_PORTS);
            if (!output_taken[j] && !(pin_zero && (j == 0))) begin
              async_bus.connect[i]        <= 1'b1;
              async_bus.connect_output[i] <= PORT_W'(j);
              output_taken[j] = 1'b1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fabric driver stand-in
  // ---------------------------------------------------------------------------
  typedef struct {
    int     tag;
    longint due;
    bit     lost;
  } fabric_entry_t;

  rz_rng         fabric_rng;
  fabric_entry_t fabric_queue        [$];
  int            stall_left;
  int            cover_ack_at_accept;

  always @(posedge clk) begin
    ack_valid <= 1'b0;
    if (!rst_n) begin
      fabric_queue.delete();
      stall_left <= 0;
      cmd_ready  <= 1'b1;
      // An acknowledgment in the first cycle after reset must be ignored
      ack_valid  <= 1'b1;
      ack_tag    <= '0;
    end else begin
      int guard_cycles;
      guard_cycles = int'(cfg_active.slot_len)
                   * ((cfg_active.guard_len > 2) ? int'(cfg_active.guard_len) - 1 : 1);

      // Acceptance
      if (cmd_valid && cmd_ready) begin
        fabric_entry_t entry;
        entry.tag  = int'(cmd_tag);
        entry.lost = fabric_rng.chance(ack_lost_percent);
        if (ack_delay_slots > 0) begin
          entry.due = now + longint'(ack_delay_slots) * longint'(cfg_active.slot_len)
                    + longint'(fabric_rng.below(int'(cfg_active.slot_len) * 4));
        end else if (fabric_rng.chance(ack_late_percent)) begin
          entry.due = now + longint'(guard_cycles) +
              longint'(fabric_rng.below(int'(cfg_active.slot_len) * 3));
        end else begin
          entry.due = now + 1 + longint'(fabric_rng.below(guard_cycles - 1));
        end
        fabric_queue.push_back(entry);
      end

      // Ready, with occasional stalls over several slots
      if (ready_block) begin
        cmd_ready <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        cmd_ready  <= 1'b0;
      end else if (fabric_rng.chance(long_stall_percent) && fabric_rng.chance(5)) begin
        stall_left <= int'(fabric_rng.range(1, 3)) * int'(cfg_active.slot_len);
        cmd_ready  <= 1'b0;
      end else begin
        cmd_ready <= !fabric_rng.chance(stall_percent);
      end

      // Acknowledgments, in order
      while ((fabric_queue.size() != 0) && fabric_queue[0].lost
             && (fabric_queue[0].due <= now + 1)) begin
        void'(fabric_queue.pop_front());
      end
      if (cmd_valid && !cmd_ready && !ready_block && fabric_rng.chance(ack_at_accept_percent)) begin
        // Accept the waiting command next cycle and name it in that cycle
        cmd_ready  <= 1'b1;
        stall_left <= 0;
        ack_valid  <= 1'b1;
        ack_tag    <= cmd_tag;
        cover_ack_at_accept++;
      end else if ((fabric_queue.size() != 0) && (fabric_queue[0].due <= now + 1)) begin
        ack_valid <= 1'b1;
        ack_tag   <= TAG_W'(fabric_queue[0].tag);
        void'(fabric_queue.pop_front());
      end else if (fabric_rng.chance(ack_bad_percent) && fabric_rng.chance(20)) begin
        ack_valid <= 1'b1;
        ack_tag   <= TAG_W'(fabric_rng.below(1 << TAG_W));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model comparison
  // ---------------------------------------------------------------------------
  rz_seq_model #(.N_PORTS(N_PORTS)) model;
  longint                           last_in_grant        [N_PORTS];
  longint                           last_out_grant       [N_PORTS];
  longint                           idle_cycles;

  // Coverage counts over the whole run
  int                               cover_commands;
  int                               cover_acks;
  int                               cover_late_acks;
  int                               cover_skipped;
  int                               cover_bad_acks;
  int                               cover_timeouts;
  int                               cover_matchings;
  int                               cover_late_matchings;
  int                               cover_stalls;
  int                               cover_load_locks;
  int                               cover_snap_greedy;
  int                               cover_snap_iter;
  int                               cover_grants;
  int                               cover_resends;
  int                               cover_reset_waiting;
  int                               idle_commands;
  int                               cover_idle_commands;

  function automatic void fail(string what, longint expected, longint actual);
    $fatal(1, "[%s] cycle %0d: %s expected %0d got %0d", scenario, now, what, expected, actual);
  endfunction

  function automatic void compare_vector(string what, logic [N_PORTS-1:0] expected,
                                         logic [N_PORTS-1:0] actual);
    if (expected !== actual) begin
      $fatal(1, "[%s] cycle %0d: %s expected %b got %b", scenario, now, what, expected, actual);
    end
  endfunction

  function automatic void sample_inputs();
    model.rst_n         = rst_n;
    model.cfg           = cfg_active;
    model.resend        = resend_pulse;
    model.done          = voq_done;
    model.granted       = voq_granted;
    model.greedy_valid  = greedy_bus.valid;
    model.greedy_pair   = greedy_bus.match_valid;
    model.iter_valid    = iter_bus.valid;
    model.iter_pair     = iter_bus.match_valid;
    model.connect_valid = async_bus.connect_valid;
    model.connect       = async_bus.connect;
    model.ready         = cmd_ready;
    model.ack_valid     = ack_valid;
    model.ack_tag       = int'(ack_tag);
    for (int p = 0; p < N_PORTS; p++) begin
      model.greedy_output[p]  = int'(greedy_bus.match_output[p]);
      model.iter_output[p]    = int'(iter_bus.match_output[p]);
      model.connect_output[p] = int'(async_bus.connect_output[p]);
    end
  endfunction

  function automatic void compare_outputs();
    // Time base
    if (slot_start !== model.exp_slot_start)
      fail("slot_start_o", longint'(model.exp_slot_start), longint'(slot_start));
    if (slot_count !== STAMP_W'(model.exp_slot_count))
      fail("slot_count_o", longint'(model.exp_slot_count), longint'(slot_count));
    if (frame_start !== model.exp_frame_start)
      fail("frame_start_o", longint'(model.exp_frame_start), longint'(frame_start));
    if ((cfg_bus.slot_start !== slot_start) || (cfg_bus.slot_count !== slot_count)
        || (cfg_bus.frame_start !== frame_start)) begin
      fail("cfg time base copy", longint'(1), longint'(0));
    end

    // Serve and grants
    compare_vector("serve.req", model.exp_req, serve_bus.req);
    for (int i = 0; i < N_PORTS; i++) begin
      if (model.exp_req[i] && (int'(serve_bus.req_output[i]) != model.exp_conn_output[i])) begin
        fail($sformatf("serve.req_output[%0d]", i), longint'(model.exp_conn_output[i]),
             longint'(serve_bus.req_output[i]));
      end
    end
    compare_vector("grant_valid_o", model.exp_grant_valid, grant_valid);
    for (int i = 0; i < N_PORTS; i++) begin
      if (grant_valid[i] && (grant_port[i] !== voq_granted_output[i])) begin
        fail($sformatf("grant_port_o[%0d]", i), longint'(voq_granted_output[i]),
             longint'(grant_port[i]));
      end
    end

    // Map and busy ports
    compare_vector("link.conn_valid", model.exp_conn_valid, async_bus.conn_valid);
    for (int i = 0; i < N_PORTS; i++) begin
      if (model.exp_conn_valid[i]
          && (int'(async_bus.conn_output[i]) != model.exp_conn_output[i])) begin
        fail($sformatf("link.conn_output[%0d]", i), longint'(model.exp_conn_output[i]),
             longint'(async_bus.conn_output[i]));
      end
    end
    compare_vector("link.in_busy", model.exp_in_busy, async_bus.in_busy);
    compare_vector("link.out_busy", model.exp_out_busy, async_bus.out_busy);
    compare_vector("snap.in_busy", model.exp_in_busy, snap_bus.in_busy);
    compare_vector("snap.out_busy", model.exp_out_busy, snap_bus.out_busy);
    if (async_bus.active !== model.exp_active)
      fail("link.active", longint'(model.exp_active), longint'(async_bus.active));
    if (async_bus.load_locks !== model.exp_load_locks)
      fail("link.load_locks", longint'(model.exp_load_locks), longint'(async_bus.load_locks));

    // Snapshot
    if (snap_bus.snap !== model.exp_snap)
      fail("snap.snap", longint'(model.exp_snap), longint'(snap_bus.snap));
    if (snap_bus.snap && (snap_bus.mode !== cfg_active.mode))
      fail("snap.mode", longint'(cfg_active.mode), longint'(snap_bus.mode));

    // Fabric command
    if (cmd_valid !== model.exp_cmd_valid)
      fail("fab_cmd_valid_o", longint'(model.exp_cmd_valid), longint'(cmd_valid));
    if (cmd_valid) begin
      if (int'(cmd_tag) != model.exp_cmd_tag)
        fail("fab_cmd_tag_o", longint'(model.exp_cmd_tag), longint'(cmd_tag));
      compare_vector("fab_cmd_in_mask_o", model.exp_cmd_in_mask, cmd_in_mask);
      compare_vector("fab_cmd_out_mask_o", model.exp_cmd_out_mask, cmd_out_mask);
      compare_vector("fab_cmd_conn_valid_o", model.exp_cmd_conn_valid, cmd_conn_valid);
      for (int i = 0; i < N_PORTS; i++) begin
        if (model.exp_cmd_conn_valid[i]
            && (int'(cmd_conn_output[i]) != model.exp_cmd_conn_output[i])) begin
          fail($sformatf("fab_cmd_conn_output_o[%0d]", i), longint'(model.exp_cmd_conn_output[i]),
               longint'(cmd_conn_output[i]));
        end
      end
    end

    // Events
    if (event_bus.frame !== model.exp_ev_frame)
      fail("events.frame", longint'(model.exp_ev_frame), longint'(event_bus.frame));
    if (event_bus.matching !== model.exp_ev_matching)
      fail("events.matching", longint'(model.exp_ev_matching), longint'(event_bus.matching));
    if (int'(event_bus.matched_pairs) != (model.exp_ev_matching ? model.exp_ev_pairs : 0)) begin
      fail("events.matched_pairs", longint'(model.exp_ev_pairs), longint'(event_bus.matched_pairs));
    end
    if (event_bus.late_matching !== model.exp_ev_late_matching) begin
      fail("events.late_matching", longint'(model.exp_ev_late_matching),
           longint'(event_bus.late_matching));
    end
    if (event_bus.command !== model.exp_ev_command)
      fail("events.command", longint'(model.exp_ev_command), longint'(event_bus.command));
    if (event_bus.ack !== model.exp_ev_ack)
      fail("events.ack", longint'(model.exp_ev_ack), longint'(event_bus.ack));
    if (event_bus.late_ack !== model.exp_ev_late_ack)
      fail("events.late_ack", longint'(model.exp_ev_late_ack), longint'(event_bus.late_ack));
    if (event_bus.ack_timeout !== model.exp_ev_timeout)
      fail("events.ack_timeout", longint'(model.exp_ev_timeout), longint'(event_bus.ack_timeout));
    if (event_bus.bad_ack !== model.exp_ev_bad_ack)
      fail("events.bad_ack", longint'(model.exp_ev_bad_ack), longint'(event_bus.bad_ack));
    if (int'(event_bus.skipped_acks) != model.exp_ev_skipped) begin
      fail("events.skipped_acks", longint'(model.exp_ev_skipped), longint'(event_bus.skipped_acks));
    end
  endfunction

  // Every port named in an accepted command is busy and had no grant in the
  // slot before the acceptance.
  function automatic void check_acceptance();
    longint since;
    since = model.previous_boundary_cycle;
    for (int p = 0; p < N_PORTS; p++) begin
      if (cmd_in_mask[p]) begin
        if (!model.exp_in_busy[p])
          fail($sformatf("busy input %0d in accepted command", p), longint'(1), longint'(0));
        if (last_in_grant[p] >= since)
          fail($sformatf("grant to input %0d before acceptance", p), longint'(since),
               longint'(last_in_grant[p]));
      end
      if (cmd_out_mask[p]) begin
        if (!model.exp_out_busy[p])
          fail($sformatf("busy output %0d in accepted command", p), longint'(1), longint'(0));
        if (last_out_grant[p] >= since)
          fail($sformatf("grant to output %0d before acceptance", p), longint'(since),
               longint'(last_out_grant[p]));
      end
    end
  endfunction

  // Nothing is compared before the first reset edge, when the state is unknown.
  bit reset_seen;
  longint trace_from;

  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
  end

  always @(posedge clk) begin
    if (!reset_seen) begin
      reset_seen = !rst_n;
    end else begin
      sample_inputs();
      cover_reset_waiting += int'(!rst_n && model.cmd_waiting);
      model.step();
      if (trace_from >= 0 && now >= trace_from) begin
        $display({"%0d: rst %b ss %b cnt %0d fs %b en %b cmd %b/%b tag %0d ack %b/%0d out %0d",
                  " ev c%b a%b s%0d b%b to%b busy %h/%h"}, now, rst_n, slot_start, slot_count,
                   frame_start, cfg_active.enable, cmd_valid, cmd_ready, cmd_tag, ack_valid,
                   ack_tag, model.outstanding.size(), event_bus.command, event_bus.ack,
                   event_bus.skipped_acks, event_bus.bad_ack, event_bus.ack_timeout,
                   async_bus.in_busy, async_bus.out_busy);
      end
      compare_outputs();

      for (int i = 0; i < N_PORTS; i++) begin
        if (!rst_n) begin
          last_in_grant[i]  = -1;
          last_out_grant[i] = -1;
        end
        if (grant_valid[i]) begin
          last_in_grant[i]                    = now;
          last_out_grant[int'(grant_port[i])] = now;
          cover_grants++;
        end
      end
      if (cmd_valid && cmd_ready) begin
        if (!model.exp_accept) fail("acceptance", 0, 1);
        check_acceptance();
      end

      cover_commands += int'(event_bus.command);
      cover_acks += int'(event_bus.ack);
      cover_late_acks += int'(event_bus.late_ack);
      cover_skipped += int'(event_bus.skipped_acks != '0);
      cover_bad_acks += int'(event_bus.bad_ack);
      cover_timeouts += int'(event_bus.ack_timeout);
      cover_matchings += int'(event_bus.matching);
      cover_late_matchings += int'(event_bus.late_matching);
      cover_stalls += int'(cmd_valid && !cmd_ready);
      cover_load_locks += int'(async_bus.load_locks);
      cover_snap_greedy += int'(snap_bus.snap && (snap_bus.mode == MODE_GREEDY));
      cover_snap_iter += int'(snap_bus.snap && (snap_bus.mode == MODE_ITER));
      cover_resends += int'(resend_pulse);
      if (!rst_n || model.exp_in_busy[0]) begin
        idle_commands = 0;
      end else if (cmd_valid && cmd_ready) begin
        idle_commands++;
        if (idle_commands > cover_idle_commands) cover_idle_commands = idle_commands;
      end
    end

    // Watchdog
    if (!rst_n || slot_start) begin
      idle_cycles = 0;
    end else if (++idle_cycles > WATCHDOG_IDLE) begin
      $fatal(1, "[%s] cycle %0d: no slot boundary for %0d cycles", scenario, now, idle_cycles);
    end
    if (now > CYCLE_LIMIT) $fatal(1, "cycle limit %0d reached", CYCLE_LIMIT);
    now <= now + 1;
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------
  rz_rng scene_rng;

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_cfg(rz_cfg_t value);
    @(posedge clk);
    cfg_shadow <= value;
  endtask

  task automatic pulse_resend();
    @(posedge clk);
    resend_pulse <= 1'b1;
    @(posedge clk);
    resend_pulse <= 1'b0;
  endtask

  // Reset for a few cycles, wherever the traffic is
  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n        <= 1'b0;
    resend_pulse <= 1'b0;
    cfg_shadow   <= CFG_RESET;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic start_scenario(string name, int reset_length);
    scenario = name;
    seed     = seed_of({name, "/", seed_name});
    default_knobs();
    scene_rng  = new(seed);
    voq_rng    = new(seed ^ 32'h0000_00A5);
    match_rng  = new(seed ^ 32'h0000_5A00);
    async_rng  = new(seed ^ 32'h00C3_0000);
    fabric_rng = new(seed ^ 32'h3C00_0000);
    $display("scenario %s, seed %s (%08x), N_PORTS %0d", name, seed_name, seed, N_PORTS);
    apply_reset(reset_length);
  endtask

  function automatic rz_cfg_t frame_cfg(rz_mode_e mode, int slot_len, int frame_len, int guard_len,
                                        int lookahead, int ack_timeout);
    rz_cfg_t value;
    value             = CFG_RESET;
    value.enable      = 1'b1;
    value.mode        = mode;
    value.slot_len    = CFG_W'(slot_len);
    value.frame_len   = CFG_W'(frame_len);
    value.guard_len   = CFG_W'(guard_len);
    value.lookahead   = CFG_W'(lookahead);
    value.ack_timeout = CFG_W'(ack_timeout);
    return value;
  endfunction

  // Matcher latency in slots for a legal lookahead at the active size
  function automatic int legal_lookahead(rz_mode_e mode, int slot_len);
    int bound;
    bound = (mode == MODE_ITER) ? int'(rz_iter_bound($clog2(N_PORTS))) :
        int'(rz_greedy_bound(N_PORTS));
    return (bound + 2 + slot_len - 1) / slot_len;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic greedy_in_time();
    rz_cfg_t value;
    int      lookahead;
    start_scenario("greedy_in_time", 4);
    stall_percent = 10;
    lookahead     = legal_lookahead(MODE_GREEDY, 16);
    value         = frame_cfg(MODE_GREEDY, 16, lookahead + 4, 3, lookahead, 6);
    value.enable  = 1'b0;
    write_cfg(value);
    cycles(200);
    value.enable = 1'b1;
    write_cfg(value);
    cycles(30000);
  endtask

  task automatic iter_late_results();
    rz_cfg_t value;
    int      lookahead;
    start_scenario("iter_late_results", 3);
    stall_percent      = 25;
    long_stall_percent = 30;
    match_late_percent = 25;
    match_edge_percent = 30;
    spurious_percent   = 2;
    lookahead          = legal_lookahead(MODE_ITER, 20);
    value              = frame_cfg(MODE_ITER, 20, lookahead + 5, 2, lookahead, 8);
    write_cfg(value);
    cycles(30000);
  endtask

  task automatic async_connects();
    rz_cfg_t value;
    start_scenario("async_connects", 2);
    stall_percent   = 15;
    connect_percent = 70;
    pin_zero        = 1'b1;
    value           = frame_cfg(MODE_ASYNC, 16, 6, 2, 2, 5);
    write_cfg(value);
    cycles(15000);
    // Guard of one slot from the next frame boundary on
    value.guard_len = 16'd1;
    write_cfg(value);
    cycles(10000);
    value.guard_len = 16'd4;
    write_cfg(value);
    cycles(10000);
  endtask

  task automatic fabric_faults();
    rz_cfg_t value;
    start_scenario("fabric_faults", 5);
    stall_percent         = 20;
    long_stall_percent    = 20;
    ack_late_percent      = 20;
    ack_lost_percent      = 10;
    ack_bad_percent       = 15;
    ack_at_accept_percent = 5;
    connect_percent       = 70;
    value                 = frame_cfg(MODE_ASYNC, 16, 8, 3, 2, 5);
    write_cfg(value);
    for (int round = 0; round < 40; round++) begin
      cycles(int'(scene_rng.range(200, 1200)));
      pulse_resend();
    end
  endtask

  // Resend while a command waits, so that ports acknowledged earlier are
  // pending again when their guard runs out.
  task automatic resend_in_stall();
    rz_cfg_t value;
    start_scenario("resend_in_stall", 3);
    connect_percent = 80;
    value           = frame_cfg(MODE_ASYNC, 16, 10, 6, 2, 30);
    write_cfg(value);
    for (int round = 0; round < 40; round++) begin
      cycles(int'(scene_rng.range(100, 400)));
      ready_block = 1'b1;
      cycles(int'(scene_rng.range(1, 24)));
      pulse_resend();
      cycles(16 * int'(scene_rng.range(6, 8)));
      ready_block = 1'b0;
    end
    cycles(500);
  endtask

  task automatic modes_and_rewrites();
    rz_cfg_t  value;
    rz_mode_e mode;
    start_scenario("modes_and_rewrites", 1);
    stall_percent      = 10;
    ack_late_percent   = 5;
    match_late_percent = 5;
    value              = frame_cfg(MODE_GREEDY, 16, 14, 3, legal_lookahead(MODE_GREEDY, 16), 10);
    write_cfg(value);
    for (int round = 0; round < 60; round++) begin
      int slot_len;
      cycles(int'(scene_rng.range(100, 1500)));
      mode            = rz_mode_e'(scene_rng.below(3));
      slot_len        = int'(scene_rng.range(16, 28));
      value.mode      = mode;
      value.slot_len  = CFG_W'(slot_len);
      value.lookahead = CFG_W'(legal_lookahead(mode, slot_len) + int'(scene_rng.below(2)));
      value.frame_len = value.lookahead + CFG_W'(scene_rng.range(2, 6));
      value.guard_len = CFG_W'(scene_rng.range(1, int'(value.frame_len) - 1));
      value.enable    = !scene_rng.chance(15);
      write_cfg(value);
    end
    value.enable = 1'b1;
    write_cfg(value);
    cycles(3000);
  endtask

  // Short frames, so that GUARD_LEN, K and SLOT_LEN change at frame
  // boundaries while guards run and acknowledgments are on their way
  task automatic guard_rewrites();
    rz_cfg_t value;
    start_scenario("guard_rewrites", 2);
    stall_percent    = 10;
    ack_late_percent = 15;
    connect_percent  = 80;
    value            = frame_cfg(MODE_ASYNC, 16, 6, 5, 2, 16);
    write_cfg(value);
    for (int round = 0; round < 120; round++) begin
      cycles(int'(scene_rng.range(30, 300)));
      value.frame_len = CFG_W'(scene_rng.range(3, 12));
      value.guard_len = CFG_W'(scene_rng.range(1, int'(value.frame_len) - 1));
      value.slot_len  = CFG_W'(scene_rng.range(16, 24));
      write_cfg(value);
    end
    cycles(3000);
  endtask

  task automatic resend_flood();
    rz_cfg_t value;
    start_scenario("resend_flood", 2);
    connect_percent  = 0;
    ack_delay_slots  = 80;
    ack_lost_percent = 15;
    value            = frame_cfg(MODE_ASYNC, 16, 6, 2, 2, 200);
    write_cfg(value);
    for (int round = 0; round < 110; round++) begin
      cycles(int'(scene_rng.range(10, 20)));
      pulse_resend();
    end
    connect_percent = 50;
    cycles(8000);
    ack_delay_slots = 0;
    cycles(4000);
  endtask

  // Resends in the start phase, in boundary cycles and after a run of lost
  // acknowledgments. The window fills only at 64 ports.
  task automatic resend_corners();
    rz_cfg_t value;
    start_scenario("resend_corners", 3);
    for (int round = 0; round < 6; round++) begin
      cycles(int'(scene_rng.range(20, 80)));
      pulse_resend();
    end
    value = frame_cfg(MODE_ASYNC, 16, 8, 3, 2, 300);
    write_cfg(value);
    cycles(1200);
    for (int round = 0; round < 24; round++) begin
      @(posedge clk iff slot_start);
      cycles(int'(scene_rng.range(12, 17)));
      pulse_resend();
      cycles(int'(scene_rng.range(40, 120)));
    end

    // Every acknowledgment lost for 90 slots, then a resend
    connect_percent  = 90;
    ack_lost_percent = 100;
    cycles(16 * 90);
    pulse_resend();
    cycles(16 * 4);
    ack_lost_percent = 0;
    cycles(4000);
  endtask

  task automatic reset_in_traffic();
    rz_cfg_t value;
    start_scenario("reset_in_traffic", 2);
    stall_percent    = 20;
    ack_late_percent = 10;
    for (int round = 0; round < 12; round++) begin
      value = frame_cfg(rz_mode_e'(round % 3), 16, 12, 2,
                        legal_lookahead(rz_mode_e'(round % 3), 16), 4);
      write_cfg(value);
      cycles(int'(scene_rng.range(300, 3000)));
      // Half of the resets hit a command that waits for ready. The resend
      // makes sure that a command is presented within two slots.
      if (scene_rng.chance(50)) begin
        ready_block = 1'b1;
        pulse_resend();
        cycles(int'(scene_rng.range(40, 60)));
      end
      apply_reset(int'(scene_rng.range(1, 5)));
      ready_block = 1'b0;
    end
    value = frame_cfg(MODE_ASYNC, 16, 12, 2, 2, 4);
    write_cfg(value);
    cycles(3000);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  string test_name;

  function automatic void report(string what, int count);
    $display("  %-24s %0d", what, count);
    if ((test_name == "seq_all") && (count == 0)) $fatal(1, "coverage: %s never seen", what);
  endfunction

  initial begin
    rst_n        = 1'b0;
    resend_pulse = 1'b0;
    cfg_shadow   = CFG_RESET;
    now          = 0;
    idle_cycles  = 0;
    reset_seen   = 1'b0;
    for (int p = 0; p < N_PORTS; p++) begin
      last_in_grant[p]  = -1;
      last_out_grant[p] = -1;
      for (int q = 0; q < N_PORTS; q++) occupancy[p][q] = 0;
    end
    default_knobs();
    voq_rng    = new(1);
    match_rng  = new(2);
    async_rng  = new(3);
    fabric_rng = new(4);
    model      = new();

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "seq_all";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "base";

    case (test_name)
      "seq_all": begin
        greedy_in_time();
        iter_late_results();
        async_connects();
        fabric_faults();
        resend_in_stall();
        modes_and_rewrites();
        guard_rewrites();
        resend_flood();
        reset_in_traffic();
        resend_corners();
      end
      "greedy_in_time":     greedy_in_time();
      "iter_late_results":  iter_late_results();
      "async_connects":     async_connects();
      "fabric_faults":      fabric_faults();
      "resend_in_stall":    resend_in_stall();
      "modes_and_rewrites": modes_and_rewrites();
      "guard_rewrites":     guard_rewrites();
      "resend_flood":       resend_flood();
      "reset_in_traffic":   reset_in_traffic();
      "resend_corners":     resend_corners();
      default:              $fatal(1, "unknown test %s", test_name);
    endcase

    // The scenarios together must reach every case; one alone only reports.
    $display("coverage at N_PORTS %0d:", N_PORTS);
    report("commands", cover_commands);
    report("acks", cover_acks);
    report("late acks", cover_late_acks);
    report("skipped acks", cover_skipped);
    report("bad acks", cover_bad_acks);
    report("ack timeouts", cover_timeouts);
    report("ack at acceptance", cover_ack_at_accept);
    report("matchings applied", cover_matchings);
    report("late matchings", cover_late_matchings);
    report("matchings at the edge", cover_match_edge);
    report("greedy snapshots", cover_snap_greedy);
    report("iterative snapshots", cover_snap_iter);
    report("async entries", cover_load_locks);
    report("connects to same output", cover_connect_same);
    report("ready stall cycles", cover_stalls);
    report("resends", cover_resends);
    report("grants", cover_grants);
    report("resets with a waiting command", cover_reset_waiting);
    report("tag wraps past idle input", int'(cover_idle_commands > (1 << TAG_W)));
    report("merged changes", model.seen_merges);
    // A resend retires the window, and every outstanding command then keeps
    // an input and an output of its own busy, so a full window needs 64 ports.
    if (N_PORTS >= (1 << TAG_W)) begin
      report("full tag window", model.seen_full_window);
    end else begin
      $display("  %-24s %0d, unreachable below 64 ports", "full tag window",
               model.seen_full_window);
    end
    report("busy leaves", model.seen_leaves);
    report("leaves on a lowered guard", model.seen_guard_shortened);
    report("leaves on a raised guard", model.seen_guard_lengthened);
    report("start commands", model.seen_start_commands);
    report("stuck skipped ports", model.seen_stuck_ports);
    report("leaves held by pending", model.seen_held_pending);
    report("resends at a boundary", model.seen_resend_at_boundary);
    report("resends in start phase", model.seen_resend_in_start);
    report("resends retiring", model.seen_resend_retire);
    if (N_PORTS >= (1 << TAG_W)) report("resends on full window", model.seen_resend_full_window);
    $display("TEST PASSED");
    $finish;
  end

endmodule
