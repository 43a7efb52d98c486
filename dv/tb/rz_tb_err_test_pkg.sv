// =============================================================================
// rz_tb_err_test_pkg.sv : Error latency test seen from the ports
// =============================================================================

package rz_tb_err_test_pkg;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_seq_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Delays d of the Interface Specification, section 11.4
  // ---------------------------------------------------------------------------
  localparam int REPORT_ERROR_DELAY = 3;
  localparam int ACK_ERROR_DELAY = 3;
  localparam int ACK_TIMEOUT_DELAY = 3;
  localparam int CFG_BOUNDARY_DELAY = 2;
  localparam int CFG_WRITE_DELAY = 3;
  localparam int UNDERFLOW_CAPTURE_DELAY = 2;

  // irq_o follows the bit one cycle later
  localparam int IRQ_LAG = 1;

  localparam int REPETITIONS = 4;
  localparam int CAPTURE_REPETITIONS = 2;
  localparam logic [31:0] STATUS_BITS = 32'h3FF;

  // Frame set, with m x SLOT_LEN = 128 legal for the greedy bound at N = 16
  localparam int TEST_FRAME_LEN = 10;
  localparam int TEST_GUARD_LEN = 4;
  localparam int TEST_LOOKAHEAD = 8;
  localparam int TEST_SLOT_LEN = 16;

  typedef enum int {
    SOURCE_UNDERFLOW,
    SOURCE_OVERFLOW,
    SOURCE_BAD_REPORT,
    SOURCE_CFG_WRITE,
    SOURCE_BAD_ACK,
    SOURCE_LATE_ACK,
    SOURCE_ACK_TIMEOUT,
    SOURCE_CFG_BOUNDARY,
    SOURCE_SKIPPED_ACK
  } source_e;

  typedef enum int {
    PROBE_STATUS,
    PROBE_COUNTER,
    PROBE_CAPTURE
  } probe_e;

  // One APB read, placed relative to cycle C + d
  typedef struct {
    probe_e probe;
    int     offset;
  } probe_t;

  class rz_tb_err_test extends rz_tb_seq_test;

    logic          irq_level[longint];
    int            mismatches;
    logic   [31:0] capture_now;

    // Cause of the repetition in progress
    longint        cause_cycle;
    int            capture_input;
    int            capture_output;
    logic   [31:0] extra_bits;

    function new(virtual rz_tb_if vif, int n_ports, string test_name, string seed_name,
                 string result_path);
      super.new(vif, n_ports, test_name, seed_name, result_path);
      mismatches  = 0;
      capture_now = 32'd0;
    endfunction

    virtual task run_test();
      case (test_name)
        "error_latency": test_error_latency();
        default:         super.run_test();
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Source table
    // -------------------------------------------------------------------------
    function int source_bit(source_e source);
      case (source)
        SOURCE_UNDERFLOW:   return ERR_UNDERFLOW;
        SOURCE_OVERFLOW:    return ERR_OVERFLOW;
        SOURCE_BAD_REPORT:  return ERR_BAD_REPORT;
        SOURCE_BAD_ACK:     return ERR_BAD_ACK;
        SOURCE_LATE_ACK:    return ERR_LATE_ACK;
        SOURCE_ACK_TIMEOUT: return ERR_ACK_TIMEOUT;
        SOURCE_SKIPPED_ACK: return ERR_SKIPPED_ACK;
        default:            return ERR_CFG;
      endcase
    endfunction

    function int source_delay(source_e source);
      case (source)
        SOURCE_UNDERFLOW, SOURCE_OVERFLOW, SOURCE_BAD_REPORT: return REPORT_ERROR_DELAY;
        SOURCE_BAD_ACK, SOURCE_LATE_ACK, SOURCE_SKIPPED_ACK:  return ACK_ERROR_DELAY;
        SOURCE_ACK_TIMEOUT:                                   return ACK_TIMEOUT_DELAY;
        SOURCE_CFG_BOUNDARY:                                  return CFG_BOUNDARY_DELAY;
        default:                                              return CFG_WRITE_DELAY;
      endcase
    endfunction

    function string source_name(source_e source);
      case (source)
        SOURCE_UNDERFLOW:    return "underflow";
        SOURCE_OVERFLOW:     return "overflow";
        SOURCE_BAD_REPORT:   return "bad_report";
        SOURCE_CFG_WRITE:    return "cfg_write";
        SOURCE_BAD_ACK:      return "bad_ack";
        SOURCE_LATE_ACK:     return "late_ack";
        SOURCE_ACK_TIMEOUT:  return "ack_timeout";
        SOURCE_CFG_BOUNDARY: return "cfg_boundary";
        default:             return "skipped_ack";
      endcase
    endfunction

    // Two reads per repetition, two cycles apart as the requester allows. The
    // first four repetitions place the last clear read and the first set read
    // of the bit and of the counter. The next two read UNDERFLOW_CAPTURE at
    // C + 1 and C + 2.
    function void plan_probes(int rep, output probe_t probes[2]);
      case (rep)
        0: probes = '{'{PROBE_STATUS, -1}, '{PROBE_COUNTER, 1}};
        1: probes = '{'{PROBE_COUNTER, -1}, '{PROBE_STATUS, 1}};
        2: probes = '{'{PROBE_STATUS, 0}, '{PROBE_COUNTER, 2}};
        3: probes = '{'{PROBE_COUNTER, 0}, '{PROBE_STATUS, 2}};
        4: probes = '{'{PROBE_CAPTURE, -2}, '{PROBE_STATUS, 0}};
        default: probes = '{'{PROBE_CAPTURE, -1}, '{PROBE_COUNTER, 1}};
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Port views
    // -------------------------------------------------------------------------
    // irq_o of every cycle, sampled as the test sees the ports
    task start_irq_sampler();
      fork
        forever begin
          irq_level[now()] = vif.irq;
          next_cycle();
        end
      join_none
    endtask

    task wait_transfer(int input_port, string what, output longint cycle);
      longint limit;
      limit = now() + 100;
      do begin
        next_cycle();
        if (now() > limit) $fatal(1, "%s: report of input %0d not transferred", what, input_port);
      end while (!(vif.tvalid[input_port] === 1'b1 && vif.tready[input_port] === 1'b1));
      cycle = now();
    endtask

    task wait_ack(int slots, string what, output longint cycle);
      longint limit;
      limit = now() + longint'(slots) * longint'(shared.active_cfg.slot_len);
      do begin
        next_cycle();
        if (now() > limit) $fatal(1, "%s: no acknowledgment within %0d slots", what, slots);
      end while (vif.ack_valid !== 1'b1);
      cycle = now();
    endtask

    // -------------------------------------------------------------------------
    // Timed reads
    // -------------------------------------------------------------------------
    // Posted in the cycle before, so that its access phase falls in the given cycle
    task read_at(logic [11:0] addr, longint cycle, string what, output logic [31:0] data);
      longint ticket;
      if (now() > cycle - 1) $fatal(1, "%s: read for cycle %0d planned too late", what, cycle);
      wait_until_cycle(cycle - 1);
      if (shared.apb_queue.size() != 0 || shared.apb_completed != shared.apb_issued)
        $fatal(1, "%s: APB requester busy before the read of cycle %0d", what, cycle);
      ticket = post_apb(1'b0, addr, 32'd0);
      while (shared.apb_completed < ticket) next_cycle();
      data = shared.apb_rdata;
      if (shared.apb_complete_cycle != cycle)
        $fatal(
            1,
            "%s: read 0x%03h landed in cycle %0d, planned %0d",
            what,
            addr,
            shared.apb_complete_cycle,
            cycle
        );
    endtask

    function void mismatch(string text);
      mismatches++;
      $display("MISMATCH %s", text);
    endfunction

    // -------------------------------------------------------------------------
    // Causes
    // -------------------------------------------------------------------------
    // Every cause returns in cycle C, or for a write in cycle C + 1, with C in
    // cause_cycle. Reports go out while the scheduler is disabled, so no grant
    // widens a stale-grant margin and no hold stops them.
    task cause_report(int input_port, logic [31:0] word, string what);
      raw_report(input_port, word);
      wait_transfer(input_port, what, cause_cycle);
    endtask

    task cause_underflow(int rep, string what);
      int input_port;
      int port;
      input_port = rep + 1;
      port = (3 * rep + 2) % n_ports;

      // A discard one cell beyond the cells present, with no grant to excuse it
      if (rep > 0) begin
        raw_report(input_port, report_word(KIND_ARRIVAL, port, rep));
        wait_reports_sent();
        wait_cycles(4);
      end
      capture_input  = input_port;
      capture_output = port;
      cause_report(input_port, report_word(KIND_DISCARD, port, rep + 1), what);
    endtask

    // An arrival one cell beyond OCC_MAX
    task cause_overflow(int rep, string what);
      int input_port;
      int port;
      input_port = rep + 6;
      port = (5 * rep + 1) % n_ports;
      raw_report(input_port, report_word(KIND_ARRIVAL, port, OCC_MAX - rep));
      wait_reports_sent();
      wait_cycles(4);
      cause_report(input_port, report_word(KIND_ARRIVAL, port, rep + 1), what);
    endtask

    task clear_overflow(int rep);
      raw_report(rep + 6, report_word(KIND_DISCARD, (5 * rep + 1) % n_ports, OCC_MAX));
      wait_reports_sent();
    endtask

    // Reserved kind, the first port out of range, an unexpected resync, and
    // the last reserved kind
    task cause_bad_report(int rep, string what);
      logic [31:0] word;
      case (rep % 4)
        0:       word = {3'd4, 4'd0, 8'd2, 17'd1};
        1:       word = report_word(KIND_ARRIVAL, n_ports, 1);
        2:       word = report_word(KIND_RESYNC, 0, 0);
        default: word = {3'd7, 4'd0, 8'd0, 17'd3};
      endcase
      cause_report(rep + 10, word, what);
    endtask

    // The access phase of the write is cycle C
    task cause_cfg_write(int rep);
      case (rep % 4)
        0:       reg_write(REG_SLOT_LEN, 32'(MIN_SLOT_LEN - 1));
        1:       reg_write(REG_SERVICE_CAP, 32'd0);
        2:       reg_write(REG_ACK_TIMEOUT, 32'd0);
        default: reg_write(REG_LFSR_SEED, 32'd0);
      endcase
      cause_cycle = shared.apb_complete_cycle;
    endtask

    task restore_cfg(cfg_t cfg);
      write_shadows(cfg);
      wait_cycles(4);
    endtask

    // Tag not outstanding, with nothing outstanding
    task cause_bad_ack(string what);
      wait_fabric_quiet();
      shared.bogus_count = 1;
      wait_ack(2, what, cause_cycle);
    endtask

    // A resend acknowledged in the cycle of its guard boundary, the boundary of
    // slot a + max(1, L - 1), then one cycle, five cycles and a slot after it
    task cause_late_ack(int rep, string what);
      longint accepted_before;
      longint accepted;
      longint guard_cycle;
      longint late_by;
      int     boundaries;
      int     guard;
      int     slot_len;
      wait_fabric_quiet();
      guard = guard_boundaries(int'(shared.active_cfg.guard_len));
      slot_len = int'(shared.active_cfg.slot_len);
      case (rep % 4)
        0:       set_ack_plan(guard - 1, slot_len);
        1:       set_ack_plan(guard, 1);
        2:       set_ack_plan(guard, 5);
        default: set_ack_plan(guard + 1, 2);
      endcase
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 4, what);
      accepted = shared.last_accept_cycle;

      // Boundaries after the acceptance, up to and including the cycle of the acknowledgment
      boundaries = 0;
      guard_cycle = -1;
      do begin
        next_cycle();
        if (vif.slot_start === 1'b1) begin
          boundaries++;
          if (boundaries == guard) guard_cycle = now();
        end
        if (now() > accepted + longint'(guard + 3) * longint'(slot_len))
          $fatal(1, "%s: no acknowledgment", what);
      end while (vif.ack_valid !== 1'b1);
      cause_cycle = now();
      set_ack_plan(0, 2);
      if (guard_cycle < 0)
        $fatal(
            1,
            "%s: acknowledgment in cycle %0d is in time, the stimulus is wrong",
            what,
            cause_cycle
        );
      late_by = cause_cycle - guard_cycle;
      result({what, "_cycles_after_guard"}, $sformatf("%0d", late_by));
    endtask

    // A resend whose acknowledgment comes two slots after the timeout
    task cause_ack_timeout(int timeout, string what);
      longint accepted_before;
      longint accepted;
      int     boundaries;
      wait_fabric_quiet();
      set_ack_plan(timeout + 2, 2);
      accepted_before = shared.commands_since_reset;
      reg_write(REG_COMMAND, COMMAND_RESEND);
      wait_command(accepted_before, 4, what);
      accepted   = shared.last_accept_cycle;
      boundaries = 0;
      while (boundaries < timeout) begin
        next_cycle();
        if (vif.ack_valid === 1'b1) $fatal(1, "%s: acknowledgment before the timeout", what);
        if (vif.slot_start === 1'b1) boundaries++;
      end
      cause_cycle = now();
      set_ack_plan(0, 2);
    endtask

    // The late acknowledgment of the timed-out command raises LATE_ACK
    task finish_ack_timeout(string what);
      longint ack_cycle;
      wait_ack(4, what, ack_cycle);
      wait_cycles(ACK_ERROR_DELAY + 1);
      extra_bits = 32'(1) << ERR_LATE_ACK;
    endtask

    // An illegal set written in mid-frame is checked at the next boundary
    task prepare_cfg_boundary(int rep, cfg_t cfg);
      wait_frame();
      wait_slots(2);
      case (rep % 4)
        0:       reg_write(REG_LOOKAHEAD, 32'(TEST_LOOKAHEAD - 1));
        1:       reg_write(REG_GUARD_LEN, 32'(TEST_FRAME_LEN));
        2:       reg_write(REG_SERVICE_CAP, 32'd0);
        default: reg_write(REG_CTRL, cfg_read(cfg, REG_CTRL) | 32'h6);
      endcase
    endtask

    task cause_cfg_boundary(string what);
      longint limit;
      limit = now() + frame_cycles() + 4;
      do begin
        next_cycle();
        if (now() > limit) $fatal(1, "%s: no frame boundary", what);
      end while (!(vif.frame_start === 1'b1 && vif.slot_start === 1'b1));
      cause_cycle = now();
    endtask

    // Ports first and second are free and empty. A matching connects first,
    // and the command of that change is lost. The next frame's matching
    // connects second, and the acknowledgment of its command skips the lost
    // one. Busy ports take no part in a matching, so first is left out.
    task cause_skipped_ack(int first, int second, string what);
      longint accepted_before;
      longint accepted;
      longint frame_at;
      wait_fabric_quiet();
      set_ack_plan(0, 2);
      wait_frame();
      preload(first, first, 4 * TEST_FRAME_LEN);
      wait_reports_sent();
      shared.lose_count = 1;

      frame_at = next_frame_cycle();
      wait_frame();
      if (shared.last_frame_cycle != frame_at) $fatal(1, "%s: frame boundary moved", what);
      preload(second, second, 4 * TEST_FRAME_LEN);
      wait_reports_sent();
      accepted_before = shared.commands_since_reset;
      wait_command(accepted_before, 2, {what, " lost command"});
      accepted = shared.last_accept_cycle;
      if (accepted != frame_at + longint'(shared.active_cfg.slot_len))
        $fatal(
            1,
            "%s: lost command accepted in cycle %0d, matching applied in cycle %0d",
            what,
            accepted,
            frame_at
        );
      for (int i = 0; i < n_ports; i++) begin
        if (shared.last_in_mask[i] != (i == first) || shared.last_out_mask[i] != (i == first))
          $fatal(1, "%s: lost command masks differ from the change of port %0d", what, first);
      end
      if (shared.lose_count != 0) $fatal(1, "%s: the lost command was not the first", what);

      accepted_before = shared.commands_since_reset;
      wait_command(accepted_before, TEST_FRAME_LEN + 2, {what, " second command"});
      accepted = shared.last_accept_cycle;
      if (accepted != frame_at + frame_cycles() + longint'(shared.active_cfg.slot_len))
        $fatal(1, "%s: second command accepted in cycle %0d", what, accepted);
      for (int i = 0; i < n_ports; i++) begin
        if (shared.last_in_mask[i] != (i == second) || shared.last_out_mask[i] != (i == second))
          $fatal(1, "%s: second command masks differ from the change of port %0d", what, second);
      end
      wait_ack(4, what, cause_cycle);
    endtask

    // -------------------------------------------------------------------------
    // One repetition
    // -------------------------------------------------------------------------
    task measure(source_e source, int rep, cfg_t cfg);
      probe_t        probes          [2];
      logic   [31:0] data;
      logic   [31:0] expected;
      logic   [31:0] capture_before;
      logic   [31:0] counter_before;
      logic   [31:0] bit_mask;
      longint        set_cycle;
      longint        read_cycle;
      logic   [11:0] counter_address;
      int            delay;
      string         what;
      string         probe_name;

      what = $sformatf("%s_%0d", source_name(source), rep);
      delay = source_delay(source);
      bit_mask = 32'(1) << source_bit(source);
      counter_address = counter_addr(ERROR_COUNTER[source_bit(source)]);
      extra_bits = 32'd0;
      plan_probes(rep, probes);

      // Quiet start
      reg_read(REG_ERR_STATUS, data);
      if ((data & STATUS_BITS) != 0)
        $fatal(1, "%s: ERR_STATUS 0x%03h before the cause", what, data);
      if (vif.irq !== 1'b0) $fatal(1, "%s: irq_o high before the cause", what);
      reg_read(counter_address, counter_before);
      capture_before = capture_now;

      case (source)
        SOURCE_UNDERFLOW:    cause_underflow(rep, what);
        SOURCE_OVERFLOW:     cause_overflow(rep, what);
        SOURCE_BAD_REPORT:   cause_bad_report(rep, what);
        SOURCE_CFG_WRITE:    cause_cfg_write(rep);
        SOURCE_BAD_ACK:      cause_bad_ack(what);
        SOURCE_LATE_ACK:     cause_late_ack(rep, what);
        SOURCE_ACK_TIMEOUT:  cause_ack_timeout(rep + 1, what);
        SOURCE_CFG_BOUNDARY: cause_cfg_boundary(what);
        default:             cause_skipped_ack(2 * rep, 2 * rep + 1, what);
      endcase
      if (source == SOURCE_UNDERFLOW)
        capture_now = 32'h8000_0000 | (32'(capture_output) << 8) | 32'(capture_input);
      set_cycle = cause_cycle + longint'(delay);

      // Timed reads
      foreach (probes[k]) begin
        read_cycle = set_cycle + longint'(probes[k].offset);
        case (probes[k].probe)
          PROBE_STATUS: begin
            read_at(REG_ERR_STATUS, read_cycle, what, data);
            data = data & STATUS_BITS;
            expected = (read_cycle >= set_cycle) ? bit_mask : 32'd0;
            probe_name = "ERR_STATUS";
          end
          PROBE_COUNTER: begin
            read_at(counter_address, read_cycle, what, data);
            expected   = (read_cycle >= set_cycle) ? counter_before + 32'd1 : counter_before;
            probe_name = counter_name(ERROR_COUNTER[source_bit(source)]);
          end
          default: begin
            read_at(REG_UNDERFLOW_CAPTURE, read_cycle, what, data);
            expected = (read_cycle >= cause_cycle + UNDERFLOW_CAPTURE_DELAY) ?
                capture_now : capture_before;
            probe_name = "UNDERFLOW_CAPTURE";
          end
        endcase
        if (data !== expected)
          mismatch($sformatf(
                   "%s: cause in cycle C = %0d, %s read in cycle C + %0d = 0x%08h, expected 0x%08h (d = %0d)",
                   what,
                   cause_cycle,
                   probe_name,
                   read_cycle - cause_cycle,
                   data,
                   expected,
                   delay
                   ));
      end

      // irq_o low through C + d and high from C + d + 1
      wait_until_cycle(set_cycle + IRQ_LAG + 2);
      for (longint x = cause_cycle - 1; x <= set_cycle + IRQ_LAG + 1; x++) begin
        logic wanted;
        wanted = x >= set_cycle + IRQ_LAG;
        if (!irq_level.exists(x)) $fatal(1, "%s: irq_o not sampled in cycle %0d", what, x);
        if (irq_level[x] !== wanted) begin
          mismatch($sformatf(
                   "%s: cause in cycle C = %0d, irq_o %0b in cycle C + %0d, expected %0b (d = %0d)",
                   what,
                   cause_cycle,
                   irq_level[x],
                   x - cause_cycle,
                   wanted,
                   delay
                   ));
          break;
        end
      end

      // Follow-up of the cause, then the bits are cleared
      case (source)
        SOURCE_OVERFLOW:     clear_overflow(rep);
        SOURCE_CFG_WRITE:    restore_cfg(cfg);
        SOURCE_ACK_TIMEOUT:  finish_ack_timeout(what);
        SOURCE_CFG_BOUNDARY: restore_cfg(cfg);
        default:             ;
      endcase
      reg_read(REG_ERR_STATUS, data);
      if ((data & STATUS_BITS) != (bit_mask | extra_bits))
        mismatch($sformatf(
                 "%s: ERR_STATUS 0x%03h after the cause, expected 0x%03h",
                 what,
                 data,
                 bit_mask | extra_bits
                 ));
      reg_write(REG_ERR_STATUS, bit_mask | extra_bits);
      wait_cycles(3);
      reg_read(REG_ERR_STATUS, data);
      if ((data & STATUS_BITS) != 0)
        mismatch($sformatf("%s: ERR_STATUS 0x%03h after the clearing write", what, data));
      if (vif.irq !== 1'b0) mismatch($sformatf("%s: irq_o high after the clearing write", what));
      result($sformatf("%s_cause_cycle", what), $sformatf("%0d", cause_cycle));
    endtask

    task measure_source(source_e source, int repetitions, cfg_t cfg);
      for (int rep = 0; rep < repetitions; rep++) begin
        if (source == SOURCE_CFG_BOUNDARY) prepare_cfg_boundary(rep, cfg);
        measure(source, rep, cfg);
      end
    endtask

    // -------------------------------------------------------------------------
    // Test
    // -------------------------------------------------------------------------
    // A legal configuration always delivers its matching in time, and at
    // N = 16 no report is certain to wait through a serve cycle, so neither
    // LATE_MATCHING nor STALE_GRANT is caused here.
    task test_error_latency();
      cfg_t cfg;
      cfg_t timeout_cfg;
      bring_up();
      cfg = make_config(MODE_GREEDY, WEIGHT_LENGTH, TEST_SLOT_LEN, TEST_FRAME_LEN, TEST_GUARD_LEN,
                        TEST_LOOKAHEAD);
      program_config(cfg);
      fabric_in_time(0);
      next_cycle();
      start_irq_sampler();

      // Scheduler disabled
      measure_source(SOURCE_UNDERFLOW, REPETITIONS + CAPTURE_REPETITIONS, cfg);
      measure_source(SOURCE_OVERFLOW, REPETITIONS, cfg);
      measure_source(SOURCE_BAD_REPORT, REPETITIONS, cfg);
      measure_source(SOURCE_CFG_WRITE, REPETITIONS, cfg);
      measure_source(SOURCE_BAD_ACK, REPETITIONS, cfg);
      measure_source(SOURCE_LATE_ACK, REPETITIONS, cfg);

      // Timeouts of 1 to 4 slots
      for (int rep = 0; rep < REPETITIONS; rep++) begin
        timeout_cfg = cfg;
        timeout_cfg.ack_timeout = 16'(rep + 1);
        write_shadows(timeout_cfg);
        wait_cycles(4);
        measure(SOURCE_ACK_TIMEOUT, rep, timeout_cfg);
      end
      write_shadows(cfg);
      wait_cycles(4);
      resend();

      // Scheduler enabled in greedy mode
      enable_scheduler(MODE_GREEDY, WEIGHT_LENGTH);
      cfg.enable = 1'b1;
      measure_source(SOURCE_CFG_BOUNDARY, REPETITIONS, cfg);
      measure_source(SOURCE_SKIPPED_ACK, REPETITIONS, cfg);
      resend();

      result("error_latency_mismatches", $sformatf("%0d", mismatches));
      if (mismatches != 0) $fatal(1, "error_latency: %0d timing mismatches", mismatches);
      finish_run();
    endtask

  endclass

endpackage
