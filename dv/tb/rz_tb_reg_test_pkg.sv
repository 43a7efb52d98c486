// =============================================================================
// rz_tb_reg_test_pkg.sv : Register access test of the top-level testbench
// =============================================================================

package rz_tb_reg_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // One write of the legality sequence and whether the datasheet's rules
  // accept the shadow set that it leaves
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    bit          legal;
  } legality_step_t;

  class rz_tb_reg_test extends rz_tb_test;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
    endfunction

    virtual task run_test();
      case (test_name)
        "regs_access":          test_regs_access();
        "underflow_two_inputs": test_underflow_two_inputs();
        "clear_counters_event": test_clear_counters_event();
        "cfg_error_count":      test_cfg_error_count();
        "write_at_disable":     test_write_at_disable();
        default:                super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    function logic [31:0] lane_mask(logic [3:0] strb);
      logic [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
      return mask;
    endfunction

    task write_expect(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, logic slverr_expected,
                      string what);
      logic [31:0] rdata;
      logic        slverr;
      apb_transfer(1'b1, addr, data, strb, rdata, slverr);
      if (slverr !== slverr_expected)
        $fatal(
            1, "%s: write 0x%03h pslverr_o %0b, expected %0b", what, addr, slverr, slverr_expected
        );
      if (!slverr_expected) note_write(addr, data, strb);
    endtask

    task read_expect(logic [11:0] addr, logic [31:0] expected, logic slverr_expected, string what);
      logic [31:0] data;
      logic        slverr;
      apb_transfer(1'b0, addr, 32'd0, 4'd0, data, slverr);
      if (data !== expected || slverr !== slverr_expected)
        $fatal(
            1,
            "%s: read 0x%03h = 0x%08h pslverr_o %0b, expected 0x%08h and %0b",
            what,
            addr,
            data,
            slverr,
            expected,
            slverr_expected
        );
    endtask

    task read_value(logic [11:0] addr, output logic [31:0] data);
      logic slverr;
      apb_transfer(1'b0, addr, 32'd0, 4'd0, data, slverr);
      if (slverr !== 1'b0) $fatal(1, "read 0x%03h raised pslverr_o", addr);
    endtask

    task expect_cfg_errors(longint count, string what);
      logic [31:0] value;
      read_value(counter_addr(CNT_CFG_ERRORS), value);
      if (longint'(value) != count)
        $fatal(1, "%s: CFG_ERRORS = %0d, expected %0d", what, value, count);
      if (shared.expected_errors[ERR_CFG] != count)
        $fatal(
            1,
            "%s: testbench register model counts %0d configuration errors, expected %0d",
            what,
            shared.expected_errors[ERR_CFG],
            count
        );
    endtask

    function logic [31:0] status_pending(cfg_t shadow, cfg_t active);
      return {31'd0, shadow != active};
    endfunction

    // Readers of the shadow and active registers
    task expect_registers(cfg_t shadow, cfg_t active, string what);
      logic [11:0] addrs[10] = '{
          REG_CTRL,
          REG_SLOT_LEN,
          REG_FRAME_LEN,
          REG_GUARD_LEN,
          REG_LOOKAHEAD,
          REG_THRESHOLD,
          REG_SERVICE_CAP,
          REG_AGE_LIMIT,
          REG_ACK_TIMEOUT,
          REG_LFSR_SEED
      };
      foreach (addrs[k]) read_expect(addrs[k], cfg_read(shadow, addrs[k]), 1'b0, what);
      foreach (addrs[k]) begin
        read_expect(addrs[k] + ACT_OFFSET, cfg_read(active, addrs[k]), 1'b0, what);
      end
      read_expect(REG_STATUS, status_pending(shadow, active), 1'b0, what);
    endtask

    // A write while disabled, then the active copy read in the second cycle
    // after the write completes, the first one that the datasheet allows
    task disabled_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit legal,
                        inout cfg_t shadow, inout cfg_t active, input string what);
      longint write_cycle;
      shadow = cfg_write(shadow, addr, data, strb);
      if (cfg_legal(shadow, n_ports) != legal)
        $fatal(
            1,
            "%s: step marked %0s, legality rules say otherwise",
            what,
            legal ? "legal" : "illegal"
        );
      if (legal) active = shadow;
      write_expect(addr, data, strb, 1'b0, what);
      write_cycle = shared.apb_complete_cycle;
      read_expect(addr + ACT_OFFSET, cfg_read(active, addr), 1'b0, what);
      if (shared.apb_complete_cycle != write_cycle + 2)
        $fatal(
            1,
            "%s: active copy read %0d cycles after the write",
            what,
            shared.apb_complete_cycle - write_cycle
        );
      read_expect(addr, cfg_read(shadow, addr), 1'b0, what);
      read_expect(REG_STATUS, status_pending(shadow, active), 1'b0, what);
    endtask

    task expect_status_word(logic [31:0] expected, string what);
      read_expect(REG_ERR_STATUS, expected, 1'b0, what);
      check_status(what);
    endtask

    // irq_o two cycles after a write that completed in write_cycle
    task expect_irq_after(longint write_cycle, logic expected, string what);
      wait_until_cycle(write_cycle + 2);
      if (vif.irq !== expected) $fatal(1, "%s: irq_o %0b, expected %0b", what, vif.irq, expected);
      if (expected !== irq_expected())
        $fatal(1, "%s: testbench error model expects irq_o %0b", what, irq_expected());
    endtask

    // -------------------------------------------------------------------------
    // Read-only, write-only and unmapped addresses
    // -------------------------------------------------------------------------
    task check_read_only();
      logic [11:0] addrs[$];
      logic [31:0] old_value;
      addrs.push_back(REG_ID);
      addrs.push_back(REG_PARAM);
      addrs.push_back(REG_CTRL + ACT_OFFSET);
      for (logic [11:0] addr = REG_SLOT_LEN; addr <= REG_LFSR_SEED; addr += 12'd4)
        addrs.push_back(addr + ACT_OFFSET);
      addrs.push_back(REG_UNDERFLOW_CAPTURE);
      addrs.push_back(REG_STATUS);
      for (int c = 0; c < COUNTER_COUNT; c++) addrs.push_back(counter_addr(c));

      read_expect(REG_ID, ID_VALUE, 1'b0, "ID");
      read_expect(REG_PARAM, {16'd0, 4'(CMD_TAG_W), 4'($clog2(n_ports)), 8'(n_ports)}, 1'b0,
                  "PARAM");
      foreach (addrs[k]) begin
        read_value(addrs[k], old_value);
        write_expect(addrs[k], ~old_value, 4'hF, 1'b1, "write to a read-only register");
        read_expect(addrs[k], old_value, 1'b0, "read-only register after a write");
      end
      read_expect(REG_COMMAND, 32'd0, 1'b0, "COMMAND reads 0");
      expect_registers(shared.shadow_cfg, shared.active_cfg, "after read-only writes");
    endtask

    task check_unmapped();
      logic [11:0] holes[14] = '{
          12'h034,
          12'h038,
          12'h03C,
          12'h040,
          12'h044,
          12'h04C,
          12'h074,
          12'h078,
          12'h07C,
          12'h090,
          12'h0FC,
          12'h148,
          12'h800,
          12'hFFC
      };
      longint commands_before;
      commands_before = shared.commands_since_reset;
      foreach (holes[k]) begin
        read_expect(holes[k], 32'd0, 1'b1, "unmapped read");
        write_expect(holes[k], 32'hFFFF_FFFF, 4'hF, 1'b1, "unmapped write");
      end
      wait_slots(2);
      if (shared.commands_since_reset != commands_before)
        $fatal(1, "unmapped writes started a fabric command");
      expect_registers(shared.shadow_cfg, shared.active_cfg, "after unmapped writes");
      read_expect(REG_ERR_IRQ_EN, irq_enable, 1'b0, "ERR_IRQ_EN after unmapped writes");
      check_status("after unmapped writes");
    endtask

    // -------------------------------------------------------------------------
    // ERR_STATUS write-one-to-clear and ERR_IRQ_EN byte lanes
    // -------------------------------------------------------------------------
    task check_w1c();
      logic [31:0] expected;
      logic [31:0] data[7] = '{
          32'h0000_0000,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'h0000_0004,
          32'hFFFF_FF7E,
          32'h0000_0081
      };
      logic [3:0] strb[7] = '{4'hF, 4'h0, 4'hC, 4'h2, 4'hF, 4'h1, 4'hE};
      longint write_cycle;

      // UNDERFLOW, OVERFLOW, BAD_REPORT, BAD_ACK and CFG
      raw_report(3, report_word(KIND_DISCARD, 7, 5));
      raw_report(4, report_word(KIND_ARRIVAL, 9, OCC_MAX));
      raw_report(4, report_word(KIND_ARRIVAL, 9, 1));
      raw_report(4, report_word(KIND_DISCARD, 9, OCC_MAX));
      raw_report(5, {3'd5, 4'd0, 8'd1, 17'd1});
      wait_reports_sent();
      shared.bogus_count = 1;
      write_expect(REG_SLOT_LEN, 32'd8, 4'hF, 1'b0, "illegal SLOT_LEN");
      write_expect(REG_SLOT_LEN, {16'd0, shared.active_cfg.slot_len}, 4'hF, 1'b0,
                   "SLOT_LEN restored");
      wait_cycles(8);
      expected = 32'h0000_0287;
      expect_status_word(expected, "five errors raised");
      if (vif.irq !== 1'b1) $fatal(1, "irq_o low with five enabled errors");

      // Only bits written as 1 in enabled byte lanes clear
      foreach (data[k]) begin
        expected = expected & ~(data[k] & lane_mask(strb[k]));
        write_expect(REG_ERR_STATUS, data[k], strb[k], 1'b0, "ERR_STATUS clear");
        write_cycle = shared.apb_complete_cycle;
        expect_irq_after(write_cycle, expected != 0, $sformatf("clear step %0d", k));
        expect_status_word(expected, $sformatf(
                           "clear step %0d, data 0x%08h, pstrb 0x%01h", k, data[k], strb[k]));
      end
      if (expected != 32'h0000_0081) $fatal(1, "clear sequence left 0x%03h", expected);

      // Byte lanes of ERR_IRQ_EN, with UNDERFLOW and BAD_ACK still set
      write_expect(REG_ERR_IRQ_EN, 32'h0000_0000, 4'h1, 1'b0, "ERR_IRQ_EN low lane");
      expect_irq_after(shared.apb_complete_cycle, 1'b0, "low enable lane cleared");
      read_expect(REG_ERR_IRQ_EN, 32'h0000_0300, 1'b0, "ERR_IRQ_EN merged");
      write_expect(REG_ERR_IRQ_EN, 32'hFFFF_FF81, 4'h1, 1'b0, "ERR_IRQ_EN low lane set");
      expect_irq_after(shared.apb_complete_cycle, 1'b1, "low enable lane set");
      read_expect(REG_ERR_IRQ_EN, 32'h0000_0381, 1'b0, "ERR_IRQ_EN merged again");
      write_expect(REG_ERR_IRQ_EN, 32'h0000_03FF, 4'hF, 1'b0, "ERR_IRQ_EN restored");
      write_expect(REG_ERR_STATUS, 32'h0000_0081, 4'h1, 1'b0, "ERR_STATUS last clear");
      expect_irq_after(shared.apb_complete_cycle, 1'b0, "every bit cleared");
      expect_status_word(32'd0, "every bit cleared");

      // Clearing leaves the counters
      foreach (shared.expected_errors[e]) begin
        if (e == ERR_UNDERFLOW || e == ERR_OVERFLOW || e == ERR_BAD_REPORT || e == ERR_BAD_ACK ||
            e == ERR_CFG) begin
          if (shared.expected_errors[e] != 1)
            $fatal(
                1,
                "testbench models count %0d %s events",
                shared.expected_errors[e],
                counter_name(
                    ERROR_COUNTER[e]
                )
            );
        end
        check_error_counter(e, "counters after ERR_STATUS clears");
      end
    endtask

    // -------------------------------------------------------------------------
    // Shadow writes while disabled
    // -------------------------------------------------------------------------
    task check_single_writes();
      logic [11:0] addrs[10] = '{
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
      logic [31:0] values[10] = '{
          32'd20,
          32'd48,
          32'd6,
          32'd12,
          32'd5,
          32'd33,
          32'd1000,
          32'd40,
          32'h1234_5679,
          32'h0000_000A
      };
      logic [11:0] strobe_addrs[5] = '{
          REG_LFSR_SEED,
          REG_AGE_LIMIT,
          REG_SLOT_LEN,
          REG_THRESHOLD,
          REG_CTRL
      };
      logic [31:0] strobe_values[5] = '{
          32'hAABB_CCDD,
          32'h0000_0200,
          32'hFFFF_FF10,
          32'hFFFF_FFFF,
          32'hFFFF_FF03
      };
      logic [3:0] strobes[5] = '{4'h5, 4'h2, 4'h1, 4'h0, 4'h2};
      cfg_t shadow;
      cfg_t active;
      shadow = shared.shadow_cfg;
      active = shared.active_cfg;
      if (active.enable) $fatal(1, "single writes need the scheduler disabled");

      // Each register alone
      foreach (addrs[k]) begin
        disabled_write(addrs[k], values[k], 4'hF, 1'b1, shadow, active, $sformatf(
                       "single write 0x%03h", addrs[k]));
        expect_registers(shadow, active, $sformatf("after single write 0x%03h", addrs[k]));
      end

      // Byte strobes merge into the old value
      foreach (strobe_addrs[k]) begin
        disabled_write(strobe_addrs[k], strobe_values[k], strobes[k], 1'b1, shadow, active,
                       $sformatf("strobed write 0x%03h", strobe_addrs[k]));
      end
      if (active.lfsr_seed != 32'h12BB_56DD || active.age_limit != 16'h02E8 ||
          active.slot_len != 16'h0010 || active.threshold != 16'd5 || active.mode != 2'd1)
        $fatal(1, "strobed writes: testbench merge gave an unexpected set");
      expect_registers(shadow, active, "after strobed writes");
    endtask

    // -------------------------------------------------------------------------
    // Legality while disabled
    // -------------------------------------------------------------------------
    // Every illegal write raises one configuration error and leaves the
    // active set, and the write that restores a legal set applies it whole.
    task check_legality();
      legality_step_t        steps   [$];
      cfg_t                  shadow;
      cfg_t                  active;
      cfg_t                  base;
      longint                errors;
      logic           [31:0] restore;

      base = make_config(MODE_GREEDY, WEIGHT_LENGTH, 16, 48, 6, 12);
      program_config(base);
      shadow = shared.shadow_cfg;
      active = shared.active_cfg;
      errors = shared.expected_errors[ERR_CFG];
      expect_cfg_errors(errors, "before the legality steps");

      steps.push_back(legality_step_t'{REG_SLOT_LEN, 32'd15, 0});
      steps.push_back(legality_step_t'{REG_FRAME_LEN, 32'd1, 0});
      steps.push_back(legality_step_t'{REG_FRAME_LEN, 32'd6, 0});
      steps.push_back(legality_step_t'{REG_FRAME_LEN, 32'd13, 1});
      steps.push_back(legality_step_t'{REG_FRAME_LEN, 32'd48, 1});
      steps.push_back(legality_step_t'{REG_GUARD_LEN, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_GUARD_LEN, 32'd48, 0});
      steps.push_back(legality_step_t'{REG_GUARD_LEN, 32'd47, 1});
      steps.push_back(legality_step_t'{REG_GUARD_LEN, 32'd6, 1});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd48, 0});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd47, 1});

      // m x SLOT_LEN against G_BOUND + 2 = 114 and I_BOUND + 2 = 36 at N = 16
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd7, 0});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd8, 1});
      steps.push_back(legality_step_t'{REG_SLOT_LEN, 32'd19, 1});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd6, 1});
      steps.push_back(legality_step_t'{REG_SLOT_LEN, 32'd18, 0});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h2, 1});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd1, 0});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd2, 1});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h0, 0});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h4, 1});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd1, 1});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h2, 0});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h6, 0});
      steps.push_back(legality_step_t'{REG_LOOKAHEAD, 32'd12, 1});
      steps.push_back(legality_step_t'{REG_CTRL, 32'h0, 1});
      steps.push_back(legality_step_t'{REG_SLOT_LEN, 32'd16, 1});

      // Remaining rules
      steps.push_back(legality_step_t'{REG_SERVICE_CAP, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_SERVICE_CAP, 32'd1, 1});
      steps.push_back(legality_step_t'{REG_AGE_LIMIT, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_AGE_LIMIT, 32'(SAT_AGE), 0});
      steps.push_back(legality_step_t'{REG_AGE_LIMIT, 32'(SAT_AGE - 1), 1});
      steps.push_back(legality_step_t'{REG_AGE_LIMIT, 32'd1, 1});
      steps.push_back(legality_step_t'{REG_ACK_TIMEOUT, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_ACK_TIMEOUT, 32'd1, 1});
      steps.push_back(legality_step_t'{REG_ACK_TIMEOUT, 32'd32, 1});
      steps.push_back(legality_step_t'{REG_LFSR_SEED, 32'd0, 0});
      steps.push_back(legality_step_t'{REG_LFSR_SEED, 32'h8000_0000, 1});
      steps.push_back(legality_step_t'{REG_THRESHOLD, 32'h0000_FFFF, 1});

      foreach (steps[k]) begin
        restore = cfg_read(active, steps[k].addr);
        disabled_write(steps[k].addr, steps[k].value, 4'hF, steps[k].legal, shadow, active,
                       $sformatf("legality step %0d", k));
        if (!steps[k].legal) errors++;
        expect_cfg_errors(errors, $sformatf("legality step %0d", k));
        if (!steps[k].legal) begin
          disabled_write(steps[k].addr, restore, 4'hF, 1'b1, shadow, active, $sformatf(
                         "legality step %0d restored", k));
          expect_cfg_errors(errors, $sformatf("legality step %0d restored", k));
        end
      end
      expect_registers(shadow, active, "after the legality steps");

      // A legal write to another register leaves the set illegal
      disabled_write(REG_SLOT_LEN, 32'd8, 4'hF, 1'b0, shadow, active, "SLOT_LEN 8");
      errors++;
      disabled_write(REG_THRESHOLD, 32'd9, 4'hF, 1'b0, shadow, active, "THRESHOLD with SLOT_LEN 8");
      errors++;
      expect_cfg_errors(errors, "two writes to an illegal set");
      disabled_write(REG_SLOT_LEN, 32'd16, 4'hF, 1'b1, shadow, active, "SLOT_LEN restored");
      expect_cfg_errors(errors, "legal set restored");
      expect_registers(shadow, active, "THRESHOLD applied with the restored SLOT_LEN");

      // Enabling with an illegal set fails, and the fix enables
      disabled_write(REG_LOOKAHEAD, 32'd7, 4'hF, 1'b0, shadow, active, "LOOKAHEAD 7");
      errors++;
      disabled_write(REG_CTRL, 32'h1, 4'hF, 1'b0, shadow, active, "ENABLE with an illegal set");
      errors++;
      expect_cfg_errors(errors, "enable refused");
      wait_slots(3);
      if (shared.frames_seen != 0) $fatal(1, "frame started with an illegal set");
      disabled_write(REG_LOOKAHEAD, 32'd12, 4'hF, 1'b1, shadow, active, "LOOKAHEAD fixed");
      expect_cfg_errors(errors, "enable accepted");
      wait_frame();
      if (!shared.active_cfg.enable) $fatal(1, "scheduler not enabled after the fix");
      check_and_clear_error(ERR_CFG, "configuration errors while disabled");
    endtask

    // -------------------------------------------------------------------------
    // Shadow writes while enabled
    // -------------------------------------------------------------------------
    task check_enabled_writes();
      cfg_t          active;
      cfg_t          next;
      longint        frame_at;
      longint        errors;
      logic   [31:0] status;
      active = shared.active_cfg;
      if (!active.enable) $fatal(1, "enabled writes need the scheduler enabled");
      errors = shared.expected_errors[ERR_CFG];

      // Applied in the cycle after the frame boundary, not before
      wait_slots(3);
      next = active;
      next.ack_timeout = 16'd50;
      write_expect(REG_ACK_TIMEOUT, 32'd50, 4'hF, 1'b0, "ACK_TIMEOUT while enabled");
      read_expect(REG_ACK_TIMEOUT + ACT_OFFSET, {16'd0, active.ack_timeout}, 1'b0,
                  "ACK_TIMEOUT held to the boundary");
      read_expect(REG_STATUS, 32'd1, 1'b0, "PENDING while enabled");
      wait_slots(3);
      read_expect(REG_ACK_TIMEOUT + ACT_OFFSET, {16'd0, active.ack_timeout}, 1'b0,
                  "ACK_TIMEOUT kept over slot boundaries");
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at - 1);
      read_expect(REG_ACK_TIMEOUT + ACT_OFFSET, {16'd0, active.ack_timeout}, 1'b0,
                  "ACK_TIMEOUT in the boundary cycle");
      if (shared.apb_complete_cycle != frame_at) $fatal(1, "read missed the boundary cycle");
      read_expect(REG_ACK_TIMEOUT + ACT_OFFSET, {16'd0, next.ack_timeout}, 1'b0,
                  "ACK_TIMEOUT after the boundary");
      read_expect(REG_STATUS, 32'd0, 1'b0, "PENDING after the boundary");
      active = next;

      // Read in the cycle after the boundary
      wait_slots(2);
      next.service_cap = 16'd20;
      next.lfsr_seed   = 32'h0BAD_F00D;
      write_expect(REG_SERVICE_CAP, 32'd20, 4'hF, 1'b0, "SERVICE_CAP while enabled");
      write_expect(REG_LFSR_SEED, 32'h0BAD_F00D, 4'hF, 1'b0, "LFSR_SEED while enabled");
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at);
      read_expect(REG_SERVICE_CAP + ACT_OFFSET, {16'd0, next.service_cap}, 1'b0,
                  "SERVICE_CAP in the cycle after the boundary");
      if (shared.apb_complete_cycle != frame_at + 1)
        $fatal(1, "read missed the cycle after the boundary");
      read_expect(REG_LFSR_SEED + ACT_OFFSET, next.lfsr_seed, 1'b0, "LFSR_SEED after the boundary");
      active = next;

      // Two illegal writes in one frame raise one error, at the boundary
      wait_slots(2);
      write_expect(REG_GUARD_LEN, {16'd0, active.frame_len}, 4'hF, 1'b0, "GUARD_LEN = K");
      write_expect(REG_SERVICE_CAP, 32'd0, 4'hF, 1'b0, "SERVICE_CAP 0");
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at - 2);
      read_value(REG_ERR_STATUS, status);
      if (status[ERR_CFG] !== 1'b0) $fatal(1, "configuration error raised before the boundary");
      wait_cycles(4);
      read_value(REG_ERR_STATUS, status);
      if (status[ERR_CFG] !== 1'b1) $fatal(1, "configuration error not raised at the boundary");
      errors++;
      expect_cfg_errors(errors, "two illegal writes in one frame");
      check_active(active, "active set kept after the illegal boundary");
      read_expect(REG_STATUS, 32'd1, 1'b0, "PENDING with an illegal set");

      // Both restored before the next boundary: no error and nothing to apply
      write_expect(REG_GUARD_LEN, {16'd0, active.guard_len}, 4'hF, 1'b0, "GUARD_LEN restored");
      write_expect(REG_SERVICE_CAP, {16'd0, active.service_cap}, 4'hF, 1'b0,
                   "SERVICE_CAP restored");
      read_expect(REG_STATUS, 32'd0, 1'b0, "PENDING after the restore");
      wait_frame();
      wait_cycles(4);
      expect_cfg_errors(errors, "boundary after the restore");
      check_and_clear_error(ERR_CFG, "illegal set while enabled");

      // Clearing ENABLE waits for the boundary
      wait_slots(2);
      write_expect(REG_CTRL, cfg_read(active, REG_CTRL) & ~32'h1, 4'hF, 1'b0, "ENABLE cleared");
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at - 1);
      read_expect(REG_CTRL + ACT_OFFSET, cfg_read(active, REG_CTRL), 1'b0,
                  "ACT_CTRL in the boundary cycle");
      read_expect(REG_CTRL + ACT_OFFSET, cfg_read(active, REG_CTRL) & ~32'h1, 1'b0,
                  "ACT_CTRL after the boundary");
      wait_slots(int'(active.frame_len) + 2);
      if (shared.last_frame_cycle != frame_at) $fatal(1, "frame started after ENABLE was cleared");
    endtask

    // -------------------------------------------------------------------------
    // Underflow capture
    // -------------------------------------------------------------------------
    // Discards of empty VOQs presented together while disabled, so no grant
    // widens the stale-grant margin. Every one is accepted in the same cycle.
    task same_cycle_discards(int inputs[$], int outputs[$], string what);
      longint accepted[$];
      longint limit;
      bit     waiting;
      wait_reports_sent();
      foreach (inputs[k]) begin
        raw_report(inputs[k], report_word(KIND_DISCARD, outputs[k], k + 1));
        accepted.push_back(-1);
      end
      limit = now() + 100;
      do begin
        next_cycle();
        waiting = 0;
        foreach (inputs[k]) begin
          if (accepted[k] < 0 && vif.tvalid[inputs[k]] === 1'b1 && vif.tready[inputs[k]] === 1'b1)
            accepted[k] = now();
          if (accepted[k] < 0) waiting = 1;
        end
        if (now() > limit) $fatal(1, "%s: discards not accepted within 100 cycles", what);
      end while (waiting);
      foreach (accepted[k]) begin
        if (accepted[k] != accepted[0])
          $fatal(
              1,
              "%s: discard of input %0d accepted in cycle %0d, of input %0d in cycle %0d",
              what,
              inputs[k],
              accepted[k],
              inputs[0],
              accepted[0]
          );
      end
      wait_reports_sent();
    endtask

    function logic [31:0] capture_word(int input_port, int output_port);
      return 32'h8000_0000 | (32'(output_port) << 8) | 32'(input_port);
    endfunction

    task expect_capture(logic [31:0] expected, string what);
      logic [31:0] line_cards;
      line_cards = 32'h8000_0000 | 32'(shared.underflow_capture);
      if (line_cards !== expected)
        $fatal(
            1, "%s: line-card model captures 0x%08h, expected 0x%08h", what, line_cards, expected
        );
      read_expect(REG_UNDERFLOW_CAPTURE, expected, 1'b0, what);
    endtask

    task test_underflow_two_inputs();
      int inputs [$];
      int outputs[$];
      bring_up();
      program_config(small_config(MODE_GREEDY, WEIGHT_LENGTH));
      if (n_ports < 16) $fatal(1, "underflow_two_inputs needs 16 ports");

      // Three inputs in one cycle: input 5 is the lowest
      inputs  = '{9, 5, 12};
      outputs = '{3, 7, 1};
      same_cycle_discards(inputs, outputs, "three underflows");
      check_and_clear_error(ERR_UNDERFLOW, "three underflows in one cycle");
      if (shared.expected_errors[ERR_UNDERFLOW] != 3)
        $fatal(1, "line cards expected %0d underflows", shared.expected_errors[ERR_UNDERFLOW]);
      expect_capture(capture_word(5, 7), "UNDERFLOW_CAPTURE after three underflows");

      // Two more, with input 0 among them, replace it
      inputs  = '{15, 0};
      outputs = '{11, 6};
      same_cycle_discards(inputs, outputs, "two underflows");
      check_and_clear_error(ERR_UNDERFLOW, "two underflows in one cycle");
      expect_capture(capture_word(0, 6), "UNDERFLOW_CAPTURE after two underflows");

      // A later single underflow replaces the capture of a lower input
      inputs  = '{14};
      outputs = '{2};
      same_cycle_discards(inputs, outputs, "single underflow");
      check_and_clear_error(ERR_UNDERFLOW, "single underflow");
      expect_capture(capture_word(14, 2), "UNDERFLOW_CAPTURE after a later underflow");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Counter clear against port events
    // -------------------------------------------------------------------------
    // CLEAR_COUNTERS completing in cycle clear_at, then GRANTS and FRAMES read
    // from cycle read_at, at least 8 cycles after the last pulse, and compared
    // with the pulses seen at the ports after clear_at. Returns those counts
    // and the grants of cycles clear_at - 1 and clear_at. A disagreement is
    // counted in clear_failures so that every case runs.
    int clear_failures = 0;

    task clear_and_compare(longint clear_at, longint read_at, string what, output longint grants,
                           output longint frames, output longint grants_at_clear);
      longint        grants_before;
      logic   [31:0] value;
      if (now() >= clear_at - 1) $fatal(1, "%s: clear cycle %0d already passed", what, clear_at);
      wait_until_cycle(clear_at - 1);
      grants_at_clear = shared.grants_total;
      reg_write(REG_COMMAND, COMMAND_CLEAR_COUNTERS);
      if (shared.apb_complete_cycle != clear_at)
        $fatal(1, "%s: clear completed in cycle %0d", what, shared.apb_complete_cycle);

      // The monitors have counted every cycle up to clear_at
      grants_before = shared.grants_total;
      grants_at_clear = grants_before - grants_at_clear;
      frames = 0;
      while (now() < read_at - 1) begin
        if (vif.slot_start === 1'b1 && vif.frame_start === 1'b1) frames++;
        next_cycle();
      end
      grants = shared.grants_total - grants_before;
      reg_read(counter_addr(CNT_GRANTS), value);
      if (longint'(value) != grants) begin
        $display("MISMATCH %s: GRANTS = %0d, %0d grants seen after the clear in cycle %0d", what,
                 value, grants, clear_at);
        clear_failures++;
      end
      reg_read(counter_addr(CNT_FRAMES), value);
      if (longint'(value) != frames) begin
        $display("MISMATCH %s: FRAMES = %0d, %0d frame starts seen after the clear in cycle %0d",
                 what, value, frames, clear_at);
        clear_failures++;
      end
      result({what, "_grants"}, $sformatf("%0d", grants));
      result({what, "_frames"}, $sformatf("%0d", frames));
    endtask

    // Every input holds one long VOQ on the diagonal, so once the first
    // matching is in place every input is granted at B + 2 of every slot.
    task test_clear_counters_event();
      cfg_t   cfg;
      longint slot_len;
      longint boundary;
      longint frame_at;
      longint grants_at_clear;
      longint grants;
      longint frames;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(0);
      for (int i = 0; i < n_ports; i++) preload(i, i, 600);
      wait_reports_sent();
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frame();
      wait_slots(int'(cfg.guard_len) + 2);
      slot_len = longint'(cfg.slot_len);
      if (shared.grants_per_input[0] == 0) $fatal(1, "no grants after the first matching");

      // Completing in a grant cycle B + 2: those grants are not counted
      boundary = shared.last_boundary + 2 * slot_len;
      if (boundary + 3 * slot_len > next_frame_cycle())
        $fatal(1, "grant slots too close to a frame");
      clear_and_compare(boundary + 2, boundary + 12, "clear_in_grant_cycle", grants, frames,
                        grants_at_clear);
      if (grants_at_clear == 0) $fatal(1, "no grant in the cycle of the clear");
      if (grants != 0 || frames != 0) $fatal(1, "pulses seen after a clear in the grant cycle");

      // Completing in cycle B + 1: the grants of B + 2 are counted
      boundary = boundary + 2 * slot_len;
      clear_and_compare(boundary + 1, boundary + 12, "clear_before_grant_cycle", grants, frames,
                        grants_at_clear);
      if (grants_at_clear != 0 || grants == 0)
        $fatal(1, "grants expected in the cycle after the clear only");

      // Completing in the cycle before a frame boundary: that frame counts
      frame_at = next_frame_cycle();
      clear_and_compare(frame_at - 1, frame_at + 12, "clear_before_frame_cycle", grants, frames,
                        grants_at_clear);
      if (frames != 1 || shared.last_frame_cycle != frame_at)
        $fatal(1, "frame start expected in cycle %0d after the clear", frame_at);

      // Completing in the frame boundary cycle: that frame is not counted
      frame_at = next_frame_cycle();
      clear_and_compare(frame_at, frame_at + 12, "clear_in_frame_cycle", grants, frames,
                        grants_at_clear);
      if (frames != 0 || shared.last_frame_cycle != frame_at)
        $fatal(1, "frame start expected in the clear cycle %0d", frame_at);

      // Configuration errors at the frame boundary of the clear and the one after
      for (int offset = 0; offset <= 1; offset++) clear_at_cfg_boundary(cfg, offset);

      // Errors with their transfer in the cycle of the clear and the cycle after
      disable_scheduler();
      wait_fabric_quiet();
      for (int offset = 0; offset <= 1; offset++) begin
        clear_at_error(ERR_UNDERFLOW, offset);
        clear_at_error(ERR_OVERFLOW, offset);
        clear_at_error(ERR_BAD_REPORT, offset);
        clear_at_error(ERR_BAD_ACK, offset);
      end
      if (clear_failures != 0)
        $fatal(1, "%0d counter reads disagree with the ports", clear_failures);
      finish_run();
    endtask

    // An illegal SERVICE_CAP is checked at the next frame boundary, and the
    // clear completes offset cycles before that boundary
    task clear_at_cfg_boundary(cfg_t cfg, int offset);
      longint        frame_at;
      longint        clear_at;
      logic   [31:0] value;
      string         what;
      what = $sformatf("clear_CFG_ERRORS_%0d", offset);
      wait_frame();
      reg_write(REG_SERVICE_CAP, 32'd0);
      frame_at = next_frame_cycle();
      clear_at = frame_at - longint'(offset);
      if (now() >= clear_at - 1) $fatal(1, "%s: clear cycle %0d already passed", what, clear_at);
      wait_until_cycle(clear_at - 1);
      reg_write(REG_COMMAND, COMMAND_CLEAR_COUNTERS);
      if (shared.apb_complete_cycle != clear_at)
        $fatal(1, "%s: clear completed in cycle %0d", what, shared.apb_complete_cycle);
      wait_until_cycle(frame_at + 8);
      if (shared.last_frame_cycle != frame_at)
        $fatal(
            1,
            "%s: frame boundary in cycle %0d, planned %0d",
            what,
            shared.last_frame_cycle,
            frame_at
        );
      reg_read(counter_addr(CNT_CFG_ERRORS), value);
      if (longint'(value) != ((frame_at > clear_at) ? 1 : 0)) begin
        $display("MISMATCH %s: CFG_ERRORS = %0d, frame boundary in cycle %0d, clear in cycle %0d",
                 what, value, frame_at, clear_at);
        clear_failures++;
      end
      result({what, "_boundary_after_clear"}, $sformatf("%0d", frame_at - clear_at));
      reg_write(REG_SERVICE_CAP, {16'd0, cfg.service_cap});
      wait_frame();
      reg_write(REG_ERR_STATUS, 32'(1) << ERR_CFG);
    endtask

    // -------------------------------------------------------------------------
    // Counter clear against error transfers
    // -------------------------------------------------------------------------
    // The error's report or acknowledgment is placed in cycle clear_at +
    // offset, and every counter is read back afterwards. The error counter
    // must hold the error only when its transfer came after the clear, and
    // every other counter must be 0 with the scheduler disabled.
    localparam longint ERROR_LEAD = 20;
    localparam int CLEAR_INPUT = 12;
    localparam int CLEAR_PORT = 3;

    task clear_at_error(int bit_index, int offset);
      longint        clear_at;
      longint        transfer_at;
      longint        seen_at;
      longint        limit;
      logic   [31:0] word;
      logic   [31:0] value;
      string         what;
      what = $sformatf("clear_%s_%0d", counter_name(ERROR_COUNTER[bit_index]), offset);

      // An overflow needs a full VOQ first
      if (bit_index == ERR_OVERFLOW) begin
        raw_report(CLEAR_INPUT, report_word(KIND_ARRIVAL, CLEAR_PORT, OCC_MAX));
        wait_reports_sent();
        wait_cycles(4);
      end

      clear_at = now() + ERROR_LEAD;
      transfer_at = clear_at + longint'(offset);
      case (bit_index)
        ERR_UNDERFLOW: word = report_word(KIND_DISCARD, CLEAR_PORT, 1);
        ERR_OVERFLOW:  word = report_word(KIND_ARRIVAL, CLEAR_PORT, 1);
        default:       word = {3'd4, 4'd0, 8'd2, 17'd1};
      endcase
      if (bit_index == ERR_BAD_ACK) shared.stray_ack_cycles.push_back(transfer_at);
      else push_request(CLEAR_INPUT, REQUEST_RAW, 0, 0, word, transfer_at);

      // The clear completes in clear_at while the transfer is watched
      seen_at = -1;
      limit   = transfer_at + 8;
      fork
        begin
          wait_until_cycle(clear_at - 1);
          reg_write(REG_COMMAND, COMMAND_CLEAR_COUNTERS);
        end
        begin
          while (now() <= limit && seen_at < 0) begin
            if (bit_index == ERR_BAD_ACK ? vif.ack_valid === 1'b1 :
                (vif.tvalid[CLEAR_INPUT] === 1'b1 && vif.tready[CLEAR_INPUT] === 1'b1))
              seen_at = now();
            next_cycle();
          end
        end
      join
      if (shared.apb_complete_cycle != clear_at)
        $fatal(1, "%s: clear completed in cycle %0d", what, shared.apb_complete_cycle);
      if (seen_at != transfer_at)
        $fatal(1, "%s: transfer in cycle %0d, planned %0d", what, seen_at, transfer_at);
      wait_cycles(8);

      for (int c = 0; c < COUNTER_COUNT; c++) begin
        reg_read(counter_addr(c), value);
        if (longint'(value) != ((c == ERROR_COUNTER[bit_index] && seen_at > clear_at) ? 1 : 0)) begin
          $display("MISMATCH %s: %s = %0d, transfer in cycle %0d, clear in cycle %0d", what,
                   counter_name(c), value, seen_at, clear_at);
          clear_failures++;
        end
      end
      result({what, "_transfer_after_clear"}, $sformatf("%0d", seen_at - clear_at));

      if (bit_index == ERR_OVERFLOW) begin
        raw_report(CLEAR_INPUT, report_word(KIND_DISCARD, CLEAR_PORT, OCC_MAX));
        wait_reports_sent();
      end
      reg_write(REG_ERR_STATUS, 32'(1) << bit_index);
      wait_cycles(4);
    endtask

    // -------------------------------------------------------------------------
    // Configuration error counter against ERR_STATUS.CFG
    // -------------------------------------------------------------------------
    task expect_cfg_state(longint count, bit raised, string what);
      logic [31:0] status;
      wait_cycles(4);
      expect_cfg_errors(count, what);
      read_value(REG_ERR_STATUS, status);
      if (status[ERR_CFG] !== raised)
        $fatal(
            1,
            "%s: ERR_STATUS.CFG = %0b with CFG_ERRORS = %0d, expected %0b",
            what,
            status[ERR_CFG],
            count,
            raised
        );
      if (shared.expected_status[ERR_CFG] != raised)
        $fatal(
            1,
            "%s: testbench error model expects ERR_STATUS.CFG = %0b",
            what,
            shared.expected_status[ERR_CFG]
        );
    endtask

    task clear_cfg_bit();
      reg_write(REG_ERR_STATUS, 32'(1) << ERR_CFG);
    endtask

    task test_cfg_error_count();
      cfg_t   cfg;
      longint errors;
      int     short_lookahead;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      errors = 0;
      expect_cfg_state(errors, 1'b0, "after bring-up");

      // Disabled: every shadow write to an illegal set raises once
      reg_write(REG_SLOT_LEN, 32'd8);
      errors++;
      expect_cfg_state(errors, 1'b1, "SLOT_LEN 8 while disabled");
      clear_cfg_bit();
      expect_cfg_state(errors, 1'b0, "bit cleared, set still illegal");
      reg_write(REG_THRESHOLD, {16'd0, cfg.threshold});
      errors++;
      expect_cfg_state(errors, 1'b1, "THRESHOLD written to an illegal set");
      clear_cfg_bit();
      write_expect(REG_SLOT_LEN + ACT_OFFSET, 32'd8, 4'hF, 1'b1, "write to ACT_SLOT_LEN");
      write_expect(12'h034, 32'd8, 4'hF, 1'b1, "unmapped write");
      expect_cfg_state(errors, 1'b0, "writes outside the shadow registers");
      reg_write(REG_SLOT_LEN, {16'd0, cfg.slot_len});
      expect_cfg_state(errors, 1'b0, "SLOT_LEN restored");

      // Enabled: checked at every frame boundary, raised once per write
      fabric_in_time(2);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      short_lookahead = min_lookahead(MODE_GREEDY, int'(cfg.slot_len)) - 1;
      wait_slots(3);
      reg_write(REG_LOOKAHEAD, 32'(short_lookahead));
      reg_write(REG_LOOKAHEAD, 32'(short_lookahead));
      expect_cfg_state(errors, 1'b0, "two illegal writes before the boundary");
      wait_frame();
      errors++;
      expect_cfg_state(errors, 1'b1, "first boundary after two illegal writes");
      clear_cfg_bit();
      wait_frame();
      expect_cfg_state(errors, 1'b0, "second boundary, no new write");
      wait_frame();
      expect_cfg_state(errors, 1'b0, "third boundary, no new write");
      reg_write(REG_LOOKAHEAD, 32'(short_lookahead));
      wait_frame();
      errors++;
      expect_cfg_state(errors, 1'b1, "boundary after the illegal set is written again");

      // Left set while the bit is still set: the counter keeps counting
      reg_write(REG_CTRL, 32'h7);
      wait_frame();
      errors++;
      expect_cfg_state(errors, 1'b1, "undefined mode written with the bit set");
      write_shadows(cfg);
      wait_frame();
      expect_cfg_state(errors, 1'b1, "legal set restored");
      check_active(cfg, "active set kept through the illegal sets");
      clear_cfg_bit();
      expect_cfg_state(errors, 1'b0, "bit cleared at the end");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Shadow write in the frame boundary cycle that clears ENABLE
    // -------------------------------------------------------------------------
    // ENABLE is cleared in the shadow, and a second shadow write completes in
    // the frame boundary cycle that applies it. The active ENABLE of the next
    // cycle is 0, so the write is checked at once and, if legal, is active two
    // cycles after it completes. No later boundary would apply it.
    task write_in_clearing_boundary(logic [11:0] addr, logic [31:0] data, bit legal,
                                    inout cfg_t shadow, inout cfg_t active, input string what);
      longint        frame_at;
      longint        errors;
      logic   [31:0] status;
      if (!active.enable) $fatal(1, "%s: needs the scheduler enabled", what);
      errors = shared.expected_errors[ERR_CFG];
      wait_slots(2);
      shadow.enable = 1'b0;
      write_expect(REG_CTRL, cfg_read(shadow, REG_CTRL), 4'hF, 1'b0, {what, ", ENABLE cleared"});
      active = shadow;

      shadow = cfg_write(shadow, addr, data, 4'hF);
      if (cfg_legal(shadow, n_ports) != legal)
        $fatal(
            1,
            "%s: step marked %0s, legality rules say otherwise",
            what,
            legal ? "legal" : "illegal"
        );
      if (legal) active = shadow;
      else errors++;
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at - 1);
      write_expect(addr, data, 4'hF, 1'b0, what);
      if (shared.apb_complete_cycle != frame_at)
        $fatal(
            1,
            "%s: write completed in cycle %0d, frame boundary in cycle %0d",
            what,
            shared.apb_complete_cycle,
            frame_at
        );
      if (shared.last_frame_cycle != frame_at)
        $fatal(1, "%s: no frame boundary in cycle %0d", what, frame_at);

      // First read in the second cycle after the write
      read_expect(addr + ACT_OFFSET, cfg_read(active, addr), 1'b0, {what, ", active copy"});
      if (shared.apb_complete_cycle != frame_at + 2)
        $fatal(1, "%s: active copy read in cycle %0d", what, shared.apb_complete_cycle);
      read_expect(REG_CTRL + ACT_OFFSET, cfg_read(active, REG_CTRL), 1'b0, {what, ", ACT_CTRL"});
      read_expect(REG_STATUS, status_pending(shadow, active), 1'b0, {what, ", STATUS"});

      // The error of an illegal write, raised two cycles after its check at the latest
      read_value(REG_ERR_STATUS, status);
      if (status[ERR_CFG] !== !legal)
        $fatal(
            1,
            "%s: ERR_STATUS.CFG = %0b in cycle %0d, %0s",
            what,
            status[ERR_CFG],
            shared.apb_complete_cycle,
            legal ? "no error expected" : "error expected"
        );
      if (shared.expected_errors[ERR_CFG] != errors)
        $fatal(
            1,
            "%s: testbench register model counts %0d configuration errors, expected %0d",
            what,
            shared.expected_errors[ERR_CFG],
            errors
        );
      if (shared.active_cfg != active || shared.shadow_cfg != shadow)
        $fatal(1, "%s: testbench register model disagrees with the rules", what);

      // Nothing changes over the slots that follow
      wait_slots(3);
      if (shared.last_frame_cycle != frame_at)
        $fatal(1, "%s: frame started after ENABLE was cleared", what);
      expect_registers(shadow, active, {what, ", three slots later"});
      expect_cfg_errors(errors, {what, ", three slots later"});
      result({what, "_cycle"}, $sformatf("%0d", frame_at));
    endtask

    task test_write_at_disable();
      cfg_t shadow;
      cfg_t active;
      int   short_lookahead;
      bring_up();
      shadow = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(shadow);
      fabric_in_time(2);
      set_traffic(0.5, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      shadow.enable = 1'b1;
      active = shadow;
      expect_registers(shadow, active, "enabled");
      wait_frames(2);

      // Legal FRAME_LEN
      write_in_clearing_boundary(REG_FRAME_LEN, 32'd40, 1'b1, shadow, active, "legal_write");

      // Illegal LOOKAHEAD, one short of the greedy bound, after a restart
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      shadow.enable = 1'b1;
      active = shadow;
      expect_registers(shadow, active, "enabled again");
      wait_frames(2);
      short_lookahead = min_lookahead(MODE_GREEDY, int'(active.slot_len)) - 1;
      write_in_clearing_boundary(REG_LOOKAHEAD, 32'(short_lookahead), 1'b0, shadow, active,
                                 "illegal_write");

      // The restored LOOKAHEAD is checked at once
      disabled_write(REG_LOOKAHEAD, {16'd0, active.lookahead}, 4'hF, 1'b1, shadow, active,
                     "LOOKAHEAD restored");
      expect_registers(shadow, active, "LOOKAHEAD restored");
      check_and_clear_error(ERR_CFG, "illegal write in the clearing boundary");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    task test_regs_access();
      bring_up();
      check_read_only();
      check_unmapped();
      check_w1c();
      check_single_writes();
      check_legality();
      check_enabled_writes();
      finish_run();
    endtask

  endclass

endpackage
