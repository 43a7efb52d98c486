// =============================================================================
// rz_lc_tb_pkg.sv : Line-card testbench types, helpers and shared state
// =============================================================================

package rz_lc_tb_pkg;

  import rz_lc_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int CLK_PERIOD = 10;
  localparam int RESET_CYCLES = 6;
  localparam int MIN_SLOT_LEN = 16;
  localparam int OCC_MAX = 65535;
  localparam int DEQ_LATENCY_TARGET = 6;

  localparam int CELL_FREE = 0;
  localparam int CELL_QUEUED = 1;
  localparam int CELL_HELD = 2;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  // Rising edges so far, which is also the number of the cycle in progress
  function automatic longint now();
    return longint'(($time + CLK_PERIOD / 2) / CLK_PERIOD);
  endfunction

  // ---------------------------------------------------------------------------
  // Stamps
  // ---------------------------------------------------------------------------
  localparam int NO_STAMP = -1;

  // Stamp a is older than stamp b when b - a lies in 1 to 2^16 - 1 modulo 2^17
  function automatic bit stamp_older(int a, int b);
    int diff;
    diff = (b - a) & ((1 << STAMP_W) - 1);
    return diff >= 1 && diff < (1 << (STAMP_W - 1));
  endfunction

  typedef struct {
    longint cycle;
    int     output_index;
    int     stamp;
  } departure_t;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  typedef longint unsigned word64_t;

  // Splitmix64 keeps every stream independent of process scheduling.
  class rz_lc_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'(next() % word64_t'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int value);
      return below(100) < value;
    endfunction
  endclass

  // FNV-1a over the readable seed name
  function automatic longint unsigned hash_name(string name);
    longint unsigned h;
    h = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      h = (h ^ word64_t'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    return h;
  endfunction

  function automatic longint unsigned stream_seed(longint unsigned base, int stream);
    return base ^ (64'hD6E8_FEB8_6659_FD93 * word64_t'(stream + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------
  function automatic logic [APB_ADDR_W-1:0] class_addr(int class_index, int offset);
    return LC_REG_CLASS_BASE + APB_ADDR_W'(CLASS_STRIDE * class_index + offset);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int index);
    return LC_REG_COUNTER_BASE + APB_ADDR_W'(4 * index);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] class_drop_addr(int class_index);
    return LC_REG_CLASS_DROP_BASE + APB_ADDR_W'(4 * class_index);
  endfunction

  function automatic logic [31:0] class_ctrl_word(bit lossless, bit strict, int alpha, int weight);
    logic [31:0] word;
    word = '0;
    word[CLASS_LOSSLESS_BIT] = lossless;
    word[CLASS_STRICT_BIT] = strict;
    word[CLASS_ALPHA_LSB+:ALPHA_W] = ALPHA_W'(alpha);
    word[CLASS_WEIGHT_LSB+:WEIGHT_W] = WEIGHT_W'(weight);
    return word;
  endfunction

  // T = ALPHA x free shared pool, by shift and truncated
  function automatic longint threshold(int alpha_code, longint pool);
    if (pool <= 0) return 0;
    if (alpha_code >= ALPHA_ONE) return pool << (alpha_code - ALPHA_ONE);
    return pool >> (ALPHA_ONE - alpha_code);
  endfunction

  // ---------------------------------------------------------------------------
  // Shared state of the testbench
  // ---------------------------------------------------------------------------
  // Knobs are set by the test sequences and read every cycle by the models.
  // Results and counts flow back the same way.
  class rz_lc_tb_env;
    longint unsigned seed;
    int              errors;
    longint          run_start;

    // Enqueue sources
    bit              source_on;
    int              source_percent;
    bit              obey_pause;
    int              pause_delay;
    int              source_mask;
    int              class_mask;
    int              output_low;
    int              output_high;
    int              send_budget;
    bit              lossless_class      [];

    // Release model
    bit              release_on;
    int              release_min_delay;
    int              release_max_delay;
    int              corrupt_requests;
    int              duplicate_requests;

    // Scheduler model
    bit              grant_on;
    int              slot_len;
    int              tready_percent;
    bit              resync_request;
    int              manual_grants       [$ ];
    int              grant_lo;
    int              grant_hi;

    // Counts from the models
    longint          accepted;
    longint          responses;
    longint          admitted;
    longint          dropped_by_reason   [8 ];
    longint          dropped_by_class    [];
    longint          lossless_drops;
    longint          dequeued;
    longint          flushed;
    longint          released;
    longint          release_errors;
    longint          grants;
    longint          manual_issued;
    longint          bad_reports;
    longint          resyncs_accepted;
    longint          reports_accepted;
    longint          pause_rises;
    longint          arrival_sum;
    longint          discard_sum;
    longint          head_reports;
    longint          manual_cycles       [$ ];
    longint          flush_write_cycle;
    int              pg_cells            [];
    bit              first_cycle_traffic;
    int              queued;
    int              held;
    int              pending_releases;
    int              occupancy_total;
    int              queue_length        [];
    int              output_cells        [];
    int              grant_wait          [];
    longint          grant_cycles        []   [$];
    int              head_stamp          [];
    departure_t      departures          [$ ];

    // Measured figures
    longint          deq_latency_max;
    longint          report_latency_max;
    longint          report_changes;
    longint          head_latency_max;
    longint          head_sent;
    longint          stamp_checks;
    longint          stale_age_max;
    longint          stale_unowed_max;
    longint          deq_window_count;
    longint          enq_window_count;
    bit              measure_window;

    function new();
      errors = 0;
    endfunction

    function void size(int n_outputs, int n_classes);
      lossless_class = new[n_classes];
      dropped_by_class = new[n_classes];
      queue_length = new[n_outputs * n_classes];
      output_cells = new[n_outputs];
      grant_wait = new[n_outputs];
      grant_cycles = new[n_outputs];
      head_stamp = new[n_outputs];
      foreach (head_stamp[j]) head_stamp[j] = NO_STAMP;
      pg_cells = new[n_classes * 64];
      defaults();
    endfunction

    function void defaults();
      source_on = 0;
      source_percent = 100;
      obey_pause = 1;
      pause_delay = 4;
      source_mask = 32'hFFFF_FFFF;
      class_mask = 32'hFFFF_FFFF;
      output_low = 0;
      output_high = 0;
      send_budget = -1;
      release_on = 1;
      release_min_delay = 1;
      release_max_delay = 20;
      corrupt_requests = 0;
      duplicate_requests = 0;
      grant_on = 1;
      slot_len = MIN_SLOT_LEN;
      tready_percent = 100;
      resync_request = 0;
      grant_lo = 0;
      grant_hi = -1;
      measure_window = 0;
      foreach (lossless_class[c]) lossless_class[c] = 0;
    endfunction

    // Counts kept over a reset of the block
    function void clear_counts();
      accepted  = 0;
      responses = 0;
      admitted  = 0;
      foreach (dropped_by_reason[r]) dropped_by_reason[r] = 0;
      foreach (dropped_by_class[c]) dropped_by_class[c] = 0;
      lossless_drops = 0;
      dequeued = 0;
      flushed = 0;
      released = 0;
      release_errors = 0;
      grants = 0;
      pause_rises = 0;
      arrival_sum = 0;
      discard_sum = 0;
      head_reports = 0;
      reports_accepted = 0;
      resyncs_accepted = 0;
      manual_issued = 0;
      flush_write_cycle = -1;
      manual_cycles.delete();
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR cycle %0d: %s", now() - 1, text);
    endfunction
  endclass

  rz_lc_tb_env shared_env;

  function automatic rz_lc_tb_env env();
    if (shared_env == null) shared_env = new();
    return shared_env;
  endfunction

endpackage
