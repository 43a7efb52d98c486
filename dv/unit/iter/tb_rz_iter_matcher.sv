// =============================================================================
// tb_rz_iter_matcher.sv : iterative matcher unit testbench
// =============================================================================

module tb_rz_iter_matcher;
  import rz_pkg::*;

  parameter int N_PORTS = 16;

  localparam int PORT_W = $clog2(N_PORTS);
  localparam int ITERATIONS = $clog2(N_PORTS);
  localparam int BOUND = rz_iter_bound(ITERATIONS);
  localparam int ROUNDS = (N_PORTS >= 64) ? 40 : (N_PORTS >= 16) ? 150 : 300;
  localparam int WATCHDOG = 400_000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Model constants, typed in from the datasheet
  localparam logic [31:0] MODEL_TAPS = 32'h8020_0003;
  localparam int MODEL_STAMP_W = 17;
  localparam int MODEL_SAT_AGE = 61440;
  localparam int MODEL_FIELDS = 8;
  localparam int MODEL_FIELD_W = 4;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_matrix_t;
  typedef logic [N_PORTS-1:0] port_mask_t;

  typedef struct packed {
    logic [N_PORTS-1:0]             valid;
    logic [N_PORTS-1:0][PORT_W-1:0] output_of;
  } matching_t;

  typedef struct {
    matching_t   expected;
    key_matrix_t keys;
    port_mask_t  in_busy;
    port_mask_t  out_busy;
    longint      snap_cycle;
    longint      abandon_cycle;
    bit          equal_keys;
  } pending_t;

  typedef enum {
    STYLE_EQUAL,
    STYLE_LEVELS,
    STYLE_SPARSE,
    STYLE_EMPTY,
    STYLE_URGENT,
    STYLE_SATURATED,
    STYLE_WRAP,
    STYLE_MIXED_WEIGHT,
    STYLE_OCC_EDGE
  } style_e;

  typedef enum {
    FLOW_PLAIN,
    FLOW_SEED_RELOAD,
    FLOW_RESTART,
    FLOW_RESET,
    FLOW_SEED_REPEAT
  } flow_e;

  typedef struct {
    string       name;
    style_e      style;
    flow_e       flow_kind;
    int          density;
    int          in_busy_pct;
    int          out_busy_pct;
    logic [31:0] seed;
  } scenario_t;

  // ---------------------------------------------------------------------------
  // Stimulus generator
  // ---------------------------------------------------------------------------
  class stimulus;
    int unsigned state;

    // FNV-1a of a name, so every stimulus seed has a readable name
    function void seed_from(input string name);
      state = 32'h811C_9DC5;
      for (int index = 0; index < name.len(); index++) begin
        state = (state ^ int'(name[index])) * 32'h0100_0193;
      end
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(input int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(input int percent);
      return below(100) < percent;
    endfunction

    function rz_key_t length_key(input int occupancy);
      rz_key_t key;
      key          = '0;
      key.nonempty = 1'b1;
      key.value    = STAMP_W'(occupancy);
      return key;
    endfunction

    function rz_key_t stamp_key(input bit urgent, input bit saturated, input int base,
                                input int age);
      rz_key_t key;
      key           = '0;
      key.nonempty  = 1'b1;
      key.urgent    = urgent;
      key.by_stamp  = 1'b1;
      key.saturated = saturated;
      key.value     = saturated ? STAMP_W'(next()) : STAMP_W'(base - age);
      return key;
    endfunction

    // Keys follow the datasheet field rules; unsaturated stamps stay inside
    // one SAT_AGE window so that the key order is total.
    function rz_key_t key_of(input style_e style, input int base);
      case (style)
        STYLE_EQUAL:  return length_key(7);
        STYLE_LEVELS: return length_key(1 + below(3));
        STYLE_SPARSE: return length_key(1 + below(65535));
        STYLE_EMPTY:  return '0;
        STYLE_URGENT: begin
          if (chance(30)) return stamp_key(1'b1, chance(10), base, below(8));
          return length_key(1 + below(4));
        end
        STYLE_SATURATED: begin
          return
              stamp_key(chance(15), chance(25), base, chance(50) ? below(4) : below(MODEL_SAT_AGE));
        end
        STYLE_WRAP:   return stamp_key(chance(10), 1'b0, base, below(MODEL_SAT_AGE));
        STYLE_MIXED_WEIGHT: begin
          if (chance(50)) return stamp_key(1'b0, chance(10), base, below(16));
          return length_key(1 + below(16));
        end
        default: begin
          case (below(
              3
          ))
            0:       return length_key(65535);
            1:       return length_key(65534);
            default: return length_key(1);
          endcase
        end
      endcase
    endfunction

    function key_matrix_t matrix(input style_e style, input int density);
      key_matrix_t keys;
      int          base;
      // Wrap cases put the newest stamp just past zero
      base = (style == STYLE_WRAP) ? below(64) : below(1 << MODEL_STAMP_W);
      for (int in_port = 0; in_port < N_PORTS; in_port++) begin
        for (int out_port = 0; out_port < N_PORTS; out_port++) begin
          keys[in_port][out_port] = (style != STYLE_EMPTY && chance(density)) ?
              key_of(style, base) : '0;
        end
      end
      return keys;
    endfunction

    function port_mask_t busy(input int percent);
      port_mask_t mask;
      for (int port = 0; port < N_PORTS; port++) begin
        mask[port] = chance(percent);
      end
      return mask;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class reference;
    logic [31:0] lfsr;

    // Key order of the datasheet, section 5.2
    function bit greater(input rz_key_t a, input rz_key_t b);
      logic [MODEL_STAMP_W-1:0] gap;
      if (!a.nonempty || !b.nonempty) return a.nonempty && !b.nonempty;
      if (a.urgent != b.urgent) return a.urgent;
      if (a.by_stamp != b.by_stamp) return a.by_stamp;
      if (a.by_stamp) begin
        if (a.saturated || b.saturated) return a.saturated && !b.saturated;
        gap = b.value - a.value;
        return (gap >= 1) && (gap <= (1 << (MODEL_STAMP_W - 1)) - 1);
      end
      return a.value > b.value;
    endfunction

    function logic [31:0] step(input logic [31:0] state);
      return {1'b0, state[31:1]} ^ (state[0] ? MODEL_TAPS : 32'h0);
    endfunction

    function int field(input logic [31:0] state, input int in_port, input int out_port);
      int q;
      q = (in_port + out_port) % MODEL_FIELDS;
      return int'(state[MODEL_FIELD_W*q+:MODEL_FIELD_W]);
    endfunction

    function bit better(input rz_key_t a, input int a_random, input rz_key_t b, input int b_random);
      return greater(a, b) || (!greater(b, a) && (a_random > b_random));
    endfunction

    function matching_t match(input key_matrix_t keys, input port_mask_t in_busy,
                              input port_mask_t out_busy);
      matching_t        matching;
      bit               in_free      [N_PORTS];
      bit               out_free     [N_PORTS];
      int               granted      [N_PORTS];
      int               best;
      logic      [31:0] grant_state;
      logic      [31:0] accept_state;

      matching = '0;
      for (int port = 0; port < N_PORTS; port++) begin
        in_free[port]  = !in_busy[port];
        out_free[port] = !out_busy[port];
      end

      for (int iteration = 0; iteration < ITERATIONS; iteration++) begin
        grant_state  = lfsr;
        accept_state = step(grant_state);
        lfsr         = step(accept_state);

        // Grant
        for (int out_port = 0; out_port < N_PORTS; out_port++) begin
          granted[out_port] = -1;
          if (out_free[out_port]) begin
            for (int in_port = 0; in_port < N_PORTS; in_port++) begin
              if (in_free[in_port] && keys[in_port][out_port].nonempty) begin
                if (granted[out_port] < 0 || better(
                        keys[in_port][out_port],
                        field(
                            grant_state, in_port, out_port
                        ),
                        keys[granted[out_port]][out_port],
                        field(
                            grant_state, granted[out_port], out_port)
                    )) begin
                  granted[out_port] = in_port;
                end
              end
            end
          end
        end

        // Accept
        for (int in_port = 0; in_port < N_PORTS; in_port++) begin
          best = -1;
          for (int out_port = 0; out_port < N_PORTS; out_port++) begin
            if (granted[out_port] == in_port) begin
              if (best < 0 || better(
                      keys[in_port][out_port],
                      field(
                          accept_state, in_port, out_port
                      ),
                      keys[in_port][best],
                      field(
                          accept_state, in_port, best)
                  )) begin
                best = out_port;
              end
            end
          end
          if (best >= 0) begin
            matching.valid[in_port]     = 1'b1;
            matching.output_of[in_port] = PORT_W'(best);
            in_free[in_port]            = 1'b0;
            out_free[best]              = 1'b0;
          end
        end
      end
      return matching;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  class scoreboard;
    int checked;
    int pairs;
    int worst_latency;
    int partner_count [N_PORTS];

    // Returns an empty string when the result is right
    function string check(input pending_t item, input matching_t got, input int latency);
      port_mask_t used;
      int         partner;

      if (latency > BOUND) return $sformatf("latency %0d above the bound %0d", latency, BOUND);
      if (latency > worst_latency) worst_latency = latency;

      // Shape, whatever the model says
      used = '0;
      for (int port = 0; port < N_PORTS; port++) begin
        if (got.valid[port]) begin
          partner = int'(got.output_of[port]);
          if (used[partner]) return $sformatf("output %0d matched twice", partner);
          if (item.in_busy[port]) return $sformatf("busy input %0d matched", port);
          if (item.out_busy[partner]) return $sformatf("busy output %0d matched", partner);
          if (!item.keys[port][partner].nonempty) begin
            return $sformatf("pair (%0d, %0d) matched on an empty VOQ", port, partner);
          end
          used[partner] = 1'b1;
        end
      end

      // Model
      for (int port = 0; port < N_PORTS; port++) begin
        if (got.valid[port] != item.expected.valid[port] ||
            (got.valid[port] && got.output_of[port] != item.expected.output_of[port])) begin
          return $sformatf(
              "input %0d: got %0b/%0d, model %0b/%0d",
              port,
              got.valid[port],
              got.output_of[port],
              item.expected.valid[port],
              item.expected.output_of[port]
          );
        end
        if (got.valid[port]) pairs++;
      end

      if (item.equal_keys && got.valid[0]) partner_count[got.output_of[0]]++;
      checked++;
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rz_cfg_if cfg_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) result_bus ();

  rz_iter_matcher #(
      .N_PORTS(N_PORTS)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus.unit),
      .snap  (snap_bus.unit),
      .keys  (key_bus.reader),
      .result(result_bus.matcher)
  );

  stimulus   gen;
  reference  model;
  scoreboard board;
  pending_t  pending[$];

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    string     verdict;
    matching_t got;
    if (!rst_n) begin
      pending.delete();
    end else begin
      while (pending.size() > 0 && pending[0].abandon_cycle < cycle) begin
        void'(pending.pop_front());
      end
      if (result_bus.valid) begin
        if (pending.size() == 0) $fatal(1, "FAIL at cycle %0d: result without a snapshot", cycle);
        got.valid     = result_bus.match_valid;
        got.output_of = result_bus.match_output;
        verdict       = board.check(pending[0], got, int'(cycle - pending[0].snap_cycle));
        if (verdict != "") $fatal(1, "FAIL at cycle %0d: %s", cycle, verdict);
        void'(pending.pop_front());
      end
      if (pending.size() > 0 && pending[0].abandon_cycle == NEVER &&
          cycle - pending[0].snap_cycle >= longint'(BOUND)) begin
        $fatal(1, "FAIL at cycle %0d: no result %0d cycles after the snapshot", cycle, BOUND);
      end
    end
    cycle <= cycle + 1;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG);
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  key_matrix_t noise_keys;

  // Cycles around the capture show other keys, busy masks and foreign snapshots
  task automatic idle_cycle();
    @(negedge clk);
    snap_bus.snap     = gen.chance(4);
    snap_bus.mode     = gen.chance(50) ? MODE_GREEDY : MODE_ASYNC;
    snap_bus.in_busy  = gen.busy(50);
    snap_bus.out_busy = gen.busy(50);
    key_bus.key       = gen.chance(50) ? noise_keys : ~noise_keys;
  endtask

  function automatic void set_seed(input logic [31:0] seed);
    if (seed != cfg_bus.cfg.lfsr_seed) model.lfsr = seed;
    cfg_bus.cfg.lfsr_seed = seed;
  endfunction

  // Drives cycles S and S + 1 of one snapshot, starting at a negedge
  task automatic snapshot(input key_matrix_t keys, input port_mask_t in_busy,
                          input port_mask_t out_busy, input bit equal_keys);
    pending_t item;
    foreach (pending[index]) begin
      if (pending[index].abandon_cycle == NEVER) pending[index].abandon_cycle = cycle;
    end
    snap_bus.snap      = 1'b1;
    snap_bus.mode      = MODE_ITER;
    snap_bus.in_busy   = in_busy;
    snap_bus.out_busy  = out_busy;
    key_bus.key        = noise_keys;

    item.keys          = keys;
    item.in_busy       = in_busy;
    item.out_busy      = out_busy;
    item.snap_cycle    = cycle;
    item.abandon_cycle = NEVER;
    item.equal_keys    = equal_keys;
    item.expected      = model.match(keys, in_busy, out_busy);
    pending.push_back(item);

    @(negedge clk);
    snap_bus.snap     = 1'b0;
    snap_bus.in_busy  = ~in_busy;
    snap_bus.out_busy = gen.busy(50);
    key_bus.key       = keys;
  endtask

  // Idles until the last result shows; optionally stops in its valid cycle
  task automatic drain(input bit stop_in_valid);
    forever begin
      idle_cycle();
      if (pending.size() == 0) break;
      if (stop_in_valid && result_bus.valid && pending.size() == 1) break;
    end
  endtask

  task automatic apply_reset(input int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold_cycles) @(negedge clk);
    rst_n      = 1'b1;
    model.lfsr = cfg_bus.cfg.lfsr_seed;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  localparam logic [31:0] SEED_RESET = 32'h0000_0001;
  localparam logic [31:0] SEED_ALPHA = 32'hACE1_2468;
  localparam logic [31:0] SEED_BRAVO = 32'h1357_9BDF;
  localparam logic [31:0] SEED_CHARLIE = 32'hDEAD_BEEF;
  localparam logic [31:0] SEED_DELTA = 32'h8000_0000;
  localparam logic [31:0] SEED_ECHO = 32'hFFFF_FFFF;

  task automatic run_plain(input scenario_t scenario, input int rounds);
    int choice;
    for (int round = 0; round < rounds; round++) begin
      drain(gen.chance(20));
      repeat (gen.below(6)) idle_cycle();
      if (scenario.flow_kind == FLOW_SEED_RELOAD) begin
        choice = gen.below(4);
        case (choice)
          0:       set_seed(SEED_ALPHA);
          1:       set_seed(SEED_BRAVO);
          2:       set_seed(SEED_DELTA);
          default: set_seed(32'(gen.next() | 1));
        endcase
        repeat (gen.below(3)) idle_cycle();
      end
      snapshot(gen.matrix(scenario.style, scenario.density), gen.busy(scenario.in_busy_pct),
               gen.busy(scenario.out_busy_pct), scenario.style == STYLE_EQUAL);
    end
    drain(1'b0);
  endtask

  // A second snapshot, with a new seed, lands while the first is running
  task automatic run_restart(input scenario_t scenario, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      drain(1'b0);
      snapshot(gen.matrix(scenario.style, scenario.density), gen.busy(scenario.in_busy_pct),
               gen.busy(scenario.out_busy_pct), 1'b0);
      repeat (gen.below(BOUND - 2)) idle_cycle();
      set_seed((round % 2 == 0) ? SEED_CHARLIE : SEED_ECHO);
      snapshot(gen.matrix(scenario.style, scenario.density), gen.busy(scenario.in_busy_pct),
               gen.busy(scenario.out_busy_pct), 1'b0);
    end
    drain(1'b0);
  endtask

  // Reset in mid-matching, then a snapshot in the first cycle after reset
  task automatic run_reset(input scenario_t scenario, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      drain(1'b0);
      snapshot(gen.matrix(scenario.style, scenario.density), gen.busy(scenario.in_busy_pct),
               gen.busy(scenario.out_busy_pct), 1'b0);
      repeat (gen.below(BOUND - 2)) idle_cycle();
      apply_reset(1 + gen.below(3));
      snapshot(gen.matrix(scenario.style, scenario.density), gen.busy(scenario.in_busy_pct),
               gen.busy(scenario.out_busy_pct), 1'b0);
    end
    drain(1'b0);
  endtask

  // Reloading a seed must repeat a matching exactly, model aside
  task automatic run_seed_repeat(input scenario_t scenario, input int rounds);
    key_matrix_t keys;
    port_mask_t  in_busy;
    port_mask_t  out_busy;
    matching_t   first;
    int          others;
    for (int round = 0; round < rounds; round++) begin
      keys     = gen.matrix(scenario.style, scenario.density);
      in_busy  = gen.busy(scenario.in_busy_pct);
      out_busy = gen.busy(scenario.out_busy_pct);
      drain(1'b0);
      set_seed(SEED_ALPHA ^ 32'(round));
      idle_cycle();
      snapshot(keys, in_busy, out_busy, 1'b0);
      while (!result_bus.valid) idle_cycle();
      first = {result_bus.match_valid, result_bus.match_output};
      drain(1'b0);
      others = 1 + gen.below(3);
      repeat (others) begin
        snapshot(gen.matrix(scenario.style, scenario.density), '0, '0, 1'b0);
        drain(1'b0);
      end
      set_seed(SEED_BRAVO);
      idle_cycle();
      set_seed(SEED_ALPHA ^ 32'(round));
      idle_cycle();
      snapshot(keys, in_busy, out_busy, 1'b0);
      while (!result_bus.valid) idle_cycle();
      if ({result_bus.match_valid, result_bus.match_output} != first) begin
        $fatal(1, "FAIL at cycle %0d: seed reload did not repeat the matching", cycle);
      end
    end
    drain(1'b0);
  endtask

  task automatic run_scenario(input scenario_t scenario);
    int rounds;
    int checked_before;
    gen.seed_from(scenario.name);
    checked_before = board.checked;
    rounds = (scenario.flow_kind == FLOW_PLAIN || scenario.flow_kind == FLOW_SEED_RELOAD) ?
        ROUNDS : ROUNDS / 4 + 1;
    noise_keys = gen.matrix(STYLE_LEVELS, 60);
    @(negedge clk);
    set_seed(scenario.seed);
    case (scenario.flow_kind)
      FLOW_RESTART:     run_restart(scenario, rounds);
      FLOW_RESET:       run_reset(scenario, rounds);
      FLOW_SEED_REPEAT: run_seed_repeat(scenario, rounds);
      default:          run_plain(scenario, rounds);
    endcase
    $display("  %s: %0d matchings", scenario.name, board.checked - checked_before);
  endtask

  scenario_t scenarios[$];

  initial begin : main
    int distinct;

    gen = new();
    model = new();
    board = new();

    scenarios = '{
        '{"equal_keys_full", STYLE_EQUAL, FLOW_PLAIN, 100, 0, 0, SEED_ALPHA},
        '{"equal_keys_busy", STYLE_EQUAL, FLOW_PLAIN, 100, 25, 25, SEED_BRAVO},
        '{"few_levels", STYLE_LEVELS, FLOW_PLAIN, 70, 10, 10, SEED_CHARLIE},
        '{"sparse_occupancy", STYLE_SPARSE, FLOW_PLAIN, 10, 5, 5, SEED_ALPHA},
        '{"all_empty", STYLE_EMPTY, FLOW_PLAIN, 0, 0, 0, SEED_RESET},
        '{"all_busy", STYLE_EQUAL, FLOW_PLAIN, 100, 100, 100, SEED_BRAVO},
        '{"urgent_mix", STYLE_URGENT, FLOW_PLAIN, 80, 10, 10, SEED_DELTA},
        '{"saturated_mix", STYLE_SATURATED, FLOW_PLAIN, 80, 10, 10, SEED_ECHO},
        '{"stamp_wrap", STYLE_WRAP, FLOW_PLAIN, 90, 0, 10, SEED_CHARLIE},
        '{"weight_change", STYLE_MIXED_WEIGHT, FLOW_PLAIN, 90, 10, 0, SEED_ALPHA},
        '{"occupancy_edges", STYLE_OCC_EDGE, FLOW_PLAIN, 100, 5, 5, SEED_BRAVO},
        '{"seed_reload", STYLE_LEVELS, FLOW_SEED_RELOAD, 80, 10, 10, SEED_CHARLIE},
        '{"seed_repeat", STYLE_EQUAL, FLOW_SEED_REPEAT, 90, 10, 10, SEED_ALPHA},
        '{"restart", STYLE_LEVELS, FLOW_RESTART, 70, 10, 10, SEED_DELTA},
        '{"reset_mid_matching", STYLE_URGENT, FLOW_RESET, 80, 10, 10, SEED_ECHO}
    };

    cycle = 0;
    cfg_bus.cfg = CFG_RESET;
    cfg_bus.cfg.mode = MODE_ITER;
    cfg_bus.cfg.enable = 1'b1;
    cfg_bus.slot_start = 1'b0;
    cfg_bus.slot_count = '0;
    cfg_bus.frame_start = 1'b0;
    key_bus.changed = '0;
    key_bus.hold = 1'b0;
    key_bus.backlog_full = '0;
    key_bus.drained = 1'b0;
    snap_bus.snap = 1'b0;
    snap_bus.mode = MODE_GREEDY;
    snap_bus.in_busy = '0;
    snap_bus.out_busy = '0;
    for (int row = 0; row < N_PORTS; row++) begin
      key_bus.key[row] = '0;
      noise_keys[row]  = '0;
    end
    rst_n      = 1'b0;
    model.lfsr = CFG_RESET.lfsr_seed;

    $display("tb_rz_iter_matcher: N_PORTS %0d, ITERATIONS %0d, bound %0d cycles", N_PORTS,
             ITERATIONS, BOUND);
    apply_reset(4);

    foreach (scenarios[index]) run_scenario(scenarios[index]);

    // Equal keys: the random fields must move input 0 across its outputs
    distinct = 0;
    for (int port = 0; port < N_PORTS; port++) begin
      if (board.partner_count[port] > 0) distinct++;
    end
    $display("  input 0 partners under equal keys: %0d distinct outputs", distinct);
    if (distinct < ((N_PORTS < 4) ? N_PORTS : 4)) begin
      $fatal(1, "FAIL: equal keys did not spread over the outputs of input 0");
    end

    $display("tb_rz_iter_matcher: %0d matchings, %0d pairs, worst latency %0d of %0d cycles",
             board.checked, board.pairs, board.worst_latency, BOUND);
    $display("TEST PASSED");
    $finish;
  end

endmodule
