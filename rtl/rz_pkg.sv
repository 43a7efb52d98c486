// =============================================================================
// rz_pkg.sv : shared types, constants and register map
// =============================================================================

package rz_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int OCC_W       = 16;
  localparam int AGE_W       = 16;
  localparam int STAMP_W     = AGE_W + 1;
  localparam int TAG_W       = 6;
  localparam int CFG_W       = 16;
  localparam int LFSR_W      = 32;
  localparam int RAND_W      = 4;
  localparam int RAND_FIELDS = LFSR_W / RAND_W;
  localparam int PORT_FIELD_W = 8;
  localparam int TDATA_W     = 32;

  localparam int BACKLOG_LIMIT = 4;

  // A stamp this old is treated as infinitely old, far enough below 2^AGE_W
  // that the sweep always reaches it before the wrap-safe compare breaks.
  localparam logic [AGE_W-1:0] SAT_AGE = 16'hF000;

  localparam logic [OCC_W-1:0] OCC_MAX = '1;

  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;

  // ---------------------------------------------------------------------------
  // Report channel TDATA
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REP_ARRIVAL = 3'd0,
    REP_DISCARD = 3'd1,
    REP_HEAD    = 3'd2,
    REP_RESYNC  = 3'd3
  } rz_rep_kind_e;

  typedef struct packed {
    logic [2:0]              kind;
    logic [3:0]              reserved;
    logic [PORT_FIELD_W-1:0] port;
    logic [STAMP_W-1:0]      value;
  } rz_report_t;

  // ---------------------------------------------------------------------------
  // Sort key
  // ---------------------------------------------------------------------------
  // value holds the occupancy when by_stamp is clear, else a slot stamp.
  // An empty VOQ has the all-zero key.
  typedef struct packed {
    logic               nonempty;
    logic               urgent;
    logic               saturated;
    logic               by_stamp;
    logic [STAMP_W-1:0] value;
  } rz_key_t;

  localparam int KEY_W = $bits(rz_key_t);

  // Strictly greater: nonempty, then urgent, then older stamp or longer queue
  function automatic logic rz_key_gt(input rz_key_t a, input rz_key_t b);
    logic [STAMP_W-1:0] diff;
    diff = b.value - a.value;
    if (a.nonempty != b.nonempty) return a.nonempty;
    if (!a.nonempty) return 1'b0;
    if (a.urgent != b.urgent) return a.urgent;
    if (a.by_stamp != b.by_stamp) return a.by_stamp;
    if (a.by_stamp) begin
      if (a.saturated != b.saturated) return a.saturated;
      if (a.saturated) return 1'b0;
      return (diff != '0) && !diff[STAMP_W-1];
    end
    return a.value > b.value;
  endfunction

  function automatic logic rz_key_eq(input rz_key_t a, input rz_key_t b);
    return !rz_key_gt(a, b) && !rz_key_gt(b, a);
  endfunction

  // ---------------------------------------------------------------------------
  // Modes and configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_GREEDY = 2'd0,
    MODE_ITER   = 2'd1,
    MODE_ASYNC  = 2'd2
  } rz_mode_e;

  typedef enum logic {
    WEIGHT_LENGTH = 1'b0,
    WEIGHT_AGE    = 1'b1
  } rz_weight_e;

  typedef struct packed {
    logic              enable;
    rz_mode_e          mode;
    rz_weight_e        weight;
    logic [CFG_W-1:0]  slot_len;
    logic [CFG_W-1:0]  frame_len;
    logic [CFG_W-1:0]  guard_len;
    logic [CFG_W-1:0]  lookahead;
    logic [CFG_W-1:0]  threshold;
    logic [CFG_W-1:0]  service_cap;
    logic [CFG_W-1:0]  age_limit;
    logic [CFG_W-1:0]  ack_timeout;
    logic [LFSR_W-1:0] lfsr_seed;
  } rz_cfg_t;

  localparam int MIN_SLOT_LEN = 16;

  localparam rz_cfg_t CFG_RESET = '{
    enable:      1'b0,
    mode:        MODE_GREEDY,
    weight:      WEIGHT_LENGTH,
    slot_len:    16'd16,
    frame_len:   16'd200,
    guard_len:   16'd10,
    lookahead:   16'd17,
    threshold:   16'd0,
    service_cap: 16'd64,
    age_limit:   16'd4096,
    ack_timeout: 16'd32,
    lfsr_seed:   32'h0000_0001
  };

  // Matcher latency bounds in cycles from the snapshot cycle
  function automatic int unsigned rz_greedy_bound(input int unsigned n_ports);
    return 3 * n_ports + 64;
  endfunction

  function automatic int unsigned rz_iter_bound(input int unsigned iterations);
    return 7 * iterations + 6;
  endfunction

  // ---------------------------------------------------------------------------
  // Error status bits
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ERR_UNDERFLOW     = 0,
    ERR_OVERFLOW      = 1,
    ERR_BAD_REPORT    = 2,
    ERR_STALE_GRANT   = 3,
    ERR_LATE_MATCHING = 4,
    ERR_LATE_ACK      = 5,
    ERR_ACK_TIMEOUT   = 6,
    ERR_BAD_ACK       = 7,
    ERR_SKIPPED_ACK   = 8,
    ERR_CFG           = 9
  } rz_err_e;

  localparam int ERR_COUNT = 10;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;

  localparam logic [APB_ADDR_W-1:0] REG_ID                = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM             = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL              = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMAND           = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_LEN          = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_LEN         = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_GUARD_LEN         = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LOOKAHEAD         = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_THRESHOLD         = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SERVICE_CAP       = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_AGE_LIMIT         = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ACK_TIMEOUT       = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_LFSR_SEED         = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE_OFFSET     = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS        = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_IRQ_EN        = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_UNDERFLOW_CAPTURE = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS            = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE      = 12'h100;

  // ID fields, release 1.0
  localparam int ID_IDENT_LSB = 16;
  localparam int ID_MAJOR_LSB = 8;
  localparam int ID_MINOR_LSB = 0;

  localparam logic [15:0] ID_IDENT = 16'h525A;
  localparam logic [ 7:0] ID_MAJOR = 8'h01;
  localparam logic [ 7:0] ID_MINOR = 8'h00;
  localparam logic [31:0] ID_VALUE = (32'(ID_IDENT) << ID_IDENT_LSB)
                                   | (32'(ID_MAJOR) << ID_MAJOR_LSB)
                                   | (32'(ID_MINOR) << ID_MINOR_LSB);

  // CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_MODE_LSB   = 1;
  localparam int CTRL_WEIGHT_BIT = 3;

  // COMMAND fields
  localparam int COMMAND_RESEND_BIT         = 0;
  localparam int COMMAND_CLEAR_COUNTERS_BIT = 1;

  // Counters, in address order from REG_COUNTER_BASE
  typedef enum int unsigned {
    CNT_FRAMES         = 0,
    CNT_MATCHINGS      = 1,
    CNT_MATCHED_PAIRS  = 2,
    CNT_GRANTS         = 3,
    CNT_COMMANDS       = 4,
    CNT_ACKS           = 5,
    CNT_RELEASES       = 6,
    CNT_CAP_EXPIRIES   = 7,
    CNT_LATE_MATCHINGS = 8,
    CNT_STALE_GRANTS   = 9,
    CNT_UNDERFLOWS     = 10,
    CNT_OVERFLOWS      = 11,
    CNT_BAD_REPORTS    = 12,
    CNT_LATE_ACKS      = 13,
    CNT_ACK_TIMEOUTS   = 14,
    CNT_BAD_ACKS       = 15,
    CNT_SKIPPED_ACKS   = 16,
    CNT_CFG_ERRORS     = 17
  } rz_counter_e;

  localparam int COUNTER_COUNT = 18;

endpackage
