// =============================================================================
// rz_seq_model_pkg.sv : sequencer reference model and test random source
// =============================================================================

package rz_seq_model_pkg;
  import rz_pkg::*;

  localparam int SLOT_SPACE = 1 << STAMP_W;
  localparam int TAG_SPACE = 1 << TAG_W;

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  class rz_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // FNV-1a over the name, so that every seed is known by its name
  function automatic int unsigned seed_of(string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int k = 0; k < name.len(); k++) begin
      hash = (hash ^ int'(name[k])) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // ---------------------------------------------------------------------------
  // Fabric command record
  // ---------------------------------------------------------------------------
  class rz_command;
    int     tag;
    int     accept_boundary;
    int     accept_guard;
    bit     acked;
    longint ack_cycle;
    bit     skipped;
  endclass

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------
  // step() takes the inputs of one cycle, sets the expected outputs of that
  // cycle and advances to the next. Event pulses are expected one cycle after
  // their cause, except the frame event, which comes with frame_start_o.
  class rz_seq_model #(
      int N_PORTS = 16
  );

    // Inputs of the cycle
    bit                      rst_n;
    rz_cfg_t                 cfg;
    bit                      resend;
    bit                      done;
    bit        [N_PORTS-1:0] granted;
    bit                      greedy_valid;
    bit        [N_PORTS-1:0] greedy_pair;
    int                      greedy_output           [N_PORTS];
    bit                      iter_valid;
    bit        [N_PORTS-1:0] iter_pair;
    int                      iter_output             [N_PORTS];
    bit                      connect_valid;
    bit        [N_PORTS-1:0] connect;
    int                      connect_output          [N_PORTS];
    bit                      ready;
    bit                      ack_valid;
    int                      ack_tag;

    // Expected outputs of the cycle
    bit                      exp_slot_start;
    int                      exp_slot_count;
    bit                      exp_frame_start;
    bit                      exp_snap;
    bit        [N_PORTS-1:0] exp_req;
    bit        [N_PORTS-1:0] exp_grant_valid;
    bit                      exp_active;
    bit                      exp_load_locks;
    bit        [N_PORTS-1:0] exp_conn_valid;
    int                      exp_conn_output         [N_PORTS];
    bit        [N_PORTS-1:0] exp_in_busy;
    bit        [N_PORTS-1:0] exp_out_busy;
    bit                      exp_cmd_valid;
    bit        [N_PORTS-1:0] exp_cmd_conn_valid;
    int                      exp_cmd_conn_output     [N_PORTS];
    bit        [N_PORTS-1:0] exp_cmd_in_mask;
    bit        [N_PORTS-1:0] exp_cmd_out_mask;
    int                      exp_cmd_tag;
    bit                      exp_accept;
    bit                      exp_ev_frame;
    bit                      exp_ev_matching;
    int                      exp_ev_pairs;
    bit                      exp_ev_late_matching;
    bit                      exp_ev_command;
    bit                      exp_ev_ack;
    bit                      exp_ev_late_ack;
    bit                      exp_ev_timeout;
    bit                      exp_ev_bad_ack;
    int                      exp_ev_skipped;

    // Observations for coverage
    int                      seen_merges;
    int                      seen_full_window;
    int                      seen_leaves;
    int                      seen_guard_shortened;
    int                      seen_guard_lengthened;
    int                      seen_start_commands;
    int                      seen_stuck_ports;
    int                      seen_held_pending;
    int                      seen_resend_at_boundary;
    int                      seen_resend_in_start;
    int                      seen_resend_retire;
    int                      seen_resend_full_window;

    // Time base
    longint                  cycle;
    bit                      boot;
    bit                      boundary_next;
    bit                      first_boundary;
    int                      since_boundary;
    int                      slot_number;
    int                      boundaries;
    longint                  boundary_cycle;
    longint                  previous_boundary_cycle;
    bit                      start_pending;
    int                      frame_slot;
    bit                      slot_enabled;
    bit                      active_last;

    // Map and ports
    bit        [N_PORTS-1:0] map_valid;
    int                      map_output              [N_PORTS];
    bit        [N_PORTS-1:0] in_busy;
    bit        [N_PORTS-1:0] out_busy;
    bit        [N_PORTS-1:0] in_pending;
    bit        [N_PORTS-1:0] out_pending;
    rz_command               in_command              [N_PORTS];
    rz_command               out_command             [N_PORTS];

    // Command channel
    bit                      cmd_waiting;
    bit        [N_PORTS-1:0] cmd_conn_valid;
    int                      cmd_conn_output         [N_PORTS];
    bit        [N_PORTS-1:0] cmd_in_mask;
    bit        [N_PORTS-1:0] cmd_out_mask;
    int                      cmd_tag;
    int                      next_tag;
    rz_command               outstanding             [      $];
    bit                      start_phase;
    bit                      start_marked;
    bit                      resend_request;
    int                      quiet;
    bit                      armed;

    // Frame matching and connects
    bit                      awaiting;
    bit                      delivered;
    rz_mode_e                snap_mode;
    bit                      change_valid;
    bit                      change_at_frame;
    bit        [N_PORTS-1:0] change_pair;
    int                      change_output           [N_PORTS];

    // Events due in the next cycle
    bit                      next_matching;
    int                      next_pairs;
    bit                      next_late_matching;
    bit                      next_command;
    bit                      next_ack;
    bit                      next_late_ack;
    bit                      next_timeout;
    bit                      next_bad_ack;
    int                      next_skipped;

    function new();
      cycle = 0;
      reset_state();
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------
    function void reset_state();
      boot                    = 1'b1;
      boundary_next           = 1'b0;
      first_boundary          = 1'b0;
      since_boundary          = 0;
      slot_number             = 0;
      boundaries              = 0;
      boundary_cycle          = -1;
      previous_boundary_cycle = -1;
      start_pending           = 1'b1;
      frame_slot              = 0;
      slot_enabled            = 1'b0;
      active_last             = 1'b0;
      map_valid               = '0;
      in_busy                 = '1;
      out_busy                = '1;
      in_pending              = '0;
      out_pending             = '0;
      for (int p = 0; p < N_PORTS; p++) begin
        map_output[p]  = 0;
        in_command[p]  = null;
        out_command[p] = null;
      end
      cmd_waiting = 1'b0;
      next_tag    = 0;
      outstanding.delete();
      start_phase    = 1'b1;
      start_marked   = 1'b0;
      resend_request = 1'b0;
      quiet          = 0;
      armed          = 1'b1;
      awaiting       = 1'b0;
      delivered      = 1'b0;
      snap_mode      = MODE_GREEDY;
      change_valid   = 1'b0;
      clear_next_events();
    endfunction

    function void clear_next_events();
      next_matching      = 1'b0;
      next_pairs         = 0;
      next_late_matching = 1'b0;
      next_command       = 1'b0;
      next_ack           = 1'b0;
      next_late_ack      = 1'b0;
      next_timeout       = 1'b0;
      next_bad_ack       = 1'b0;
      next_skipped       = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Sequencer rules
    // -------------------------------------------------------------------------
    function int guard_boundaries();
      int guard;
      guard = int'(cfg.guard_len) - 1;
      return (guard < 1) ? 1 : guard;
    endfunction

    // A busy port leaves once its own command was acknowledged in an earlier
    // cycle and enough boundaries passed since its acceptance.
    function bit may_leave(rz_command command);
      if (command == null) return 1'b0;
      if (command.skipped || !command.acked) return 1'b0;
      if (command.ack_cycle >= cycle) return 1'b0;
      return (boundaries - command.accept_boundary) >= guard_boundaries();
    endfunction

    // Applies the staged pairs one by one, tearing down old partners
    function void apply_change(ref bit [N_PORTS-1:0] in_changed, ref bit [N_PORTS-1:0] out_changed);
      for (int i = 0; i < N_PORTS; i++) begin
        int target;
        if (!change_pair[i]) continue;
        target = change_output[i];
        if (map_valid[i] && (map_output[i] == target)) continue;
        for (int k = 0; k < N_PORTS; k++) begin
          if ((k != i) && map_valid[k] && (map_output[k] == target)) begin
            map_valid[k]  = 1'b0;
            map_output[k] = 0;
            in_changed[k] = 1'b1;
          end
        end
        if (map_valid[i]) out_changed[map_output[i]] = 1'b1;
        map_valid[i]        = 1'b1;
        map_output[i]       = target;
        in_changed[i]       = 1'b1;
        out_changed[target] = 1'b1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    function void step();
      bit                      boundary;
      bit                      frame;
      bit                      enable;
      bit                      live;
      bit                      active;
      bit                      ack_hit;
      bit                      ack_bad;
      bit                      resend_live;
      bit                      resend_mark;
      int                      hit_index;
      rz_command               hit;
      bit        [N_PORTS-1:0] in_changed;
      bit        [N_PORTS-1:0] out_changed;

      enable = cfg.enable;

      // Registered state as it is seen in this cycle
      exp_conn_valid = map_valid;
      exp_in_busy    = in_busy;
      exp_out_busy   = out_busy;
      for (int p = 0; p < N_PORTS; p++) exp_conn_output[p] = map_output[p];
      live                 = slot_enabled && enable;

      exp_ev_matching      = next_matching;
      exp_ev_pairs         = next_pairs;
      exp_ev_late_matching = next_late_matching;
      exp_ev_command       = next_command;
      exp_ev_ack           = next_ack;
      exp_ev_late_ack      = next_late_ack;
      exp_ev_timeout       = next_timeout;
      exp_ev_bad_ack       = next_bad_ack;
      exp_ev_skipped       = next_skipped;
      clear_next_events();

      // A resend before the start command is accepted is dropped
      resend_live = resend && !start_phase;
      resend_mark = 1'b0;
      if (resend && start_phase) seen_resend_in_start++;

      // Acknowledgment against the commands outstanding at the cycle start
      ack_hit   = 1'b0;
      ack_bad   = 1'b0;
      hit       = null;
      hit_index = 0;
      if (ack_valid && !start_phase) begin
        foreach (outstanding[k]) begin
          if (outstanding[k].tag == ack_tag) begin
            hit       = outstanding[k];
            hit_index = k;
          end
        end
        ack_hit = (hit != null);
        ack_bad = !ack_hit;
      end

      boundary = boundary_next;
      frame    = 1'b0;

      // Boundary
      if (boundary) begin
        boundaries++;
        previous_boundary_cycle = boundary_cycle;
        boundary_cycle = cycle;
        slot_number = first_boundary ? 0 : (slot_number + 1) % SLOT_SPACE;
        first_boundary = 1'b0;
        since_boundary = 0;

        frame = enable && (start_pending || (frame_slot + 1 >= int'(cfg.frame_len)));
        if (frame) begin
          frame_slot = 0;
        end else if (frame_slot < 65535) begin
          frame_slot++;
        end

        if (frame && awaiting) begin
          if (!delivered) next_late_matching = 1'b1;
          awaiting  = 1'b0;
          delivered = 1'b0;
        end

        // Command from the changes of earlier boundaries, none before the
        // start boundary
        if (!cmd_waiting && ((in_pending | out_pending) != '0) && (start_marked || !start_phase))
            begin
          if (outstanding.size() < TAG_SPACE) begin
            cmd_waiting    = 1'b1;
            cmd_conn_valid = map_valid;
            for (int p = 0; p < N_PORTS; p++) cmd_conn_output[p] = map_output[p];
            cmd_in_mask  = in_pending;
            cmd_out_mask = out_pending;
            cmd_tag      = next_tag;
            in_pending   = '0;
            out_pending  = '0;
            if ((next_tag == 0) && (cmd_in_mask == '1) && (map_valid == '0)) seen_start_commands++;
          end else begin
            seen_full_window++;
          end
        end

        // Ports leaving the busy state
        for (int p = 0; p < N_PORTS; p++) begin
          if (in_busy[p] && !in_pending[p] && !(cmd_waiting && cmd_in_mask[p]) && may_leave(
                  in_command[p]
              )) begin
            if (guard_boundaries() < in_command[p].accept_guard) seen_guard_shortened++;
            if (guard_boundaries() > in_command[p].accept_guard) seen_guard_lengthened++;
            in_busy[p]    = 1'b0;
            in_command[p] = null;
            seen_leaves++;
          end
          if (out_busy[p] && !out_pending[p] && !(cmd_waiting && cmd_out_mask[p]) && may_leave(
                  out_command[p]
              )) begin
            out_busy[p]    = 1'b0;
            out_command[p] = null;
          end
          if (in_busy[p] && (in_command[p] != null) && in_command[p].skipped) seen_stuck_ports++;
          if (in_busy[p] && in_pending[p] && !(cmd_waiting && cmd_in_mask[p]) && may_leave(
                  in_command[p]
              )) begin
            seen_held_pending++;
          end
        end

        // Changes of this boundary
        in_changed  = '0;
        out_changed = '0;
        if (change_valid && (!change_at_frame || frame)) begin
          apply_change(in_changed, out_changed);
          if (change_at_frame) begin
            next_matching = 1'b1;
            next_pairs    = $countones(change_pair);
          end
          change_valid = 1'b0;
        end
        // Resend of this boundary, including a pulse in the boundary cycle
        resend_mark = resend_request || resend_live;
        if (resend_mark) begin
          in_changed  = '1;
          out_changed = '1;
          if (resend_live && !resend_request) seen_resend_at_boundary++;
          if (outstanding.size() != 0) seen_resend_retire++;
          if (outstanding.size() == TAG_SPACE) seen_resend_full_window++;
        end
        resend_request = 1'b0;
        // First boundary at or past slot ACK_TIMEOUT, in case the value moved
        if (start_phase && !start_marked && (slot_number >= int'(cfg.ack_timeout))) begin
          in_changed   = '1;
          out_changed  = '1;
          start_marked = 1'b1;
        end
        if (((in_changed | out_changed) != '0)
            && (cmd_waiting || ((in_pending | out_pending) != '0))) begin
          seen_merges++;
        end
        in_busy |= in_changed;
        out_busy |= out_changed;
        in_pending |= in_changed;
        out_pending |= out_changed;

        // Acknowledgment timeout
        if (!ack_hit && (outstanding.size() != 0)) begin
          quiet++;
          if (armed && (quiet >= int'(cfg.ack_timeout))) begin
            next_timeout = 1'b1;
            armed        = 1'b0;
          end
        end

        slot_enabled = enable;
      end

      // Outputs held low while rst_n is low
      exp_slot_start  = boundary && rst_n;
      exp_slot_count  = slot_number;
      exp_frame_start = frame && rst_n;
      exp_ev_frame    = frame && rst_n;

      // Serve cycle
      exp_req = '0;
      if ((since_boundary == 1) && live) exp_req = map_valid & ~in_busy;
      exp_grant_valid = (done && rst_n) ? granted : '0;

      exp_snap = (since_boundary == 1) && live
              && ((cfg.mode == MODE_GREEDY) || (cfg.mode == MODE_ITER))
              && (frame_slot == int'(cfg.frame_len) - int'(cfg.lookahead));

      // Frame matching delivered after its snapshot and before its boundary
      begin
        bit               result_valid;
        bit [N_PORTS-1:0] result_pair;
        if (snap_mode == MODE_ITER) begin
          result_valid = iter_valid;
          result_pair  = iter_pair;
        end else begin
          result_valid = greedy_valid;
          result_pair  = greedy_pair;
        end
        if (awaiting && !delivered && !frame && result_valid) begin
          delivered       = 1'b1;
          change_valid    = 1'b1;
          change_at_frame = 1'b1;
          change_pair     = result_pair;
          for (int p = 0; p < N_PORTS; p++) begin
            change_output[p] = (snap_mode == MODE_ITER) ? iter_output[p] : greedy_output[p];
          end
        end
      end

      // Asynchronous link
      active         = live && (cfg.mode == MODE_ASYNC);
      exp_active     = active;
      exp_load_locks = active && !active_last;
      active_last    = active;
      if (active && connect_valid) begin
        change_valid    = 1'b1;
        change_at_frame = 1'b0;
        change_pair     = connect;
        for (int p = 0; p < N_PORTS; p++) change_output[p] = connect_output[p];
      end

      if (exp_snap) begin
        awaiting  = 1'b1;
        delivered = 1'b0;
        snap_mode = cfg.mode;
      end

      // Command on the channel in this cycle
      exp_cmd_valid      = cmd_waiting && rst_n;
      exp_cmd_conn_valid = cmd_conn_valid;
      exp_cmd_in_mask    = cmd_in_mask;
      exp_cmd_out_mask   = cmd_out_mask;
      exp_cmd_tag        = cmd_tag;
      for (int p = 0; p < N_PORTS; p++) exp_cmd_conn_output[p] = cmd_conn_output[p];

      // Acknowledgment effects
      if (ack_hit) begin
        bit late;
        late = 1'b0;
        for (int p = 0; p < N_PORTS; p++) begin
          if ((in_command[p] == hit) || (out_command[p] == hit)) begin
            if ((boundaries - hit.accept_boundary) >= guard_boundaries()) late = 1'b1;
          end
        end
        hit.acked     = 1'b1;
        hit.ack_cycle = cycle;
        for (int k = 0; k < hit_index; k++) outstanding[k].skipped = 1'b1;
        next_ack      = 1'b1;
        next_late_ack = late;
        next_skipped  = hit_index;
        repeat (hit_index + 1) void'(outstanding.pop_front());
        quiet = 0;
        armed = 1'b1;
      end else if (outstanding.size() == 0) begin
        quiet = 0;
      end
      next_bad_ack = ack_bad;

      // A resend retires what is still outstanding, without an acknowledgment,
      // and arms the timeout again
      if (resend_mark) begin
        outstanding.delete();
        quiet = 0;
        armed = 1'b1;
      end

      // Acceptance
      exp_accept = cmd_waiting && ready && rst_n;
      if (exp_accept) begin
        rz_command command;
        command                 = new();
        command.tag             = cmd_tag;
        command.accept_boundary = boundaries;
        command.accept_guard    = guard_boundaries();
        for (int p = 0; p < N_PORTS; p++) begin
          if (cmd_in_mask[p]) in_command[p] = command;
          if (cmd_out_mask[p]) out_command[p] = command;
        end
        outstanding.push_back(command);
        next_tag     = (next_tag + 1) % TAG_SPACE;
        cmd_waiting  = 1'b0;
        start_phase  = 1'b0;
        next_command = 1'b1;
      end

      // Next cycle
      if (!rst_n) begin
        reset_state();
      end else begin
        if (boot) begin
          boot           = 1'b0;
          boundary_next  = 1'b1;
          first_boundary = 1'b1;
        end else begin
          boundary_next = (since_boundary + 1 >= int'(cfg.slot_len));
        end
        since_boundary++;
        if (!enable) begin
          start_pending = 1'b1;
        end else if (frame) begin
          start_pending = 1'b0;
        end
        resend_request |= resend_live && !boundary;
      end
      cycle++;
    endfunction

  endclass

endpackage
