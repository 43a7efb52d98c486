// =============================================================================
// tb_rz_weight_sorter.sv : weight sorter unit testbench
// =============================================================================

module tb_rz_weight_sorter #(
    parameter int N_PORTS = 16
);
  import rz_pkg::*;

  localparam int PORT_W = $clog2(N_PORTS);

  // ---------------------------------------------------------------------------
  // Stimulus and check constants
  // ---------------------------------------------------------------------------
  localparam int SLOT_LEN = 16;
  localparam int FRAME_SLOTS = 12;
  localparam int SERVE_PERCENT = 70;
  localparam int FLOOD_PERCENT = 25;
  localparam int EMPTY_PERCENT = 15;
  localparam int URGENT_PERCENT = 12;
  localparam int SAT_PERCENT = 8;
  localparam int RESET_PER_10K = 3;
  localparam int DRAIN_LIMIT = 8;
  localparam int DRAIN_BACKLOG = 5;
  localparam int DRAIN_PIPELINE = 3;
  localparam int FETCH_TO_STABLE = 3;
  localparam int DEFAULT_CYCLES = 20000;

  // Stamps wrap early in every run
  localparam logic [STAMP_W-1:0] FIRST_STAMP = STAMP_W'((1 << STAMP_W) - 300);

  // Backlog at hold that the run must reach before it may pass
  localparam int BACKLOG_GOAL = (N_PORTS < DRAIN_BACKLOG) ? N_PORTS : DRAIN_BACKLOG;

  // Beyond DRAIN_BACKLOG the drain may take one cycle per entry plus the
  // pipeline, which also covers an entry that changes as it is fetched
  function automatic int drain_bound(input int backlog);
    return (backlog <= DRAIN_BACKLOG) ? DRAIN_LIMIT : backlog + DRAIN_PIPELINE;
  endfunction

  typedef enum logic [1:0] {
    PHASE_RUN,
    PHASE_HOLD,
    PHASE_FROZEN
  } phase_e;

  typedef logic [N_PORTS-1:0][PORT_W-1:0] order_t;

  // ---------------------------------------------------------------------------
  // Clock, interfaces and device under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();

  rz_weight_sorter #(
      .N_PORTS(N_PORTS)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .keys  (key_bus.sorter),
      .lists (list_bus.sorter)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // Own generator so that a seed name gives the same run on every simulator
  logic [63:0] rng_state;

  function automatic logic [63:0] hash_name(input string name);
    logic [63:0] value;
    value = 64'hCBF2_9CE4_8422_2325;
    for (int k = 0; k < name.len(); k++) begin
      value = (value ^ 64'(name[k])) * 64'h0000_0100_0000_01B3;
    end
    return value;
  endfunction

  function automatic int unsigned rand_below(input int unsigned bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32] % bound;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // VOQ state model
  // ---------------------------------------------------------------------------
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] live_key;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] pending_key;
  logic    [N_PORTS-1:0][N_PORTS-1:0] pending_change;
  logic    [N_PORTS-1:0][N_PORTS-1:0] change_now;
  logic                               weight_by_age;
  logic    [STAMP_W-1:0]              now_stamp;
  int                                 report_percent;
  int                                 sweep_percent;
  int                                 burst_percent;

  // Keys stay inside half the stamp range, where rz_key_gt is transitive
  function automatic rz_key_t random_key(input logic by_age, input logic may_be_empty);
    rz_key_t key;
    key = '0;
    if (may_be_empty && chance(EMPTY_PERCENT)) begin
      return key;
    end
    key.nonempty = 1'b1;
    key.urgent   = chance(URGENT_PERCENT);
    key.by_stamp = key.urgent || by_age;
    if (key.by_stamp) begin
      key.saturated = chance(SAT_PERCENT);
      key.value     = now_stamp - STAMP_W'(rand_below(6));
    end else if (chance(10)) begin
      key.value = STAMP_W'(1 + rand_below(65535));
    end else begin
      key.value = STAMP_W'(1 + rand_below(6));
    end
    return key;
  endfunction

  function automatic void accept_change(input int i, input int j, input rz_key_t key);
    pending_change[i][j] = 1'b1;
    pending_key[i][j]    = key;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference sort and dirty model
  // ---------------------------------------------------------------------------
  // Stable insertion sort by rz_key_gt, greatest first, lower output first
  function automatic order_t sorted_order(input int i);
    order_t order;
    int     count;
    int     place;
    count = 0;
    for (int j = 0; j < N_PORTS; j++) begin
      place = count;
      while (place > 0 && rz_key_gt(
          live_key[i][j], live_key[i][order[place-1]]
      )) begin
        order[place] = order[place-1];
        place--;
      end
      order[place] = PORT_W'(j);
      count++;
    end
    return order;
  endfunction

  logic   [N_PORTS-1:0][N_PORTS-1:0] model_dirty;
  int                                model_last      [N_PORTS];
  longint                            last_fetch_cycle[N_PORTS];
  logic   [N_PORTS-1:0]              input_moved;

  function automatic int dirty_count(input int i);
    return $countones(model_dirty[i]);
  endfunction

  function automatic int max_backlog_now();
    int worst;
    worst = 0;
    for (int i = 0; i < N_PORTS; i++) begin
      if ($countones(model_dirty[i] | change_now[i]) > worst) begin
        worst = $countones(model_dirty[i] | change_now[i]);
      end
    end
    return worst;
  endfunction

  // One fetch per input, round-robin from the output after the last fetch,
  // among the dirty entries whose key is not changing now if there are any
  function automatic void model_fetch(input longint cycle);
    for (int i = 0; i < N_PORTS; i++) begin
      logic [N_PORTS-1:0] candidates;
      int                 pick;
      candidates = model_dirty[i] & ~change_now[i];
      if (candidates == '0) begin
        candidates = model_dirty[i];
      end
      pick = -1;
      for (int step = 1; step <= N_PORTS && pick < 0; step++) begin
        int j;
        j = (model_last[i] + step) % N_PORTS;
        if (candidates[j]) begin
          pick = j;
        end
      end
      if (pick >= 0) begin
        model_dirty[i][pick] = 1'b0;
        model_last[i]        = pick;
        last_fetch_cycle[i]  = cycle;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_input(input int i, input string context_name);
    order_t expected;
    expected = sorted_order(i);
    for (int r = 0; r < N_PORTS; r++) begin
      int j;
      j = int'(expected[r]);
      if (list_bus.entry_output[i][r] != expected[r]) begin
        $fatal(1, "%s: input %0d rank %0d holds output %0d, expected %0d", context_name, i, r,
               list_bus.entry_output[i][r], j);
      end
      if (list_bus.entry_key[i][r] != live_key[i][j]) begin
        $fatal(1, "%s: input %0d rank %0d key %h, expected %h", context_name, i, r,
               list_bus.entry_key[i][r], live_key[i][j]);
      end
      if (list_bus.rank[i][j] != PORT_W'(r)) begin
        $fatal(1, "%s: input %0d output %0d rank %0d, expected %0d", context_name, i, j,
               list_bus.rank[i][j], r);
      end
    end
  endfunction

  function automatic void check_reset_state();
    for (int i = 0; i < N_PORTS; i++) begin
      for (int r = 0; r < N_PORTS; r++) begin
        if (list_bus.entry_output[i][r] != PORT_W'(r) || list_bus.rank[i][r] != PORT_W'(r)
            || list_bus.entry_key[i][r] != '0) begin
          $fatal(1, "reset: input %0d position %0d is not the empty identity list", i, r);
        end
      end
    end
    if (key_bus.backlog_full != '0 || key_bus.drained || list_bus.frozen) begin
      $fatal(1, "reset: backlog_full, drained or frozen is set");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  string                                          seed_name;
  longint                                         run_cycles;
  longint                                         cycle;
  phase_e                                         phase;
  logic                                           hold;
  logic                                           hold_prev;
  logic                                           release_prev;
  logic                                           frozen_prev;
  logic                                           reset_prev;
  logic                                           snapshot_on_serve;
  int                                             hold_target;
  longint                                         next_snapshot;
  longint                                         hold_start;
  int                                             hold_backlog;
  longint                                         freeze_start;
  int                                             freeze_length;
  int                                             hold_drop_delay;
  int                                             reset_left;
  longint                                         forced_reset;

  // Results
  int                                             holds;
  int                                             floods;
  int                                             resets;
  int                                             idle_checks;
  int                                             worst_drain;
  int                                             worst_drain_goal;
  int                                             max_backlog;
  int                                             drains_at_backlog   [N_PORTS+1];

  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] frozen_lists_output;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             frozen_lists_key;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] frozen_lists_rank;

  function automatic void reset_models();
    pending_change = '0;
    change_now     = '0;
    model_dirty    = '0;
    input_moved    = '1;
    for (int i = 0; i < N_PORTS; i++) begin
      live_key[i]         = '0;
      pending_key[i]      = '0;
      last_fetch_cycle[i] = cycle;
      model_last[i]       = N_PORTS - 1;
    end
    phase           = PHASE_RUN;
    hold            = 1'b0;
    hold_drop_delay = 0;
    next_snapshot   = cycle + longint'(rand_below(200));
  endfunction

  // Outputs of the state reached at the last rising edge
  function automatic void check_outputs();
    for (int i = 0; i < N_PORTS; i++) begin
      if (key_bus.backlog_full[i] != (dirty_count(i) >= BACKLOG_LIMIT)) begin
        $fatal(1, "cycle %0d: input %0d backlog_full %0b with %0d dirty entries", cycle, i,
               key_bus.backlog_full[i], dirty_count(i));
      end
      if (dirty_count(i) > max_backlog) begin
        max_backlog = dirty_count(i);
      end
    end
    if (key_bus.drained != list_bus.frozen) begin
      $fatal(1, "cycle %0d: drained %0b differs from frozen %0b", cycle, key_bus.drained,
             list_bus.frozen);
    end

    if (reset_prev) begin
      check_reset_state();
      return;
    end

    // Freeze entry, stability and release
    if (list_bus.frozen && !frozen_prev) begin
      int drain;
      int bound;
      int draw;
      if (!hold_prev || phase != PHASE_HOLD) begin
        $fatal(1, "cycle %0d: frozen rose without a hold", cycle);
      end
      if (model_dirty != '0) begin
        $fatal(1, "cycle %0d: frozen rose with dirty entries", cycle);
      end
      for (int i = 0; i < N_PORTS; i++) begin
        check_input(i, "freeze");
      end
      drain = int'(cycle - hold_start);
      bound = drain_bound(hold_backlog);
      if (drain > bound) begin
        $fatal(1, "cycle %0d: drain took %0d cycles at backlog %0d, limit %0d", cycle, drain,
               hold_backlog, bound);
      end
      if (drain > worst_drain) begin
        worst_drain = drain;
      end
      if (hold_backlog <= DRAIN_BACKLOG && drain > worst_drain_goal) begin
        worst_drain_goal = drain;
      end
      drains_at_backlog[hold_backlog]++;
      frozen_lists_output = list_bus.entry_output;
      frozen_lists_key    = list_bus.entry_key;
      frozen_lists_rank   = list_bus.rank;
      phase               = PHASE_FROZEN;
      freeze_start        = cycle;
      hold_drop_delay     = int'(rand_below(3));
      draw                = int'(rand_below(10));
      case (draw)
        0, 1, 2: freeze_length = int'(rand_below(4));
        9:       freeze_length = 150 + int'(rand_below(110));
        default: freeze_length = 4 + int'(rand_below(80));
      endcase
    end else if (list_bus.frozen) begin
      if (release_prev) begin
        $fatal(1, "cycle %0d: frozen stayed high after release_lists", cycle);
      end
      if (list_bus.entry_output != frozen_lists_output || list_bus.entry_key != frozen_lists_key
          || list_bus.rank != frozen_lists_rank) begin
        $fatal(1, "cycle %0d: lists moved while frozen", cycle);
      end
    end else if (frozen_prev && !release_prev) begin
      $fatal(1, "cycle %0d: frozen fell without release_lists", cycle);
    end

    // Drain watchdog, so a stuck hold fails where it happens
    if (phase == PHASE_HOLD && !list_bus.frozen) begin
      if (cycle - hold_start > longint'(drain_bound(hold_backlog))) begin
        $fatal(1, "cycle %0d: no drain %0d cycles after hold at backlog %0d", cycle,
               cycle - hold_start, hold_backlog);
      end
    end

    // Lists of idle inputs equal the sort of the live keys
    for (int i = 0; i < N_PORTS; i++) begin
      if (!list_bus.frozen && model_dirty[i] == '0 && input_moved[i]
          && cycle - last_fetch_cycle[i] >= longint'(FETCH_TO_STABLE)) begin
        check_input(i, "idle");
        idle_checks++;
        input_moved[i] = 1'b0;
      end
    end
  endfunction

  // Inputs for the coming rising edge
  function automatic void drive_inputs();
    logic release_now;
    logic serve_cycle;
    logic frame_start;
    logic reset_now;
    int   slot_cycle;

    slot_cycle  = int'(cycle % longint'(SLOT_LEN));
    serve_cycle = slot_cycle == 1;
    frame_start = slot_cycle == 0 && (cycle / longint'(SLOT_LEN)) % longint'(FRAME_SLOTS) == 0;
    if (slot_cycle == 0) begin
      now_stamp = now_stamp + 1'b1;
    end

    // Reset, rare and once at a fixed point of every run
    reset_now = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      reset_now = 1'b1;
    end else if (cycle == forced_reset || rand_below(10000) < RESET_PER_10K) begin
      reset_left = int'(rand_below(3));
      reset_now  = 1'b1;
      resets++;
    end

    // VOQ state: hold drops up to two cycles after drained
    if (hold && phase != PHASE_HOLD) begin
      if (hold_drop_delay == 0) begin
        hold = 1'b0;
      end else begin
        hold_drop_delay--;
      end
    end

    // Matcher: release after the chosen freeze length
    release_now = 1'b0;
    if (phase == PHASE_FROZEN && list_bus.frozen
        && cycle - freeze_start >= longint'(freeze_length)) begin
      release_now   = 1'b1;
      phase         = PHASE_RUN;
      next_snapshot = cycle + 1 + ((rand_below(3) == 0) ? 0 : longint'(rand_below(300)));
    end

    // Changes accepted in the previous cycle appear now
    change_now = pending_change;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (pending_change[i][j]) begin
          live_key[i][j] = pending_key[i][j];
        end
      end
    end
    pending_change = '0;

    // First cycle after a reset carries changes at once
    if (reset_prev) begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (i == 0 || chance(50)) begin
          live_key[i][0]   = random_key(weight_by_age, 1'b1);
          change_now[i][0] = 1'b1;
        end
      end
    end

    // Snapshot: either the cycle after a serve, or once the largest backlog
    // has come down to a chosen target
    if (phase == PHASE_RUN && !reset_now && !hold && !hold_prev && cycle >= next_snapshot
        && !list_bus.frozen) begin
      if ((!snapshot_on_serve && max_backlog_now() <= hold_target)
          || (snapshot_on_serve && slot_cycle == 2)) begin
        phase        = PHASE_HOLD;
        hold         = 1'b1;
        hold_start   = cycle;
        hold_backlog = max_backlog_now();
        holds++;
        snapshot_on_serve = chance(50);
        hold_target       = chance(50) ? BACKLOG_GOAL : int'(rand_below(BACKLOG_GOAL + 1));
      end
    end

    if (reset_now) begin
      reset_models();
      change_now = '0;
    end else begin
      // Dirty model for the next edge
      if (!list_bus.frozen) begin
        model_fetch(cycle);
      end
      model_dirty = model_dirty | change_now;
      for (int i = 0; i < N_PORTS; i++) begin
        if (model_dirty[i] != '0) begin
          input_moved[i] = 1'b1;
        end
      end

      // Changes accepted in this cycle, shown in the next
      if (!hold) begin
        if (frame_start && chance(FLOOD_PERCENT)) begin
          weight_by_age = !weight_by_age;
          floods++;
          for (int i = 0; i < N_PORTS; i++) begin
            for (int j = 0; j < N_PORTS; j++) begin
              if (live_key[i][j].nonempty) begin
                accept_change(i, j, random_key(weight_by_age, 1'b0));
              end else begin
                accept_change(i, j, '0);
              end
            end
          end
        end
        if (frame_start) begin
          report_percent = int'(rand_below(4)) * 33;
          sweep_percent  = int'(rand_below(4)) * 20;
          burst_percent  = int'(rand_below(2)) * 3;
        end
        for (int i = 0; i < N_PORTS; i++) begin
          if (!key_bus.backlog_full[i] && chance(report_percent)) begin
            accept_change(i, int'(rand_below(N_PORTS)), random_key(weight_by_age, 1'b1));
          end
          if (!key_bus.backlog_full[i] && chance(sweep_percent)) begin
            accept_change(i, int'(rand_below(N_PORTS)), random_key(weight_by_age, 1'b1));
          end
          if (serve_cycle && chance(SERVE_PERCENT)) begin
            accept_change(i, int'(rand_below(N_PORTS)), random_key(weight_by_age, 1'b1));
          end

          // Several changes of one input in one cycle, beyond what the VOQ
          // state sends, to test the dirty count at any pattern
          if (!key_bus.backlog_full[i] && chance(burst_percent)) begin
            int size;
            size = 2 + int'(rand_below(5));
            for (int k = 0; k < size; k++) begin
              accept_change(i, int'(rand_below(N_PORTS)), random_key(weight_by_age, 1'b1));
            end
          end
        end
      end

    end

    rst_n                  = !reset_now;
    key_bus.key            = live_key;
    key_bus.changed        = change_now;
    key_bus.hold           = hold;
    list_bus.release_lists = release_now;

    hold_prev              = hold;
    release_prev           = release_now;
    frozen_prev            = list_bus.frozen;
    reset_prev             = reset_now;
  endfunction

  initial begin
    if (!$value$plusargs("SEED=%s", seed_name)) begin
      seed_name = "plain_start";
    end
    if (!$value$plusargs("CYCLES=%d", run_cycles)) begin
      run_cycles = longint'(DEFAULT_CYCLES);
    end
    rng_state = hash_name(seed_name) | 64'd1;
    $display("tb_rz_weight_sorter: N_PORTS %0d, seed %s, %0d cycles", N_PORTS, seed_name,
             run_cycles);

    cycle             = 0;
    weight_by_age     = 1'b0;
    now_stamp         = FIRST_STAMP;
    report_percent    = 55;
    sweep_percent     = 25;
    burst_percent     = 0;
    snapshot_on_serve = 1'b0;
    hold_target       = BACKLOG_GOAL;
    forced_reset      = run_cycles * 2 / 5;
    holds             = 0;
    floods            = 0;
    resets            = 0;
    idle_checks       = 0;
    worst_drain       = 0;
    worst_drain_goal  = 0;
    max_backlog       = 0;
    for (int b = 0; b <= N_PORTS; b++) begin
      drains_at_backlog[b] = 0;
    end
    reset_models();

    // Reset
    rst_n                  = 1'b0;
    key_bus.key            = live_key;
    key_bus.changed        = '0;
    key_bus.hold           = 1'b0;
    list_bus.release_lists = 1'b0;
    hold_prev              = 1'b0;
    release_prev           = 1'b0;
    frozen_prev            = 1'b0;
    reset_prev             = 1'b1;
    reset_left             = 0;
    repeat (3) @(posedge clk);

    // Main loop: check at the falling edge, then drive the next inputs
    for (cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_outputs();
      drive_inputs();
    end

    // Summary
    $display("holds %0d, floods %0d, resets %0d, idle checks %0d, largest backlog %0d", holds,
             floods, resets, idle_checks, max_backlog);
    for (int b = 0; b <= N_PORTS; b++) begin
      if (drains_at_backlog[b] > 0) begin
        $display("  drains at backlog %0d: %0d", b, drains_at_backlog[b]);
      end
    end
    $display("worst drain %0d cycles at backlog <= %0d (limit %0d), %0d cycles overall",
             worst_drain_goal, DRAIN_BACKLOG, DRAIN_LIMIT, worst_drain);
    $display("FIGURE sorter_drain_cycles_n%0d=%0d", N_PORTS, worst_drain_goal);

    if (drains_at_backlog[BACKLOG_GOAL] == 0) begin
      $fatal(1, "no hold started at backlog %0d", BACKLOG_GOAL);
    end
    if (floods == 0 || resets == 0 || idle_checks == 0 || max_backlog < BACKLOG_LIMIT) begin
      $fatal(1, "stimulus did not reach floods, resets, idle lists and a full backlog");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("CYCLES=%d", limit)) begin
      limit = DEFAULT_CYCLES;
    end
    repeat (limit + 100) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", limit + 100);
  end

endmodule
