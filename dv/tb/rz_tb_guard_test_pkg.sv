// =============================================================================
// rz_tb_guard_test_pkg.sv : Guard and frame length rewritten mid-guard
// =============================================================================

package rz_tb_guard_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_err_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // Cells of VOQ (i, i) per input, enough for every slot of a test
  localparam int BACKLOG_CELLS = 600;

  // Frame length for the K rewrite, and its guard
  localparam int SHORT_FRAME_LEN = 10;
  localparam int LONG_GUARD_LEN = 9;

  // Cycles taken by the shadow writes and the counter read before a resend
  localparam int SETUP_CYCLES = 16;

  // ---------------------------------------------------------------------------
  // Guard of one command, section 10.1
  // ---------------------------------------------------------------------------
  // Times are counted from the acceptance cycle a, a slot boundary. The frame
  // boundary a + frame_index T applies new_guard, and its own cycle still
  // runs on old_guard. The acknowledgment arrives in cycle a + ack_delay.
  typedef struct {
    int old_guard;
    int new_guard;
    int frame_index;
    int ack_delay;
    int slot_len;
  } guard_case_t;

  function automatic int guard_need(int guard_len);
    return (guard_len - 1 > 1) ? guard_len - 1 : 1;
  endfunction

  function automatic int guard_in_cycle(guard_case_t c, longint offset);
    return (offset <= longint'(c.frame_index) * c.slot_len) ? c.old_guard : c.new_guard;
  endfunction

  function automatic bit guard_ack_late(guard_case_t c);
    int passed;
    passed = c.ack_delay / c.slot_len;
    return passed >= guard_need(guard_in_cycle(c, c.ack_delay));
  endfunction

  // Boundaries after acceptance at which the ports leave the busy state
  function automatic int guard_exit(guard_case_t c);
    for (int k = 1; k < 1000; k++) begin
      if (longint'(k) * c.slot_len <= c.ack_delay) continue;
      if (k >= guard_need(guard_in_cycle(c, longint'(k) * c.slot_len))) return k;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  class rz_tb_guard_test extends rz_tb_err_test;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
    endfunction

    virtual task run_test();
      case (test_name)
        "guard_lowered_in_progress":   test_guard_change(8, 3, 3, 0, 2);
        "guard_raised_in_progress":    test_guard_change(3, 8, 1, 0, 2);
        "guard_lowered_late_ack":      test_guard_change(8, 3, 3, 4, 2);
        "guard_lowered_ack_at_frame":  test_guard_change(8, 3, 3, 2, -1);
        "guard_raised_ack_at_frame":   test_guard_change(3, 8, 2, 1, -1);
        "guard_raised_ack_in_time":    test_guard_change(3, 8, 1, 2, 2);
        "guard_frame_len_in_progress": test_guard_frame_len();
        default:                       super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Set-up
    // -------------------------------------------------------------------------
    // Greedy mode with only the VOQs (i, i) filled, so every matching is the
    // identity and no command follows but the resends of the test
    task guard_bring_up(int guard_len, output cfg_t cfg);
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.guard_len = 16'(guard_len);
      program_config(cfg);
      set_ack_plan(0, 2);
      for (int i = 0; i < n_ports; i++) preload(i, i, BACKLOG_CELLS);
      wait_reports_sent();
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      wait_frames(2);
      wait_fabric_quiet();
      wait_slots(guard_len + 2);
      for (int i = 0; i < n_ports; i++) begin
        if (!shared.phys_valid[i] || shared.phys_output[i] != i)
          $fatal(1, "input %0d not connected to output %0d after the set-up", i, i);
      end
    endtask

    // -------------------------------------------------------------------------
    // One guard across a frame boundary that applies the shadow set next
    // -------------------------------------------------------------------------
    // A resend completing in slot a - 2T is marked at a - T and accepted at a
    // (section 10.4). The frame boundary F = a + frame_index T applies next.
    // The acknowledgment comes ack_boundaries boundaries and ack_offset cycles
    // after a, or at the boundary after ack_boundaries with ack_offset < 0.
    task guard_scenario(cfg_t next, int frame_index, int ack_boundaries, int ack_offset,
                        string what);
      guard_case_t        c;
      longint             slot_len;
      longint             frame_at;
      longint             accept_at;
      longint             exit_at;
      longint             ack_at;
      longint             accepted_before;
      longint             late_before;
      longint             late_expected_before;
      longint             ack_seen;
      longint             first_grant;
      longint             base               [MAX_PORTS];
      logic        [31:0] value;
      bit                 late;
      int                 exit_index;

      slot_len = longint'(shared.active_cfg.slot_len);
      c.old_guard = int'(shared.active_cfg.guard_len);
      c.new_guard = int'(next.guard_len);
      c.frame_index = frame_index;
      c.slot_len = int'(slot_len);
      c.ack_delay = ack_boundaries * c.slot_len + ((ack_offset < 0) ? c.slot_len : ack_offset);
      late = guard_ack_late(c);
      exit_index = guard_exit(c);

      // The next frame boundary whose resend slot is far enough ahead for the
      // shadow writes
      wait_cycles(2);
      frame_at = next_frame_cycle();
      for (int tries = 0; now() + SETUP_CYCLES > frame_at - longint'(frame_index + 2) * slot_len;
           tries++) begin
        if (tries == 2) $fatal(1, "%s: no frame leaves room for the resend", what);
        wait_frame();
        wait_cycles(2);
        frame_at = next_frame_cycle();
      end
      accept_at = frame_at - longint'(frame_index) * slot_len;
      exit_at = accept_at + longint'(exit_index) * slot_len;
      ack_at = accept_at + c.ack_delay;
      result({what, "_frame_cycle"}, $sformatf("%0d", frame_at));
      result({what, "_accept_expected"}, $sformatf("%0d", accept_at));
      result({what, "_ack_expected"}, $sformatf("%0d", ack_at));
      result({what, "_exit_expected"}, $sformatf("%0d", exit_at));
      result({what, "_late_expected"}, $sformatf("%0d", late));

      write_shadows(next);
      reg_read(counter_addr(CNT_LATE_ACKS), value);
      late_before = longint'(value);
      late_expected_before = shared.expected_errors[ERR_LATE_ACK];
      if (late_before != late_expected_before)
        $fatal(1, "%s: LATE_ACKS = %0d before the guard, expected %0d", what, late_before,
               late_expected_before);

      set_ack_plan(ack_boundaries, (ack_offset < 0) ? c.slot_len : ack_offset);
      wait_until_cycle(accept_at - 2 * slot_len + 2);
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      if (shared.apb_complete_cycle >= accept_at - slot_len)
        $fatal(1, "%s: resend completed in cycle %0d, after its slot", what,
               shared.apb_complete_cycle);
      wait_command(accepted_before, 3, {what, " resend"});
      if (shared.last_accept_cycle != accept_at)
        $fatal(1, "%s: resend accepted in cycle %0d, expected %0d", what, shared.last_accept_cycle,
               accept_at);
      expect_full_masks({what, " resend"});
      set_ack_plan(0, 2);

      foreach (base[i]) base[i] = shared.grants_per_input[i];
      ack_seen = -1;
      first_grant = -1;
      fork
        // Ports, cycle by cycle
        begin
          longint acks_before;
          acks_before = shared.valid_acks;
          while (now() < exit_at + 4) begin
            next_cycle();
            if (ack_seen < 0 && shared.valid_acks != acks_before) ack_seen = now() - 1;
            if (first_grant < 0 && vif.any_grant === 1'b1) first_grant = now();
            if (now() == exit_at + 3) begin
              for (int i = 0; i < n_ports; i++) begin
                if (shared.grants_per_input[i] - base[i] != 1)
                  $fatal(1, "%s: input %0d granted %0d times up to cycle %0d, expected once", what,
                         i, shared.grants_per_input[i] - base[i], exit_at + 2);
              end
            end
          end
        end
        // Registers
        begin
          wait_until_cycle(frame_at + 2);
          reg_expect(REG_GUARD_LEN + ACT_OFFSET, {16'd0, next.guard_len}, {what, " ACT_GUARD_LEN"});
          reg_expect(REG_FRAME_LEN + ACT_OFFSET, {16'd0, next.frame_len}, {what, " ACT_FRAME_LEN"});
          wait_until_cycle(ack_at + 4);
          reg_read(REG_ERR_STATUS, value);
          result({what, "_late_bit"}, $sformatf("%0d", value[ERR_LATE_ACK]));
          if (value[ERR_LATE_ACK] !== late)
            $fatal(1, "%s: ERR_STATUS.LATE_ACK = %0b after the acknowledgment, expected %0b", what,
                   value[ERR_LATE_ACK], late);
          reg_read(counter_addr(CNT_LATE_ACKS), value);
          if (longint'(value) != late_before + longint'(late))
            $fatal(1, "%s: LATE_ACKS = %0d after the acknowledgment, expected %0d", what, value,
                   late_before + longint'(late));
        end
      join

      result({what, "_ack_cycle"}, $sformatf("%0d", ack_seen));
      result({what, "_first_grant"}, $sformatf("%0d", first_grant));
      if (ack_seen != ack_at)
        $fatal(1, "%s: acknowledgment in cycle %0d, planned for %0d", what, ack_seen, ack_at);
      if (first_grant != exit_at + 2)
        $fatal(1, "%s: first grant after the resend in cycle %0d, expected %0d (L = %0d, then %0d)",
               what, first_grant, exit_at + 2, c.old_guard, c.new_guard);
      if (shared.commands_since_reset != accepted_before + 1)
        $fatal(1, "%s: %0d commands after the resend, expected none", what,
               shared.commands_since_reset - accepted_before - 1);
      if (shared.expected_errors[ERR_LATE_ACK] - late_expected_before != longint'(late))
        $fatal(1, "%s: the fabric model counts %0d late acknowledgments, the guard model %0d",
               what, shared.expected_errors[ERR_LATE_ACK] - late_expected_before, late);
      if (late) check_and_clear_error(ERR_LATE_ACK, what);
      check_status(what);
    endtask

    // -------------------------------------------------------------------------
    // L rewritten with a guard in progress
    // -------------------------------------------------------------------------
    task test_guard_change(int old_guard, int new_guard, int frame_index, int ack_boundaries,
                           int ack_offset);
      cfg_t cfg;
      cfg_t next;
      guard_bring_up(old_guard, cfg);
      next = cfg;
      next.guard_len = 16'(new_guard);
      guard_scenario(next, frame_index, ack_boundaries, ack_offset, test_name);
      wait_frames(1);
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // K rewritten with a guard in progress
    // -------------------------------------------------------------------------
    // K falls from 32 to 10 at a frame boundary that a guard of L = 9 spans,
    // which leaves that guard alone. L = 3 then follows at a boundary of the
    // short frame, one that K = 32 would not have.
    task test_guard_frame_len();
      cfg_t cfg;
      cfg_t next;
      guard_bring_up(LONG_GUARD_LEN, cfg);
      next = cfg;
      next.frame_len = 16'(SHORT_FRAME_LEN);
      guard_scenario(next, 2, 0, 2, "frame_len_falls");
      cfg = next;
      next.guard_len = 16'd3;
      guard_scenario(next, 6, 0, 2, "guard_falls_in_short_frame");
      wait_frames(1);
      finish_run();
    endtask

  endclass

endpackage
