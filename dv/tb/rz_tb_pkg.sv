// =============================================================================
// rz_tb_pkg.sv : Shared testbench types, constants and helpers
// =============================================================================

package rz_tb_pkg;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Datasheet constants
  // ---------------------------------------------------------------------------
  localparam int MAX_PORTS = 64;
  localparam int REG_ADDR_W = 12;
  localparam int REPORT_W = 32;
  localparam int SLOT_W = 17;
  localparam int CMD_TAG_W = 6;
  localparam int TAG_COUNT = 64;
  localparam int OCC_W = 16;
  localparam int OCC_MAX = 65535;
  localparam int MIN_SLOT_LEN = 16;
  localparam int SAT_AGE = 61440;
  localparam logic [31:0] ID_VALUE = 32'h525A_0100;

  // Clock period of the testbench in time units
  localparam int CLK_PERIOD = 10;

  // ---------------------------------------------------------------------------
  // Report format
  // ---------------------------------------------------------------------------
  localparam logic [2:0] KIND_ARRIVAL = 3'd0;
  localparam logic [2:0] KIND_DISCARD = 3'd1;
  localparam logic [2:0] KIND_HEAD = 3'd2;
  localparam logic [2:0] KIND_RESYNC = 3'd3;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_COMMAND = 12'h00C;
  localparam logic [11:0] REG_SLOT_LEN = 12'h010;
  localparam logic [11:0] REG_FRAME_LEN = 12'h014;
  localparam logic [11:0] REG_GUARD_LEN = 12'h018;
  localparam logic [11:0] REG_LOOKAHEAD = 12'h01C;
  localparam logic [11:0] REG_THRESHOLD = 12'h020;
  localparam logic [11:0] REG_SERVICE_CAP = 12'h024;
  localparam logic [11:0] REG_AGE_LIMIT = 12'h028;
  localparam logic [11:0] REG_ACK_TIMEOUT = 12'h02C;
  localparam logic [11:0] REG_LFSR_SEED = 12'h030;
  localparam logic [11:0] ACT_OFFSET = 12'h040;
  localparam logic [11:0] REG_ERR_STATUS = 12'h080;
  localparam logic [11:0] REG_ERR_IRQ_EN = 12'h084;
  localparam logic [11:0] REG_UNDERFLOW_CAPTURE = 12'h088;
  localparam logic [11:0] REG_STATUS = 12'h08C;
  localparam logic [11:0] REG_COUNTER_BASE = 12'h100;

  localparam logic [31:0] COMMAND_RESEND = 32'h1;
  localparam logic [31:0] COMMAND_CLEAR_COUNTERS = 32'h2;

  localparam int MODE_GREEDY = 0;
  localparam int MODE_ITERATIVE = 1;
  localparam int MODE_ASYNC = 2;

  localparam int WEIGHT_LENGTH = 0;
  localparam int WEIGHT_AGE = 1;

  // Error bits and counters
  localparam int ERR_UNDERFLOW = 0;
  localparam int ERR_OVERFLOW = 1;
  localparam int ERR_BAD_REPORT = 2;
  localparam int ERR_STALE_GRANT = 3;
  localparam int ERR_LATE_MATCHING = 4;
  localparam int ERR_LATE_ACK = 5;
  localparam int ERR_ACK_TIMEOUT = 6;
  localparam int ERR_BAD_ACK = 7;
  localparam int ERR_SKIPPED_ACK = 8;
  localparam int ERR_CFG = 9;
  localparam int ERR_COUNT = 10;

  localparam int CNT_FRAMES = 0;
  localparam int CNT_MATCHINGS = 1;
  localparam int CNT_MATCHED_PAIRS = 2;
  localparam int CNT_GRANTS = 3;
  localparam int CNT_COMMANDS = 4;
  localparam int CNT_ACKS = 5;
  localparam int CNT_RELEASES = 6;
  localparam int CNT_CAP_EXPIRIES = 7;
  localparam int CNT_LATE_MATCHINGS = 8;
  localparam int CNT_STALE_GRANTS = 9;
  localparam int CNT_UNDERFLOWS = 10;
  localparam int CNT_OVERFLOWS = 11;
  localparam int CNT_BAD_REPORTS = 12;
  localparam int CNT_LATE_ACKS = 13;
  localparam int CNT_ACK_TIMEOUTS = 14;
  localparam int CNT_BAD_ACKS = 15;
  localparam int CNT_SKIPPED_ACKS = 16;
  localparam int CNT_CFG_ERRORS = 17;
  localparam int COUNTER_COUNT = 18;

  // Counter of every error bit, in bit order
  localparam int ERROR_COUNTER[ERR_COUNT] = '{
      CNT_UNDERFLOWS,
      CNT_OVERFLOWS,
      CNT_BAD_REPORTS,
      CNT_STALE_GRANTS,
      CNT_LATE_MATCHINGS,
      CNT_LATE_ACKS,
      CNT_ACK_TIMEOUTS,
      CNT_BAD_ACKS,
      CNT_SKIPPED_ACKS,
      CNT_CFG_ERRORS
  };

  function automatic logic [11:0] counter_addr(int index);
    return REG_COUNTER_BASE + 12'(4 * index);
  endfunction

  function automatic string counter_name(int index);
    string names[COUNTER_COUNT] = '{
        "FRAMES",
        "MATCHINGS",
        "MATCHED_PAIRS",
        "GRANTS",
        "COMMANDS",
        "ACKS",
        "RELEASES",
        "CAP_EXPIRIES",
        "LATE_MATCHINGS",
        "STALE_GRANTS",
        "UNDERFLOWS",
        "OVERFLOWS",
        "BAD_REPORTS",
        "LATE_ACKS",
        "ACK_TIMEOUTS",
        "BAD_ACKS",
        "SKIPPED_ACKS",
        "CFG_ERRORS"
    };
    return names[index];
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration set
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        enable;
    logic [1:0]  mode;
    logic        weight;
    logic [15:0] slot_len;
    logic [15:0] frame_len;
    logic [15:0] guard_len;
    logic [15:0] lookahead;
    logic [15:0] threshold;
    logic [15:0] service_cap;
    logic [15:0] age_limit;
    logic [15:0] ack_timeout;
    logic [31:0] lfsr_seed;
  } cfg_t;

  function automatic cfg_t cfg_reset_value();
    cfg_t cfg;
    cfg.enable = 1'b0;
    cfg.mode = 2'd0;
    cfg.weight = 1'b0;
    cfg.slot_len = 16'd16;
    cfg.frame_len = 16'd200;
    cfg.guard_len = 16'd10;
    cfg.lookahead = 16'd17;
    cfg.threshold = 16'd0;
    cfg.service_cap = 16'd64;
    cfg.age_limit = 16'd4096;
    cfg.ack_timeout = 16'd32;
    cfg.lfsr_seed = 32'h1;
    return cfg;
  endfunction

  function automatic bit is_shadow_addr(logic [11:0] addr);
    return addr == REG_CTRL || (addr >= REG_SLOT_LEN && addr <= REG_LFSR_SEED && addr[1:0] == 2'b00);
  endfunction

  // Register image of one shadow or active field
  function automatic logic [31:0] cfg_read(cfg_t cfg, logic [11:0] addr);
    case (addr)
      REG_CTRL:        return {28'd0, cfg.weight, cfg.mode, cfg.enable};
      REG_SLOT_LEN:    return {16'd0, cfg.slot_len};
      REG_FRAME_LEN:   return {16'd0, cfg.frame_len};
      REG_GUARD_LEN:   return {16'd0, cfg.guard_len};
      REG_LOOKAHEAD:   return {16'd0, cfg.lookahead};
      REG_THRESHOLD:   return {16'd0, cfg.threshold};
      REG_SERVICE_CAP: return {16'd0, cfg.service_cap};
      REG_AGE_LIMIT:   return {16'd0, cfg.age_limit};
      REG_ACK_TIMEOUT: return {16'd0, cfg.ack_timeout};
      REG_LFSR_SEED:   return cfg.lfsr_seed;
      default:         return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] apply_strobes(logic [31:0] old_value, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  function automatic cfg_t cfg_write(cfg_t cfg, logic [11:0] addr, logic [31:0] data,
                                     logic [3:0] strb);
    logic [31:0] value;
    value = apply_strobes(cfg_read(cfg, addr), data, strb);
    case (addr)
      REG_CTRL: begin
        cfg.enable = value[0];
        cfg.mode   = value[2:1];
        cfg.weight = value[3];
      end
      REG_SLOT_LEN:    cfg.slot_len = value[15:0];
      REG_FRAME_LEN:   cfg.frame_len = value[15:0];
      REG_GUARD_LEN:   cfg.guard_len = value[15:0];
      REG_LOOKAHEAD:   cfg.lookahead = value[15:0];
      REG_THRESHOLD:   cfg.threshold = value[15:0];
      REG_SERVICE_CAP: cfg.service_cap = value[15:0];
      REG_AGE_LIMIT:   cfg.age_limit = value[15:0];
      REG_ACK_TIMEOUT: cfg.ack_timeout = value[15:0];
      REG_LFSR_SEED:   cfg.lfsr_seed = value;
      default:         ;
    endcase
    return cfg;
  endfunction

  function automatic int g_bound(int n_ports);
    return 3 * n_ports + 64;
  endfunction

  function automatic int i_bound(int n_ports);
    return 7 * $clog2(n_ports) + 6;
  endfunction

  function automatic int d_flag(int n_ports);
    return 6 * n_ports + 80;
  endfunction

  // Lengthening of the flag window per further greedy snapshot
  function automatic int d_snap(int n_ports);
    return g_bound(n_ports) + 16;
  endfunction

  // Longest flag window in cycles, lengthened in short greedy frames
  function automatic longint flag_window_cycles(cfg_t cfg, int n_ports);
    longint frame;
    longint reach;
    longint extra;
    frame = longint'(cfg.frame_len) * longint'(cfg.slot_len);
    reach = longint'(d_flag(n_ports) + g_bound(n_ports) + 8);
    extra = 0;
    if (int'(cfg.mode) == MODE_GREEDY && frame < reach) begin
      extra = ceil_div(reach - frame, frame - longint'(d_snap(n_ports)));
    end
    return longint'(d_flag(n_ports)) + extra * longint'(d_snap(n_ports));
  endfunction

  // Latest delay of a flag in slots
  function automatic longint flag_delay_slots(cfg_t cfg, int n_ports);
    return ceil_div(flag_window_cycles(cfg, n_ports), longint'(cfg.slot_len)) + 1;
  endfunction

  // Legality rules of the shadow set
  function automatic bit cfg_legal(cfg_t cfg, int n_ports);
    int k;
    int l;
    int m;
    int t;
    k = int'(cfg.frame_len);
    l = int'(cfg.guard_len);
    m = int'(cfg.lookahead);
    t = int'(cfg.slot_len);
    if (t < MIN_SLOT_LEN) return 0;
    if (k < 2 || l < 1 || l >= k || m < 1 || m >= k) return 0;
    if (cfg.mode == 2'(MODE_GREEDY) && m * t < g_bound(n_ports) + 2) return 0;
    if (cfg.mode == 2'(MODE_ITERATIVE) && m * t < i_bound(n_ports) + 2) return 0;
    if (cfg.mode > 2'd2) return 0;
    if (cfg.service_cap < 16'd1) return 0;
    if (cfg.age_limit < 16'd1 || int'(cfg.age_limit) >= SAT_AGE) return 0;
    if (cfg.ack_timeout < 16'd1) return 0;
    if (cfg.lfsr_seed == 32'd0) return 0;
    return 1;
  endfunction

  function automatic int ceil_div(longint a, longint b);
    return int'((a + b - 1) / b);
  endfunction

  // Wait bound in slots for a cell with p cells ahead of it
  function automatic longint wait_bound(cfg_t cfg, int n_ports, int p);
    longint k;
    longint l;
    longint m;
    longint d;
    longint cap;
    longint hold;
    longint episode;
    k   = longint'(cfg.frame_len);
    l   = longint'(cfg.guard_len);
    m   = longint'(cfg.lookahead);
    cap = longint'(cfg.service_cap);
    d   = flag_delay_slots(cfg, n_ports);
    case (int'(cfg.mode))
      MODE_GREEDY: begin
        episode = longint'(cfg.age_limit) + d + (2 * n_ports - 1) * k + m + k;
        return longint'(ceil_div(p + 1, k - l)) * episode;
      end
      MODE_ITERATIVE: begin
        episode = longint'(cfg.age_limit) + d + longint'(n_ports) * n_ports * k + m + k;
        return longint'(ceil_div(p + 1, k - l)) * episode;
      end
      default: begin
        hold = 2 * (l + 2 + cap);
        episode = longint'(cfg.age_limit) + d + longint'(n_ports + 1) * (n_ports + 1) * hold;
        return longint'(ceil_div(p + 1, cap)) * episode;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  // Rising edges so far, which is also the number of the cycle in progress
  function automatic longint now();
    return longint'(($time + CLK_PERIOD / 2) / CLK_PERIOD);
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  typedef longint unsigned word64_t;

  // Splitmix64 keeps every stream independent of process scheduling.
  class rz_tb_rng;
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

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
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
  // Line-card control and shared records
  // ---------------------------------------------------------------------------
  typedef enum int {
    PATTERN_UNIFORM,
    PATTERN_DIAGONAL,
    PATTERN_HOTSPOT
  } pattern_e;

  typedef struct {
    bit       enable;
    real      load;
    pattern_e pattern;
    int       target;
    real      target_share;
    int       gap_percent;
    int       stall_percent;
    int       stall_cycles;
  } traffic_t;

  typedef enum int {
    REQUEST_PRELOAD,
    REQUEST_DISCARD,
    REQUEST_RAW
  } request_e;

  typedef struct {
    request_e    kind;
    int          port;
    int          count;
    logic [31:0] tdata;
    longint      not_before;
  } request_t;

  typedef struct {
    int     input_port;
    int     output_port;
    longint arrival_cycle;
    int     arrival_slot;
    longint arrival_abs;
    int     queue_position;
    longint grant_cycle;
    int     grant_slot;
    longint grant_abs;
  } cell_record_t;

  typedef struct {
    int     input_port;
    longint slots;
  } rematch_t;

  // Release to round decision, in cycles of one slot
  typedef struct {
    int     input_port;
    longint boundary_cycle;
    longint release_cycle;
    longint decision_cycle;
  } decision_t;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_request_t;

  class rz_tb_env;
    traffic_t               traffic              [MAX_PORTS];
    request_t               requests             [MAX_PORTS] [        $];
    cell_record_t           finished_cells       [        $];
    rematch_t               rematch_samples      [        $];
    decision_t              decision_samples     [        $];

    // Releases seen by the rematch monitor
    longint                 releases_inferred                             = 0;
    longint                 releases_reported                             = 0;
    longint                 releases_not_reported                         = 0;
    longint                 releases_not_inferred                         = 0;
    longint                 releases_undecided                            = 0;
    longint                 locks_lost                                    = 0;

    // Asynchronous rounds checked by the rematch monitor
    longint                 rounds_checked                                = 0;
    longint                 round_mismatches                              = 0;
    longint                 rounds_undecided                              = 0;
    longint                 key_disagreements                             = 0;
    longint                 early_search_unknown                          = 0;
    longint                 cap_expiries_inferred                         = 0;
    longint                 relocks_predicted                             = 0;
    longint                 relocks_connected                             = 0;

    // Outcome of each released input in its own round
    longint                 released_relocked                             = 0;
    longint                 released_moved                                = 0;
    longint                 released_refused                              = 0;
    longint                 released_no_request                           = 0;
    longint                 released_switched                             = 0;

    // Published by the line cards for the test sequences
    int                     cells_held           [MAX_PORTS];
    int                     reports_waiting      [MAX_PORTS];
    bit                     synced               [MAX_PORTS];
    int                     held_per_output      [MAX_PORTS] [MAX_PORTS];
    int                     stale_grants_seen;
    longint                 underflow_capture;
    longint                 underflow_cycle                               = -1;

    // Errors expected by the models, indexed by error bit: events since the
    // last counter clear, and whether the status bit should be set
    longint                 expected_errors      [ERR_COUNT];
    bit                     expected_status      [ERR_COUNT];
    bit                     flush_cells;
    longint unsigned        seed                                          = 1;

    // Register model and time base, published by the checks every cycle
    cfg_t                   active_cfg;
    cfg_t                   shadow_cfg;
    longint                 last_boundary                                 = -1;
    longint                 last_frame_cycle                              = -1;
    longint                 last_frame_abs                                = -1;
    longint                 greedy_hold_from                              = -1;
    longint                 abs_slot                                      = 0;
    longint                 frames_seen                                   = 0;
    longint                 grants_seen                                   = 0;
    longint                 grants_total                                  = 0;
    longint                 grants_per_input     [MAX_PORTS];
    int                     first_boundary_offset                         = -1;

    // Measurement windows set by the test and filled by the checks
    longint                 meas_from_abs                                 = -1;
    longint                 meas_to_abs                                   = -1;
    longint                 meas_grants                                   = 0;
    bit                     bound_on                                      = 0;
    longint                 bound_from_abs                                = 0;
    longint                 bound_checked                                 = 0;
    longint                 bound_worst_wait                              = 0;
    longint                 bound_of_worst                                = -1;
    longint                 bound_smallest                                = -1;
    longint                 bound_closest_wait                            = -1;
    longint                 bound_closest_limit                           = -1;
    longint                 delay_from_abs                                = -1;
    longint                 delay_to_abs                                  = -1;
    longint                 delay_sum                                     = 0;
    longint                 delay_count                                   = 0;
    longint                 delay_ungranted                               = 0;
    longint                 cells_written                                 = 0;

    // Finished cells of one VOQ, kept for the test
    int                     watch_input                                   = -1;
    int                     watch_output                                  = -1;
    cell_record_t           watched_cells        [        $];

    // Fabric controls
    bit                     force_ready_low                               = 0;
    int                     ready_stall_percent                           = 0;
    int                     ack_delay_min                                 = 0;
    int                     ack_delay_max                                 = 0;
    int                     ack_offset                                    = 2;
    bit                     lose_all                                      = 0;
    int                     lose_count                                    = 0;
    int                     late_count                                    = 0;
    int                     late_extra                                    = 1;
    int                     bogus_count                                   = 0;
    longint                 stray_ack_cycles     [        $];

    // Fabric state
    longint                 commands_accepted                             = 0;
    longint                 valid_acks                                    = 0;
    longint                 commands_since_reset                          = 0;
    longint                 last_accept_cycle                             = -1;
    bit                     last_in_mask         [MAX_PORTS];
    bit                     last_out_mask        [MAX_PORTS];
    bit                     phys_valid           [MAX_PORTS];
    int                     phys_output          [MAX_PORTS];
    int                     acks_planned                                  = 0;

    // APB requests, served in order by the requester
    apb_request_t           apb_queue            [        $];
    longint                 apb_issued                                    = 0;
    longint                 apb_completed                                 = 0;
    logic            [31:0] apb_rdata;
    logic                   apb_slverr;
    longint                 apb_complete_cycle                            = -1;
    longint                 resend_write_cycle                            = -1;

    function new();
      foreach (traffic[i]) begin
        traffic[i].enable = 0;
        traffic[i].load = 0.0;
        traffic[i].pattern = PATTERN_UNIFORM;
        traffic[i].target = 0;
        traffic[i].target_share = 0.0;
        traffic[i].gap_percent = 0;
        traffic[i].stall_percent = 0;
        traffic[i].stall_cycles = 0;
        cells_held[i] = 0;
        reports_waiting[i] = 0;
        synced[i] = 0;
      end
      foreach (expected_errors[e]) begin
        expected_errors[e] = 0;
        expected_status[e] = 0;
      end
      foreach (last_in_mask[i]) begin
        grants_per_input[i] = 0;
        last_in_mask[i] = 0;
        last_out_mask[i] = 0;
        phys_valid[i] = 0;
        phys_output[i] = 0;
      end
      active_cfg = cfg_reset_value();
      shadow_cfg = cfg_reset_value();
      stale_grants_seen = 0;
      underflow_capture = 0;
      flush_cells = 0;
    endfunction

    function void expect_error(int bit_index, longint count = 1);
      expected_errors[bit_index] += count;
      expected_status[bit_index] = 1;
    endfunction

    function void clear_expected_counters();
      foreach (expected_errors[e]) expected_errors[e] = 0;
    endfunction

    function void clear_expected_status(logic [31:0] mask);
      foreach (expected_status[e]) if (mask[e]) expected_status[e] = 0;
    endfunction

    function logic [31:0] expected_status_word();
      logic [31:0] word;
      word = '0;
      foreach (expected_status[e]) word[e] = expected_status[e];
      return word;
    endfunction
  endclass

  rz_tb_env env_handle;

  function automatic rz_tb_env env();
    if (env_handle == null) env_handle = new();
    return env_handle;
  endfunction

  // ---------------------------------------------------------------------------
  // Report encoding
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] report_word(logic [2:0] kind, int port, int value);
    return {kind, 4'd0, 8'(port), 17'(value)};
  endfunction

endpackage
