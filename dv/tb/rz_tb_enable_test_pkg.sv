// =============================================================================
// rz_tb_enable_test_pkg.sv : ENABLE set again inside a disabled slot
// =============================================================================

package rz_tb_enable_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_cap_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // Frames run between two cases, so that locks and matchings are in use again
  localparam int FRAMES_BETWEEN = 3;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  class rz_tb_enable_test extends rz_tb_cap_test;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
    endfunction

    virtual task run_test();
      case (test_name)
        "reenable_in_disabled_slot_async":  test_reenable(MODE_ASYNC);
        "reenable_in_disabled_slot_greedy": test_reenable(MODE_GREEDY);
        default:                            super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // One case
    // -------------------------------------------------------------------------
    // ENABLE is cleared in the shadow early in a frame, so the frame boundary
    // F that ends it applies ENABLE = 0 and its slot serves nothing. A second
    // CTRL write sets ENABLE again and completes in cycle F + offset, and is
    // active two cycles later. The first slot boundary R from then on starts
    // a frame, F + T for every offset but T - 1, F + 2T for T - 1. The map
    // changes at R only through a round or matching of a disabled slot, and
    // with the fabric always ready such a change is the only cause of a
    // command at R + T.
    task reenable_case(int offset, string what);
      cfg_t          target;
      longint        slot_len;
      longint        frame_at;
      longint        restart_at;
      longint        grants_before;
      longint        releases_before;
      longint        releases_after;
      logic   [31:0] value;

      slot_len = longint'(shared.active_cfg.slot_len);
      if (!shared.active_cfg.enable) $fatal(1, "%s: needs the scheduler enabled", what);
      if (offset < 0 || offset >= slot_len)
        $fatal(1, "%s: offset %0d outside the slot", what, offset);

      // ENABLE cleared in the shadow, applied at F
      wait_frame();
      target = shared.shadow_cfg;
      target.enable = 1'b0;
      reg_write(REG_CTRL, cfg_read(target, REG_CTRL));
      frame_at = next_frame_cycle();
      restart_at = frame_at + slot_len * ((longint'(offset) + 2 + slot_len - 1) / slot_len);
      result({what, "_frame_cycle"}, $sformatf("%0d", frame_at));

      // Releases decided up to the last enabled slot
      wait_until_cycle(frame_at - 8);
      reg_read(counter_addr(CNT_RELEASES), value);
      releases_before = longint'(value);
      grants_before = shared.grants_total;

      target.enable = 1'b1;
      fork
        // ENABLE set again in cycle F + offset
        begin
          wait_until_cycle(frame_at + longint'(offset) - 1);
          reg_write(REG_CTRL, cfg_read(target, REG_CTRL));
          if (shared.apb_complete_cycle != frame_at + longint'(offset))
            $fatal(1, "%s: CTRL write completed in cycle %0d, planned for %0d", what,
                   shared.apb_complete_cycle, frame_at + longint'(offset));
          if (offset + 4 <= restart_at - frame_at) begin
            wait_until_cycle(restart_at - 2);
            reg_read(counter_addr(CNT_RELEASES), value);
            releases_after = longint'(value);
            result({what, "_releases_in_slot"}, $sformatf("%0d", releases_after - releases_before));
            if (releases_after != releases_before)
              $fatal(1, "%s: RELEASES went from %0d to %0d in the disabled slot", what,
                     releases_before, releases_after);
          end
          wait_until_cycle(restart_at + 2);
          reg_expect(REG_CTRL + ACT_OFFSET, cfg_read(target, REG_CTRL), {what, " ACT_CTRL"});

          // Lock checks of the first enabled slot, for the record
          wait_until_cycle(restart_at + 24);
          reg_read(counter_addr(CNT_RELEASES), value);
          result({what, "_releases_to_first_slot"},
                 $sformatf("%0d", longint'(value) - releases_before));
        end

        // Ports, cycle by cycle
        begin
          while (now() <= restart_at + slot_len) begin
            if (now() == frame_at && !(vif.slot_start === 1'b1 && vif.frame_start === 1'b1))
              $fatal(1, "%s: no frame boundary in cycle %0d", what, frame_at);
            if (now() > frame_at && now() < restart_at && vif.frame_start === 1'b1)
              $fatal(1, "%s: frame boundary in cycle %0d, before ENABLE is active", what, now());
            if (now() > frame_at && now() < restart_at && vif.slot_start === 1'b1 &&
                (now() - frame_at) % slot_len != 0)
              $fatal(1, "%s: slot boundary in cycle %0d", what, now());
            if (now() == restart_at && !(vif.slot_start === 1'b1 && vif.frame_start === 1'b1))
              $fatal(1, "%s: cycle %0d is no frame boundary (slot_start_o %0b, frame_start_o %0b)",
                     what, now(), vif.slot_start, vif.frame_start);
            if (now() >= frame_at && now() < restart_at + 2 && vif.any_grant === 1'b1)
              $fatal(1, "%s: grant in cycle %0d, in a disabled slot from cycle %0d", what, now(),
                     frame_at);
            if (now() == restart_at + slot_len) begin
              if (vif.slot_start !== 1'b1)
                $fatal(1, "%s: no slot boundary in cycle %0d", what, now());
              if (vif.cmd_valid === 1'b1)
                $fatal(1, "%s: command in cycle %0d, so the map changed at the frame boundary %0d",
                       what, now(), restart_at);
            end
            next_cycle();
          end
        end
      join

      if (shared.last_frame_cycle < restart_at)
        $fatal(1, "%s: latest frame boundary in cycle %0d", what, shared.last_frame_cycle);
      result({what, "_restart_cycle"}, $sformatf("%0d", restart_at));
      result({what, "_grants_after"}, $sformatf("%0d", shared.grants_total - grants_before));
    endtask

    // -------------------------------------------------------------------------
    // Offsets across the disabled slot
    // -------------------------------------------------------------------------
    // T - 3 is the last offset whose write is active inside the slot, T - 2
    // becomes active in the boundary cycle F + T, and T - 1 only after it.
    // Heavy uniform traffic keeps most connected VOQs busy, light traffic
    // leaves some empty for the lock checks after the restart, and diagonal
    // traffic keeps the connections, so that unbusy connected ports would
    // be served in the disabled slot. The boundary cycle itself, offset 0,
    // runs last, because a failure of the round scoreboard there would
    // leave it out of step for every later case.
    task test_reenable(int mode);
      cfg_t     cfg;
      int       slot_len;
      int       offsets  [6];
      real      loads    [3] = '{0.9, 0.3, 0.8};
      pattern_e patterns [3] = '{PATTERN_UNIFORM, PATTERN_UNIFORM, PATTERN_DIAGONAL};
      string    names    [3] = '{"uniform_90", "uniform_30", "diagonal_80"};
      bring_up();
      cfg = small_config(mode, WEIGHT_LENGTH);
      cfg.threshold = 16'd3;
      cfg.service_cap = 16'd16;
      cfg.age_limit = 16'd256;
      program_config(cfg);
      fabric_in_time(2);
      enable_scheduler(mode, WEIGHT_LENGTH);

      slot_len = int'(shared.active_cfg.slot_len);
      offsets = '{1, 3, 8, slot_len - 3, slot_len - 2, slot_len - 1};
      foreach (loads[p]) begin
        set_traffic(loads[p], patterns[p], 10);
        wait_frames(FRAMES_BETWEEN);
        foreach (offsets[k]) begin
          reenable_case(offsets[k], $sformatf("%s_offset_%0d", names[p], offsets[k]));
          wait_frames(FRAMES_BETWEEN);
        end
      end
      reenable_case(0, $sformatf("%s_offset_0", names[2]));
      wait_frames(FRAMES_BETWEEN);
      finish_run();
    endtask

  endclass

endpackage
