// =============================================================================
// rz_tb_seq_test_pkg.sv : Reconfiguration sequencer corner tests
// =============================================================================

package rz_tb_seq_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_flag_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // Tag window of the fabric command channel
  localparam int WINDOW_SIZE = 64;

  // Full-window test: delay of the first acknowledgment and cells per VOQ
  localparam int FILL_SLOTS = 5 * WINDOW_SIZE;
  localparam int FILL_CELLS = 4;

  class rz_tb_seq_test extends rz_tb_flag_test;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
    endfunction

    virtual task run_test();
      case (test_name)
        "resend_slot_end":        test_resend_slot_end();
        "guard_rewrite_boundary": test_guard_rewrite_boundary();
        "resend_window_full":     test_resend_window_full();
        "resend_before_start":    test_resend_before_start();
        "ack_timeout_count":      test_ack_timeout_count();
        "late_ack_superseded":    test_late_ack_superseded();
        "ack_timeout_same_cycle": test_ack_timeout_same_cycle();
        "window_full":            test_window_full();
        default:                  super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    // COMMAND.RESEND completing the given number of cycles before a slot
    // boundary B marks every port at B, so its command is presented and, with
    // ready high, accepted at the boundary after B (sections 10.2 and 10.4).
    task resend_before_boundary(int lead, string what);
      longint slot_len;
      longint boundary;
      longint accepted_before;
      longint expected;
      wait_fabric_quiet();
      wait_boundary();
      slot_len = longint'(shared.active_cfg.slot_len);
      boundary = shared.last_boundary + slot_len;
      wait_until_cycle(boundary - lead - 1);
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      if (shared.apb_complete_cycle != boundary - lead)
        $fatal(
            1,
            "%s: write completed in cycle %0d, wanted %0d",
            what,
            shared.apb_complete_cycle,
            boundary - lead
        );
      expected = boundary + slot_len;
      wait_command(accepted_before, 4, what);
      result({what, "_write_cycle"}, $sformatf("%0d", shared.apb_complete_cycle));
      result({what, "_accept_cycle"}, $sformatf("%0d", shared.last_accept_cycle));
      result({what, "_expected_cycle"}, $sformatf("%0d", expected));
      if (shared.last_accept_cycle != expected)
        $fatal(
            1,
            "%s: RESEND written in cycle %0d, boundary %0d; command accepted in cycle %0d, expected %0d",
            what,
            shared.apb_complete_cycle,
            boundary,
            shared.last_accept_cycle,
            expected
        );
      expect_full_masks(what);
    endtask

    // -------------------------------------------------------------------------
    // RESEND written in the last cycle of a slot
    // -------------------------------------------------------------------------
    task test_resend_slot_end();
      cfg_t cfg;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(0);
      resend_before_boundary(2, "resend_two_before");
      resend_before_boundary(1, "resend_last_cycle");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // GUARD_LEN raised at a frame boundary with a guard in progress
    // -------------------------------------------------------------------------
    // A resend is accepted at the boundary of slot F - 1 and acknowledged at
    // once, with L = 2. L = 6 is applied at the frame boundary F and is active
    // from the cycle after it, so the exits of boundary F still follow L = 2
    // (sections 10.1 and 11.2). Every port whose connection the matching keeps
    // leaves the busy state at F, and its backlog is granted in slot F.
    task test_guard_rewrite_boundary();
      cfg_t   cfg;
      cfg_t   next;
      longint frame_at;
      longint slot_len;
      longint accepted_before;
      longint acks_before;
      longint first_grant;
      int     kept;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.guard_len = 16'd2;
      program_config(cfg);
      fabric_in_time(0);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      wait_frames(3);
      wait_fabric_quiet();

      next = cfg;
      next.guard_len = 16'd6;
      write_shadows(next);
      frame_at = next_frame_cycle();
      slot_len = longint'(shared.active_cfg.slot_len);
      if (now() > frame_at - longint'(cfg.lookahead + 1) * slot_len)
        $fatal(1, "too late in the frame for the preload");

      // Every held connection gets a backlog before the snapshot, so the
      // matching keeps it at F and its input has cells to be granted
      kept = 0;
      for (int i = 0; i < n_ports; i++) begin
        if (!shared.phys_valid[i]) continue;
        preload(i, shared.phys_output[i], 40);
        kept++;
      end
      wait_reports_sent();
      result("guard_rewrite_backlogged_inputs", $sformatf("%0d", kept));
      if (kept == 0) $fatal(1, "no connection held before the frame boundary");

      wait_until_cycle(frame_at - 3 * slot_len + 4);
      accepted_before = shared.commands_since_reset;
      acks_before = shared.valid_acks;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 3, "guard_rewrite resend");
      if (shared.last_accept_cycle != frame_at - slot_len)
        $fatal(
            1,
            "resend accepted in cycle %0d, wanted the boundary %0d",
            shared.last_accept_cycle,
            frame_at - slot_len
        );
      expect_full_masks("guard_rewrite resend");
      wait_until_cycle(frame_at - 1);
      if (shared.valid_acks == acks_before) $fatal(1, "resend not acknowledged before the frame");

      // Grants of slot s appear in cycle B(s) + 2
      first_grant = -1;
      while (now() < frame_at + 2) begin
        next_cycle();
        if (vif.any_grant === 1'b1 && first_grant < 0) first_grant = now();
      end
      result("guard_rewrite_frame_cycle", $sformatf("%0d", frame_at));
      result("guard_rewrite_first_grant", $sformatf("%0d", first_grant));
      if (first_grant != frame_at + 2)
        $fatal(
            1,
            "first grant after the resend in cycle %0d, expected %0d with L = %0d in the boundary cycle",
            first_grant,
            frame_at + 2,
            cfg.guard_len
        );
      wait_frames(2);
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // RESEND with a full window of lost commands
    // -------------------------------------------------------------------------
    // The fabric driver loses 64 resend commands in a row, as after a reset of
    // its own. Each resend retires the lost command before it (section 10.4),
    // so none is skipped. Once the fabric answers again, the recovery resend
    // must go out with the full map and raise no skipped acknowledgment.
    task test_resend_window_full();
      cfg_t   cfg;
      longint accepted_before;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(0);
      wait_fabric_quiet();

      shared.lose_all = 1;
      for (int k = 0; k < WINDOW_SIZE; k++) begin
        accepted_before = shared.commands_since_reset;
        reg_write(REG_COMMAND, COMMAND_RESEND);
        wait_command(accepted_before, 4, $sformatf("lost resend %0d", k));
        wait_slots(1);
      end
      result("lost_commands", $sformatf("%0d", WINDOW_SIZE));

      // The fabric answers again
      shared.lose_all = 0;
      wait_slots(2);
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 8, "resend with 64 lost commands outstanding");
      expect_full_masks("recovery resend");
      wait_fabric_quiet();
      if (shared.expected_errors[ERR_SKIPPED_ACK] != 0)
        $fatal(1, "the fabric model expected skipped acknowledgments of retired commands");
      check_status("lost commands retired by the resends");
      check_error_counter(ERR_SKIPPED_ACK, "lost commands retired by the resends");
      check_error_counter(ERR_BAD_ACK, "lost commands retired by the resends");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // RESEND before the start command
    // -------------------------------------------------------------------------
    // Section 10.4 places the start command at the boundary after the one of
    // slot ACK_TIMEOUT, and section 12 ignores acknowledgments until then. A
    // resend written in slot 2 after reset has no effect, so no command goes
    // out before the start command.
    task test_resend_before_start();
      logic   [31:0] acks;
      longint        accepted_before;
      longint        start_boundary;
      int            timeout_slots;
      int            slot;
      string         problems        [$];
      apply_reset(8);
      timeout_slots = int'(shared.active_cfg.ack_timeout);

      // Slot numbers count from 0 at the first boundary after reset
      wait_boundary();
      slot = 0;
      repeat (2) begin
        wait_boundary();
        slot++;
      end
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      repeat (4) begin
        wait_boundary();
        slot++;
      end
      wait_cycles(6);
      if (shared.commands_since_reset != accepted_before)
        problems.push_back($sformatf(
                           "%0d commands accepted after a RESEND in the start phase, expected none",
                           shared.commands_since_reset - accepted_before
                           ));
      reg_read(counter_addr(CNT_ACKS), acks);
      result("acks_before_start", $sformatf("%0d", acks));
      if (acks != 0)
        problems.push_back($sformatf("ACKS = %0d before the start command, expected 0", acks));

      accepted_before = shared.commands_since_reset;
      while (slot < timeout_slots + 1) begin
        wait_boundary();
        slot++;
      end
      start_boundary = shared.last_boundary;
      wait_cycles(2);
      result("start_boundary", $sformatf("%0d", start_boundary));
      if (shared.commands_since_reset != accepted_before + 1 ||
          shared.last_accept_cycle != start_boundary)
        problems.push_back($sformatf(
                           "%0d commands, expected the start command alone at the boundary of slot %0d (cycle %0d), last in cycle %0d",
                           shared.commands_since_reset - accepted_before,
                           timeout_slots + 1,
                           start_boundary,
                           shared.last_accept_cycle
                           ));
      foreach (problems[k]) $display("resend_before_start: %s", problems[k]);
      if (problems.size() > 0) $fatal(1, "resend_before_start: %0d problems", problems.size());
      expect_full_masks("start command");
      wait_start_up();
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Two commands outstanding together
    // -------------------------------------------------------------------------
    // C1 is presented at the boundary B with ready held low. A second resend is
    // written while C1 waits, so its boundary B + T retires nothing (section
    // 10.4). C1 is accepted inside slot B + T and C2, carrying the second
    // resend, at B + 2T. The delays of the acknowledgment plans are set before
    // each acceptance.
    task hold_two_commands(int first_delay, int first_offset, int second_delay, int second_offset,
                           output longint presented);
      longint slot_len;
      longint limit;
      longint accepted_before;
      slot_len = longint'(shared.active_cfg.slot_len);
      shared.force_ready_low = 1;
      set_ack_plan(first_delay, first_offset);
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      limit = now() + 3 * slot_len;
      while (vif.cmd_valid !== 1'b1) begin
        next_cycle();
        if (now() > limit) $fatal(1, "C1 not presented");
      end
      presented = now();
      if (vif.slot_start !== 1'b1)
        $fatal(1, "C1 presented in cycle %0d, not a boundary", presented);
      reg_write(REG_COMMAND, COMMAND_RESEND);
      if (shared.apb_complete_cycle >= presented + slot_len)
        $fatal(
            1, "second resend completed in cycle %0d, after its slot", shared.apb_complete_cycle
        );

      wait_until_cycle(presented + slot_len + 1);
      shared.force_ready_low = 0;
      wait_command(accepted_before, 2, "command C1");
      if (shared.last_accept_cycle <= presented + slot_len ||
          shared.last_accept_cycle >= presented + 2 * slot_len)
        $fatal(1, "C1 accepted in cycle %0d, outside slot B + T", shared.last_accept_cycle);
      set_ack_plan(second_delay, second_offset);
      accepted_before = shared.commands_since_reset;
      wait_command(accepted_before, 2, "command C2");
      if (shared.last_accept_cycle != presented + 2 * slot_len)
        $fatal(
            1,
            "C2 accepted in cycle %0d, wanted %0d",
            shared.last_accept_cycle,
            presented + 2 * slot_len
        );
      expect_full_masks("command C2");
    endtask

    // -------------------------------------------------------------------------
    // Acknowledgment timeout counted after an acknowledgment at a boundary
    // -------------------------------------------------------------------------
    // C1 is acknowledged in time exactly in the boundary cycle B + 4T, while C2
    // is still outstanding. That boundary is not counted, so with ACK_TIMEOUT
    // = 4 the timeout is raised at B + 8T and not earlier (section 10.3). C2 is
    // acknowledged after the timeout and before its guard ends (L = 8).
    task test_ack_timeout_count();
      cfg_t          cfg;
      logic   [31:0] status;
      longint        slot_len;
      longint        acks_before;
      longint        presented;
      longint        ack_boundary;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.ack_timeout = 16'd4;
      cfg.guard_len = 16'd8;
      program_config(cfg);
      wait_fabric_quiet();
      slot_len = longint'(shared.active_cfg.slot_len);

      // C1 two boundaries and one slot after acceptance, C2 eight cycles
      // after the sixth boundary that follows its acceptance
      acks_before = shared.valid_acks;
      hold_two_commands(2, int'(slot_len), 6, 8, presented);
      ack_boundary = presented + 4 * slot_len;
      wait_until_cycle(ack_boundary);
      if (vif.slot_start !== 1'b1) $fatal(1, "cycle %0d is not a slot boundary", ack_boundary);
      if (shared.valid_acks != acks_before)
        $fatal(1, "C1 acknowledged before cycle %0d", ack_boundary);
      next_cycle();
      if (shared.valid_acks != acks_before + 1)
        $fatal(1, "C1 not acknowledged in the boundary cycle %0d", ack_boundary);
      result("ack_boundary", $sformatf("%0d", ack_boundary));

      wait_until_cycle(ack_boundary + 3 * slot_len + 4);
      reg_read(REG_ERR_STATUS, status);
      result("timeout_bit_after_three_boundaries", $sformatf("%0d", status[ERR_ACK_TIMEOUT]));
      if (status[ERR_ACK_TIMEOUT] !== 1'b0)
        $fatal(
            1,
            "ACK_TIMEOUT raised three boundaries after the acknowledgment boundary %0d",
            ack_boundary
        );
      wait_until_cycle(ack_boundary + 4 * slot_len + 4);
      reg_read(REG_ERR_STATUS, status);
      result("timeout_bit_after_four_boundaries", $sformatf("%0d", status[ERR_ACK_TIMEOUT]));
      if (status[ERR_ACK_TIMEOUT] !== 1'b1)
        $fatal(
            1,
            "ACK_TIMEOUT not raised four boundaries after the acknowledgment boundary %0d",
            ack_boundary
        );

      fabric_in_time(0);
      wait_fabric_quiet();
      if (shared.valid_acks != acks_before + 2) $fatal(1, "C2 not acknowledged");
      check_and_clear_error(ERR_ACK_TIMEOUT, "timeout of C2");
      check_status("no other error");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Late acknowledgment of a command whose ports all moved to a resend
    // -------------------------------------------------------------------------
    // C1 is acknowledged max(1, L - 1) boundaries and two cycles after its
    // acceptance, so after its guard. C2, accepted before that, names every
    // port, so no port still records C1 and no late-acknowledgment error is
    // raised (section 10.1). C2 is acknowledged in time.
    task test_late_ack_superseded();
      cfg_t   cfg;
      longint slot_len;
      longint acks_before;
      longint presented;
      longint first_ack;
      int     need;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      wait_fabric_quiet();
      slot_len = longint'(shared.active_cfg.slot_len);
      need = guard_boundaries(int'(cfg.guard_len));

      acks_before = shared.valid_acks;
      hold_two_commands(need, 2, 0, 2, presented);
      first_ack = -1;
      while (shared.valid_acks < acks_before + 2) begin
        next_cycle();
        if (shared.valid_acks > acks_before && first_ack < 0) first_ack = now() - 1;
        if (now() > presented + longint'(need + 4) * slot_len)
          $fatal(1, "C1 and C2 not acknowledged");
      end
      result("late_ack_cycle", $sformatf("%0d", first_ack));

      // C1 was accepted in slot B + T, so its guard ended at B + (1 + need) T
      if (first_ack < presented + longint'(1 + need) * slot_len)
        $fatal(1, "C1 acknowledged in time, in cycle %0d", first_ack);
      wait_fabric_quiet();
      wait_slots(int'(cfg.guard_len) + 2);
      if (shared.expected_errors[ERR_LATE_ACK] != 0)
        $fatal(1, "the fabric model expected a late acknowledgment");
      check_status("no error after the superseded acknowledgment");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Acknowledgment in the boundary cycle that completes the timeout count
    // -------------------------------------------------------------------------
    // The only outstanding command is acknowledged, in time, in the cycle of
    // the ACK_TIMEOUT-th boundary after its acceptance. The acknowledgment is
    // taken first and that boundary is not counted, so no timeout is raised
    // (sections 10.3 and 13).
    task test_ack_timeout_same_cycle();
      cfg_t          cfg;
      logic   [31:0] status;
      longint        slot_len;
      longint        accepted_before;
      longint        acks_before;
      longint        ack_boundary;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.ack_timeout = 16'd3;
      cfg.guard_len = 16'd8;
      program_config(cfg);
      wait_fabric_quiet();
      slot_len = longint'(shared.active_cfg.slot_len);

      set_ack_plan(2, int'(slot_len));
      accepted_before = shared.commands_since_reset;
      acks_before = shared.valid_acks;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 4, "command");
      if (shared.last_accept_cycle != shared.last_boundary)
        $fatal(1, "command not accepted at a boundary");
      ack_boundary = shared.last_accept_cycle + 3 * slot_len;
      wait_until_cycle(ack_boundary + 1);
      if (shared.valid_acks != acks_before + 1)
        $fatal(1, "command not acknowledged by cycle %0d", ack_boundary);
      result("ack_boundary", $sformatf("%0d", ack_boundary));
      wait_cycles(6);
      reg_read(REG_ERR_STATUS, status);
      result("timeout_bit", $sformatf("%0d", status[ERR_ACK_TIMEOUT]));
      if (status[ERR_ACK_TIMEOUT] !== 1'b0)
        $fatal(
            1, "ACK_TIMEOUT raised with the acknowledgment in the boundary cycle %0d", ack_boundary
        );
      fabric_in_time(0);
      wait_fabric_quiet();
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Full command window and its recovery
    // -------------------------------------------------------------------------
    // Each outstanding command keeps its own ports busy, so the window holds
    // 64 commands only when every input waits on one of its own. In
    // asynchronous mode one input at a time gets a nonempty VOQ (i, i) and
    // locks, so each command carries exactly one input. The first command is
    // acknowledged FILL_SLOTS boundaries after its acceptance and the others
    // directly behind it, in order. L and ACK_TIMEOUT are set above that delay
    // so that every acknowledgment is in time and no timeout is raised.

    longint window_commands_base;
    longint window_acks_base;
    int     window_peak;
    int     window_full_boundaries;
    longint window_full_first;

    // Commands accepted and not yet acknowledged, as seen on the channel
    function int window_outstanding();
      return int'((shared.commands_since_reset - window_commands_base) -
                  (longint'(shared.valid_acks) - window_acks_base));
    endfunction

    // With ready held high a 65th presented command is accepted at once and
    // shows as 65 outstanding
    task window_cycle();
      int outstanding;
      next_cycle();
      outstanding = window_outstanding();
      if (outstanding > WINDOW_SIZE)
        $fatal(1, "window_full: %0d commands outstanding in cycle %0d", outstanding, now());
      if (outstanding > window_peak) window_peak = outstanding;
      if (outstanding == WINDOW_SIZE && window_full_first < 0) window_full_first = now();
      if (outstanding == WINDOW_SIZE && vif.slot_start === 1'b1) window_full_boundaries++;
    endtask

    task test_window_full();
      cfg_t   cfg;
      longint accepted_before;
      longint first_accept;
      longint last_accept;
      longint limit;
      longint acks_done;
      int     in_count;
      int     out_count;
      if (n_ports != WINDOW_SIZE)
        $fatal(1, "window_full needs %0d ports, the build has %0d", WINDOW_SIZE, n_ports);
      bring_up();
      stop_traffic();
      cfg = small_config(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.ack_timeout = 16'(FILL_SLOTS + 16);
      program_config(cfg);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.enable = 1'b1;

      // The long guard goes in once enabled, so that the enable waits for a
      // short frame. FRAME_LEN is written ahead of GUARD_LEN.
      cfg.frame_len = 16'(FILL_SLOTS + 8);
      cfg.guard_len = 16'(FILL_SLOTS + 4);
      write_shadows(cfg);
      wait_frame();
      wait_slots(1);
      if (int'(shared.active_cfg.guard_len) != FILL_SLOTS + 4)
        $fatal(1, "window_full: GUARD_LEN %0d not applied", FILL_SLOTS + 4);
      wait_fabric_quiet();

      window_commands_base = shared.commands_since_reset;
      window_acks_base = longint'(shared.valid_acks);
      window_peak = 0;
      window_full_boundaries = 0;
      window_full_first = -1;

      // Fill, one input per command
      set_ack_plan(FILL_SLOTS, 2);
      first_accept = -1;
      for (int i = 0; i < n_ports; i++) begin
        accepted_before = shared.commands_since_reset;
        preload(i, i, FILL_CELLS);
        limit = now() + 8 * longint'(shared.active_cfg.slot_len);
        while (shared.commands_since_reset == accepted_before) begin
          window_cycle();
          if (now() > limit) $fatal(1, "window_full: no command for input %0d", i);
        end
        if (shared.commands_since_reset != accepted_before + 1)
          $fatal(1, "window_full: input %0d brought more than one command", i);
        if (first_accept < 0) begin
          first_accept = shared.last_accept_cycle;
          set_ack_plan(0, 2);
        end
        in_count  = 0;
        out_count = 0;
        for (int p = 0; p < n_ports; p++) begin
          in_count += int'(shared.last_in_mask[p]);
          out_count += int'(shared.last_out_mask[p]);
        end
        if (in_count != 1 || out_count != 1 || !shared.last_in_mask[i] || !shared.last_out_mask[i])
          $fatal(
              1,
              "window_full: command for input %0d masks %0d inputs and %0d outputs",
              i,
              in_count,
              out_count
          );
        if (shared.valid_acks != window_acks_base)
          $fatal(1, "window_full: acknowledgment before the window was full");
      end
      last_accept = shared.last_accept_cycle;
      result("window_fill_cycles", $sformatf("%0d", last_accept - first_accept));
      if (window_outstanding() != WINDOW_SIZE)
        $fatal(1, "window_full: %0d commands outstanding after the fill", window_outstanding());

      // Full window held until the first acknowledgment, then drained in order
      limit = first_accept + longint'(FILL_SLOTS + 16) * longint'(shared.active_cfg.slot_len);
      while (longint'(shared.valid_acks) - window_acks_base < WINDOW_SIZE) begin
        window_cycle();
        if (now() > limit)
          $fatal(
              1,
              "window_full: %0d of %0d commands acknowledged by cycle %0d",
              longint'(shared.valid_acks) - window_acks_base,
              WINDOW_SIZE,
              limit
          );
      end
      acks_done = now();
      figure("window_full_peak_outstanding", $sformatf("%0d", window_peak));
      figure("window_full_boundaries", $sformatf("%0d", window_full_boundaries));
      result("window_full_first_cycle", $sformatf("%0d", window_full_first));
      result("window_acks_done_cycle", $sformatf("%0d", acks_done));
      if (window_peak != WINDOW_SIZE)
        $fatal(1, "window_full: peak of %0d commands outstanding", window_peak);
      if (window_full_boundaries == 0)
        $fatal(1, "window_full: no slot boundary passed with the window full");
      if (shared.commands_since_reset - window_commands_base != WINDOW_SIZE)
        $fatal(
            1,
            "window_full: %0d commands while the window drained",
            shared.commands_since_reset - window_commands_base
        );

      // Every input leaves the busy state after its guard and drains its VOQ
      limit = last_accept + longint'(cfg.guard_len + 16) * longint'(shared.active_cfg.slot_len);
      for (int i = 0; i < n_ports; i++) begin
        while (shared.grants_per_input[i] < FILL_CELLS) begin
          window_cycle();
          if (now() > limit)
            $fatal(
                1,
                "window_full: input %0d granted %0d of %0d cells after recovery",
                i,
                shared.grants_per_input[i],
                FILL_CELLS
            );
        end
      end
      figure("window_recovery_cycles", $sformatf("%0d", now() - acks_done));

      // A new lock after recovery is commanded and acknowledged in time
      accepted_before = shared.commands_since_reset;
      preload(0, 1, FILL_CELLS);
      preload(1, 0, FILL_CELLS);
      wait_command(accepted_before, 8, "window_full: command after recovery");
      wait_fabric_quiet();
      check_status("window_full recovery");
      finish_run();
    endtask

  endclass

endpackage
