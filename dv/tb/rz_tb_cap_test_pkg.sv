// =============================================================================
// rz_tb_cap_test_pkg.sv : Service cap and register rewrites under traffic
// =============================================================================

package rz_tb_cap_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_guard_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Locked-backlog runs
  // ---------------------------------------------------------------------------
  localparam int CAP_SLOT_LEN = 16;
  localparam int CAP_FRAME_LEN = 4;
  localparam int CAP_GUARD_LEN = 1;
  localparam int CAP_LOOKAHEAD = 3;
  localparam int CAP_ACK_TIMEOUT = 2;
  localparam int CAP_AGE_LIMIT = 61439;
  localparam int CAP_OPEN = 65535;
  localparam int BACKLOG_CELLS = 1000;

  // Grants a lock holds before the cap is lowered below its count
  localparam int LOCK_GRANTS_BEFORE = 3;

  // Frame set of the exit runs, legal in every mode (m x SLOT_LEN = 128)
  localparam int EXIT_FRAME_LEN = 10;
  localparam int EXIT_LOOKAHEAD = 8;

  // Counter reads wait for the round decision of the slot (section 9.3)
  localparam int READ_AFTER_BOUNDARY = 10;

  // With L = 1 a lock made in slot s changes the map at s + 1, its command
  // goes out at s + 2 and the ports leave the busy state at s + 3
  localparam int RECONFIGURE_SLOTS = 3;

  // SERVICE_CAP rewrites while the locks alternate
  localparam int CAP_REWRITES = 8;

  // Register rewrites
  localparam int REWRITE_ROUNDS = 8;
  localparam int REGISTER_COUNT = 10;
  localparam int NO_OUTPUT = -1;

  typedef enum int {
    EXIT_DISABLE,
    EXIT_ITERATIVE,
    EXIT_GREEDY
  } exit_e;

  class rz_tb_cap_test extends rz_tb_guard_test;

    // Grant runs seen at the ports, one per input: consecutive grants to one output
    bit     tracking;
    int     held_before        [MAX_PORTS] [MAX_PORTS];
    longint grants_before      [MAX_PORTS];
    int     run_output         [MAX_PORTS];
    int     run_length         [MAX_PORTS];
    longint run_first_slot     [MAX_PORTS];
    longint last_grant_slot    [MAX_PORTS];
    longint grants_counted     [MAX_PORTS];
    longint grants_from_slot;

    // Lock targets: once cap_now is set, every run must end after exactly
    // run_target grants, and each run that reaches it is one cap expiry. The
    // inputs then alternate between VOQs (i, i) and (i, i + 1), and an output
    // change after gap_from_slot must come gap_expected slots after the last
    // grant.
    int     cap_now;
    int     run_target         [MAX_PORTS];
    longint expiries_seen;
    longint runs_ended;
    longint gap_from_slot;
    int     gap_expected;
    longint gaps_checked;

    // Inputs at each applied cap: granted with a count at or above it, granted
    // below it, or reconnecting with a new lock
    longint locks_ended_at_cap;
    longint locks_run_on;
    longint locks_reconnecting;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
      tracking = 0;
      cap_now = 0;
      expiries_seen = 0;
      runs_ended = 0;
      gap_from_slot = -1;
      gap_expected = 0;
      gaps_checked = 0;
      locks_ended_at_cap = 0;
      locks_run_on = 0;
      locks_reconnecting = 0;
      grants_from_slot = 0;
    endfunction

    virtual task run_test();
      case (test_name)
        "async_cap_lowered":            test_async_cap_lowered();
        "async_cap_lowered_exit":       test_async_cap_lowered_exit();
        "rewrite_under_traffic_greedy": test_rewrite_under_traffic(MODE_GREEDY);
        "rewrite_under_traffic_iter":   test_rewrite_under_traffic(MODE_ITERATIVE);
        "rewrite_under_traffic_async":  test_rewrite_under_traffic(MODE_ASYNC);
        default:                        super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Grant tracker
    // -------------------------------------------------------------------------
    // A grant is seen as the line card's one-cell drop on the granted VOQ, in
    // the cycle in which its per-input grant count rises. Arrivals are only
    // ever preloaded onto VOQs that are not being served.
    task start_tracker();
      for (int i = 0; i < n_ports; i++) begin
        grants_before[i] = shared.grants_per_input[i];
        for (int j = 0; j < n_ports; j++) held_before[i][j] = shared.held_per_output[i][j];
        run_output[i] = NO_OUTPUT;
        run_length[i] = 0;
        run_first_slot[i] = -1;
        last_grant_slot[i] = -1;
        grants_counted[i] = 0;
        run_target[i] = 0;
      end
      tracking = 1;
      fork
        forever begin
          next_cycle();
          if (tracking) track_cycle();
        end
      join_none
    endtask

    function void track_cycle();
      int     granted;
      longint slot;
      slot = shared.abs_slot;
      for (int i = 0; i < n_ports; i++) begin
        granted = NO_OUTPUT;
        if (shared.grants_per_input[i] != grants_before[i]) begin
          if (shared.grants_per_input[i] != grants_before[i] + 1)
            $fatal(1, "tracker: input %0d shows two grants in one cycle", i);
          for (int j = 0; j < n_ports; j++) begin
            if (shared.held_per_output[i][j] == held_before[i][j] - 1) begin
              if (granted != NO_OUTPUT)
                $fatal(1, "tracker: grant of input %0d seen on two VOQs", i);
              granted = j;
            end
          end
          if (granted == NO_OUTPUT)
            $fatal(1, "tracker: grant of input %0d on no VOQ the line card holds", i);
        end
        grants_before[i] = shared.grants_per_input[i];
        for (int j = 0; j < n_ports; j++) held_before[i][j] = shared.held_per_output[i][j];
        if (granted != NO_OUTPUT) take_grant(i, granted, slot);
      end
      // Acknowledgments 1 to 8 cycles after each acceptance
      shared.ack_offset = rng.range(1, 8);
    endfunction

    function void take_grant(int i, int j, longint slot);
      if (slot >= grants_from_slot) grants_counted[i]++;
      if (j != run_output[i]) begin
        if (cap_now > 0 && run_output[i] != NO_OUTPUT) end_run(i, j, slot);
        run_output[i] = j;
        run_length[i] = 0;
        run_first_slot[i] = slot;
        run_target[i] = cap_now;
      end
      run_length[i]++;
      last_grant_slot[i] = slot;
      if (cap_now > 0) begin
        if (run_length[i] > run_target[i])
          $fatal(
              1,
              "input %0d: %0d grants in a row on output %0d from slot %0d, expected %0d",
              i,
              run_length[i],
              j,
              run_first_slot[i],
              run_target[i]
          );
        if (run_length[i] == run_target[i]) expiries_seen++;
      end
    endfunction

    // A lock ended: it held its target, and the input moved to its other VOQ
    function void end_run(int i, int j, longint slot);
      int other;
      runs_ended++;
      if (run_length[i] != run_target[i])
        $fatal(
            1,
            "input %0d: lock on output %0d ended after %0d grants, expected %0d",
            i,
            run_output[i],
            run_length[i],
            run_target[i]
        );
      other = (run_output[i] == i) ? (i + 1) % n_ports : i;
      if (j != other)
        $fatal(
            1, "input %0d moved from output %0d to %0d, expected %0d", i, run_output[i], j, other
        );
      if (gap_expected > 0 && gap_from_slot >= 0 && last_grant_slot[i] >= gap_from_slot) begin
        gaps_checked++;
        if (slot - last_grant_slot[i] != gap_expected)
          $fatal(
              1,
              "input %0d: first grant on output %0d in slot %0d, %0d slots after its last grant on output %0d, expected %0d",
              i,
              j,
              slot,
              slot - last_grant_slot[i],
              run_output[i],
              gap_expected
          );
      end
    endfunction

    // SERVICE_CAP applied at the boundary of the given slot, called once that
    // slot's grants are seen. A lock granted in that slot has counted the
    // grant, and the new cap ends it at once if the count has reached it
    // (section 9.2), so it holds max(count, cap) grants in all. A lock made
    // later holds cap grants.
    function void apply_cap(longint slot, int cap);
      int target;
      cap_now = cap;
      for (int i = 0; i < n_ports; i++) begin
        if (last_grant_slot[i] != slot) begin
          locks_reconnecting++;
          continue;
        end
        if (run_length[i] >= cap) locks_ended_at_cap++;
        else locks_run_on++;
        target = (run_length[i] > cap) ? run_length[i] : cap;
        if (run_target[i] > 0 && run_length[i] == run_target[i]) expiries_seen--;
        if (run_length[i] == target) expiries_seen++;
        run_target[i] = target;
      end
    endfunction

    function void count_grants_from(longint slot);
      grants_from_slot = slot;
      for (int i = 0; i < n_ports; i++) grants_counted[i] = 0;
    endfunction

    function longint total_counted();
      longint total;
      total = 0;
      for (int i = 0; i < n_ports; i++) total += grants_counted[i];
      return total;
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    function cfg_t locked_config();
      cfg_t cfg;
      cfg = make_config(MODE_ASYNC, WEIGHT_LENGTH, CAP_SLOT_LEN, CAP_FRAME_LEN, CAP_GUARD_LEN,
                        CAP_LOOKAHEAD);
      cfg.threshold = 16'd0;
      cfg.service_cap = 16'(CAP_OPEN);
      cfg.age_limit = 16'(CAP_AGE_LIMIT);
      cfg.ack_timeout = 16'(CAP_ACK_TIMEOUT);
      return cfg;
    endfunction

    task read_counter(int index, output longint value);
      logic [31:0] data;
      reg_read(counter_addr(index), data);
      value = longint'(data);
    endtask

    task expect_counter(int index, longint expected, string what);
      longint value;
      read_counter(index, value);
      if (value != expected)
        $fatal(1, "%s: %s = %0d, expected %0d", what, counter_name(index), value, expected);
    endtask

    // In the given cycle of the slot, after the slot's round is decided
    task wait_slot_cycle(int offset);
      wait_until_cycle(shared.last_boundary + offset);
    endtask

    // Returns in the cycle after the boundary, once the boundary is given
    task wait_boundary_cycle(longint cycle);
      wait_until_cycle(cycle + 1);
      if (shared.last_boundary != cycle)
        $fatal(1, "no slot boundary in cycle %0d (latest %0d)", cycle, shared.last_boundary);
    endtask

    // A shadow write completing mid-frame, applied at the returned boundary
    task write_mid_frame(logic [11:0] addr, logic [31:0] data, output longint applied_at);
      wait_frame();
      wait_cycles(2);
      reg_write(addr, data);
      applied_at = next_frame_cycle();
      if (shared.apb_complete_cycle >= applied_at)
        $fatal(1, "write to 0x%03h did not complete inside its frame", addr);
    endtask

    task write_set_mid_frame(cfg_t target, output longint applied_at);
      wait_frame();
      wait_cycles(2);
      write_shadows(target);
      applied_at = next_frame_cycle();
      if (shared.apb_complete_cycle >= applied_at) $fatal(1, "shadow writes crossed the boundary");
    endtask

    // Every input locked on VOQ (i, i) and granted there in its latest slots
    task wait_locked_runs(int grants, string what);
      longint limit;
      bit     ready;
      limit = shared.abs_slot + 200;
      do begin
        wait_boundary();
        ready = 1;
        for (int i = 0; i < n_ports; i++) begin
          if (run_output[i] != i || run_length[i] < grants) ready = 0;
        end
        if (shared.abs_slot > limit) $fatal(1, "%s: inputs not locked on VOQ (i, i)", what);
      end while (!ready);
    endtask

    function void expect_runs_on_own_output(longint slot, string what);
      for (int i = 0; i < n_ports; i++) begin
        if (run_output[i] != i || last_grant_slot[i] != slot)
          $fatal(
              1,
              "%s: input %0d last granted on output %0d in slot %0d, expected output %0d in slot %0d",
              what,
              i,
              run_output[i],
              last_grant_slot[i],
              i,
              slot
          );
      end
    endfunction

    // -------------------------------------------------------------------------
    // async_cap_lowered
    // -------------------------------------------------------------------------
    // Sections 9.2, 11.2 and 14.4: a lock whose grant count is at or above a
    // lowered SERVICE_CAP is released at its next check with a cap expiry,
    // and every later lock holds at most SERVICE_CAP grants.
    task test_async_cap_lowered();
      cfg_t   cfg;
      longint applied_at;
      longint boundary_slot;
      longint commands_before;
      longint expiries;
      longint releases;
      int     cap;
      bring_up();
      cfg = locked_config();
      program_config(cfg);
      shared.ack_delay_min = 0;
      shared.ack_delay_max = 0;
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      start_tracker();
      for (int i = 0; i < n_ports; i++) preload(i, i, BACKLOG_CELLS);
      wait_reports_sent();
      wait_locked_runs(LOCK_GRANTS_BEFORE, "first locks");

      // One backlog per input: every lock expires and locks its own connection again
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      expect_counter(CNT_CAP_EXPIRIES, 0, "open cap");
      expect_counter(CNT_RELEASES, 0, "open cap");
      write_mid_frame(REG_SERVICE_CAP, 32'd1, applied_at);
      reg_expect(REG_SERVICE_CAP + ACT_OFFSET, CAP_OPEN, "ACT_SERVICE_CAP before the boundary");
      commands_before = shared.commands_since_reset;
      wait_boundary_cycle(applied_at);
      boundary_slot = shared.abs_slot;
      count_grants_from(boundary_slot);
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      expect_runs_on_own_output(boundary_slot, "serve before the check");
      expect_counter(CNT_CAP_EXPIRIES, n_ports, "slot of the lowered cap");
      expect_counter(CNT_RELEASES, n_ports, "slot of the lowered cap");
      reg_expect(REG_SERVICE_CAP + ACT_OFFSET, 32'd1, "ACT_SERVICE_CAP after the boundary");
      repeat (6) begin
        longint slots;
        wait_boundary();
        wait_slot_cycle(READ_AFTER_BOUNDARY);
        slots = shared.abs_slot - boundary_slot + 1;
        expect_runs_on_own_output(shared.abs_slot, "locks of one grant");
        if (total_counted() != longint'(n_ports) * slots)
          $fatal(1, "cap 1: %0d grants in %0d slots", total_counted(), slots);
        expect_counter(CNT_CAP_EXPIRIES, total_counted(), "cap 1, one expiry per grant");
        expect_counter(CNT_RELEASES, total_counted(), "cap 1, one release per grant");
      end
      if (shared.commands_since_reset != commands_before)
        $fatal(1, "cap 1: a lock on the input's own connection sent a command");
      figure("cap_one_expiries", $sformatf("%0d", total_counted()));

      // Open cap again, then a second backlog on VOQ (i, i + 1)
      write_mid_frame(REG_SERVICE_CAP, CAP_OPEN, applied_at);
      wait_boundary_cycle(applied_at);
      count_grants_from(shared.abs_slot);
      for (int i = 0; i < n_ports; i++) preload(i, (i + 1) % n_ports, BACKLOG_CELLS);
      wait_reports_sent();
      wait_frames(3);
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      read_counter(CNT_CAP_EXPIRIES, expiries);
      read_counter(CNT_RELEASES, releases);
      if (expiries != releases) $fatal(1, "open cap: releases other than cap expiries");

      // Lowered below every running count: each input moves to its other VOQ
      cap = rng.range(2, 2 * CAP_FRAME_LEN);
      write_mid_frame(REG_SERVICE_CAP, 32'(cap), applied_at);
      commands_before = shared.commands_since_reset;
      wait_boundary_cycle(applied_at);
      boundary_slot = shared.abs_slot;

      // Grants of the lock counted before this slot's own serve
      for (int i = 0; i < n_ports; i++) begin
        if (grants_counted[i] < cap)
          $fatal(1, "input %0d holds %0d grants, below the new cap %0d", i, grants_counted[i], cap);
      end
      gap_from_slot = boundary_slot;
      gap_expected  = RECONFIGURE_SLOTS;
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      expect_runs_on_own_output(boundary_slot, "serve before the check");
      expiries_seen = 0;
      apply_cap(boundary_slot, cap);
      if (expiries_seen != n_ports)
        $fatal(1, "lowered cap: %0d locks at or above it", expiries_seen);
      expect_counter(CNT_CAP_EXPIRIES, expiries + n_ports, "lowered cap");
      expect_counter(CNT_RELEASES, releases + n_ports, "lowered cap");

      // Map change at the next boundary and its command at the one after
      wait_slots(2);
      for (int i = 0; i < n_ports; i++) begin
        if (last_grant_slot[i] != boundary_slot)
          $fatal(1, "input %0d granted while its new connection is made", i);
      end
      if (shared.commands_since_reset != commands_before + 1 ||
          shared.last_accept_cycle != shared.last_boundary)
        $fatal(
            1,
            "lowered cap: %0d commands at the move, the latest in cycle %0d",
            shared.commands_since_reset - commands_before,
            shared.last_accept_cycle
        );
      expect_full_masks("move to VOQ (i, i + 1)");
      for (int i = 0; i < n_ports; i++) begin
        if (!shared.phys_valid[i] || shared.phys_output[i] != (i + 1) % n_ports)
          $fatal(1, "move: input %0d connected to %0d", i, shared.phys_output[i]);
      end

      // Later locks alternate between the two VOQs with exactly cap grants each
      wait_slots(6 * (cap + RECONFIGURE_SLOTS));
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      if (runs_ended < 5 * n_ports) $fatal(1, "only %0d locks ended under the cap", runs_ended);
      expect_counter(CNT_CAP_EXPIRIES, expiries + expiries_seen, "later locks");
      expect_counter(CNT_RELEASES, releases + expiries_seen, "later locks");
      figure("lowered_cap", $sformatf("%0d", cap));

      // Cap rewritten up and down while locks run: a lock at or above the new
      // cap ends at its next check, one below it runs on to the new cap. A cap
      // of 1 and a raised cap come in every four rewrites, so that both cases
      // are met.
      locks_ended_at_cap = 0;
      locks_run_on = 0;
      locks_reconnecting = 0;
      for (int rewrite = 0; rewrite < CAP_REWRITES; rewrite++) begin
        int next_cap;
        if (rewrite % 4 == 0 && cap_now > 1) next_cap = 1;
        else if (rewrite % 4 == 1) next_cap = rng.range(cap_now + 1, cap_now + 2 * CAP_FRAME_LEN);
        else do next_cap = rng.range(1, 2 * CAP_FRAME_LEN); while (next_cap == cap_now);
        write_mid_frame(REG_SERVICE_CAP, 32'(next_cap), applied_at);
        wait_boundary_cycle(applied_at);
        boundary_slot = shared.abs_slot;
        wait_slot_cycle(READ_AFTER_BOUNDARY);
        apply_cap(boundary_slot, next_cap);
        expect_counter(CNT_CAP_EXPIRIES, expiries + expiries_seen, "cap rewritten");
        expect_counter(CNT_RELEASES, releases + expiries_seen, "cap rewritten");
        result($sformatf("cap_rewrite_%0d", rewrite), $sformatf("%0d", next_cap));
      end
      wait_slots(3 * (2 * CAP_FRAME_LEN + RECONFIGURE_SLOTS));
      wait_slot_cycle(READ_AFTER_BOUNDARY);
      expect_counter(CNT_CAP_EXPIRIES, expiries + expiries_seen, "after the rewrites");
      expect_counter(CNT_RELEASES, releases + expiries_seen, "after the rewrites");
      if (locks_ended_at_cap == 0 || locks_run_on == 0)
        $fatal(
            1,
            "cap rewrites: %0d locks ended at a new cap and %0d ran on",
            locks_ended_at_cap,
            locks_run_on
        );
      figure("cap_rewrite_locks_ended", $sformatf("%0d", locks_ended_at_cap));
      figure("cap_rewrite_locks_run_on", $sformatf("%0d", locks_run_on));
      figure("cap_rewrite_locks_reconnecting", $sformatf("%0d", locks_reconnecting));
      figure("cap_locks_ended", $sformatf("%0d", runs_ended));
      figure("cap_expiries_seen", $sformatf("%0d", expiries_seen));
      figure("cap_gaps_checked", $sformatf("%0d", gaps_checked));
      tracking = 0;
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // async_cap_lowered_exit
    // -------------------------------------------------------------------------
    // The boundary that applies the lowered SERVICE_CAP also leaves the mode.
    // The locks are dropped there with no check (sections 3.2, 9.1 and 11.2),
    // the connections stay, and a later entry locks every connected input
    // with a count of 0 under the new cap.
    task test_async_cap_lowered_exit();
      cfg_t   cfg;
      cfg_t   leave;
      longint applied_at;
      longint boundary_slot;
      longint commands_before;
      longint expiries;
      longint releases;
      longint expected;
      int     cap;
      exit_e  exits           [3] = '{EXIT_DISABLE, EXIT_ITERATIVE, EXIT_GREEDY};
      bring_up();
      cfg = locked_config();
      cfg.frame_len = 16'(EXIT_FRAME_LEN);
      cfg.lookahead = 16'(EXIT_LOOKAHEAD);
      program_config(cfg);
      shared.ack_delay_min = 0;
      shared.ack_delay_max = 0;
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      start_tracker();
      for (int i = 0; i < n_ports; i++) preload(i, i, BACKLOG_CELLS);
      wait_reports_sent();

      foreach (exits[k]) begin
        string what;
        what = exits[k].name();
        wait_locked_runs(LOCK_GRANTS_BEFORE, what);
        wait_slot_cycle(READ_AFTER_BOUNDARY);
        read_counter(CNT_CAP_EXPIRIES, expiries);
        read_counter(CNT_RELEASES, releases);

        // Lowered cap and mode exit at one boundary
        cap = rng.range(1, 3);
        leave = cfg;
        leave.service_cap = 16'(cap);
        case (exits[k])
          EXIT_DISABLE:   leave.enable = 1'b0;
          EXIT_ITERATIVE: leave.mode = 2'(MODE_ITERATIVE);
          default:        leave.mode = 2'(MODE_GREEDY);
        endcase
        write_set_mid_frame(leave, applied_at);
        commands_before = shared.commands_since_reset;
        wait_boundary_cycle(applied_at);
        boundary_slot = shared.abs_slot;
        count_grants_from(boundary_slot);
        wait_slots(2 * EXIT_FRAME_LEN + 1);
        wait_slot_cycle(READ_AFTER_BOUNDARY);
        if (shared.commands_since_reset != commands_before)
          $fatal(1, "%s: connections changed after the exit", what);
        for (int i = 0; i < n_ports; i++) begin
          if (!shared.phys_valid[i] || shared.phys_output[i] != i)
            $fatal(1, "%s: input %0d lost its connection", what, i);
          if (exits[k] == EXIT_DISABLE && grants_counted[i] != 0)
            $fatal(1, "%s: input %0d granted while disabled", what, i);
          if (exits[k] != EXIT_DISABLE && grants_counted[i] != 2 * EXIT_FRAME_LEN + 2)
            $fatal(
                1,
                "%s: input %0d granted %0d times in %0d slots over its kept connection",
                what,
                i,
                grants_counted[i],
                2 * EXIT_FRAME_LEN + 2
            );
        end
        expect_counter(CNT_CAP_EXPIRIES, expiries, {what, ": no check at the exit"});
        expect_counter(CNT_RELEASES, releases, {what, ": no check at the exit"});
        check_active(leave, {what, ": active set after the boundary"});

        // Entry under the lowered cap: every lock expires at its cap-th grant
        if (exits[k] == EXIT_DISABLE) begin
          enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
          applied_at = shared.last_frame_cycle;
        end else begin
          leave.mode = 2'(MODE_ASYNC);
          write_set_mid_frame(leave, applied_at);
          wait_boundary_cycle(applied_at);
        end
        boundary_slot = shared.abs_slot;
        count_grants_from(boundary_slot);
        wait_slots(2 * EXIT_FRAME_LEN);
        wait_slot_cycle(READ_AFTER_BOUNDARY);
        expected = 0;
        for (int i = 0; i < n_ports; i++) begin
          if (grants_counted[i] != 2 * EXIT_FRAME_LEN + 1)
            $fatal(
                1, "%s: input %0d granted %0d times after the entry", what, i, grants_counted[i]
            );
          expected += grants_counted[i] / cap;
        end
        expect_counter(CNT_CAP_EXPIRIES, expiries + expected, {what, ": locks after the entry"});
        expect_counter(CNT_RELEASES, releases + expected, {what, ": locks after the entry"});
        if (shared.commands_since_reset != commands_before)
          $fatal(1, "%s: a lock on the input's own connection sent a command", what);
        figure({"exit_", what, "_expiries_after_entry"}, $sformatf("%0d", expected));

        // Open cap for the next exit
        cfg = shared.shadow_cfg;
        cfg.service_cap = 16'(CAP_OPEN);
        write_set_mid_frame(cfg, applied_at);
        wait_boundary_cycle(applied_at);
      end
      tracking = 0;
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // rewrite_under_traffic
    // -------------------------------------------------------------------------
    // Every frame-boundary register of section 11.2 is rewritten up and down
    // at random legal values and random times, one write at a time, so that
    // every shadow set a boundary can see is legal (section 11.3). The trace
    // is checked by the reference model.
    function bit rewrite_value(cfg_t shadow, int reg_index, bit up, output cfg_t next);
      repeat (40) begin
        next = shadow;
        case (reg_index)
          0: next.slot_len = 16'(rng.range(16, 48));
          1: next.frame_len = 16'(rng.range(2, 24));
          2: next.guard_len = 16'(rng.range(1, 8));
          3: next.lookahead = 16'(rng.range(1, 23));
          4: next.threshold = 16'(rng.range(0, 6));
          5: next.service_cap = rng.percent(15) ? 16'(CAP_OPEN) : 16'(rng.range(1, 24));
          6: next.age_limit = rng.percent(15) ? 16'(SAT_AGE - 1) : 16'(rng.range(8, 400));
          7: next.ack_timeout = 16'(rng.range(1, 40));
          8: next.lfsr_seed = 32'(rng.next()) | 32'h1;
          default: next.weight = ~shadow.weight;
        endcase
        if (!cfg_legal(next, n_ports)) continue;
        if (up && register_value(next, reg_index) > register_value(shadow, reg_index)) return 1;
        if (!up && register_value(next, reg_index) < register_value(shadow, reg_index)) return 1;
      end
      return 0;
    endfunction

    function logic [11:0] register_addr(int reg_index);
      logic [11:0] addrs[REGISTER_COUNT] = '{
          REG_SLOT_LEN,
          REG_FRAME_LEN,
          REG_GUARD_LEN,
          REG_LOOKAHEAD,
          REG_THRESHOLD,
          REG_SERVICE_CAP,
          REG_AGE_LIMIT,
          REG_ACK_TIMEOUT,
          REG_LFSR_SEED,
          REG_CTRL
      };
      return addrs[reg_index];
    endfunction

    function longint unsigned register_value(cfg_t cfg, int reg_index);
      if (reg_index == 9) return longint'(cfg.weight);
      return longint'(cfg_read(cfg, register_addr(reg_index)));
    endfunction

    function string register_name(int reg_index);
      string names[REGISTER_COUNT] = '{
          "SLOT_LEN",
          "FRAME_LEN",
          "GUARD_LEN",
          "LOOKAHEAD",
          "THRESHOLD",
          "SERVICE_CAP",
          "AGE_LIMIT",
          "ACK_TIMEOUT",
          "LFSR_SEED",
          "WEIGHT"
      };
      return names[reg_index];
    endfunction

    task test_rewrite_under_traffic(int mode);
      cfg_t   cfg;
      cfg_t   next;
      int     order           [REGISTER_COUNT];
      int     ups             [REGISTER_COUNT];
      int     downs           [REGISTER_COUNT];
      int     boundary_writes;
      longint frame_at;
      bit     up;
      bring_up();
      cfg = small_config(mode, WEIGHT_LENGTH);
      cfg.threshold = 16'd2;
      cfg.service_cap = 16'd16;
      cfg.age_limit = 16'd128;
      if (mode == MODE_ITERATIVE) cfg.lfsr_seed = 32'(rng.next()) | 32'h1;
      program_config(cfg);

      // Acknowledgments within the slot of acceptance are in time for any L
      shared.ack_delay_min = 0;
      shared.ack_delay_max = 0;
      shared.ack_offset = 2;
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      for (int i = 0; i < n_ports; i++) if (i % 4 == 3) shared.traffic[i].pattern = PATTERN_HOTSPOT;
      enable_scheduler(mode, WEIGHT_LENGTH);
      wait_frames(2);
      foreach (ups[r]) begin
        ups[r]   = 0;
        downs[r] = 0;
      end
      boundary_writes = 0;

      for (int round = 0; round < REWRITE_ROUNDS; round++) begin
        foreach (order[r]) order[r] = r;
        order.shuffle();
        foreach (order[k]) begin
          int r;
          r  = order[k];
          up = (ups[r] <= downs[r]) ? 1'b1 : 1'b0;
          if (!rewrite_value(shared.shadow_cfg, r, up, next)) begin
            up = !up;
            if (!rewrite_value(shared.shadow_cfg, r, up, next)) continue;
          end

          // Random time, now and then completing in a frame boundary cycle
          if (rng.percent(15)) begin
            frame_at = next_frame_cycle();
            if (frame_at - now() < 4) frame_at += frame_cycles();
            wait_until_cycle(frame_at - 1);
          end else begin
            wait_cycles(rng.range(0, int'(frame_cycles())));
          end
          reg_write(register_addr(r), cfg_read(next, register_addr(r)));
          if (shared.last_frame_cycle == shared.apb_complete_cycle) boundary_writes++;
          if (up) ups[r]++;
          else downs[r]++;
        end
        wait_frame();
        wait_cycles(2);
        check_active(shared.active_cfg, $sformatf("active set after round %0d", round));
      end
      foreach (ups[r]) begin
        if (ups[r] == 0 || downs[r] == 0)
          $fatal(
              1, "%s rewritten %0d times up and %0d times down", register_name(r), ups[r], downs[r]
          );
        result($sformatf("rewrites_%s", register_name(r)), $sformatf(
               "%0d up, %0d down", ups[r], downs[r]));
      end
      figure("rewrites_in_boundary_cycle", $sformatf("%0d", boundary_writes));
      wait_frames(3);
      expect_grants_everywhere();
      finish_run();
    endtask

  endclass

endpackage
