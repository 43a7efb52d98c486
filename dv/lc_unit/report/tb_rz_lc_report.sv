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
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int CNT_W = $clog2(CELLS) + 1;
  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int HEAD_BOUND = 2 * N_OUTPUTS + 16;
  localparam int STAMP_MASK = (1 << STAMP_W) - 1;
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 8 * N_OUTPUTS + 200;
  localparam int WATCHDOG = 60000;
  localparam int HEAD_WINDOW = 5;
  localparam int FOCUS_PHASE = 300;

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
  rz_lc_enq_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) enq_bus ();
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
      .enq           (enq_bus.monitor),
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

  logic                enq_valid = 1'b0;
  logic [OUTPUT_W-1:0] enq_output = '0;
  logic [ CLASS_W-1:0] enq_class = '0;
  assign enq_bus.valid       = enq_valid;
  assign enq_bus.queue_index = {enq_output, enq_class};
  assign enq_bus.source      = '0;
  assign enq_bus.addr        = '0;
  assign enq_bus.stamp       = '0;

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
  logic        focus_flush;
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
  int                 serve_plan = -1;
  int                 cycle = 0;
  int                 slot_cycle = 0;
  logic [STAMP_W-1:0] slot_count = '0;
  logic               traffic_on = 1'b1;
  int                 pop_stall = 0;
  int                 errors = 0;
  int                 last_depart          [N_OUTPUTS];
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
  int                 install_output = -1;
  int                 install_class = -1;
  int                 focus_out = 0;
  logic               focus_filling = 1'b1;

  // Bound obligations of section 7.5, one per cycle of a count difference and
  // one per owed head report
  typedef struct {
    int   start;
    logic arrival;
    int   left;
  } count_duty_t;

  typedef struct {
    int owed_from;
    int sent_from;
  } head_duty_t;

  count_duty_t count_duties            [N_OUTPUTS] [$];
  head_duty_t  head_duties             [N_OUTPUTS] [$];
  int          last_head_owed          [N_OUTPUTS];
  int          last_head_rise          [N_OUTPUTS];
  logic        nonempty_at_start       [N_OUTPUTS];
  int          shadow_at_start         [N_OUTPUTS];
  int          unreported_at_start     [N_OUTPUTS];
  int          run_start = 0;
  int          worst_count_latency = 0;
  int          worst_head_latency = 0;
  int          count_duties_met = 0;
  int          head_duties_met = 0;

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

  // Every cycle in which U(j) and SH(j) differ is an obligation of that
  // difference. Count reports of its kind accepted from that cycle on lower
  // it, and the start of every later cycle cuts it to the difference of its
  // kind then standing. SH(j) is the scheduler's count plus a serve whose
  // grant reaches the manager in this cycle.
  task automatic count_bound();
    rz_lc_report_t report;
    logic          accept;
    report = rep_tdata;
    accept = rep_tvalid && rep_tready;
    for (int j = 0; j < N_OUTPUTS; j++) begin
      int          shadow;
      int          unrep;
      int          taken;
      logic        taken_arrival;
      logic        arrival_owed;
      logic        discard_owed;
      count_duty_t kept          [$];
      shadow = occupancy[j] + (grant_valid && int'(grant_port) == j ? 1 : 0);
      unrep = unreported(j);
      arrival_owed = unrep > shadow;
      discard_owed = unrep < shadow;
      taken = 0;
      taken_arrival = 1'b0;
      if (accept && int'(report.port) == j &&
          (report.kind == REP_ARRIVAL || report.kind == REP_DISCARD)) begin
        taken = int'(report.value[15:0]);
        taken_arrival = report.kind == REP_ARRIVAL;
      end

      // Cut, deadline, then the report of this cycle
      foreach (count_duties[j][k]) begin
        count_duty_t duty;
        int          standing;
        duty = count_duties[j][k];
        standing = 0;
        if (duty.arrival && arrival_owed) standing = unrep - shadow;
        if (!duty.arrival && discard_owed) standing = shadow - unrep;
        if (standing < duty.left) duty.left = standing;
        if (duty.left > 0 && cycle - duty.start > BOUND) begin
          fail($sformatf(
               "output %0d: difference of cycle %0d not reported in %0d cycles",
               j,
               duty.start,
               BOUND
               ));
        end else if (duty.left > 0) begin
          if (taken != 0 && taken_arrival == duty.arrival) duty.left -= taken;
          if (duty.left > 0) begin
            kept.push_back(duty);
          end else begin
            if (cycle - duty.start > worst_count_latency) worst_count_latency = cycle - duty.start;
            count_duties_met++;
          end
        end
      end

      shadow_at_start[j] = -1;
      if (!rep_tready || rep_resync || sched_resync) begin
        count_duties[j].delete();
        continue;
      end
      shadow_at_start[j] = shadow;
      unreported_at_start[j] = unrep;
      if (arrival_owed || discard_owed) begin
        count_duty_t duty;
        duty.start   = cycle;
        duty.arrival = arrival_owed;
        duty.left    = arrival_owed ? unrep - shadow : shadow - unrep;
        if (taken != 0 && taken_arrival == arrival_owed) duty.left -= taken;
        if (duty.left > 0) begin
          kept.push_back(duty);
        end else begin
          count_duties_met++;
        end
      end
      count_duties[j] = kept;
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
        nonempty_at_start[j] = queued[j] != 0;
        // An owed head report is dropped once its output is empty
        if (queued[j] == 0) head_duties[j].delete();
        foreach (head_duties[j][k]) begin
          if (head_duties[j][k].owed_from <= cycle) last_head_owed[j] = cycle;
        end
      end

      // Count obligations of this cycle, against the state at its start
      count_bound();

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

      // Head reports: stamp from the last five cycle starts, and only while owed
      if (fresh && report.kind == REP_HEAD && !sched_resync && int'(report.port) < N_OUTPUTS) begin
        int out;
        int state_cycle;
        head_duty_t kept[$];
        out = int'(report.port);
        state_cycle = -1;
        kept.delete();
        for (int k = HEAD_WINDOW - 1; k >= 0; k--) begin
          if (cycle - k >= 0 && head_window[out][(cycle-k)%HEAD_WINDOW] == int'(report.value)) begin
            state_cycle = cycle - k;
          end
        end
        // One more head is allowed after a head whose state may predate a commit
        if (cycle - last_head_owed[out] >= HEAD_WINDOW &&
            last_depart[out] < last_head_rise[out] - (HEAD_WINDOW - 1)) begin
          fail($sformatf("head report for output %0d that is not owed", out));
        end
        last_head_rise[out] = cycle;
        // The scheduler drops a head for an empty VOQ, so an arrival goes first
        if (shadow_at_start[out] == 0 && unreported_at_start[out] > 0) begin
          fail($sformatf("head report for output %0d ahead of its arrival", out));
        end
        if (state_cycle < 0) begin
          fail($sformatf(
               "head of output %0d is %0d, not a head stamp of the last %0d cycles",
               out,
               report.value,
               HEAD_WINDOW
               ));
        end
        // Owed reports whose commit the stamp's state already shows are sent
        foreach (head_duties[out][k]) begin
          if (state_cycle >= 0 && head_duties[out][k].sent_from <= state_cycle) begin
            int latency;
            latency = cycle - (head_duties[out][k].owed_from > run_start ?
                head_duties[out][k].owed_from : run_start);
            if (latency > worst_head_latency) worst_head_latency = latency;
            head_duties_met++;
          end else begin
            kept.push_back(head_duties[out][k]);
          end
        end
        head_duties[out] = kept;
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
      if (serve_cycle && serve_plan >= 0 && occupancy[serve_plan] > 0 && traffic_on &&
          !sched_resync) begin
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
        // Owed from P + 4, sent by a stamp of the state from P + 3
        if (queued[depart_output] != 0) begin
          head_duty_t duty;
          duty.owed_from = cycle + 2;
          duty.sent_from = cycle + 1;
          head_duties[depart_output].push_back(duty);
        end
        install_output = int'(depart_output);
        install_class  = cls;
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
        entry.out   = focus_flush ? focus_out : rand_below(N_OUTPUTS);
        entry.flush = 1'b1;
        if (!focus_flush || !focus_filling) commits.push_back(entry);
      end
      if (grant_bus.push && !grant_full) fifo.push_back(int'(grant_bus.out_index));

      // Enqueue committed in this enqueue-phase cycle, chosen in the cycle before
      if (enq_valid) begin
        cells[enq_output][enq_class].push_back(int'(slot_count));
        queued[enq_output]++;
      end

      // Head reports owed after the resync report, sent by any later one
      if (accept && sched_resync && report.kind == REP_RESYNC) begin
        sched_resync = 1'b0;
        resync_hold_left = resync_hold_cycles;
        if (resync_hold_cycles != 0) resync_holds++;
        for (int j = 0; j < N_OUTPUTS; j++) begin
          if (nonempty_at_start[j]) begin
            head_duty_t duty;
            duty.owed_from = cycle + 1;
            duty.sent_from = cycle - HEAD_WINDOW;
            head_duties[j].push_back(duty);
          end
        end
      end

      // Head bound, counted from the owed cycle or the start of the run of
      // cycles with tready high and rep_resync low
      for (int j = 0; j < N_OUTPUTS; j++) begin
        foreach (head_duties[j][k]) begin
          int start;
          start = head_duties[j][k].owed_from > run_start ? head_duties[j][k].owed_from : run_start;
          if (rep_tready && !rep_resync && cycle - start == HEAD_BOUND) begin
            fail($sformatf(
                 "head report of output %0d owed from cycle %0d not sent in %0d cycles",
                 j,
                 start,
                 HEAD_BOUND
                 ));
          end
        end
      end
      if (!rep_tready || rep_resync) run_start = cycle + 1;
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

    grant_valid <= serve_out >= 0;
    grant_port  <= OUTPUT_W'(serve_out >= 0 ? serve_out : 0);
    grant_full  <= fifo.size() >= GRANT_FIFO_DEPTH;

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

    // Enqueue of the next cycle, an enqueue-phase cycle
    enq_valid <= 1'b0;
    if (rst_n && !enq_phase && traffic_on && rand_below(100) < enq_percent) begin
      int total;
      int out;
      total = 0;
      for (int j = 0; j < N_OUTPUTS; j++) total += queued[j];
      if (flush_at_serve) begin
        out = rand_below(2);
      end else if (focus_flush && focus_filling) begin
        out = focus_out;
      end else if (focus_flush) begin
        out = (focus_out + 1 + rand_below(N_OUTPUTS - 1)) % N_OUTPUTS;
      end else begin
        out = rand_below(N_OUTPUTS);
      end
      if (total < CELLS) begin
        enq_valid  <= 1'b1;
        enq_output <= OUTPUT_W'(out);
        enq_class  <= CLASS_W'(rand_below(N_CLASSES));
      end
    end

    // Focus phases: fill one output, then flush it at every free dequeue cycle
    if (rst_n && focus_flush && cycle % FOCUS_PHASE == 0) begin
      focus_filling = !focus_filling;
      if (focus_filling) focus_out = rand_below(N_OUTPUTS);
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
    focus_flush        = 1'b0;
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
      "flood": begin
        enq_percent   = 100;
        flush_percent = 100;
        serve_percent = 100;
        stall_percent = 0;
      end
      "focus_flush": begin
        enq_percent   = 100;
        flush_percent = 100;
        stall_percent = 0;
        focus_flush   = 1'b1;
      end
      default: begin
        $display("unknown test %s", test_name);
        $fatal(1);
      end
    endcase
    $display("test %s seed %s slot length %0d", test_name, seed_name, slot_len);

    for (int j = 0; j < N_OUTPUTS; j++) begin
      queued[j]         = 0;
      inflight[j]       = 0;
      occupancy[j]      = 0;
      last_depart[j]    = -100;
      last_head_owed[j] = -100;
      last_head_rise[j] = -100;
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
    for (int j = 0; j < N_OUTPUTS; j++) begin
      if (head_duties[j].size() != 0) fail($sformatf("output %0d: head report still owed", j));
    end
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
    $display("worst count report latency %0d cycles (bound %0d) over %0d obligations",
             worst_count_latency, BOUND, count_duties_met);
    $display("worst head report latency %0d cycles (bound %0d) over %0d owed reports",
             worst_head_latency, HEAD_BOUND, head_duties_met);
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
