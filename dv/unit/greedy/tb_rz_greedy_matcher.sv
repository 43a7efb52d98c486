// =============================================================================
// tb_rz_greedy_matcher.sv : greedy matcher unit testbench
// =============================================================================

module tb_rz_greedy_matcher;

  import rz_pkg::*;
  import rz_greedy_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  parameter int N_PORTS = 16;

  localparam int PORT_W = $clog2(N_PORTS);
  localparam int BOUND = int'(rz_greedy_bound(N_PORTS));
  localparam int DRAIN_LIMIT = 8;
  localparam int RUN_WATCHDOG = 4 * BOUND + 64;
  localparam longint CYCLE_WATCHDOG = 64'd4_000_000;
  localparam int AGE_LIMIT = 4096;

  typedef enum int {
    KEYS_LENGTH,
    KEYS_TIES,
    KEYS_SPARSE,
    KEYS_ALL_EMPTY,
    KEYS_FULL,
    KEYS_AGE_WRAP,
    KEYS_URGENT,
    KEYS_MIXED_WEIGHT
  } keys_e;

  typedef enum int {
    BUSY_NONE,
    BUSY_FEW,
    BUSY_MANY,
    BUSY_ALL_INPUTS,
    BUSY_ALL_OUTPUTS,
    BUSY_MIXED
  } busy_e;

  typedef enum int {
    EVENT_NONE,
    EVENT_SNAP_EARLY,
    EVENT_SNAP_MIDWAY,
    EVENT_SNAP_AT_VALID,
    EVENT_SNAP_AT_RELEASE,
    EVENT_RESET_MIDWAY
  } event_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) match_bus ();

  rz_greedy_matcher #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .snap  (snap_bus.unit),
      .lists (list_bus.matcher),
      .result(match_bus.matcher)
  );

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  longint                                cycle;
  bit                                    outstanding;
  int                                    greedy_snaps;
  int                                    valid_count;
  int                                    release_count;
  longint                                valid_cycle;
  logic        [N_PORTS-1:0]             seen_valid;
  logic        [N_PORTS-1:0][PORT_W-1:0] seen_output;

  int                                    matchings_checked;
  int                                    pairs_matched;
  int                                    worst_latency;
  int                                    worst_latency_delay;
  int                                    worst_by_delay      [             DRAIN_LIMIT+1];
  int                                    events_applied      [int'(EVENT_RESET_MIDWAY)+1];

  // Loops run to this variable rather than to N_PORTS, so the simulator keeps
  // them as loops instead of unrolling N^2 bodies
  int                                    ports;

  // The +SEED name prefixes every run name, so each test list line picks its
  // own family of named seeds
  string                                 seed_name;

  key_matrix_t                           keys;
  bit                                    in_busy             [                 MAX_PORTS];
  bit                                    out_busy            [                 MAX_PORTS];

  // ---------------------------------------------------------------------------
  // Cycle and monitor
  // ---------------------------------------------------------------------------
  // Inputs are driven and outputs sampled at the falling edge, so both refer
  // to the cycle that ends at the next rising edge.
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_WATCHDOG) begin
      $fatal(1, "cycle watchdog: %0d cycles", cycle);
    end
    if (rst_n) begin
      if (match_bus.valid) begin
        if (!outstanding || valid_count != greedy_snaps - 1) begin
          $fatal(1, "cycle %0d: result.valid with no matching outstanding", cycle);
        end
        valid_count++;
        valid_cycle = cycle;
        seen_valid  = match_bus.match_valid;
        seen_output = match_bus.match_output;
      end
      if (list_bus.release_lists) begin
        release_count++;
        if (release_count != valid_count || valid_cycle != cycle - 1) begin
          $fatal(1, "cycle %0d: release_lists not exactly once, one cycle after result.valid",
                 cycle);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic void make_keys(rz_named_random rng, keys_e kind);
    int now;
    int empty_percent;
    now = rng.chance(50) ? rng.range(0, 8191) : rng.range(STAMP_SPAN - 8192, STAMP_SPAN - 1);
    empty_percent = rng.range(0, 60);
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        rz_key_t key;
        key = empty_key();
        unique case (kind)
          KEYS_LENGTH: begin
            if (!rng.chance(empty_percent)) key = length_key(rng.range(1, 65535));
          end
          KEYS_TIES: begin
            if (!rng.chance(empty_percent)) begin
              key = rng.chance(15) ? stamp_key(now, AGE_LIMIT + rng.range(0, 1), 1'b1) :
                  length_key(rng.range(1, 3));
            end
          end
          KEYS_SPARSE: begin
            if (rng.chance(8)) key = length_key(rng.chance(50) ? 1 : rng.range(1, 65535));
          end
          KEYS_ALL_EMPTY: begin
            key = empty_key();
          end
          KEYS_FULL: begin
            key = length_key(rng.chance(30) ? 65535 : rng.range(1, 65535));
          end
          KEYS_AGE_WRAP: begin
            if (!rng.chance(empty_percent)) begin
              int age;
              if (rng.chance(10)) age = SAT_AGE_INT + rng.range(0, 2 * SAT_AGE_INT);
              else if (rng.chance(30)) age = rng.range(0, 2);
              else age = rng.range(0, SAT_AGE_INT - 1);
              key = stamp_key(now, age, 1'b0);
            end
          end
          KEYS_URGENT: begin
            if (!rng.chance(empty_percent)) begin
              if (rng.chance(40)) begin
                int age;
                if (rng.chance(20)) age = SAT_AGE_INT + rng.range(0, 1000);
                else if (rng.chance(30)) age = AGE_LIMIT + rng.range(0, 1);
                else age = rng.range(AGE_LIMIT, SAT_AGE_INT - 1);
                key = stamp_key(now, age, 1'b1);
              end else begin
                key = length_key(rng.chance(30) ? 65535 : rng.range(1, 65535));
              end
            end
          end
          default: begin
            if (!rng.chance(empty_percent)) begin
              key = rng.chance(50) ? stamp_key(now, rng.range(0, SAT_AGE_INT + 100), 1'b0) :
                  length_key(rng.range(1, 20));
            end
          end
        endcase
        keys[i][j] = key;
      end
    end
  endfunction

  function automatic void make_busy(rz_named_random rng, busy_e kind);
    busy_e chosen;
    chosen = kind;
    if (kind == BUSY_MIXED) begin
      chosen = busy_e'(rng.range(int'(BUSY_NONE), int'(BUSY_ALL_OUTPUTS)));
    end
    for (int p = 0; p < ports; p++) begin
      in_busy[p]  = 1'b0;
      out_busy[p] = 1'b0;
      unique case (chosen)
        BUSY_FEW: begin
          in_busy[p]  = rng.chance(10);
          out_busy[p] = rng.chance(10);
        end
        BUSY_MANY: begin
          in_busy[p]  = rng.chance(50);
          out_busy[p] = rng.chance(50);
        end
        BUSY_ALL_INPUTS: begin
          in_busy[p]  = 1'b1;
          out_busy[p] = rng.chance(20);
        end
        BUSY_ALL_OUTPUTS: begin
          in_busy[p]  = rng.chance(20);
          out_busy[p] = 1'b1;
        end
        default: ;
      endcase
    end
  endfunction

  task automatic drive_sorted_lists();
    int order[MAX_PORTS];
    for (int i = 0; i < ports; i++) begin
      sort_row(keys, N_PORTS, i, order);
      for (int r = 0; r < ports; r++) begin
        list_bus.entry_output[i][r] = PORT_W'(order[r]);
        list_bus.entry_key[i][r]    = keys[i][order[r]];
        list_bus.rank[i][order[r]]  = PORT_W'(r);
      end
    end
  endtask

  // Lists outside the frozen window carry garbage, so an early read shows up
  task automatic drive_garbage_lists(rz_named_random rng);
    for (int i = 0; i < ports; i++) begin
      for (int r = 0; r < ports; r++) begin
        list_bus.entry_output[i][r] = PORT_W'(rng.next32());
        list_bus.entry_key[i][r]    = KEY_W'(rng.next32());
        list_bus.rank[i][r]         = PORT_W'(rng.next32());
      end
    end
  endtask

  task automatic drive_busy_vectors();
    for (int p = 0; p < ports; p++) begin
      snap_bus.in_busy[p]  = in_busy[p];
      snap_bus.out_busy[p] = out_busy[p];
    end
  endtask

  task automatic drive_garbage_busy(rz_named_random rng);
    for (int p = 0; p < ports; p++) begin
      snap_bus.in_busy[p]  = rng.chance(50);
      snap_bus.out_busy[p] = rng.chance(50);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  // Structural checks from the key matrix, independent of the reference run
  function automatic void check_structure();
    bit out_taken[MAX_PORTS];
    for (int p = 0; p < ports; p++) out_taken[p] = out_busy[p];
    for (int i = 0; i < ports; i++) begin
      if (seen_valid[i]) begin
        int j;
        j = int'(seen_output[i]);
        if (in_busy[i]) $fatal(1, "busy input %0d matched", i);
        if (out_busy[j]) $fatal(1, "busy output %0d matched to input %0d", j, i);
        if (out_taken[j] && !out_busy[j]) $fatal(1, "output %0d matched twice", j);
        if (!keys[i][j].nonempty) $fatal(1, "pair (%0d, %0d) matched with an empty key", i, j);
        out_taken[j] = 1'b1;
      end
    end
    for (int i = 0; i < ports; i++) begin
      if (!seen_valid[i] && !in_busy[i]) begin
        for (int j = 0; j < ports; j++) begin
          if (!out_taken[j] && keys[i][j].nonempty) begin
            $fatal(1, "not maximal: free pair (%0d, %0d) has a nonempty key", i, j);
          end
        end
      end
    end
  endfunction

  function automatic void check_against_reference(int pointer, int latency, int delay);
    bit expect_valid [MAX_PORTS];
    int expect_output[MAX_PORTS];
    reference_match(keys, N_PORTS, in_busy, out_busy, pointer, expect_valid, expect_output);
    for (int i = 0; i < ports; i++) begin
      if (seen_valid[i] !== expect_valid[i] ||
          (expect_valid[i] && int'(seen_output[i]) != expect_output[i])) begin
        $fatal(1,
               "matching %0d, input %0d: got valid %0b output %0d, expected valid %0b output %0d",
               greedy_snaps, i, seen_valid[i], seen_output[i], expect_valid[i], expect_output[i]);
      end
      if (expect_valid[i]) pairs_matched++;
    end
    check_structure();
    if (latency > BOUND) begin
      $fatal(1, "latency %0d cycles exceeds the bound of %0d", latency, BOUND);
    end
    if (latency > worst_latency) begin
      worst_latency       = latency;
      worst_latency_delay = delay;
    end
    if (latency > worst_by_delay[delay]) worst_by_delay[delay] = latency;
    matchings_checked++;
  endfunction

  // ---------------------------------------------------------------------------
  // One matching
  // ---------------------------------------------------------------------------
  task automatic run_matching(rz_named_random rng, keys_e key_kind, busy_e busy_kind, int delay,
                              event_e event_kind);
    longint snap_cycle;
    int     pointer;
    int     event_at;
    bit     released;
    bit     was_reset;

    make_keys(rng, key_kind);
    make_busy(rng, busy_kind);
    pointer = greedy_snaps % N_PORTS;
    event_at = (event_kind == EVENT_SNAP_EARLY) ? rng.range(1, DRAIN_LIMIT + 2) :
        rng.range(1, 3 * N_PORTS);
    if (event_kind == EVENT_NONE) begin
      events_applied[EVENT_NONE]++;
    end

    // Snap cycle
    tick();
    rst_n         = 1'b1;
    snap_bus.snap = 1'b1;
    snap_bus.mode = MODE_GREEDY;
    drive_busy_vectors();
    snap_cycle  = cycle;
    outstanding = 1'b1;
    greedy_snaps++;
    if (delay == 0) begin
      drive_sorted_lists();
      list_bus.frozen = 1'b1;
    end

    // Running
    released  = 1'b0;
    was_reset = 1'b0;
    while (!released && !was_reset) begin
      int elapsed;
      tick();
      elapsed       = int'(cycle - snap_cycle);
      snap_bus.snap = 1'b0;
      drive_garbage_busy(rng);
      if (elapsed == delay) begin
        drive_sorted_lists();
        list_bus.frozen = 1'b1;
      end
      if (elapsed > RUN_WATCHDOG) begin
        $fatal(1, "run watchdog: no result %0d cycles after the snap", elapsed);
      end
      released = list_bus.release_lists;
      unique case (event_kind)
        EVENT_SNAP_EARLY, EVENT_SNAP_MIDWAY: begin
          if (elapsed == event_at && valid_count != greedy_snaps) begin
            snap_bus.snap = 1'b1;
            snap_bus.mode = MODE_GREEDY;
            events_applied[event_kind]++;
          end
        end
        EVENT_SNAP_AT_VALID: begin
          if (match_bus.valid) begin
            snap_bus.snap = 1'b1;
            snap_bus.mode = MODE_GREEDY;
            events_applied[event_kind]++;
          end
        end
        EVENT_SNAP_AT_RELEASE: begin
          if (released) begin
            snap_bus.snap = 1'b1;
            snap_bus.mode = MODE_GREEDY;
            events_applied[event_kind]++;
          end
        end
        EVENT_RESET_MIDWAY: begin
          if (elapsed == event_at && valid_count != greedy_snaps) begin
            rst_n     = 1'b0;
            was_reset = 1'b1;
            events_applied[event_kind]++;
          end
        end
        default: ;
      endcase
    end

    // The interrupted matching is abandoned and the pointer restarts at 0.
    // Reset stays low until the next snap cycle, which is then the first
    // cycle after reset.
    if (was_reset) begin
      tick();
      snap_bus.snap   = 1'b0;
      list_bus.frozen = 1'b0;
      drive_garbage_lists(rng);
      outstanding   = 1'b0;
      greedy_snaps  = 0;
      valid_count   = 0;
      release_count = 0;
      return;
    end

    // Release seen: the sorter takes the lists back
    tick();
    snap_bus.snap   = 1'b0;
    list_bus.frozen = 1'b0;
    drive_garbage_lists(rng);
    outstanding = 1'b0;
    check_against_reference(pointer, int'(valid_cycle - snap_cycle), delay);
  endtask

  // ---------------------------------------------------------------------------
  // Snaps that must start nothing
  // ---------------------------------------------------------------------------
  task automatic run_foreign_snap(rz_named_random rng);
    tick();
    snap_bus.snap = 1'b1;
    snap_bus.mode = rng.chance(50) ? MODE_ITER : MODE_ASYNC;
    drive_garbage_busy(rng);
    for (int elapsed = 1; elapsed <= BOUND + 16; elapsed++) begin
      tick();
      snap_bus.snap = 1'b0;
      if (elapsed == 3) begin
        make_keys(rng, KEYS_LENGTH);
        drive_sorted_lists();
        list_bus.frozen = 1'b1;
      end
    end
    tick();
    list_bus.frozen = 1'b0;
    drive_garbage_lists(rng);
  endtask

  task automatic idle_gap(rz_named_random rng);
    int gap;
    gap = rng.chance(30) ? 0 : rng.range(1, 4);
    repeat (gap) begin
      tick();
      drive_garbage_busy(rng);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Named runs
  // ---------------------------------------------------------------------------
  typedef struct {
    string name;
    int    count;
    keys_e key_kind;
    busy_e busy_kind;
    int    fixed_delay;
    bit    control_events;
  } run_t;

  // A negative fixed_delay draws the frozen delay from 0 to DRAIN_LIMIT
  function automatic run_t plan_entry(int index);
    unique case (index)
      0: return '{"length-random", 60, KEYS_LENGTH, BUSY_FEW, -1, 1'b0};
      1: return '{"equal-keys", 60, KEYS_TIES, BUSY_MIXED, -1, 1'b0};
      2: return '{"sparse-voqs", 40, KEYS_SPARSE, BUSY_FEW, -1, 1'b0};
      3: return '{"all-empty", 12, KEYS_ALL_EMPTY, BUSY_MIXED, -1, 1'b0};
      4: return '{"full-worst-latency", 30, KEYS_FULL, BUSY_NONE, DRAIN_LIMIT, 1'b0};
      5: return '{"full-prompt-freeze", 10, KEYS_FULL, BUSY_NONE, 0, 1'b0};
      6: return '{"busy-ports", 50, KEYS_TIES, BUSY_MANY, -1, 1'b0};
      7: return '{"busy-all-one-side", 20, KEYS_LENGTH, BUSY_MIXED, -1, 1'b0};
      8: return '{"age-wrap", 60, KEYS_AGE_WRAP, BUSY_FEW, -1, 1'b0};
      9: return '{"urgent-saturated", 60, KEYS_URGENT, BUSY_FEW, -1, 1'b0};
      10: return '{"weight-change", 40, KEYS_MIXED_WEIGHT, BUSY_FEW, -1, 1'b0};
      default: return '{"control-events", 60, KEYS_TIES, BUSY_MIXED, -1, 1'b1};
    endcase
  endfunction

  localparam int PLAN_LENGTH = 12;

  task automatic run_named(run_t run);
    rz_named_random rng;
    int             start_count;
    rng         = new({seed_name, "/", run.name});
    start_count = matchings_checked;
    for (int n = 0; n < run.count; n++) begin
      int     delay;
      event_e event_kind;
      delay      = (run.fixed_delay >= 0) ? run.fixed_delay : rng.range(0, DRAIN_LIMIT);
      event_kind = EVENT_NONE;
      if (run.control_events) begin
        event_kind = event_e'(rng.range(int'(EVENT_NONE), int'(EVENT_RESET_MIDWAY)));
        if (rng.chance(15)) begin
          run_foreign_snap(rng);
        end
      end
      run_matching(rng, run.key_kind, run.busy_kind, delay, event_kind);
      if (rst_n) begin
        idle_gap(rng);
      end
    end
    $display("run %-26s %4d matchings checked", run.name, matchings_checked - start_count);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    cycle               = 0;
    outstanding         = 1'b0;
    greedy_snaps        = 0;
    valid_count         = 0;
    release_count       = 0;
    valid_cycle         = 0;
    matchings_checked   = 0;
    pairs_matched       = 0;
    worst_latency       = 0;
    worst_latency_delay = 0;
    for (int d = 0; d <= DRAIN_LIMIT; d++) worst_by_delay[d] = 0;
    foreach (events_applied[kind]) events_applied[kind] = 0;

    ports = N_PORTS;
    if (!$value$plusargs("SEED=%s", seed_name)) begin
      seed_name = "greedy";
    end
    $display("seed family %s", seed_name);

    rst_n             = 1'b0;
    snap_bus.snap     = 1'b0;
    snap_bus.mode     = MODE_GREEDY;
    snap_bus.in_busy  = '0;
    snap_bus.out_busy = '0;
    list_bus.frozen   = 1'b0;
    begin
      rz_named_random setup_rng;
      setup_rng = new("reset-garbage");
      drive_garbage_lists(setup_rng);
    end
    repeat (4) tick();
    rst_n = 1'b1;

    for (int k = 0; k < PLAN_LENGTH; k++) begin
      run_named(plan_entry(k));
    end

    repeat (4) tick();
    if (release_count != valid_count) begin
      $fatal(1, "%0d releases for %0d results", release_count, valid_count);
    end
    for (int kind = 0; kind <= int'(EVENT_RESET_MIDWAY); kind++) begin
      event_e kind_name;
      kind_name = event_e'(kind);
      $display("event %-22s applied %0d times", kind_name.name(), events_applied[kind]);
      if (events_applied[kind] == 0) begin
        $fatal(1, "event %s never applied", kind_name.name());
      end
    end
    $display("N_PORTS %0d: %0d matchings checked, %0d pairs, %0d cycles", N_PORTS,
             matchings_checked, pairs_matched, cycle);
    for (int d = 0; d <= DRAIN_LIMIT; d++) begin
      $display("frozen delay %0d: worst latency %0d cycles", d, worst_by_delay[d]);
    end
    $display("worst latency %0d cycles (bound %0d) with frozen delayed %0d cycles", worst_latency,
             BOUND, worst_latency_delay);
    $display("TEST PASSED");
    $finish;
  end

endmodule
