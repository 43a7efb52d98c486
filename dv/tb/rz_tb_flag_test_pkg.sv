// =============================================================================
// rz_tb_flag_test_pkg.sv : Flag deadline and wait bound tests
// =============================================================================

package rz_tb_flag_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_reg_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // VOQ flags
  // ---------------------------------------------------------------------------
  localparam int FLAG_URGENT = 0;
  localparam int FLAG_SS_SAT = 1;
  localparam int FLAG_HS_SAT = 2;
  localparam int FLAG_COUNT = 3;

  // Hidden: the condition holds but the key does not show the flag, so the
  // cycle of its setting cannot be seen
  typedef enum int {
    FLAG_CLEAR,
    FLAG_PENDING,
    FLAG_SET,
    FLAG_HIDDEN
  } flag_state_e;

  function automatic string flag_name(int flag);
    case (flag)
      FLAG_URGENT: return "URGENT";
      FLAG_SS_SAT: return "SS_SAT";
      default:     return "HS_SAT";
    endcase
  endfunction


  // Shared with the flag monitor, which fills it every cycle while on is set
  class rz_tb_flag_log;
    bit     on;
    int     age_limit;
    int     d_flag;
    int     d_snap;
    longint boundary_cycle;
    int     slot_number;

    // Flags open at one chosen cycle, and the sorter state inside a window
    longint mark_cycle;
    int     open_at_mark;
    int     due_together;
    bit     window_on;
    longint window_cycles;
    longint hold_cycles;
    longint all_full_cycles;
    longint any_full_cycles;

    // Greedy snapshot holds seen at the ports, from any test
    longint holds_checked;
    longint hold_checks;
    longint holds_ended;
    longint holds_after_full;
    longint hold_shortest;
    longint hold_longest;

    longint opened            [FLAG_COUNT];
    longint measured          [FLAG_COUNT];
    longint late              [FLAG_COUNT];
    longint unobserved        [FLAG_COUNT];
    longint worst_delay       [FLAG_COUNT];
    longint worst_allowed     [FLAG_COUNT];
    string  worst_where       [FLAG_COUNT];
    string  late_notes        [         $];

    // Flag windows against the greedy snapshots inside them
    longint snapshots_seen;
    longint beyond_d_flag;
    int     most_counted;
    longint least_slack;
    string  least_slack_where;

    function new();
      on = 0;
      age_limit = 4096;
      d_flag = 0;
      d_snap = 0;
      boundary_cycle = -1;
      slot_number = 0;
      mark_cycle = -1;
      open_at_mark = -1;
      due_together = 0;
      snapshots_seen = 0;
      beyond_d_flag = 0;
      most_counted = 0;
      least_slack = -1;
      least_slack_where = "none";
      window_on = 0;
      window_cycles = 0;
      hold_cycles = 0;
      all_full_cycles = 0;
      any_full_cycles = 0;
      holds_checked = 0;
      hold_checks = 0;
      holds_ended = 0;
      holds_after_full = 0;
      hold_shortest = -1;
      hold_longest = -1;
      for (int f = 0; f < FLAG_COUNT; f++) begin
        opened[f] = 0;
        measured[f] = 0;
        late[f] = 0;
        unobserved[f] = 0;
        worst_delay[f] = -1;
        worst_allowed[f] = -1;
        worst_where[f] = "none";
      end
    endfunction

    // Allowed is the window of the flag with the snapshots counted up to its
    // setting
    function void record(int flag, longint delay, longint allowed, int counted, int input_port,
                         int output_port, longint since);
      string where;
      where =
          $sformatf("VOQ (%0d,%0d) from the boundary in cycle %0d", input_port, output_port, since);
      measured[flag]++;
      if (delay > d_flag) beyond_d_flag++;
      if (counted > most_counted) most_counted = counted;
      if (delay > worst_delay[flag]) begin
        worst_delay[flag]   = delay;
        worst_allowed[flag] = allowed;
        worst_where[flag]   = where;
      end
      if (least_slack_where == "none" || allowed - delay < least_slack) begin
        least_slack = allowed - delay;
        least_slack_where =
            $sformatf("%s of %s, %0d of %0d cycles", flag_name(flag), where, delay, allowed);
      end
    endfunction

    function void note_late(int flag, int input_port, int output_port, longint since,
                            longint cycle);
      late[flag]++;
      if (late_notes.size() < 8)
        late_notes.push_back($sformatf(
                             "%s of VOQ (%0d,%0d): condition from the boundary in cycle %0d, still clear in cycle %0d",
                             flag_name(
                                 flag
                             ),
                             input_port,
                             output_port,
                             since,
                             cycle
                             ));
    endfunction

    function longint late_total();
      return late[FLAG_URGENT] + late[FLAG_SS_SAT] + late[FLAG_HS_SAT];
    endfunction
  endclass

  rz_tb_flag_log flag_log_handle;

  function automatic rz_tb_flag_log flag_log();
    if (flag_log_handle == null) flag_log_handle = new();
    return flag_log_handle;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  class rz_tb_flag_test extends rz_tb_reg_test;

    rz_tb_flag_log flags;
    int            next_port[MAX_PORTS];

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
      flags = flag_log();
      foreach (next_port[i]) next_port[i] = 0;
    endfunction

    virtual task run_test();
      case (test_name)
        "flag_deadline":       test_flag_deadline(0);
        "flag_deadline_hold":  test_flag_deadline(1);
        "flag_deadline_short": test_flag_deadline_short();
        "wait_bound_greedy":   test_wait_bound(MODE_GREEDY);
        "wait_bound_iter":     test_wait_bound(MODE_ITERATIVE);
        "wait_bound_async":    test_wait_bound(MODE_ASYNC);
        default:               super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Report load
    // -------------------------------------------------------------------------
    // One VOQ per input takes the head stamp near saturation
    function bit stamp_voq(int input_port, int output_port);
      return output_port == (input_port + n_ports / 2) % n_ports;
    endfunction

    function int next_load_port(int input_port);
      int port;
      port = next_port[input_port];
      if (stamp_voq(input_port, port)) port = (port + 1) % n_ports;
      next_port[input_port] = (port + 1) % n_ports;
      return port;
    endfunction

    // A slot's worth of reports stays queued on every input, so each input
    // presents one in every cycle in which it is not stopped. Every report
    // changes a key: an arrival under the length weight, a head report with
    // a new stamp under the age weight.
    function void keep_reports_flowing(bit head_reports);
      int waiting;
      int port;
      int stamp;
      for (int i = 0; i < n_ports; i++) begin
        waiting = shared.reports_waiting[i] + shared.requests[i].size();
        while (waiting < int'(shared.active_cfg.slot_len)) begin
          port = next_load_port(i);
          if (head_reports) begin
            stamp = (flags.slot_number - 1 - (port % 2)) & ((1 << SLOT_W) - 1);
            raw_report(i, report_word(KIND_HEAD, port, stamp));
          end else begin
            preload(i, port, 1);
          end
          waiting++;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Flag deadline
    // -------------------------------------------------------------------------
    // Slot, relative to the target, in which the URGENT condition of a VOQ
    // begins. Half of the VOQs of every input fall due at the target itself,
    // and the others in the slots around it, back to D_FLAG before it.
    function int due_offset(int input_port, int output_port, int reach_slots);
      int k;
      k = (output_port - input_port + n_ports) % n_ports;
      case (k % 8)
        0, 1, 2, 3: return 0;
        4, 5:       return -1;
        6:          return -(2 + (k / 8) % (reach_slots - 1));
        default:    return 1 + (k / 8) % 2;
      endcase
    endfunction

    // Each VOQ is filled AGE_LIMIT slots before its due slot. The target slot
    // is the weight change, where the sorter reinserts every entry, or in
    // the hold variant the snapshot slot of a greedy frame. One VOQ per
    // input gets a head stamp that saturates just after the target. From
    // D_FLAG before the target to D_FLAG after it every input reports at the
    // highest rate, and every input is served in each slot in which its port
    // is not busy. The flag monitor times every flag on the key bus.
    //
    // A weight change skips the next greedy snapshot, and the reinsertion is
    // over long before the next one, so the two never overlap. The hold
    // variant puts the same load across a snapshot that is taken.
    task test_flag_deadline(bit at_hold);
      cfg_t   cfg;
      cfg_t   changed;
      int     slot_len;
      int     lookahead;
      int     frame_len;
      int     reach_slots;
      int     groups;
      int     target_offset;
      int     fill_cells;
      int     stamp;
      int     slot_number;
      longint first_abs;
      longint first_cycle;
      longint target_abs;
      longint fill_abs;
      longint load_from;
      longint load_to;
      longint end_abs;

      slot_len = MIN_SLOT_LEN;
      reach_slots = ceil_div(d_flag(n_ports), slot_len);
      groups = reach_slots + 3;
      lookahead = min_lookahead(MODE_GREEDY, slot_len);
      frame_len = (2 * groups > 32) ? 2 * groups : 32;
      target_offset = at_hold ? 2 * frame_len - lookahead : frame_len;
      fill_cells = 4 * frame_len;

      cfg = make_config(MODE_GREEDY, at_hold ? WEIGHT_AGE : WEIGHT_LENGTH, slot_len, frame_len, 1,
                        lookahead);
      cfg.age_limit = 16'(target_offset - groups + 1);

      flags.on = 1;
      flags.age_limit = int'(cfg.age_limit);
      flags.d_flag = d_flag(n_ports);
      flags.d_snap = d_snap(n_ports);
      bring_up();
      program_config(cfg);
      fabric_in_time(0);
      enable_scheduler(MODE_GREEDY, int'(cfg.weight));
      wait_frame();
      first_abs = shared.last_frame_abs;
      first_cycle = shared.last_frame_cycle;
      target_abs = first_abs + target_offset;
      flags.mark_cycle = first_cycle + longint'(target_offset) * slot_len;
      if (!at_hold) begin
        changed = shared.shadow_cfg;
        changed.weight = 1'(WEIGHT_AGE);
        write_shadows(changed);
      end

      fill_abs  = first_abs + 2;
      load_from = target_abs - reach_slots - 1;
      load_to   = target_abs + reach_slots + 4;
      end_abs   = load_to + reach_slots + 2;
      while (shared.abs_slot < end_abs) begin
        wait_boundary();
        if (shared.last_boundary != first_cycle +
            (shared.abs_slot - first_abs) * longint'(slot_len))
          $fatal(1, "slot boundary off the fixed slot length");

        // Fill, at a random cycle early in the slot to vary the sweep phase
        if (shared.abs_slot >= fill_abs && shared.abs_slot < fill_abs + groups) begin
          wait_cycles(rng.range(0, 3));
          for (int i = 0; i < n_ports; i++) begin
            for (int j = 0; j < n_ports; j++) begin
              if (!stamp_voq(
                      i, j
                  ) && due_offset(
                      i, j, reach_slots
                  ) + reach_slots == int'(shared.abs_slot - fill_abs))
                preload(i, j, fill_cells);
            end
          end
        end

        // Head stamps that saturate one or two slots after the target
        if (shared.abs_slot == target_abs - 3) begin
          for (int i = 0; i < n_ports; i++) preload(i, (i + n_ports / 2) % n_ports, fill_cells);
        end
        if (shared.abs_slot == target_abs - 2) begin
          slot_number = flags.slot_number;
          for (int i = 0; i < n_ports; i++) begin
            stamp = (slot_number + 2 + 1 + (i % 2) - SAT_AGE) & ((1 << SLOT_W) - 1);
            raw_report(i, report_word(KIND_HEAD, (i + n_ports / 2) % n_ports, stamp));
          end
        end

        flags.window_on = shared.abs_slot >= load_from && shared.abs_slot < load_to;
        if (flags.window_on) keep_reports_flowing(at_hold || shared.abs_slot >= target_abs);
      end
      flags.window_on = 0;
      report_flags(at_hold ? "flag_hold" : "flag");

      // The stimulus reached what it aims at
      if (flags.measured[FLAG_URGENT] == 0) $fatal(1, "no URGENT flag was timed");
      if (flags.open_at_mark < n_ports)
        $fatal(1, "only %0d flag windows open at the target slot", flags.open_at_mark);
      if (at_hold && flags.hold_cycles == 0) $fatal(1, "no snapshot hold inside the report load");
      if (at_hold && flags.hold_checks == 0)
        $fatal(1, "no snapshot hold checked for flag settings");
      if (!at_hold && flags.all_full_cycles == 0)
        $fatal(1, "no cycle with every input at its backlog limit after the weight change");

      if (flags.late_total() > 0) begin
        foreach (flags.late_notes[k]) $display("late flag: %s", flags.late_notes[k]);
        write_results();
        $fatal(1, "%0d flags set later than their windows", flags.late_total());
      end
      flags.on = 0;
      finish_run();
    endtask

    function void report_flags(string key);
      longint worst;
      worst = -1;
      for (int f = 0; f < FLAG_COUNT; f++) begin
        if (flags.worst_delay[f] > worst) worst = flags.worst_delay[f];
        figure($sformatf("%s_%s_timed", key, flag_name(f)), $sformatf("%0d", flags.measured[f]));
        figure($sformatf("%s_%s_worst_delay_cycles", key, flag_name(f)), $sformatf(
               "%0d", flags.worst_delay[f]));
        figure($sformatf("%s_%s_window_of_worst_cycles", key, flag_name(f)), $sformatf(
               "%0d", flags.worst_allowed[f]));
        result($sformatf("%s_%s_worst_at", key, flag_name(f)), flags.worst_where[f]);
        result($sformatf("%s_%s_unobserved", key, flag_name(f)), $sformatf(
               "%0d", flags.unobserved[f]));
        figure($sformatf("%s_%s_late", key, flag_name(f)), $sformatf("%0d", flags.late[f]));
      end
      figure({key, "_worst_delay_cycles"}, $sformatf("%0d", worst));
      figure({key, "_d_flag_cycles"}, $sformatf("%0d", flags.d_flag));
      figure({key, "_greedy_snapshots"}, $sformatf("%0d", flags.snapshots_seen));
      figure({key, "_most_snapshots_in_window"}, $sformatf("%0d", flags.most_counted));
      figure({key, "_timed_beyond_d_flag"}, $sformatf("%0d", flags.beyond_d_flag));
      figure({key, "_least_slack_cycles"}, $sformatf("%0d", flags.least_slack));
      result({key, "_least_slack_at"}, flags.least_slack_where);
      figure({key, "_age_limit_slots"}, $sformatf("%0d", flags.age_limit));
      figure({key, "_open_at_target"}, $sformatf("%0d", flags.open_at_mark));
      result({key, "_load_cycles"}, $sformatf("%0d", flags.window_cycles));
      result({key, "_hold_cycles"}, $sformatf("%0d", flags.hold_cycles));
      result({key, "_all_inputs_full_cycles"}, $sformatf("%0d", flags.all_full_cycles));
      result({key, "_any_input_full_cycles"}, $sformatf("%0d", flags.any_full_cycles));
      result({key, "_holds_checked"}, $sformatf("%0d", flags.holds_checked));
      result({key, "_hold_checks"}, $sformatf("%0d", flags.hold_checks));
      result({key, "_holds_ended"}, $sformatf("%0d", flags.holds_ended));
      result({key, "_holds_after_full_backlog"}, $sformatf("%0d", flags.holds_after_full));
      figure({key, "_hold_shortest_cycles"}, $sformatf("%0d", flags.hold_shortest));
      figure({key, "_hold_longest_cycles"}, $sformatf("%0d", flags.hold_longest));
    endfunction

    // -------------------------------------------------------------------------
    // Flag deadline at the shortest greedy frames
    // -------------------------------------------------------------------------
    // Slot length whose legal greedy frame is the shortest in cycles, with the
    // smallest lookahead and K = m + 1
    function int shortest_frame_slot_len();
      int best_len;
      int best_cycles;
      int cycles;
      best_len = MIN_SLOT_LEN;
      best_cycles = -1;
      for (int t = MIN_SLOT_LEN; t <= g_bound(n_ports) + 2; t++) begin
        cycles = (min_lookahead(MODE_GREEDY, t) + 1) * t;
        if (best_cycles < 0 || cycles < best_cycles) begin
          best_cycles = cycles;
          best_len = t;
        end
      end
      return best_len;
    endfunction

    // Every VOQ of the even inputs is filled in one slot just after the
    // snapshot slot, so that all URGENT conditions of such an input begin at
    // one boundary, before any of these VOQs can be served. A greedy snapshot
    // follows every K x SLOT_LEN cycles, less than D_FLAG + G_BOUND + 8, so
    // each window counts two snapshots or more. Every input reports at the
    // highest rate from just before the due slot to D_FLAG after it, and the
    // run lasts past the longest lengthened window of the interface
    // specification (section 14.1). The flag monitor holds every flag to its
    // own lengthened window.
    task test_flag_deadline_short();
      cfg_t   cfg;
      int     slot_len;
      int     lookahead;
      int     frame_len;
      int     frame_cycles;
      int     reach_slots;
      int     longest;
      int     fill_cells;
      longint first_abs;
      longint first_cycle;
      longint fill_abs;
      longint due_abs;
      longint load_from;
      longint load_to;
      longint end_abs;

      slot_len = shortest_frame_slot_len();
      lookahead = min_lookahead(MODE_GREEDY, slot_len);
      frame_len = lookahead + 1;
      frame_cycles = frame_len * slot_len;
      if (frame_cycles >= d_flag(n_ports) + g_bound(n_ports) + 8)
        $fatal(1, "frame of %0d cycles lengthens no flag window", frame_cycles);
      reach_slots = ceil_div(d_flag(n_ports), slot_len);
      fill_cells = 64;

      cfg = make_config(MODE_GREEDY, WEIGHT_LENGTH, slot_len, frame_len, 1, lookahead);
      cfg.age_limit = 16'(frame_len);
      longest = int'(flag_window_cycles(cfg, n_ports));

      flags.on = 1;
      flags.age_limit = int'(cfg.age_limit);
      flags.d_flag = d_flag(n_ports);
      flags.d_snap = d_snap(n_ports);
      bring_up();
      program_config(cfg);
      fabric_in_time(0);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frame();
      first_abs = shared.last_frame_abs;
      first_cycle = shared.last_frame_cycle;

      // The snapshot slot is f = 1, and its matching is applied two frames
      // after the fill, later than the due slot
      fill_abs = first_abs + 2;
      due_abs = fill_abs + cfg.age_limit;
      load_from = due_abs - 2;
      load_to = due_abs + reach_slots + 4;
      end_abs = due_abs + ceil_div(longest, slot_len) + 2;
      flags.mark_cycle = first_cycle + (due_abs - first_abs) * longint'(slot_len);

      while (shared.abs_slot < end_abs) begin
        wait_boundary();
        if (shared.last_boundary != first_cycle +
            (shared.abs_slot - first_abs) * longint'(slot_len))
          $fatal(1, "slot boundary off the fixed slot length");
        if (shared.abs_slot == fill_abs) begin
          for (int i = 0; i < n_ports; i += 2) begin
            for (int j = 0; j < n_ports; j++) preload(i, j, fill_cells);
          end
        end
        flags.window_on = shared.abs_slot >= load_from && shared.abs_slot < load_to;
        if (flags.window_on) keep_reports_flowing(0);
      end
      flags.window_on = 0;
      report_flags("flag_short");
      figure("flag_short_slot_len", $sformatf("%0d", slot_len));
      figure("flag_short_frame_len", $sformatf("%0d", frame_len));
      figure("flag_short_lookahead", $sformatf("%0d", lookahead));
      figure("flag_short_d_snap_cycles", $sformatf("%0d", flags.d_snap));
      figure("flag_short_longest_window_cycles", $sformatf("%0d", longest));
      figure("flag_short_due_together", $sformatf("%0d", flags.due_together));

      // The stimulus reached what it aims at
      if (flags.measured[FLAG_URGENT] == 0) $fatal(1, "no URGENT flag was timed");
      if (flags.due_together < n_ports)
        $fatal(1, "at most %0d VOQs of one input fell due at the due boundary", flags.due_together);
      if (flags.most_counted < 2) $fatal(1, "no timed flag window held two greedy snapshots");

      if (flags.late_total() > 0) begin
        foreach (flags.late_notes[k]) $display("late flag: %s", flags.late_notes[k]);
        write_results();
        $fatal(1, "%0d flags set later than their lengthened windows", flags.late_total());
      end
      flags.on = 0;
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Wait bound
    // -------------------------------------------------------------------------
    // Saturated uniform load with every cell checked against the wait bound
    // of its mode and queue position. The run lasts longer than the bound of
    // a cell with nothing ahead of it, and the queues then drain with the
    // check still on, so no cell leaves unchecked.
    task test_wait_bound(int mode);
      cfg_t   cfg;
      string  key;
      longint bound_empty;
      longint run_slots;
      longint limit;
      int     deepest;

      case (mode)
        MODE_GREEDY: begin
          key = "wait_bound_greedy";
          cfg = make_config(mode, WEIGHT_LENGTH, 16, 32, 4, min_lookahead(mode, 16));
        end
        MODE_ITERATIVE: begin
          key = "wait_bound_iter";
          cfg = make_config(mode, WEIGHT_LENGTH, 16, 16, 2, min_lookahead(mode, 16));
          cfg.lfsr_seed = 32'(rng.next()) | 32'h1;
        end
        default: begin
          key = "wait_bound_async";
          cfg = make_config(mode, WEIGHT_LENGTH, 16, 32, 2, 1);
          cfg.service_cap = 16'd8;
          cfg.threshold = 16'd2;
        end
      endcase
      cfg.age_limit = 16'd32;
      if (mode != MODE_ASYNC && cfg.lookahead > cfg.frame_len - cfg.guard_len)
        $fatal(1, "%s: m > K - L leaves the assumptions of the bound", key);
      bound_empty = wait_bound(cfg, n_ports, 0);
      if (bound_empty >= SAT_AGE) $fatal(1, "%s: bound reaches SAT_AGE", key);
      run_slots = bound_empty + bound_empty / 4;
      if (run_slots < 3000) run_slots = 3000;

      bring_up();
      program_config(cfg);
      fabric_in_time(2);
      enable_scheduler(mode, WEIGHT_LENGTH);
      shared.bound_from_abs = 0;
      shared.bound_on = 1;
      set_traffic(0.95, PATTERN_UNIFORM);
      wait_slots(int'(run_slots));
      stop_traffic();

      deepest = 0;
      for (int i = 0; i < n_ports; i++) begin
        for (int j = 0; j < n_ports; j++) begin
          if (shared.held_per_output[i][j] > deepest) deepest = shared.held_per_output[i][j];
        end
      end
      limit = shared.abs_slot + wait_bound(cfg, n_ports, deepest);
      while (cells_in_line_cards() > 0) begin
        wait_slots(16);
        if (shared.abs_slot > limit)
          $fatal(1, "%s: %0d cells still held past the bound", key, cells_in_line_cards());
      end
      shared.bound_on = 0;
      if (shared.bound_checked == 0) $fatal(1, "%s: no cell checked", key);
      figure({key, "_cells_checked"}, $sformatf("%0d", shared.bound_checked));
      figure({key, "_worst_wait_slots"}, $sformatf("%0d", shared.bound_worst_wait));
      figure({key, "_bound_of_worst_slots"}, $sformatf("%0d", shared.bound_of_worst));
      figure({key, "_smallest_bound_slots"}, $sformatf("%0d", shared.bound_smallest));
      figure({key, "_closest_wait_slots"}, $sformatf("%0d", shared.bound_closest_wait));
      figure({key, "_closest_bound_slots"}, $sformatf("%0d", shared.bound_closest_limit));
      figure({key, "_run_slots"}, $sformatf("%0d", run_slots));
      figure({key, "_deepest_queue_cells"}, $sformatf("%0d", deepest));
      finish_run();
    endtask

  endclass

endpackage
