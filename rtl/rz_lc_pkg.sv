// =============================================================================
// rz_lc_pkg.sv : line-card manager types, constants and register map
// =============================================================================

package rz_lc_pkg;

  // ---------------------------------------------------------------------------
  // Widths and depths
  // ---------------------------------------------------------------------------
  localparam int STAMP_W = 17;
  localparam int TDATA_W = 32;
  localparam int REP_COUNT_W = 16;
  localparam int PORT_FIELD_W = 8;
  localparam int REASON_W = 3;
  localparam int ALPHA_W = 4;
  localparam int WEIGHT_W = 8;

  localparam int GRANT_FIFO_DEPTH = 4;
  localparam int RELEASE_FIFO_DEPTH = 4;

  // Cycles of s_enq_tready low after a class-table or SHARED_SIZE write
  localparam int CFG_SETTLE = 8;

  // Acceptance to response, in cycles
  localparam int ENQ_RSP_LATENCY = 2;

  // ALPHA = 2^(code - ALPHA_ONE): code 0 is 1/128, code 10 is 8
  localparam int ALPHA_ONE = 7;
  localparam int ALPHA_MAX_CODE = 10;

  // ---------------------------------------------------------------------------
  // Report channel TDATA, as the scheduler reads it
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REP_ARRIVAL = 3'd0,
    REP_DISCARD = 3'd1,
    REP_HEAD    = 3'd2,
    REP_RESYNC  = 3'd3
  } rz_lc_rep_kind_e;

  typedef struct packed {
    logic [2:0]              kind;
    logic [3:0]              reserved;
    logic [PORT_FIELD_W-1:0] port;
    logic [STAMP_W-1:0]      value;
  } rz_lc_report_t;

  // a is older than b when b - a, modulo 2^STAMP_W, is in 1 to 2^(STAMP_W-1) - 1
  function automatic logic rz_lc_stamp_older(input logic [STAMP_W-1:0] a,
                                             input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[STAMP_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue responses
  // ---------------------------------------------------------------------------
  typedef enum logic [REASON_W-1:0] {
    REASON_NONE          = 3'd0,
    REASON_DISABLED      = 3'd1,
    REASON_NO_BUFFER     = 3'd2,
    REASON_SHARED_LIMIT  = 3'd3,
    REASON_HEADROOM_FULL = 3'd4
  } rz_lc_reason_e;

  typedef enum logic [1:0] {
    REGION_MIN      = 2'd0,
    REGION_SHARED   = 2'd1,
    REGION_HEADROOM = 2'd2
  } rz_lc_region_e;

  // ---------------------------------------------------------------------------
  // Class table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                lossless;
    logic                strict;
    logic [ALPHA_W-1:0]  alpha;
    logic [WEIGHT_W-1:0] weight;
  } rz_lc_class_ctrl_t;

  localparam rz_lc_class_ctrl_t CLASS_CTRL_RESET = '{
      lossless: 1'b0,
      strict: 1'b0,
      alpha: 4'(ALPHA_ONE),
      weight: 8'd1
  };

  // ---------------------------------------------------------------------------
  // Error status bits
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ERR_LOSSLESS_DROP    = 0,
    ERR_UNEXPECTED_GRANT = 1,
    ERR_GRANT_OVERFLOW   = 2,
    ERR_RELEASE          = 3,
    ERR_CFG              = 4
  } rz_lc_err_e;

  localparam int ERR_COUNT = 5;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;

  localparam logic [APB_ADDR_W-1:0] LC_REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] LC_REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] LC_REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] LC_REG_COMMAND = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] LC_REG_SHARED_SIZE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] LC_REG_FLUSH = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LC_REG_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LC_REG_FREE_CELLS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LC_REG_SHARED_USED = 12'h020;
  localparam logic [APB_ADDR_W-1:0] LC_REG_PG_INDEX = 12'h024;
  localparam logic [APB_ADDR_W-1:0] LC_REG_PG_MIN = 12'h028;
  localparam logic [APB_ADDR_W-1:0] LC_REG_PG_SHARED = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] LC_REG_PG_HEADROOM = 12'h030;
  localparam logic [APB_ADDR_W-1:0] LC_REG_QUEUE_INDEX = 12'h034;
  localparam logic [APB_ADDR_W-1:0] LC_REG_QUEUE_LENGTH = 12'h038;
  localparam logic [APB_ADDR_W-1:0] LC_REG_ERR_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] LC_REG_ERR_IRQ_EN = 12'h084;
  localparam logic [APB_ADDR_W-1:0] LC_REG_CLASS_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] LC_REG_COUNTER_BASE = 12'h200;

  // Class table: four words per class at CLASS_BASE + 16 x class
  localparam int CLASS_STRIDE = 16;
  localparam int CLASS_CTRL_OFFSET = 0;
  localparam int CLASS_MIN_OFFSET = 4;
  localparam int CLASS_HEADROOM_OFFSET = 8;
  localparam int CLASS_XON_OFFSET = 12;

  // CLASS_CTRL fields
  localparam int CLASS_LOSSLESS_BIT = 0;
  localparam int CLASS_STRICT_BIT = 1;
  localparam int CLASS_ALPHA_LSB = 4;
  localparam int CLASS_WEIGHT_LSB = 8;

  // ID fields, version 1.0
  localparam logic [15:0] LC_ID_IDENT = 16'h4C43;
  localparam logic [7:0] LC_ID_MAJOR = 8'h01;
  localparam logic [7:0] LC_ID_MINOR = 8'h00;
  localparam logic [31:0] LC_ID_VALUE = {LC_ID_IDENT, LC_ID_MAJOR, LC_ID_MINOR};

  // PARAM fields: N_OUTPUTS, N_CLASSES, N_SOURCES and log2(CELLS)
  localparam int PARAM_OUTPUTS_LSB = 0;
  localparam int PARAM_CLASSES_LSB = 8;
  localparam int PARAM_SOURCES_LSB = 16;
  localparam int PARAM_CELLS_LSB = 24;

  // CTRL, COMMAND, FLUSH and STATUS fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int COMMAND_CLEAR_COUNTERS_BIT = 0;
  localparam int FLUSH_OUTPUT_LSB = 0;
  localparam int FLUSH_CLASS_LSB = 8;
  localparam int FLUSH_ALL_BIT = 12;
  localparam int STATUS_FLUSH_BUSY_BIT = 0;

  // Counters, one word each from COUNTER_BASE
  typedef enum int unsigned {
    CNT_ENQUEUED          = 0,
    CNT_DROPPED           = 1,
    CNT_LOSSLESS_DROPS    = 2,
    CNT_DEQUEUED          = 3,
    CNT_FLUSHED           = 4,
    CNT_STALE_GRANTS      = 5,
    CNT_UNEXPECTED_GRANTS = 6,
    CNT_GRANT_OVERFLOWS   = 7,
    CNT_RELEASE_ERRORS    = 8,
    CNT_PAUSE_ASSERTIONS  = 9,
    CNT_CFG_ERRORS        = 10
  } rz_lc_counter_e;

  localparam int COUNTER_COUNT = 11;

  // Drops per class, one word each from CLASS_DROP_BASE
  localparam logic [APB_ADDR_W-1:0] LC_REG_CLASS_DROP_BASE = 12'h280;

  // ---------------------------------------------------------------------------
  // Reset configuration
  // ---------------------------------------------------------------------------
  localparam logic CTRL_ENABLE_RESET = 1'b0;

endpackage
