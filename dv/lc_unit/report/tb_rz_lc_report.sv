// =============================================================================
// tb_rz_lc_report.sv : unit testbench of the report unit
// =============================================================================

module tb_rz_lc_report
  import rz_lc_pkg::*;
#(
    parameter int N_OUTPUTS = 16,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 4,
    parameter int CELLS     = 1024
);

  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CNT_W = $clog2(CELLS) + 1;
  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int STAMP_MASK = (1 << STAMP_W) - 1;
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 8 * N_OUTPUTS + 200;
  localparam int WATCHDOG = 60000;
  localparam int HEAD_WINDOW = 5;

  // ---------------------------------------------------------------------------
  // Clock, buses and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                rst_n = 1'b0;
  logic                grant_valid = 1'b0;
  logic [OUTPUT_W-1:0] grant_port = '0;
  logic                slot_start = 1'b0;
  logic                rep_tvalid;
  logic                rep_tready = 1'b0;
  logic [ TDATA_W-1:0] rep_tdata;
  logic                rep_resync = 1'b1;

  rz_lc_cfg_if #(
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) cfg_bus ();
  rz_lc_grant_if #(.N_OUTPUTS(N_OUTPUTS)) grant_bus ();
  rz_lc_depart_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) depart_bus ();
  rz_lc_qstat_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) qstat_bus ();
  rz_lc_event_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES)
  ) event_bus ();

  rz_lc_report #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .grant_valid_i (grant_valid),
      .grant_port_i  (grant_port),
      .slot_start_i  (slot_start),
      .m_rep_tvalid_o(rep_tvalid),
      .m_rep_tready_i(rep_tready),
      .m_rep_tdata_o (rep_tdata),
      .rep_resync_i  (rep_resync),
      .cfg           (cfg_bus.unit),
      .grant         (grant_bus.report),
      .depart        (depart_bus.unit),
      .qstat         (qstat_bus.report),
      .events        (event_bus.report)
  );

  // Configuration is not read by the unit; the phase bit is still driven
  logic enq_phase = 1'b1;
  assign cfg_bus.enq_phase   = enq_phase;
  assign cfg_bus.enable      = 1'b1;
  assign cfg_bus.settle      = 1'b0;
  assign cfg_bus.class_ctrl  = '0;
  assign cfg_bus.min_cells   = '0;
  assign cfg_bus.headroom    = '0;
  assign cfg_bus.xon_delta   = '0;
  assign cfg_bus.shared_size = '0;

  // ---------------------------------------------------------------------------
  // Queue-side model
  // ---------------------------------------------------------------------------
  int unsigned               cells             [N_OUTPUTS] [N_CLASSES] [$];
  int                        queued            [N_OUTPUTS];
  int                        fifo              [        $];
  int                        inflight          [N_OUTPUTS];
  logic        [STAMP_W-1:0] head_stamp        [N_OUTPUTS] [N_CLASSES];
  logic                      head_nonempty     [N_OUTPUTS] [N_CLASSES];
  logic                      grant_full = 1'b0;

  typedef struct {
    int   cycle;
    int   out;
    logic flush;
  } commit_t;
  commit_t commits[$];

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_stamps
    assign qstat_bus.stamp_class[c]    = head_stamp[qstat_bus.stamp_output][c];
    assign qstat_bus.stamp_nonempty[c] = head_nonempty[qstat_bus.stamp_output][c];
  end
  for (genvar j = 0; j < N_OUTPUTS; j++) begin : g_counts
    assign qstat_bus.count[j] = CNT_W'(queued[j]);
  end
  logic                head_event = 1'b0;
  logic [OUTPUT_W-1:0] head_event_output = '0;
  assign qstat_bus.head_event  = head_event;
  assign qstat_bus.head_output = head_event_output;
  assign grant_bus.full        = grant_full;

  logic                depart_valid = 1'b0;
  logic                depart_discard = 1'b0;
  logic [OUTPUT_W-1:0] depart_output = '0;
  logic                retire = 1'b0;
  logic [OUTPUT_W-1:0] retire_output = '0;
  assign depart_bus.valid         = depart_valid;
  assign depart_bus.discard       = depart_discard;
  assign depart_bus.out_index     = depart_output;
  assign depart_bus.class_index   = '0;
  assign depart_bus.source        = '0;
  assign depart_bus.addr          = '0;
  assign depart_bus.retire        = retire;
  assign depart_bus.retire_output = retire_output;
  assign depart_bus.stale         = 1'b0;

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  string       seed_name;
  string       test_name;
  int unsigned seed_value;
  int          slot_len;
  int          enq_percent;
  int          serve_percent;
  int          flush_percent;
  int          stall_percent;
  int          pop_stall_len;
  logic        flush_at_serve;
  logic        resync_storms;
  int          resync_hold_cycles;

  function automatic int unsigned hash_name(input string name);
    int unsigned value;
    value = 32'd2166136261;
    for (int i = 0; i < name.len(); i++) begin
      value = (value ^ int'(name[i])) * 32'd16777619;
    end
    return value;
  endfunction

  function automatic int rand_below(input int limit);
    return int'($urandom % unsigned'(limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler model state
  // ---------------------------------------------------------------------------
  int                 occupancy            [N_OUTPUTS];
  logic               sched_resync = 1'b1;
  int                 margin = 0;
  logic               grant_next           [N_OUTPUTS];
  int                 serve_plan = -1;
  int                 cycle = 0;
  int                 slot_cycle = 0;
  logic [STAMP_W-1:0] slot_count = '0;
  logic               traffic_on = 1'b1;
  int                 pop_stall = 0;
  int                 errors = 0;
  int                 last_depart          [N_OUTPUTS];
  int                 mismatch_age         [N_OUTPUTS];
  logic               prev_valid = 1'b0;
  logic               prev_ready = 1'b0;
  logic [TDATA_W-1:0] prev_data = '0;
  int                 rise_cycle = 0;
  int                 arrivals = 0;
  int                 discards = 0;
  int                 heads = 0;
  int                 resyncs = 0;
  int                 resync_hold_left = 0;
  int                 resync_holds = 0;
  int                 l1_checks = 0;
  int                 l2_serve_flushes = 0;
  int                 rises_at_b2 = 0;
  int                 head_window          [N_OUTPUTS] [HEAD_WINDOW];
  logic               head_owed            [N_OUTPUTS];
  int                 install_output = -1;
  int                 install_class = -1;

  function automatic int unreported(input int out);
    int value;
    value = queued[out] - inflight[out];
    for (int i = 0; i < fifo.size(); i++) begin
      if (fifo[i] == out) value--;
    end
    return value > 0 ? value : 0;
  endfunction

  function automatic logic stamp_older(input int unsigned a, input int unsigned b);
    int unsigned diff;
    diff = (b - a) & STAMP_MASK;
    return diff != 0 && diff < (1 << (STAMP_W - 1));
  endfunction

  function automatic int oldest_stamp(input int out);
    int best;
    best = -1;
    for (int c = 0; c < N_CLASSES; c++) begin
      if (cells[out][c].size() != 0) begin
        if (best < 0 || stamp_older(cells[out][c][0], unsigned'(best))) begin
          best = int'(cells[out][c][0]);
        end
      end
    end
    return best;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of both models, at the clock edge that ends it
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    rz_lc_report_t report;
    logic          accept;
    logic          fresh;
    logic          serve_cycle;
    logic          pop_now;
    int            serve_out;
    report      = rep_tdata;
    accept      = rep_tvalid && rep_tready;
    fresh       = rep_tvalid && !(prev_valid && !prev_ready);
    serve_cycle = slot_cycle == 1;
    serve_out   = -1;

    if (rst_n) begin
      // Oldest head stamp at the start of this cycle, -1 for an empty output
      for (int j = 0; j < N_OUTPUTS; j++) begin
        head_window[j][cycle%HEAD_WINDOW] = oldest_stamp(j);
      end

      // Report channel rules
      if (prev_valid && !prev_ready && (!rep_tvalid || rep_tdata != prev_data)) begin
        fail("report changed while waiting");
      end
      if (fresh) begin
        rise_cycle = cycle;
      end
      if (fresh && report.kind == REP_DISCARD && slot_cycle == 2) begin
        rises_at_b2++;
        fail("discard report presented two cycles after a slot start");
      end

      // Head reports: one per owed mark, stamp from the last five cycle starts
      if (fresh && report.kind == REP_HEAD && !sched_resync && int'(report.port) < N_OUTPUTS) begin
        int   out;
        logic in_window;
        out = int'(report.port);
        in_window = 1'b0;
        for (int k = 0; k < HEAD_WINDOW; k++) begin
          if (head_window[out][k] == int'(report.value)) in_window = 1'b1;
        end
        if (!head_owed[out]) begin
          fail($sformatf("head report for output %0d that is not owed", out));
        end
        if (!in_window) begin
          fail($sformatf(
               "head of output %0d is %0d, not a head stamp of the last %0d cycles",
               out,
               report.value,
               HEAD_WINDOW
               ));
        end
        head_owed[out] = 1'b0;
      end

      // Stale-grant margin: serves while a discard waits
      if (!rep_tvalid) begin
        margin = 0;
      end

      // Discard first
      if (accept && !sched_resync && report.kind == REP_DISCARD) begin
        int count;
        count = int'(report.value[15:0]);
        if (int'(report.port) >= N_OUTPUTS) begin
          fail("discard for a port out of range");
        end else if (count > occupancy[int'(report.port)]) begin
          if (count - occupancy[int'(report.port)] > margin) begin
            fail($sformatf(
                 "underflow: discard %0d of output %0d holding %0d, margin %0d",
                 count,
                 report.port,
                 occupancy[int'(report.port)],
                 margin
                 ));
          end
          occupancy[int'(report.port)] = 0;
        end else begin
          occupancy[int'(report.port)] -= count;
        end
        discards++;
      end

      // Serve at B + 1, grant at B + 2
      if (serve_cycle && serve_plan >= 0 && occupancy[serve_plan] > 0 && traffic_on) begin
        serve_out = serve_plan;
        occupancy[serve_out]--;
        if (rep_tvalid && !rep_tready && report.kind == REP_DISCARD &&
            int'(report.port) == serve_out) begin
          margin++;
        end
      end

      // Arrival, head and resync
      if (accept) begin
        if (sched_resync) begin
          if (report.kind == REP_RESYNC) begin
            for (int j = 0; j < N_OUTPUTS; j++) occupancy[j] = 0;
            resyncs++;
          end
        end else begin
          case (report.kind)
            REP_ARRIVAL: begin
              int out;
              out = int'(report.port);
              occupancy[out] += int'(report.value[15:0]);
              arrivals++;
              if (report.value[15:0] == '0) fail("arrival report of zero");
              if (fresh) begin
                // A cell granted in this cycle or waiting as a grant is no arrival
                int exist;
                exist = unreported(out) -
                    (grant_valid && int'(grant_port) == out && !grant_full ? 1 : 0);
                l1_checks++;
                if (occupancy[out] + (serve_out == out ? 1 : 0) > exist) begin
                  fail(
                      $sformatf(
                      "arrival of output %0d leaves %0d, only %0d exist", out, occupancy[out], exist
                      ));
                end
              end
            end
            REP_DISCARD: begin
              if (report.value[15:0] == '0) fail("discard report of zero");
            end
            REP_HEAD: begin
              int out;
              int oldest;
              out    = int'(report.port);
              oldest = oldest_stamp(out);
              heads++;
              if (oldest >= 0 && fresh && cycle - last_depart[out] > 8 &&
                  report.value != STAMP_W'(oldest)) begin
                fail($sformatf(
                     "head of output %0d is %0d, oldest cell %0d", out, report.value, oldest));
              end
            end
            default: fail("bad report: resync while the scheduler is in step");
          endcase
        end
        if (report.kind == REP_ARRIVAL || report.kind == REP_DISCARD || report.kind == REP_HEAD) begin
          if (int'(report.port) >= N_OUTPUTS) fail("bad report: port out of range");
        end
        if (report.kind == REP_DISCARD || report.kind == REP_RESYNC) margin = 0;
      end
      if (rep_tvalid && !rep_tready && report.kind != REP_DISCARD) margin = 0;

      // Unexpected grants never happen against a model in step
      if (event_bus.unexpected_grant && !sched_resync) begin
        fail("unexpected grant");
      end

      // Grant FIFO push, departures and retirement (end of this cycle)
      pop_now = !enq_phase && fifo.size() != 0 && pop_stall == 0;
      if (depart_valid) begin
        // Take the oldest head, so that every departure moves the reported stamp
        int cls;
        cls = -1;
        for (int c = 0; c < N_CLASSES; c++) begin
          if (cells[depart_output][c].size() != 0 && (cls < 0 || stamp_older(
                  cells[depart_output][c][0], cells[depart_output][cls][0]
              ))) begin
            cls = c;
          end
        end
        void'(cells[depart_output][cls].pop_front());
        queued[depart_output]--;
        last_depart[depart_output] = cycle;
        head_owed[depart_output] = 1'b1;
        install_output = int'(depart_output);
        install_class = cls;
      end else begin
        install_output = -1;
        install_class  = -1;
      end
      // Head event in the cycle after a commit that leaves its output nonempty
      head_event        <= depart_valid && queued[depart_output] != 0;
      head_event_output <= depart_output;
      if (retire) inflight[retire_output]--;
      if (pop_now) begin
        commit_t entry;
        entry.cycle = cycle + 2;
        entry.out   = fifo.pop_front();
        entry.flush = 1'b0;
        inflight[entry.out]++;
        commits.push_back(entry);
      end else if (!enq_phase && traffic_on && !flush_at_serve && rand_below(
              100
          ) < flush_percent) begin
        commit_t entry;
        entry.cycle = cycle + 2;
        entry.out   = rand_below(N_OUTPUTS);
        entry.flush = 1'b1;
        commits.push_back(entry);
      end
      if (grant_bus.push && !grant_full) fifo.push_back(int'(grant_bus.out_index));

      // Enqueue in an enqueue-phase cycle
      if (enq_phase && traffic_on && rand_below(100) < enq_percent) begin
        int total;
        int out;
        int cls;
        total = 0;
        for (int j = 0; j < N_OUTPUTS; j++) total += queued[j];
        out = flush_at_serve ? rand_below(2) : rand_below(N_OUTPUTS);
        cls = rand_below(N_CLASSES);
        if (total < CELLS) begin
          cells[out][cls].push_back(int'(slot_count));
          queued[out]++;
        end
      end

      // Report bound against the scheduler's count
      for (int j = 0; j < N_OUTPUTS; j++) begin
        int expected;
        expected = occupancy[j] + (grant_next[j] ? 1 : 0);
        if (rep_tready && !sched_resync && !rep_resync && unreported(j) != expected) begin
          mismatch_age[j]++;
          if (mismatch_age[j] == BOUND + 2) begin
            fail($sformatf("output %0d unreported for %0d cycles", j, BOUND + 2));
          end
        end else begin
          mismatch_age[j] = 0;
        end
      end

      if (accept && sched_resync && report.kind == REP_RESYNC) begin
        sched_resync = 1'b0;
        resync_hold_left = resync_hold_cycles;
        if (resync_hold_cycles != 0) resync_holds++;
        for (int j = 0; j < N_OUTPUTS; j++) head_owed[j] = head_owed[j] || queued[j] != 0;
      end
      prev_valid = rep_tvalid;
      prev_ready = rep_tready;
      prev_data  = rep_tdata;
    end

    // -------------------------------------------------------------------------
    // Inputs of the next cycle
    // -------------------------------------------------------------------------
    cycle++;
    enq_phase <= rst_n ? !enq_phase : 1'b1;
    if (pop_stall > 0) pop_stall--;
    if (rst_n && traffic_on && pop_stall_len > 0 && rand_below(100) < 3) begin
      pop_stall = pop_stall_len;
    end

    for (int j = 0; j < N_OUTPUTS; j++) grant_next[j] = 1'b0;
    grant_valid <= serve_out >= 0;
    grant_port  <= OUTPUT_W'(serve_out >= 0 ? serve_out : 0);
    if (serve_out >= 0) grant_next[serve_out] = 1'b1;
    grant_full <= fifo.size() >= GRANT_FIFO_DEPTH;

    slot_cycle = rst_n ? (slot_cycle + 1) % slot_len : 0;
    slot_start <= rst_n && slot_cycle == 0;
    if (rst_n && slot_cycle == 0) slot_count <= slot_count + 1'b1;

    // The scheduler picks its serve one cycle ahead, so the flush knob can aim at it
    if (slot_cycle == 0) begin
      int start;
      serve_plan = -1;
      if (rand_below(100) < serve_percent) begin
        start = rand_below(N_OUTPUTS);
        for (int k = 0; k < N_OUTPUTS; k++) begin
          if (serve_plan < 0 && occupancy[(start+k)%N_OUTPUTS] > 0) begin
            serve_plan = (start + k) % N_OUTPUTS;
          end
        end
      end
    end

    depart_valid   <= 1'b0;
    depart_discard <= 1'b0;
    retire         <= 1'b0;
    if (commits.size() != 0 && commits[0].cycle == cycle) begin
      commit_t entry;
      entry = commits.pop_front();
      if (queued[entry.out] > 0) begin
        depart_valid   <= 1'b1;
        depart_discard <= entry.flush;
        depart_output  <= OUTPUT_W'(entry.out);
      end
      if (!entry.flush) begin
        retire        <= 1'b1;
        retire_output <= OUTPUT_W'(entry.out);
      end
    end else if (flush_at_serve && traffic_on && slot_cycle == 1 && serve_plan >= 0 &&
                 queued[serve_plan] > 0 && !enq_phase) begin
      // Flush step committed in the serve cycle on the served output
      depart_valid   <= 1'b1;
      depart_discard <= 1'b1;
      depart_output  <= OUTPUT_W'(serve_plan);
      l2_serve_flushes++;
    end

    rep_tready <= rst_n && (rand_below(100) >= stall_percent || !traffic_on);

    // Scheduler reset: counts cleared and resync raised until a resync report
    if (rst_n && resync_storms && traffic_on && rand_below(4000) == 0) begin
      if (resync_hold_left == 0) sched_resync = 1'b1;
    end

    // A scheduler late to lower rep_resync after the resync report is owed no
    // second one until rep_resync has been sampled low
    if (resync_hold_left != 0) resync_hold_left--;
    rep_resync <= sched_resync || resync_hold_left != 0;

    for (int j = 0; j < N_OUTPUTS; j++) begin
      for (int c = 0; c < N_CLASSES; c++) begin
        head_nonempty[j][c] <= cells[j][c].size() != 0;
        // The new head of a dequeued queue is installed one cycle after the commit
        if (j != install_output || c != install_class) begin
          head_stamp[j][c] <= cells[j][c].size() != 0 ? STAMP_W'(cells[j][c][0]) : '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    seed_value = hash_name(seed_name);
    void'($urandom(seed_value));

    slot_len           = 9 + rand_below(8);
    enq_percent        = 30;
    serve_percent      = 90;
    flush_percent      = 3;
    stall_percent      = 20;
    pop_stall_len      = 0;
    flush_at_serve     = 1'b0;
    resync_storms      = 1'b0;
    resync_hold_cycles = 0;
    case (test_name)
      "random": ;
      "light": begin
        enq_percent   = 4;
        stall_percent = 5;
      end
      "l1": begin
        enq_percent   = 3;
        stall_percent = 0;
        flush_percent = 1;
        pop_stall_len = 40;
      end
      "l2": begin
        enq_percent    = 6;
        stall_percent  = 0;
        flush_percent  = 0;
        flush_at_serve = 1'b1;
        slot_len       = 11;
      end
      "resync": begin
        resync_storms      = 1'b1;
        resync_hold_cycles = 4;
      end
      "backpressure": begin
        stall_percent = 70;
      end
      default: begin
        $display("unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("test %s seed %s slot length %0d", test_name, seed_name, slot_len);

    for (int j = 0; j < N_OUTPUTS; j++) begin
      queued[j]       = 0;
      inflight[j]     = 0;
      occupancy[j]    = 0;
      last_depart[j]  = -100;
      mismatch_age[j] = 0;
      grant_next[j]   = 1'b0;
      head_owed[j]    = 1'b0;
      for (int k = 0; k < HEAD_WINDOW; k++) head_window[j][k] = -2;
      for (int c = 0; c < N_CLASSES; c++) begin
        head_stamp[j][c]    = '0;
        head_nonempty[j][c] = 1'b0;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic_on = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Convergence: with no traffic every count is reported
    for (int j = 0; j < N_OUTPUTS; j++) begin
      if (occupancy[j] != queued[j] || inflight[j] != 0) begin
        fail($sformatf("output %0d: scheduler holds %0d, queued %0d", j, occupancy[j], queued[j]));
      end
      if (int'(u_dut.shadow_q[j]) != queued[j]) begin
        fail($sformatf("output %0d: shadow %0d, queued %0d", j, u_dut.shadow_q[j], queued[j]));
      end
    end
    if (fifo.size() != 0) fail("grants left in the FIFO");
    if (arrivals == 0 || discards == 0 || heads == 0 || resyncs == 0) begin
      fail($sformatf(
           "too little activity: %0d arrivals, %0d discards, %0d heads, %0d resyncs",
           arrivals,
           discards,
           heads,
           resyncs
           ));
    end
    if (test_name == "l2" && l2_serve_flushes == 0) fail("no flush step in a serve cycle");
    if (test_name == "resync" && resync_holds == 0) fail("no rep_resync held past its report");

    $display("reports: %0d arrivals, %0d discards, %0d heads, %0d resyncs, %0d arrival checks",
             arrivals, discards, heads, resyncs, l1_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: cycle watchdog");
    $fatal(1);
  end

endmodule
