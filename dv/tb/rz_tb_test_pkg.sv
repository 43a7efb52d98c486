// =============================================================================
// rz_tb_test_pkg.sv : Test sequences of the top-level testbench
// =============================================================================

package rz_tb_test_pkg;

  import rz_tb_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // Asynchronous mean delay run, in slots
  localparam int DELAY_WARM_UP = 5000;
  localparam int DELAY_WINDOW = 15000;
  localparam int DELAY_TAIL = 5000;
  localparam int DELAY_DRAIN_LIMIT = 20000;

  // Latest asynchronous round decision, cycles after the slot boundary
  localparam int DECISION_LIMIT = 8;

  // The sequences live in a class because its methods are compiled once,
  // where module tasks would be expanded at every call site.
  class rz_tb_test;

    virtual rz_tb_if        vif;
    int                     n_ports;
    string                  test_name;
    string                  seed_name;
    string                  result_path;
    rz_tb_rng               rng;
    rz_tb_env               shared;
    string                  results     [$];
    logic            [31:0] irq_enable;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      this.vif = vif;
      this.n_ports = n_ports;
      this.test_name = test_name;
      this.seed_name = seed_name;
      this.result_path = result_path;
      shared = env();
      rng = new(stream_seed(shared.seed, 5000));
      irq_enable = '0;
    endfunction

    // -------------------------------------------------------------------------
    // APB requests, served by the requester module
    // -------------------------------------------------------------------------
    task apb_transfer(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                      output logic [31:0] rdata, output logic slverr);
      apb_request_t request;
      longint       ticket;
      request.write = write;
      request.addr  = addr;
      request.data  = data;
      request.strb  = strb;
      shared.apb_queue.push_back(request);
      shared.apb_issued++;
      ticket = shared.apb_issued;
      while (shared.apb_completed < ticket) next_cycle();
      rdata  = shared.apb_rdata;
      slverr = shared.apb_slverr;
    endtask

    task apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      logic        slverr;
      apb_transfer(1'b1, addr, data, strb, rdata, slverr);
    endtask

    task apb_read(logic [11:0] addr, output logic [31:0] data);
      logic slverr;
      apb_transfer(1'b0, addr, 32'd0, 4'd0, data, slverr);
    endtask

    task apb_read_error(logic [11:0] addr, output logic [31:0] data, output logic slverr);
      apb_transfer(1'b0, addr, 32'd0, 4'd0, data, slverr);
    endtask

    task apb_write_error(logic [11:0] addr, logic [31:0] data, output logic slverr);
      logic [31:0] rdata;
      apb_transfer(1'b1, addr, data, 4'hF, rdata, slverr);
    endtask

    // -------------------------------------------------------------------------
    // Results
    // -------------------------------------------------------------------------
    // Every result goes to the result file. Measured figures are also printed
    // on FIGURE lines, which the test runner collects.
    function void result(string key, string value, bit figure = 0);
      results.push_back({key, "=", value});
      $display("%s %s=%s", figure ? "FIGURE" : "RESULT", key, value);
    endfunction

    function void figure(string key, string value);
      result(key, value, 1);
    endfunction

    function string real_text(real value);
      return $sformatf("%0.4f", value);
    endfunction

    function void write_results();
      int fd;
      fd = $fopen(result_path, "w");
      if (fd == 0) $fatal(1, "cannot open result file");
      foreach (results[k]) $fdisplay(fd, "%s", results[k]);
      $fclose(fd);
    endfunction

    // -------------------------------------------------------------------------
    // Time helpers
    // -------------------------------------------------------------------------
    // Every wait ends 1 ns after an edge: now() is the cycle in progress, the
    // block outputs show its values and the monitors have seen the cycle before.
    task next_cycle();
      @(posedge vif.clk_i);
      #1;
    endtask

    task wait_cycles(int count);
      repeat (count) next_cycle();
    endtask

    // Returns in the cycle after the boundary
    task wait_boundary();
      do next_cycle(); while (vif.slot_start !== 1'b1);
      next_cycle();
    endtask

    task wait_slots(int count);
      repeat (count) wait_boundary();
    endtask

    task wait_frame();
      do next_cycle(); while (!(vif.slot_start === 1'b1 && vif.frame_start === 1'b1));
      next_cycle();
    endtask

    task wait_frames(int count);
      repeat (count) wait_frame();
    endtask

    task wait_until_cycle(longint cycle);
      while (now() < cycle) next_cycle();
    endtask

    function longint frame_cycles();
      return longint'(shared.active_cfg.frame_len) * longint'(shared.active_cfg.slot_len);
    endfunction

    function longint next_frame_cycle();
      return shared.last_frame_cycle + frame_cycles();
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      apb_write(addr, data, strb);
      note_write(addr, data, strb);
    endtask

    // Expectations that follow a completed register write
    function void note_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
      if (addr == REG_ERR_STATUS) shared.clear_expected_status(apply_strobes(32'd0, data, strb));
      if (addr == REG_ERR_IRQ_EN) irq_enable = apply_strobes(irq_enable, data, strb);
      if (addr == REG_COMMAND && strb[0] && data[1]) begin
        shared.clear_expected_counters();
        shared.commands_accepted = 0;
        shared.valid_acks = 0;
        shared.grants_seen = 0;
        shared.frames_seen = 0;
      end
    endfunction

    task reg_read(logic [11:0] addr, output logic [31:0] data);
      apb_read(addr, data);
    endtask

    task reg_expect(logic [11:0] addr, logic [31:0] expected, string what);
      logic [31:0] data;
      apb_read(addr, data);
      if (data !== expected)
        $fatal(1, "%s: read 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, expected);
    endtask

    // Shadow writes while disabled are checked one by one, so the registers are
    // written in an order that keeps every intermediate set legal.
    task program_config(cfg_t target);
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
      bit done[10];
      bit progress;
      cfg_t trial;
      logic [31:0] value;
      target.enable = 1'b0;
      if (shared.active_cfg.enable) $fatal(1, "program_config needs the scheduler disabled");
      foreach (done[k]) done[k] = 0;
      do begin
        progress = 0;
        foreach (addrs[k]) begin
          if (done[k]) continue;
          value = cfg_read(target, addrs[k]);
          if (cfg_read(shared.shadow_cfg, addrs[k]) == value) begin
            done[k] = 1;
            continue;
          end
          trial = cfg_write(shared.shadow_cfg, addrs[k], value, 4'hF);
          if (!cfg_legal(trial, n_ports)) continue;
          reg_write(addrs[k], value);
          done[k]  = 1;
          progress = 1;
        end
      end while (progress);
      foreach (done[k]) if (!done[k]) $fatal(1, "no legal order to program 0x%03h", addrs[k]);
      next_cycle();
    endtask

    // Writes every differing shadow at once; applied at the next frame boundary
    task write_shadows(cfg_t target);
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
      foreach (addrs[k]) begin
        if (cfg_read(shared.shadow_cfg, addrs[k]) != cfg_read(target, addrs[k]))
          reg_write(addrs[k], cfg_read(target, addrs[k]));
      end
    endtask

    task check_active(cfg_t expected, string what);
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
      foreach (addrs[k]) reg_expect(addrs[k] + ACT_OFFSET, cfg_read(expected, addrs[k]), what);
    endtask

    // Enables after a boundary so that the next boundary is the first frame
    task enable_scheduler(int mode, int weight);
      cfg_t target;
      target = shared.shadow_cfg;
      target.enable = 1'b1;
      target.mode = 2'(mode);
      target.weight = 1'(weight);
      wait_boundary();
      wait_cycles(2);
      reg_write(REG_CTRL, cfg_read(target, REG_CTRL));
      wait_frame();
      if (!shared.active_cfg.enable) $fatal(1, "scheduler not enabled by the model");
    endtask

    task disable_scheduler();
      cfg_t target;
      target = shared.shadow_cfg;
      target.enable = 1'b0;
      reg_write(REG_CTRL, cfg_read(target, REG_CTRL));
      if (shared.active_cfg.enable) wait_frame();
      wait_slots(2);
    endtask

    function cfg_t make_config(int mode, int weight, int slot_len, int frame_len, int guard_len,
                               int lookahead);
      cfg_t cfg;
      cfg = cfg_reset_value();
      cfg.mode = 2'(mode);
      cfg.weight = 1'(weight);
      cfg.slot_len = 16'(slot_len);
      cfg.frame_len = 16'(frame_len);
      cfg.guard_len = 16'(guard_len);
      cfg.lookahead = 16'(lookahead);
      return cfg;
    endfunction

    // Smallest lookahead that the legality rule allows
    function int min_lookahead(int mode, int slot_len);
      int need;
      need = (mode == MODE_GREEDY) ?
          g_bound(n_ports) + 2 : (mode == MODE_ITERATIVE) ? i_bound(n_ports) + 2 : 1;
      return ceil_div(need, slot_len);
    endfunction

    // Small frame set used by most tests at N = 16
    function cfg_t small_config(int mode, int weight);
      cfg_t cfg;
      cfg = make_config(mode, weight, 16, 32, 4, min_lookahead(MODE_GREEDY, 16));
      cfg.age_limit = 16'd64;
      return cfg;
    endfunction

    // -------------------------------------------------------------------------
    // Reset and start-up
    // -------------------------------------------------------------------------
    task apply_reset(int cycles);
      vif.rst_n <= 1'b0;
      wait_cycles(cycles);
      vif.rst_n <= 1'b1;
      shared.clear_expected_counters();
      shared.clear_expected_status('1);
      irq_enable = '0;
    endtask

    // Waits for every resync and for the start command to be acknowledged
    task wait_start_up();
      longint limit;
      limit = now() + 4000 * 64;
      while (!all_synced()) begin
        next_cycle();
        if (now() > limit) $fatal(1, "line cards did not resynchronize");
      end
      while (shared.commands_since_reset == 0) begin
        next_cycle();
        if (now() > limit) $fatal(1, "no start command after reset");
      end
      wait_slots(int'(shared.active_cfg.guard_len) + 2);
    endtask

    function bit all_synced();
      for (int i = 0; i < n_ports; i++) if (!shared.synced[i]) return 0;
      return 1;
    endfunction

    task bring_up();
      apply_reset(8);
      wait_start_up();
      reg_write(REG_ERR_IRQ_EN, 32'h3FF);
      shared.ack_delay_min = 0;
      shared.ack_delay_max = 0;
    endtask

    // In-time acknowledgments with a random delay
    task fabric_in_time(int spread);
      int release_at;
      release_at = guard_boundaries(int'(shared.active_cfg.guard_len));
      shared.ack_delay_min = 0;
      shared.ack_delay_max = (spread < release_at - 1) ? spread : release_at - 1;
      shared.ack_offset = 2;
    endtask

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------
    function void set_traffic(real load, pattern_e pattern, int gap_percent = 0,
                              int stall_percent = 0, int stall_cycles = 0);
      for (int i = 0; i < n_ports; i++) begin
        shared.traffic[i].enable = load > 0.0;
        shared.traffic[i].load = load;
        shared.traffic[i].pattern = pattern;
        shared.traffic[i].target = i;
        shared.traffic[i].target_share = 0.5;
        shared.traffic[i].gap_percent = gap_percent;
        shared.traffic[i].stall_percent = stall_percent;
        shared.traffic[i].stall_cycles = stall_cycles;
      end
    endfunction

    function void stop_traffic();
      for (int i = 0; i < n_ports; i++) shared.traffic[i].enable = 0;
    endfunction

    function void push_request(int input_port, request_e kind, int port, int count,
                               logic [31:0] tdata = '0, longint not_before = 0);
      request_t request;
      request.kind = kind;
      request.port = port;
      request.count = count;
      request.tdata = tdata;
      request.not_before = not_before;
      shared.requests[input_port].push_back(request);
    endfunction

    function void preload(int input_port, int port, int count);
      push_request(input_port, REQUEST_PRELOAD, port, count);
    endfunction

    function void raw_report(int input_port, logic [31:0] tdata);
      push_request(input_port, REQUEST_RAW, 0, 0, tdata);
    endfunction

    task wait_reports_sent(int limit_cycles = 100000);
      longint limit;
      bit     busy;
      limit = now() + limit_cycles;
      do begin
        next_cycle();
        busy = 0;
        for (int i = 0; i < n_ports; i++) begin
          if (shared.reports_waiting[i] > 0 || shared.requests[i].size() > 0) busy = 1;
        end
        if (now() > limit) $fatal(1, "reports still waiting after %0d cycles", limit_cycles);
      end while (busy);
    endtask

    function longint cells_in_line_cards();
      longint total;
      total = 0;
      for (int i = 0; i < n_ports; i++) total += shared.cells_held[i];
      return total;
    endfunction

    // -------------------------------------------------------------------------
    // Error checks
    // -------------------------------------------------------------------------
    function bit irq_expected();
      return (shared.expected_status_word() & irq_enable & 32'h3FF) != 0;
    endfunction

    task check_status(string what);
      logic [31:0] status;
      reg_read(REG_ERR_STATUS, status);
      if (status[9:0] !== shared.expected_status_word() [9:0])
        $fatal(
            1,
            "%s: ERR_STATUS 0x%03h, expected 0x%03h",
            what,
            status[9:0],
            shared.expected_status_word() [9:0]
        );
    endtask

    task check_error_counter(int bit_index, string what);
      logic [31:0] value;
      reg_read(counter_addr(ERROR_COUNTER[bit_index]), value);
      if (longint'(value) != shared.expected_errors[bit_index])
        $fatal(
            1,
            "%s: %s = %0d, expected %0d",
            what,
            counter_name(
                ERROR_COUNTER[bit_index]
            ),
            value,
            shared.expected_errors[bit_index]
        );
    endtask

    // Raised bit, counter and irq_o, then the clearing write
    task check_and_clear_error(int bit_index, string what);
      longint write_cycle;
      logic   level;
      logic   level_before;
      if (shared.expected_errors[bit_index] == 0)
        $fatal(
            1, "%s: the models expected no %s event", what, counter_name(ERROR_COUNTER[bit_index])
        );
      wait_cycles(4);
      check_status(what);
      check_error_counter(bit_index, what);
      if (irq_enable[bit_index] && vif.irq !== 1'b1)
        $fatal(1, "%s: irq_o low with the bit set", what);
      level_before = irq_expected();
      reg_write(REG_ERR_STATUS, 32'(1) << bit_index);
      write_cycle = shared.apb_complete_cycle;

      // The bit clears at the end of the write cycle and irq_o follows a cycle later
      wait_until_cycle(write_cycle + 1);
      if (vif.irq !== level_before)
        $fatal(
            1,
            "%s: irq_o %0b in the cycle after the clearing write, expected %0b",
            what,
            vif.irq,
            level_before
        );
      wait_until_cycle(write_cycle + 2);
      level = vif.irq;
      if (level !== irq_expected())
        $fatal(
            1,
            "%s: irq_o %0b two cycles after the clearing write, expected %0b",
            what,
            level,
            irq_expected()
        );
      check_status({what, " after clearing"});
      check_error_counter(bit_index, {what, " after clearing"});
      result($sformatf("errors_%s", counter_name(ERROR_COUNTER[bit_index])), $sformatf(
             "%0d", shared.expected_errors[bit_index]));
    endtask

    // Counters that the testbench can predict, read in a quiet period
    task audit_counters(string what);
      logic [31:0] value;
      for (int c = 0; c < COUNTER_COUNT; c++) begin
        reg_read(counter_addr(c), value);
        case (c)
          CNT_FRAMES: begin
            if (longint'(value) != shared.frames_seen)
              $fatal(1, "%s: FRAMES = %0d, %0d frame starts seen", what, value, shared.frames_seen);
          end
          CNT_GRANTS: begin
            if (longint'(value) != shared.grants_seen)
              $fatal(1, "%s: GRANTS = %0d, %0d grants seen", what, value, shared.grants_seen);
          end
          CNT_COMMANDS: begin
            if (longint'(value) != shared.commands_accepted)
              $fatal(
                  1,
                  "%s: COMMANDS = %0d, fabric accepted %0d",
                  what,
                  value,
                  shared.commands_accepted
              );
          end
          CNT_ACKS: begin
            if (longint'(value) != shared.valid_acks)
              $fatal(
                  1, "%s: ACKS = %0d, fabric model counts %0d valid", what, value, shared.valid_acks
              );
          end
          CNT_MATCHINGS, CNT_MATCHED_PAIRS, CNT_RELEASES, CNT_CAP_EXPIRIES: begin
            result($sformatf("counter_%s", counter_name(c)), $sformatf("%0d", value));
          end
          default: begin
            for (int e = 0; e < ERR_COUNT; e++) begin
              if (ERROR_COUNTER[e] == c && longint'(value) != shared.expected_errors[e])
                $fatal(
                    1,
                    "%s: %s = %0d, expected %0d",
                    what,
                    counter_name(
                        c
                    ),
                    value,
                    shared.expected_errors[e]
                );
            end
          end
        endcase
      end
      check_status(what);
      if (vif.irq !== irq_expected())
        $fatal(1, "%s: irq_o %0b, expected %0b", what, vif.irq, irq_expected());
    endtask

    // -------------------------------------------------------------------------
    // End of a test
    // -------------------------------------------------------------------------
    task wait_fabric_quiet();
      longint limit;
      limit = now() + 200 * longint'(shared.active_cfg.slot_len);
      while (vif.cmd_valid === 1'b1 || shared.acks_planned > 0) begin
        next_cycle();
        if (now() > limit) $fatal(1, "fabric commands still in flight");
      end
      wait_slots(2);
    endtask

    function void expect_grants_everywhere();
      for (int i = 0; i < n_ports; i++) begin
        if (shared.grants_per_input[i] == 0) $fatal(1, "input %0d received no grant", i);
      end
    endfunction

    // Waits for the next accepted command, at most the given number of slots
    task wait_command(longint accepted_before, int slots, string what);
      longint limit;
      limit = now() + longint'(slots) * longint'(shared.active_cfg.slot_len);
      while (shared.commands_since_reset == accepted_before) begin
        next_cycle();
        if (now() > limit) $fatal(1, "%s: no command within %0d slots", what, slots);
      end
    endtask

    function void expect_full_masks(string what);
      for (int i = 0; i < n_ports; i++) begin
        if (!shared.last_in_mask[i] || !shared.last_out_mask[i])
          $fatal(1, "%s: command leaves port %0d out of its masks", what, i);
      end
    endfunction

    // Slot boundaries a port waits after its acceptance, max(1, L - 1)
    function int guard_boundaries(int guard_len);
      return (guard_len - 1 > 1) ? guard_len - 1 : 1;
    endfunction

    // Every acknowledgment after the given number of boundaries and cycles
    function void set_ack_plan(int boundaries, int offset);
      shared.ack_delay_min = boundaries;
      shared.ack_delay_max = boundaries;
      shared.ack_offset = offset;
    endfunction

    // COMMAND.RESEND: the next command carries the full map with every mask set
    task resend();
      longint accepted_before;
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 10, "COMMAND.RESEND");
      expect_full_masks("resend");
      wait_fabric_quiet();
    endtask

    task finish_run(bit audit = 1);
      stop_traffic();
      if (audit) begin
        if (shared.active_cfg.enable) disable_scheduler();
        wait_fabric_quiet();
        audit_counters("final audit");
      end
      result("cycles", $sformatf("%0d", now()));
      result("grants", $sformatf("%0d", shared.grants_total));
      result("first_boundary_offset", $sformatf("%0d", shared.first_boundary_offset));
      result("stale_grants_seen", $sformatf("%0d", shared.stale_grants_seen));
      result("bound_cells_checked", $sformatf("%0d", shared.bound_checked));
      result("bound_worst_wait_slots", $sformatf("%0d", shared.bound_worst_wait));
      result("bound_of_worst_wait_slots", $sformatf("%0d", shared.bound_of_worst));
      result("bound_smallest_slots", $sformatf("%0d", shared.bound_smallest));
      result("bound_closest_wait_slots", $sformatf("%0d", shared.bound_closest_wait));
      result("bound_closest_bound_slots", $sformatf("%0d", shared.bound_closest_limit));
      report_rounds();
    endtask

    // Asynchronous rounds checked by the rematch monitor against the rules of
    // section 9.2, and the outcome of every released input in its own round
    function void report_rounds();
      result("async_rounds_checked", $sformatf("%0d", shared.rounds_checked));
      result("async_round_mismatches", $sformatf("%0d", shared.round_mismatches));
      result("async_rounds_undecided", $sformatf("%0d", shared.rounds_undecided));
      result("async_key_disagreements", $sformatf("%0d", shared.key_disagreements));
      result("async_early_search_unknown", $sformatf("%0d", shared.early_search_unknown));
      result("async_releases_inferred", $sformatf("%0d", shared.releases_inferred));
      result("async_releases_reported", $sformatf("%0d", shared.releases_reported));
      result("async_cap_expiries_inferred", $sformatf("%0d", shared.cap_expiries_inferred));
      result("async_released_relocked", $sformatf("%0d", shared.released_relocked));
      result("async_released_moved", $sformatf("%0d", shared.released_moved));
      result("async_released_refused", $sformatf("%0d", shared.released_refused));
      result("async_released_no_request", $sformatf("%0d", shared.released_no_request));
      result("async_released_switched", $sformatf("%0d", shared.released_switched));
      result("async_relocks_predicted", $sformatf("%0d", shared.relocks_predicted));
      result("async_relocks_connected", $sformatf("%0d", shared.relocks_connected));
      if (shared.round_mismatches > 0)
        $fatal(
            1,
            "%0d asynchronous round mismatches in %0d rounds (see the rz_tb_rematch lines)",
            shared.round_mismatches,
            shared.rounds_checked
        );
      if (shared.early_search_unknown > 0)
        $fatal(
            1,
            "%0d early searches the rematch monitor could not decide",
            shared.early_search_unknown
        );
    endfunction

    // -------------------------------------------------------------------------
    // Measurements
    // -------------------------------------------------------------------------
    task measure_throughput(string key, int frames, int skip_frames);
      real throughput;
      real target;
      wait_frames(skip_frames);
      shared.meas_grants   = 0;
      shared.meas_from_abs = shared.last_frame_abs;
      shared.meas_to_abs   = shared.last_frame_abs + longint'(frames) * shared.active_cfg.frame_len;
      wait_frames(frames);
      wait_slots(1);
      throughput = real'(shared.meas_grants) /
          (real'(n_ports) * real'(shared.meas_to_abs - shared.meas_from_abs));
      target = 0.99 * (1.0 - real'(shared.active_cfg.guard_len) / real'(shared.active_cfg.frame_len));
      figure({key, "_throughput"}, real_text(throughput));
      figure({key, "_target"}, real_text(target));
      figure({key, "_slots"}, $sformatf("%0d", shared.meas_to_abs - shared.meas_from_abs));
      if (throughput < target)
        $fatal(1, "%s throughput %0.4f below the target %0.4f", key, throughput, target);
    endtask

    function void report_rematch(string key, longint from_sample);
      longint values[$];
      longint total;
      for (int k = int'(from_sample); k < shared.rematch_samples.size(); k++)
      values.push_back(shared.rematch_samples[k].slots);
      figure({key, "_samples"}, $sformatf("%0d", values.size()));
      if (values.size() == 0) return;
      values.sort();
      total = 0;
      foreach (values[k]) total += values[k];
      figure({key, "_min_slots"}, $sformatf("%0d", values[0]));
      figure({key, "_mean_slots"}, real_text(real'(total) / real'(values.size())));
      figure({key, "_p50_slots"}, $sformatf("%0d", values[values.size()/2]));
      figure({key, "_p90_slots"}, $sformatf("%0d", values[(values.size()*9)/10]));
      figure({key, "_p99_slots"}, $sformatf("%0d", values[(values.size()*99)/100]));
      figure({key, "_max_slots"}, $sformatf("%0d", values[values.size()-1]));
    endfunction

    // A release in serve cycle S must see its round decided by cycle B + 8 of
    // the same slot. Releases of the whole run count, warm-up included.
    function void report_decision(string key);
      longint worst_from_release;
      longint worst_from_boundary;
      longint late;
      late = 0;
      worst_from_release = -1;
      worst_from_boundary = -1;
      foreach (shared.decision_samples[k]) begin
        decision_t sample;
        sample = shared.decision_samples[k];
        if (sample.decision_cycle - sample.release_cycle > worst_from_release)
          worst_from_release = sample.decision_cycle - sample.release_cycle;
        if (sample.decision_cycle - sample.boundary_cycle > worst_from_boundary)
          worst_from_boundary = sample.decision_cycle - sample.boundary_cycle;
        if (sample.decision_cycle - sample.boundary_cycle > DECISION_LIMIT) late++;
      end
      figure({key, "_decision_releases"}, $sformatf("%0d", shared.decision_samples.size()));
      figure({key, "_decision_max_cycles"}, $sformatf("%0d", worst_from_release));
      figure({key, "_decision_max_after_boundary"}, $sformatf("%0d", worst_from_boundary));
      figure({key, "_decision_limit_after_boundary"}, $sformatf("%0d", DECISION_LIMIT));
      figure({key, "_decision_late"}, $sformatf("%0d", late));
      figure({key, "_decision_undecided"}, $sformatf("%0d", shared.releases_undecided));
      figure({key, "_releases_inferred"}, $sformatf("%0d", shared.releases_inferred));
      figure({key, "_releases_reported"}, $sformatf("%0d", shared.releases_reported));
      figure({key, "_releases_not_reported"}, $sformatf("%0d", shared.releases_not_reported));
      figure({key, "_releases_not_inferred"}, $sformatf("%0d", shared.releases_not_inferred));
      figure({key, "_locks_lost"}, $sformatf("%0d", shared.locks_lost));
      if (shared.decision_samples.size() == 0) $fatal(1, "%s: no timed release", key);
      if (shared.releases_undecided > 0)
        $fatal(
            1,
            "%s: %0d releases without a round decision in their slot",
            key,
            shared.releases_undecided
        );
      if (late > 0)
        $fatal(
            1,
            "%s: %0d releases decided after B + %0d (latest B + %0d)",
            key,
            late,
            DECISION_LIMIT,
            worst_from_boundary
        );
    endfunction

    // -------------------------------------------------------------------------
    // Tests
    // -------------------------------------------------------------------------
    task test_frame_basic(int mode, int weight);
      cfg_t cfg;
      bring_up();
      cfg = small_config(mode, weight);
      if (mode == MODE_ITERATIVE) cfg.lfsr_seed = 32'(rng.next()) | 32'h1;
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 20, 2, 6);
      for (int i = 0; i < n_ports; i++) begin
        if (i % 4 == 2) shared.traffic[i].pattern = PATTERN_DIAGONAL;
        if (i % 4 == 3) shared.traffic[i].pattern = PATTERN_HOTSPOT;
      end
      enable_scheduler(mode, weight);
      cfg.enable = 1'b1;
      check_active(cfg, "active set after enable");
      reg_expect(REG_STATUS, 32'd0, "STATUS after enable");
      shared.bound_from_abs = shared.last_frame_abs;
      shared.bound_on = 1;
      wait_frames(40);
      shared.bound_on = 0;
      expect_grants_everywhere();
      finish_run();
    endtask

    // Every VOQ holds the same count, and under the age weight every head
    // stamp of an input is the same: the reports of an input fit in one slot.
    task test_equal_weights(int mode);
      cfg_t cfg;
      bring_up();
      cfg = small_config(mode, WEIGHT_LENGTH);
      cfg.slot_len = 16'd32;
      program_config(cfg);
      fabric_in_time(0);
      wait_boundary();
      for (int i = 0; i < n_ports; i++) for (int j = 0; j < n_ports; j++) preload(i, j, 24);
      wait_reports_sent();
      enable_scheduler(mode, WEIGHT_LENGTH);
      wait_frames(8);

      disable_scheduler();
      for (int i = 0; i < n_ports; i++) begin
        for (int j = 0; j < n_ports; j++) push_request(i, REQUEST_DISCARD, j, OCC_MAX);
      end
      wait_reports_sent();
      wait_boundary();
      for (int i = 0; i < n_ports; i++) for (int j = 0; j < n_ports; j++) preload(i, j, 24);
      wait_reports_sent();
      enable_scheduler(mode, WEIGHT_AGE);
      wait_frames(10);
      expect_grants_everywhere();
      finish_run();
    endtask

    // Leaves exactly enough cells for the last grant to fall in the slot that
    // starts at last_boundary. Called after the grant of the current slot.
    task set_cells_for_last_grant(int input_port, int port, longint last_boundary);
      int wanted;
      int present;
      wait_reports_sent();
      wanted  = int'((last_boundary - shared.last_boundary) / shared.active_cfg.slot_len);
      present = shared.held_per_output[input_port][port];
      if (wanted > present) preload(input_port, port, wanted - present);
      else if (wanted < present) push_request(input_port, REQUEST_DISCARD, port, present - wanted);
      wait_reports_sent();
      if (shared.last_boundary + longint'(shared.active_cfg.slot_len) - now() < 4)
        $fatal(1, "cell count set too late for the next serve");
    endtask

    task test_voq_empty_at_boundary();
      cfg_t   cfg;
      longint frame_at;
      int     k;
      int     m;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(0);
      k = int'(cfg.frame_len);
      m = int'(cfg.lookahead);
      preload(2, 5, 3 * k);
      wait_reports_sent();
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(2);
      wait_slots(int'(cfg.guard_len) + 1);
      if (shared.held_per_output[2][5] >= 3 * k) $fatal(1, "VOQ (2,5) is not being served");

      // Last cell granted in the frame boundary slot, arrival in its serve cycle
      wait_frame();
      wait_cycles(3);
      frame_at = next_frame_cycle();
      set_cells_for_last_grant(2, 5, frame_at);
      push_request(2, REQUEST_PRELOAD, 5, 1, '0, frame_at + 1);
      wait_until_cycle(frame_at + 4);
      result("empty_at_frame_boundary_cycle", $sformatf("%0d", frame_at));

      // Emptied one slot before the boundary, arrival in the boundary serve cycle
      wait_frame();
      wait_cycles(3);
      frame_at = next_frame_cycle();
      set_cells_for_last_grant(2, 5, frame_at - longint'(shared.active_cfg.slot_len));
      push_request(2, REQUEST_PRELOAD, 5, 2, '0, frame_at + 1);
      wait_until_cycle(frame_at + 4);

      // Emptied in the snapshot slot f = K - m
      wait_frame();
      wait_cycles(3);
      frame_at = next_frame_cycle();
      set_cells_for_last_grant(2, 5, frame_at - longint'(m) * shared.active_cfg.slot_len);
      wait_until_cycle(frame_at - longint'(m) * shared.active_cfg.slot_len + 4);
      preload(2, 5, 6);

      // One cell left, discarded in the boundary serve cycle
      wait_frame();
      wait_cycles(3);
      frame_at = next_frame_cycle();
      set_cells_for_last_grant(2, 5, frame_at);
      wait_until_cycle(frame_at - 4);
      push_request(2, REQUEST_DISCARD, 5, 1, '0, frame_at + 1);
      wait_frames(3);
      finish_run();
    endtask

    task test_report_busy_port();
      cfg_t cfg;
      int   discards;
      int   port;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.guard_len = 16'd6;
      program_config(cfg);
      fabric_in_time(8);
      set_traffic(0.8, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      shared.bound_from_abs = shared.last_frame_abs;
      shared.bound_on = 1;
      wait_frames(2);
      discards = 0;
      repeat (10) begin
        wait_frame();
        wait_boundary();
        wait_cycles(4);
        if (shared.last_accept_cycle < shared.last_boundary) continue;
        for (int i = 0; i < n_ports; i++) begin
          if (!shared.last_in_mask[i]) continue;
          port = rng.below(n_ports);
          if (shared.held_per_output[i][port] > 1) begin
            push_request(i, REQUEST_DISCARD, port, 1);
            discards++;
          end
          preload(i, rng.below(n_ports), 2);
          if (shared.phys_valid[i]) preload(i, shared.phys_output[i], 1);
        end
      end
      shared.bound_on = 0;
      result("busy_port_discards", $sformatf("%0d", discards));
      if (discards == 0) $fatal(1, "no report reached a port during its reconfiguration");
      finish_run();
    endtask

    task test_ack_late();
      cfg_t cfg;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);
      shared.late_count = 3;
      shared.late_extra = 2;
      wait_frames(5);
      wait_fabric_quiet();
      check_and_clear_error(ERR_LATE_ACK, "late acknowledgment");
      wait_frames(3);
      finish_run();
    endtask

    task test_ack_lost_resend();
      cfg_t   cfg;
      longint limit;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.ack_timeout = 16'd8;
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);

      // Every acknowledgment lost until the timeout
      shared.lose_all = 1;
      limit = now() + 20 * frame_cycles();
      while (shared.expected_errors[ERR_ACK_TIMEOUT] == 0) begin
        next_cycle();
        if (now() > limit) $fatal(1, "no command outstanding long enough for a timeout");
      end
      wait_slots(2);
      shared.lose_all = 0;
      check_and_clear_error(ERR_ACK_TIMEOUT, "acknowledgment timeout");

      // Software resend: one command with every mask set. It retires the lost
      // commands, so only a later acknowledgment before it can skip them.
      resend();
      wait_fabric_quiet();
      check_status("after the resend");
      check_error_counter(ERR_SKIPPED_ACK, "after the resend");
      wait_frames(4);
      if (shared.grants_seen == 0) $fatal(1, "no grants after the resend");
      finish_run();
    endtask

    task test_ack_wrong_tag();
      cfg_t   cfg;
      longint limit;
      longint accepted_before;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);

      // Tag not outstanding, with commands in flight and with none
      wait_frame();
      wait_boundary();
      shared.bogus_count = 1;
      wait_fabric_quiet();
      shared.bogus_count = 1;
      wait_slots(2);
      check_and_clear_error(ERR_BAD_ACK, "acknowledgment of a tag not outstanding");

      // One acknowledgment lost, and the next one skips it
      shared.lose_count = 1;
      limit = now() + 20 * frame_cycles();
      while (shared.expected_errors[ERR_SKIPPED_ACK] == 0 && now() < limit) next_cycle();
      if (shared.expected_errors[ERR_SKIPPED_ACK] == 0) begin
        // Every port waits on the lost command, so no later command can skip
        // it, and a resend retires it without a skip (section 10.4). Two
        // resends while ready is low queue two full-map commands. Both are
        // accepted after the resend boundaries, the first is lost, and the
        // acknowledgment of the second skips it.
        shared.lose_count      = 0;
        shared.force_ready_low = 1;
        reg_write(REG_COMMAND, COMMAND_RESEND);
        wait_slots(3);
        reg_write(REG_COMMAND, COMMAND_RESEND);
        wait_slots(2);
        accepted_before        = shared.commands_since_reset;
        shared.lose_count      = 1;
        shared.force_ready_low = 0;
        limit                  = now() + 8 * longint'(shared.active_cfg.slot_len);
        while (shared.commands_since_reset < accepted_before + 2) begin
          next_cycle();
          if (now() > limit) $fatal(1, "the two resend commands were not accepted");
        end
      end
      wait_fabric_quiet();
      check_and_clear_error(ERR_SKIPPED_ACK, "skipped acknowledgment");

      // Skipped ports stay busy until a command includes them again
      resend();
      wait_frames(3);
      finish_run();
    endtask

    task test_fabric_not_ready();
      cfg_t   cfg;
      longint frame_at;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.7, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);

      // Ready low across two frame boundaries, released mid-slot
      repeat (2) begin
        wait_frame();
        wait_cycles(5);
        frame_at = next_frame_cycle();
        wait_until_cycle(frame_at - 3);
        shared.force_ready_low = 1;
        wait_until_cycle(frame_at + 3 * longint'(shared.active_cfg.slot_len) + 7);
        shared.force_ready_low = 0;
        wait_frames(1);
      end

      // Random stalls
      shared.ready_stall_percent = 40;
      wait_frames(5);
      shared.ready_stall_percent = 0;
      finish_run();
    endtask

    // Reset with an APB read, a report and an acknowledgment in the first cycle
    // after it ends
    task reset_with_accesses(int cycles);
      longint        run_at;
      logic   [31:0] data;
      bit            report_seen;
      vif.rst_n <= 1'b0;
      run_at = now() + cycles;
      shared.stray_ack_cycles.push_back(run_at);
      shared.stray_ack_cycles.push_back(run_at + 1);
      wait_until_cycle(run_at);
      vif.rst_n <= 1'b1;
      shared.clear_expected_counters();
      shared.clear_expected_status('1);
      irq_enable = '0;
      fork
        apb_read(REG_ID, data);
        begin
          wait_until_cycle(run_at + 1);
          report_seen = vif.any_tvalid === 1'b1;
        end
      join
      if (shared.apb_complete_cycle != run_at + 1) $fatal(1, "APB access not in the first cycle");
      if (data !== ID_VALUE) $fatal(1, "ID read 0x%08h right after reset", data);
      if (!report_seen) $fatal(1, "no report presented right after reset");
      result("reset_run_cycle", $sformatf("%0d", run_at));
    endtask

    task check_reset_values();
      check_values_after_reset(cfg_reset_value());
    endtask

    // Register values after a reset, with the shadow and active sets given
    task check_values_after_reset(cfg_t reset_cfg);
      reg_expect(REG_PARAM, {16'd0, 4'(CMD_TAG_W), 4'($clog2(n_ports)), 8'(n_ports)}, "PARAM");
      reg_expect(REG_COMMAND, 32'd0, "COMMAND");
      for (logic [11:0] addr = REG_CTRL; addr <= REG_LFSR_SEED; addr += 12'd4) begin
        if (addr == REG_COMMAND) continue;
        reg_expect(addr, cfg_read(reset_cfg, addr), "shadow after reset");
      end
      check_active(reset_cfg, "active after reset");
      reg_expect(REG_ERR_STATUS, 32'd0, "ERR_STATUS after reset");
      reg_expect(REG_ERR_IRQ_EN, 32'd0, "ERR_IRQ_EN after reset");
      reg_expect(REG_UNDERFLOW_CAPTURE, 32'd0, "UNDERFLOW_CAPTURE after reset");
      reg_expect(REG_STATUS, 32'd0, "STATUS after reset");
      for (int c = 0; c < COUNTER_COUNT; c++) begin
        reg_expect(counter_addr(c), 32'd0, {counter_name(c), " after reset"});
      end
    endtask

    task test_reset_mid_traffic();
      cfg_t cfg;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);
      wait_slots(rng.range(3, 20));
      wait_cycles(rng.range(0, 15));
      reset_with_accesses(6);
      check_reset_values();
      wait_start_up();
      reg_write(REG_ERR_IRQ_EN, 32'h3FF);
      audit_counters("after the first reset");

      // Second reset under asynchronous mode
      cfg = small_config(MODE_ASYNC, WEIGHT_LENGTH);
      program_config(cfg);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      wait_frames(3);
      wait_cycles(rng.range(20, 200));
      reset_with_accesses(4);
      check_reset_values();
      wait_start_up();
      reg_write(REG_ERR_IRQ_EN, 32'h3FF);
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(4);
      finish_run();
    endtask

    task test_kl_rewrite();
      cfg_t   cfg;
      cfg_t   next;
      longint frame_at;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(3);
      cfg.enable = 1'b1;

      // K and L written mid-frame take effect at the next frame boundary
      wait_slots(10);
      next = cfg;
      next.frame_len = 16'd24;
      next.guard_len = 16'd2;
      write_shadows(next);
      reg_expect(REG_FRAME_LEN + ACT_OFFSET, {16'd0, cfg.frame_len}, "ACT_FRAME_LEN before");
      reg_expect(REG_STATUS, 32'd1, "STATUS.PENDING before the boundary");
      wait_frame();
      wait_cycles(2);
      check_active(next, "after the K and L rewrite");
      reg_expect(REG_STATUS, 32'd0, "STATUS.PENDING after the boundary");
      wait_frames(3);

      // A write completing in the frame boundary cycle waits one more frame
      cfg = next;
      next.frame_len = 16'd40;
      next.guard_len = 16'd5;
      frame_at = next_frame_cycle();
      wait_until_cycle(frame_at - 1);
      reg_write(REG_FRAME_LEN, {16'd0, next.frame_len});
      if (shared.apb_complete_cycle != frame_at) $fatal(1, "write missed the frame boundary cycle");
      reg_write(REG_GUARD_LEN, {16'd0, next.guard_len});
      wait_cycles(2);
      check_active(cfg, "write in the boundary cycle not yet applied");
      wait_frame();
      wait_cycles(2);
      check_active(next, "write in the boundary cycle applied one frame later");
      wait_frames(3);

      // Longer guard in mid-frame
      next.guard_len = 16'd8;
      write_shadows(next);
      wait_frames(4);
      finish_run();
    endtask

    task test_illegal_cfg();
      cfg_t        cfg;
      cfg_t        bad;
      logic [31:0] value;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.6, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      wait_frames(2);

      // Lookahead too short for the greedy bound: checked at every boundary,
      // raised once, and raised again after the register is written again
      wait_slots(7);
      bad = cfg;
      bad.lookahead = 16'(min_lookahead(MODE_GREEDY, int'(cfg.slot_len)) - 1);
      write_shadows(bad);
      wait_frames(3);
      wait_cycles(4);
      if (shared.expected_errors[ERR_CFG] != 1)
        $fatal(1, "model expected %0d configuration errors", shared.expected_errors[ERR_CFG]);
      check_active(cfg, "active set kept after illegal shadows");
      reg_expect(REG_STATUS, 32'd1, "STATUS.PENDING with illegal shadows");
      check_error_counter(ERR_CFG, "one error for one illegal write");
      reg_write(REG_LOOKAHEAD, {16'd0, bad.lookahead});
      wait_frames(2);
      wait_cycles(4);
      if (shared.expected_errors[ERR_CFG] != 2)
        $fatal(1, "model expected %0d configuration errors", shared.expected_errors[ERR_CFG]);
      write_shadows(cfg);
      wait_frame();
      check_and_clear_error(ERR_CFG, "illegal lookahead");

      // Undefined mode
      wait_slots(5);
      reg_write(REG_CTRL, 32'h7);
      wait_frame();
      reg_write(REG_CTRL, cfg_read(cfg, REG_CTRL));
      wait_frame();
      check_and_clear_error(ERR_CFG, "undefined mode");
      check_active(cfg, "active set after the mode error");

      // Illegal write while disabled is rejected at once
      disable_scheduler();
      reg_write(REG_SLOT_LEN, 32'd8);
      reg_read(REG_SLOT_LEN + ACT_OFFSET, value);
      if (value !== {16'd0, cfg.slot_len}) $fatal(1, "illegal SLOT_LEN applied while disabled");
      check_and_clear_error(ERR_CFG, "illegal write while disabled");
      reg_write(REG_SLOT_LEN, {16'd0, cfg.slot_len});
      finish_run();
    endtask

    task test_mode_switch();
      cfg_t cfg;
      int modes[6] = '{
          MODE_ITERATIVE,
          MODE_ASYNC,
          MODE_GREEDY,
          MODE_ASYNC,
          MODE_ITERATIVE,
          MODE_GREEDY
      };
      longint grants_before;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.threshold = 16'd3;
      cfg.service_cap = 16'd24;
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.7, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      wait_frames(4);
      foreach (modes[k]) begin
        wait_slots(rng.range(2, 20));
        cfg.mode   = 2'(modes[k]);
        cfg.weight = 1'(k % 2);
        write_shadows(cfg);
        wait_frame();
        grants_before = shared.grants_total;
        wait_frames(5);
        if (shared.grants_total == grants_before)
          $fatal(1, "no grants after the switch to mode %0d", modes[k]);
      end
      finish_run();
    endtask

    task test_async(real load, int threshold, int service_cap, bit bound);
      cfg_t cfg;
      bring_up();
      cfg = small_config(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.threshold = 16'(threshold);
      cfg.service_cap = 16'(service_cap);
      cfg.age_limit = 16'd256;
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(load, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      if (bound) begin
        shared.bound_from_abs = shared.last_frame_abs;
        shared.bound_on = 1;
      end
      wait_slots(1500);
      shared.bound_on = 0;
      report_rematch("async_heavy_rematch", 0);
      report_decision("async_heavy_rematch");
      finish_run();
    endtask

    // Mostly diagonal traffic and a small service cap, so that an input often
    // reaches the cap with only its own VOQ left and locks its own connection
    // again in the round of its release. No command shows such a lock.
    task test_async_relock();
      cfg_t cfg;
      bring_up();
      cfg = small_config(MODE_ASYNC, WEIGHT_LENGTH);
      cfg.service_cap = 16'd4;
      cfg.age_limit = 16'd256;
      program_config(cfg);
      fabric_in_time(2);
      set_traffic(0.8, PATTERN_DIAGONAL);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      wait_slots(1000);
      report_decision("async_relock");
      if (shared.released_relocked == 0)
        $fatal(1, "async_relock: no released input locked its own connection again");
      if (shared.released_refused == 0)
        $fatal(1, "async_relock: no released input was refused in its round");
      finish_run();
    endtask

    // Exhaustive service as in the polling analysis: no service cap, no early
    // search and no urgent requests within the run. Arrivals go on past the
    // measured window, then the queues drain so that every measured cell is
    // granted.
    task test_async_mean_delay();
      cfg_t   cfg;
      longint start;
      longint limit;
      cfg = make_config(MODE_ASYNC, WEIGHT_LENGTH, 16, 200, 10, 17);
      cfg.service_cap = 16'hFFFF;
      cfg.age_limit = 16'(SAT_AGE - 1);
      cfg.threshold = 16'd0;
      bring_up();
      program_config(cfg);
      fabric_in_time(8);
      set_traffic(0.9, PATTERN_UNIFORM);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      start = shared.abs_slot;
      shared.delay_from_abs = start + DELAY_WARM_UP;
      shared.delay_to_abs = start + DELAY_WARM_UP + DELAY_WINDOW;
      wait_slots(DELAY_WARM_UP + DELAY_WINDOW + DELAY_TAIL);
      stop_traffic();
      limit = shared.abs_slot + DELAY_DRAIN_LIMIT;
      while (cells_in_line_cards() > 0 && shared.abs_slot < limit) wait_slots(100);
      finish_delay_results();
      figure("async_mean_delay_service_cap", $sformatf("%0d", cfg.service_cap));
      figure("async_mean_delay_window_slots", $sformatf("%0d", DELAY_WINDOW));
      finish_run();
    endtask

    function void finish_delay_results();
      real mean;
      if (shared.delay_count == 0) $fatal(1, "no cells measured for the mean delay");
      mean = real'(shared.delay_sum) / real'(shared.delay_count);
      figure("async_mean_delay_slots", real_text(mean));
      figure("async_mean_delay_load", "0.9");
      figure("async_mean_delay_n", $sformatf("%0d", n_ports));
      figure("async_mean_delay_guard", $sformatf("%0d", shared.active_cfg.guard_len));
      figure("async_mean_delay_cells", $sformatf("%0d", shared.delay_count));
      figure("async_mean_delay_ungranted", $sformatf("%0d", shared.delay_ungranted));
    endfunction

    task test_err_reports();
      cfg_t        cfg;
      logic [31:0] data;
      logic        slverr;
      bring_up();
      cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
      program_config(cfg);

      // Underflow and its capture
      raw_report(3, report_word(KIND_DISCARD, 7, 5));
      wait_reports_sent();
      check_and_clear_error(ERR_UNDERFLOW, "discard beyond the occupancy");
      reg_expect(REG_UNDERFLOW_CAPTURE, 32'h8000_0000 | 32'(shared.underflow_capture),
                 "UNDERFLOW_CAPTURE");

      // Overflow, then the count is brought back to zero
      raw_report(4, report_word(KIND_ARRIVAL, 9, OCC_MAX));
      raw_report(4, report_word(KIND_ARRIVAL, 9, 1));
      raw_report(4, report_word(KIND_DISCARD, 9, OCC_MAX));
      wait_reports_sent();
      check_and_clear_error(ERR_OVERFLOW, "arrival beyond 65535");

      // Bad reports, with the interrupt masked first
      reg_write(REG_ERR_IRQ_EN, 32'h3FF & ~(32'(1) << ERR_BAD_REPORT));
      raw_report(5, {3'd5, 4'd0, 8'd1, 17'd1});
      raw_report(5, report_word(KIND_ARRIVAL, n_ports + 3, 2));
      raw_report(6, report_word(KIND_RESYNC, 0, 0));
      raw_report(6, report_word(KIND_HEAD, 2, 0));
      wait_reports_sent();
      wait_cycles(4);
      if (vif.irq !== 1'b0) $fatal(1, "irq_o high with the bit masked");
      reg_write(REG_ERR_IRQ_EN, 32'h3FF);
      wait_cycles(3);
      if (vif.irq !== 1'b1) $fatal(1, "irq_o low after unmasking");
      check_and_clear_error(ERR_BAD_REPORT, "bad reports");

      // Register access errors
      apb_read_error(12'h0F0, data, slverr);
      if (data !== 32'd0 || slverr !== 1'b1)
        $fatal(1, "unmapped read 0x%08h slverr %0b", data, slverr);
      apb_write_error(REG_ID, 32'h1234_5678, slverr);
      if (slverr !== 1'b1) $fatal(1, "write to ID without pslverr_o");
      reg_expect(REG_ID, ID_VALUE, "ID after a write");
      apb_write_error(12'h0F4, 32'h1, slverr);
      if (slverr !== 1'b1) $fatal(1, "unmapped write without pslverr_o");

      // Byte strobes
      reg_write(REG_AGE_LIMIT, 32'h0000_3322, 4'b0001);
      cfg.age_limit = {cfg.age_limit[15:8], 8'h22};
      wait_cycles(2);
      check_active(cfg, "after a strobed write");

      // Counter clear keeps the status
      raw_report(7, {3'd6, 4'd0, 8'd0, 17'd0});
      wait_reports_sent();
      wait_cycles(4);
      reg_write(REG_COMMAND, COMMAND_CLEAR_COUNTERS);
      wait_cycles(2);
      reg_expect(counter_addr(CNT_BAD_REPORTS), 32'd0, "BAD_REPORTS after CLEAR_COUNTERS");
      check_status("status kept by CLEAR_COUNTERS");
      reg_write(REG_ERR_STATUS, 32'h3FF);
      shared.clear_expected_status('1);

      // Then ordinary traffic
      fabric_in_time(2);
      set_traffic(0.5, PATTERN_UNIFORM, 10);
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      wait_frames(4);
      finish_run();
    endtask

    // VOQ (0,0) leads by length and by age, so it keeps input 0 connected, and
    // every other VOQ of input 0 is nonempty, so a weight change fills the
    // sorter backlog of input 0 for longer than a slot.
    task refill_stale_test();
      preload(0, 0, 400);
      wait_reports_sent();
      wait_slots(2);
      for (int j = 1; j < n_ports; j++) begin
        push_request(0, REQUEST_DISCARD, j, OCC_MAX);
        preload(0, j, 20);
      end
      wait_reports_sent();
    endtask

    task test_err_stale_grant();
      cfg_t   cfg;
      cfg_t   flipped;
      longint frame_at;
      int     attempts;
      int     held_cells;
      bring_up();
      cfg = make_config(MODE_GREEDY, WEIGHT_LENGTH, 16, 40, 4, min_lookahead(MODE_GREEDY, 16));
      program_config(cfg);
      fabric_in_time(0);
      refill_stale_test();
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      attempts   = 0;
      while (shared.expected_errors[ERR_STALE_GRANT] == 0 && attempts < 4) begin
        attempts++;
        wait_frames(2);
        wait_slots(3);
        flipped = cfg;
        flipped.weight = ~shared.shadow_cfg.weight;
        write_shadows(flipped);
        cfg = flipped;
        frame_at = next_frame_cycle();

        // All cells but one are dropped just before the weight change, and the
        // discard is presented once the backlog has stopped the reports. The
        // last cell is granted in the boundary slot, and the serves after it
        // grant cells that the discard, still waiting, has removed.
        wait_until_cycle(frame_at - 5);
        held_cells = shared.held_per_output[0][0];
        if (held_cells < 2) $fatal(1, "VOQ (0,0) holds %0d cells", held_cells);
        push_request(0, REQUEST_DISCARD, 0, held_cells - 1, '0, frame_at + 3);
        wait_slots(8);
        wait_reports_sent();
        refill_stale_test();
      end
      result("stale_attempts", $sformatf("%0d", attempts));
      check_and_clear_error(ERR_STALE_GRANT, "stale grant");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Reset probes
    // -------------------------------------------------------------------------
    // Queues an APB request without waiting, so that its access phase falls
    // in the next cycle when the requester is idle
    function longint post_apb(bit write, logic [11:0] addr, logic [31:0] data);
      apb_request_t request;
      request.write = write;
      request.addr  = addr;
      request.data  = data;
      request.strb  = 4'hF;
      shared.apb_queue.push_back(request);
      shared.apb_issued++;
      return shared.apb_issued;
    endfunction

    // Outputs of the cycle in progress while rst_ni is low
    function void check_outputs_in_reset(string what);
      for (int i = 0; i < n_ports; i++) begin
        if (vif.tready[i] !== 1'b0)
          $fatal(1, "%s: s_rep_tready_o(%0d) high in cycle %0d of reset", what, i, now());
      end
      if (vif.cmd_valid !== 1'b0)
        $fatal(1, "%s: fab_cmd_valid_o high in cycle %0d of reset", what, now());
      if (vif.any_grant !== 1'b0)
        $fatal(1, "%s: grant_valid_o high in cycle %0d of reset", what, now());
      if (vif.slot_start !== 1'b0 || vif.frame_start !== 1'b0)
        $fatal(1, "%s: slot or frame start in cycle %0d of reset", what, now());
      if (vif.irq !== 1'b0) $fatal(1, "%s: irq_o high in cycle %0d of reset", what, now());
    endfunction

    // Reset of the given length from the next cycle on. Writes fall in the
    // first and in the last reset cycle, a read in between when the reset is
    // long enough, and acknowledgments in the last reset cycle and the two
    // cycles after it. In the first cycle after rst_ni is sampled high, an
    // APB access completes and every presented report is transferred.
    task reset_probe(int cycles, bit write_after, string what, output cfg_t expected);
      longint                 first_reset;
      longint                 run_at;
      longint                 read_ticket;
      longint                 after_ticket;
      logic   [MAX_PORTS-1:0] refused;
      int                     late;
      expected = cfg_reset_value();
      read_ticket = -1;
      void'(post_apb(1'b1, REG_ERR_IRQ_EN, 32'h0000_0155));
      next_cycle();
      first_reset = now();
      run_at = first_reset + cycles;
      vif.rst_n <= 1'b0;
      shared.force_ready_low = 0;
      if (cycles >= 2) shared.stray_ack_cycles.push_back(run_at - 1);
      shared.stray_ack_cycles.push_back(run_at);
      shared.stray_ack_cycles.push_back(run_at + 1);
      #1;
      check_outputs_in_reset(what);

      // Rest of the reset
      while (now() < run_at) begin
        if (now() == first_reset + 1 && cycles >= 5) read_ticket = post_apb(1'b0, REG_ID, 32'd0);
        if (now() == run_at - 2 && cycles >= 3) void'(post_apb(1'b1, REG_SLOT_LEN, 32'd40));
        next_cycle();
        if (read_ticket >= 0 && shared.apb_completed == read_ticket) begin
          if (shared.apb_rdata !== 32'd0)
            $fatal(1, "%s: prdata_o 0x%08h in reset", what, shared.apb_rdata);
          read_ticket = -1;
        end
        if (now() < run_at) check_outputs_in_reset(what);
      end

      // Run
      vif.rst_n <= 1'b1;
      shared.clear_expected_counters();
      shared.clear_expected_status('1);
      irq_enable = '0;
      if (write_after) begin
        after_ticket = post_apb(1'b1, REG_THRESHOLD, 32'h0000_002A);
        expected.threshold = 16'h002A;
      end else begin
        after_ticket = post_apb(1'b0, REG_ID, 32'd0);
      end
      next_cycle();
      refused = '0;
      for (int i = 0; i < n_ports; i++)
        refused[i] = vif.tvalid[i] === 1'b1 && vif.tready[i] !== 1'b1;
      if ((vif.tvalid & ((MAX_PORTS'(1) << n_ports) - 1)) == '0)
        $fatal(1, "%s: no report presented in the first cycle after reset", what);

      // Cycles until every refused input is ready, for the failure report
      if (refused != '0) begin
        late = 0;
        while ((refused & ~vif.tready) != '0 && late < 64) begin
          next_cycle();
          late++;
        end
        $fatal(1, "%s: inputs 0x%0h refused reports after a %0d-cycle reset, ready %0d cycles late",
               what, refused, cycles, late);
      end
      while (shared.apb_completed < after_ticket) next_cycle();
      if (shared.apb_complete_cycle != run_at + 1)
        $fatal(
            1,
            "%s: APB access completed in cycle %0d, first cycle after reset is %0d",
            what,
            shared.apb_complete_cycle,
            run_at + 1
        );
      if (!write_after && shared.apb_rdata !== ID_VALUE)
        $fatal(1, "%s: ID read 0x%08h in the first cycle after reset", what, shared.apb_rdata);
      result({what, "_run_cycle"}, $sformatf("%0d", run_at));
    endtask

    // Each reset alone, in mid-traffic: one while a fabric command waits for
    // ready, one in mid-slot and one cycle long in the grant cycle of a frame
    // boundary slot
    task test_reset_first_access();
      cfg_t   cfg;
      cfg_t   expected;
      longint limit;
      int     lengths  [3] = '{6, 3, 1};
      for (int k = 0; k < 3; k++) begin
        if (k == 0) bring_up();
        cfg = small_config(MODE_GREEDY, WEIGHT_LENGTH);
        program_config(cfg);
        fabric_in_time(2);
        set_traffic(0.6, PATTERN_UNIFORM, 10);
        enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
        wait_frames(2);
        case (k)
          0: begin
            wait_frame();
            shared.force_ready_low = 1;
            limit = now() + 2 * frame_cycles();
            while (vif.cmd_valid !== 1'b1) begin
              next_cycle();
              if (now() > limit) $fatal(1, "no fabric command to hold across the reset");
            end
            wait_cycles(3);
          end
          1: begin
            wait_slots(rng.range(3, 20));
            wait_cycles(rng.range(2, 12));
          end
          default: wait_frame();
        endcase
        reset_probe(lengths[k], k != 1, $sformatf("reset_%0d", k), expected);
        check_values_after_reset(expected);
        wait_start_up();
        reg_write(REG_ERR_IRQ_EN, 32'h3FF);
        audit_counters($sformatf("after reset %0d", k));
      end
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Frame-mode wait bound
    // -------------------------------------------------------------------------
    // VOQs (1,0) and (2,0) hold backlogs whose cells are older than the one
    // cell of (0,0), and all three are urgent when the scheduler starts. Urgent
    // keys compare service stamps, and a served rival takes a new one, so each
    // rival can win output 0 once before (0,0) is matched. Ordering urgent VOQs
    // by head stamp would let the rivals win until both backlogs drain. Together
    // they hold three times the bound in cells, and output 0 takes at most one
    // cell per slot, so that ordering would break the bound threefold. The
    // cells arrive while the scheduler is disabled, so the measured wait also
    // counts the slots before it starts.
    task test_urgent_rivals(int mode);
      cfg_t         cfg;
      cell_record_t record;
      longint       bound;
      longint       arrival_latest;
      longint       waited;
      int           backlog;
      int           flag_slots;
      bring_up();
      cfg = small_config(mode, WEIGHT_AGE);
      program_config(cfg);
      fabric_in_time(0);
      bound   = wait_bound(cfg, n_ports, 0);
      backlog = ceil_div(3 * bound, 2);
      if (backlog > OCC_MAX) $fatal(1, "backlog of %0d cells exceeds the occupancy range", backlog);

      // Stamps from oldest: (2,0), (1,0), (0,0)
      preload(2, 0, backlog);
      wait_reports_sent();
      wait_slots(2);
      preload(1, 0, backlog);
      wait_reports_sent();
      wait_slots(2);
      shared.watch_input = 0;
      shared.watch_output = 0;
      shared.bound_from_abs = shared.abs_slot;
      shared.bound_on = 1;
      preload(0, 0, 1);
      wait_reports_sent();
      arrival_latest = shared.abs_slot;

      // Every URGENT flag is set before the first snapshot
      flag_slots = int'(cfg.age_limit) + ceil_div(d_flag(n_ports), int'(cfg.slot_len)) + 1;
      wait_slots(flag_slots);
      enable_scheduler(mode, WEIGHT_AGE);

      while (shared.watched_cells.size() == 0) begin
        wait_slots(1);
        if (shared.abs_slot > arrival_latest + bound + 1)
          $fatal(1, "VOQ (0,0) not granted within the bound of %0d slots", bound);
      end
      record = shared.watched_cells[0];
      waited = record.grant_abs - record.arrival_abs;
      result("rival_backlog_cells", $sformatf("%0d", backlog));
      result("wait_bound_slots", $sformatf("%0d", bound));
      result("voq_0_0_wait_slots", $sformatf("%0d", waited));
      if (waited > bound) $fatal(1, "VOQ (0,0) waited %0d slots, bound %0d", waited, bound);
      if (shared.held_per_output[1][0] == 0 || shared.held_per_output[2][0] == 0)
        $fatal(1, "a rival backlog drained before VOQ (0,0) was granted");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Targets at N = 64
    // -------------------------------------------------------------------------
    task saturate(int cells_min, int cells_max);
      for (int i = 0; i < n_ports; i++) begin
        for (int j = 0; j < n_ports; j++) preload(i, j, rng.range(cells_min, cells_max));
      end
      wait_reports_sent(1000000);
    endtask

    task latency_run(int mode, int slot_len, int lookahead, int frame_len, int guard_len,
                     int frames, string key);
      cfg_t        cfg;
      logic [31:0] late;
      logic [31:0] frames_counted;
      logic [31:0] matchings;
      cfg = make_config(mode, WEIGHT_LENGTH, slot_len, frame_len, guard_len, lookahead);
      if (lookahead * slot_len != ((mode == MODE_GREEDY) ? g_bound(n_ports) : i_bound(n_ports)) + 2)
        $fatal(1, "%s: m x SLOT_LEN is not the smallest legal value", key);
      program_config(cfg);
      reg_write(REG_COMMAND, COMMAND_CLEAR_COUNTERS);
      enable_scheduler(mode, WEIGHT_LENGTH);
      wait_frames(frames);

      // Read right after a frame boundary, while enabled, so that no boundary
      // falls between the three reads
      wait_cycles(2);
      reg_read(counter_addr(CNT_LATE_MATCHINGS), late);
      reg_read(counter_addr(CNT_FRAMES), frames_counted);
      reg_read(counter_addr(CNT_MATCHINGS), matchings);
      figure({key, "_slot_len"}, $sformatf("%0d", slot_len));
      figure({key, "_lookahead"}, $sformatf("%0d", lookahead));
      figure({key, "_frames"}, $sformatf("%0d", frames_counted));
      figure({key, "_matchings"}, $sformatf("%0d", matchings));
      figure({key, "_late_matchings"}, $sformatf("%0d", late));
      if (late != 0) $fatal(1, "%s: %0d late matchings", key, late);
      if (matchings + 1 != frames_counted)
        $fatal(1, "%s: %0d matchings applied over %0d frames", key, matchings, frames_counted);
      disable_scheduler();
      check_status(key);
    endtask

    task test_target_latency(int mode);
      string key;
      bring_up();
      fabric_in_time(0);
      saturate(1, 120);
      set_traffic(1.0, PATTERN_UNIFORM);
      key = (mode == MODE_GREEDY) ? "greedy_latency" : "iter_latency";
      if (mode == MODE_GREEDY) begin
        latency_run(mode, 129, 2, 4, 1, 48, {key, "_a"});
        latency_run(mode, 43, 6, 8, 2, 48, {key, "_b"});
      end else begin
        latency_run(mode, 25, 2, 4, 1, 64, {key, "_a"});
        latency_run(mode, 50, 1, 3, 1, 64, {key, "_b"});
      end
      finish_run();
    endtask

    task test_target_throughput(int mode);
      cfg_t cfg;
      bring_up();
      cfg = make_config(mode, WEIGHT_LENGTH, 16, 200, 10, 17);
      program_config(cfg);
      fabric_in_time(8);
      saturate(200, 200);
      set_traffic(1.0, PATTERN_UNIFORM);
      enable_scheduler(mode, WEIGHT_LENGTH);
      measure_throughput((mode == MODE_GREEDY) ? "greedy" : "iter", 10, 1);
      finish_run();
    endtask

    task test_target_async_rematch();
      cfg_t   cfg;
      longint first;
      bring_up();
      cfg = make_config(MODE_ASYNC, WEIGHT_LENGTH, 16, 200, 10, 17);
      program_config(cfg);
      fabric_in_time(8);
      saturate(8, 24);
      set_traffic(0.95, PATTERN_UNIFORM);
      enable_scheduler(MODE_ASYNC, WEIGHT_LENGTH);
      wait_slots(200);
      first = shared.rematch_samples.size();
      wait_slots(2000);
      report_rematch("async_rematch", first);
      if (shared.rematch_samples.size() == first) $fatal(1, "no release-to-lock sample");
      report_decision("async_rematch");
      finish_run();
    endtask

    // -------------------------------------------------------------------------
    // Test selection
    // -------------------------------------------------------------------------
    task run();
      result("test", test_name);
      result("seed", seed_name);
      result("n_ports", $sformatf("%0d", n_ports));
      run_test();
    endtask

    virtual task run_test();
      case (test_name)
        "greedy_basic":             test_frame_basic(MODE_GREEDY, WEIGHT_LENGTH);
        "greedy_age":               test_frame_basic(MODE_GREEDY, WEIGHT_AGE);
        "greedy_equal_weights":     test_equal_weights(MODE_GREEDY);
        "voq_empty_at_boundary":    test_voq_empty_at_boundary();
        "report_busy_port":         test_report_busy_port();
        "ack_late":                 test_ack_late();
        "ack_lost_resend":          test_ack_lost_resend();
        "ack_wrong_tag":            test_ack_wrong_tag();
        "fabric_not_ready":         test_fabric_not_ready();
        "reset_mid_traffic":        test_reset_mid_traffic();
        "kl_rewrite":               test_kl_rewrite();
        "illegal_cfg":              test_illegal_cfg();
        "mode_switch":              test_mode_switch();
        "iter_basic":               test_frame_basic(MODE_ITERATIVE, WEIGHT_LENGTH);
        "iter_equal_weights":       test_equal_weights(MODE_ITERATIVE);
        "async_heavy":              test_async(0.95, 4, 16, 1);
        "async_mean_delay":         test_async_mean_delay();
        "async_relock":             test_async_relock();
        "err_reports":              test_err_reports();
        "err_stale_grant":          test_err_stale_grant();
        "target_greedy_latency":    test_target_latency(MODE_GREEDY);
        "target_iter_latency":      test_target_latency(MODE_ITERATIVE);
        "target_greedy_throughput": test_target_throughput(MODE_GREEDY);
        "target_iter_throughput":   test_target_throughput(MODE_ITERATIVE);
        "target_async_rematch":     test_target_async_rematch();
        "urgent_rivals":            test_urgent_rivals(MODE_GREEDY);
        "urgent_rivals_iter":       test_urgent_rivals(MODE_ITERATIVE);
        "reset_first_access":       test_reset_first_access();
        default:                    $fatal(1, "unknown test %s", test_name);
      endcase
    endtask

  endclass

endpackage
