// =============================================================================
// rz_lc_regs_checker.sv : line-card register access and configuration assertions
// =============================================================================

module rz_lc_regs_checker
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int CNT_W     = $clog2(CELLS) + 1,
    localparam int WORD_W    = APB_ADDR_W - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input logic [WORD_W-1:0] word_i,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [      31:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic [      31:0] prdata_o,
    input logic              pready_o,
    input logic              pslverr_o,
    input logic              irq_o,

    // Configuration to the units
    input logic                                         enable_i,
    input logic              [    CNT_W-1:0]            shared_size_i,
    input rz_lc_class_ctrl_t [N_CLASSES-1:0]            class_ctrl_i,
    input logic              [N_CLASSES-1:0][CNT_W-1:0] min_cells_i,
    input logic              [N_CLASSES-1:0][CNT_W-1:0] headroom_i,
    input logic              [N_CLASSES-1:0][CNT_W-1:0] xon_delta_i,
    input logic                                         settle_i,
    input logic                                         enq_phase_i,

    // Flush, errors and interrupt
    input logic                 flush_busy_i,
    input logic                 flush_start_i,
    input logic                 cfg_error_i,
    input logic [ERR_COUNT-1:0] err_status_i,
    input logic [ERR_COUNT-1:0] err_irq_en_i
);

  localparam int SUM_W = CNT_W + $clog2(2 * N_SOURCES * N_CLASSES + 1) + 1;
  localparam int SETTLE_W = $clog2(CFG_SETTLE + 2);

  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(LC_REG_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_COMMAND = WORD_W'(LC_REG_COMMAND >> 2);
  localparam logic [WORD_W-1:0] WORD_SHARED_SIZE = WORD_W'(LC_REG_SHARED_SIZE >> 2);
  localparam logic [WORD_W-1:0] WORD_FLUSH = WORD_W'(LC_REG_FLUSH >> 2);
  localparam logic [WORD_W-1:0] WORD_QUEUE_LENGTH = WORD_W'(LC_REG_QUEUE_LENGTH >> 2);
  localparam logic [WORD_W-1:0] WORD_PG_INDEX = WORD_W'(LC_REG_PG_INDEX >> 2);
  localparam logic [WORD_W-1:0] WORD_QUEUE_INDEX = WORD_W'(LC_REG_QUEUE_INDEX >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = WORD_W'(LC_REG_ERR_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_IRQ_EN = WORD_W'(LC_REG_ERR_IRQ_EN >> 2);
  localparam logic [WORD_W-1:0] WORD_CLASS = WORD_W'(LC_REG_CLASS_BASE >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNTERS = WORD_W'(LC_REG_COUNTER_BASE >> 2);
  localparam logic [WORD_W-1:0] WORD_CLASS_DROPS = WORD_W'(LC_REG_CLASS_DROP_BASE >> 2);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  function automatic logic is_class(input logic [WORD_W-1:0] word);
    return (word >= WORD_CLASS) && (word < WORD_CLASS + WORD_W'(4 * N_CLASSES));
  endfunction

  function automatic logic writable(input logic [WORD_W-1:0] word);
    return is_class(word) ||
        (word inside {WORD_CTRL, WORD_COMMAND, WORD_SHARED_SIZE, WORD_FLUSH, WORD_PG_INDEX,
                      WORD_QUEUE_INDEX, WORD_ERR_STATUS, WORD_ERR_IRQ_EN});
  endfunction

  function automatic logic readable(input logic [WORD_W-1:0] word);
    return writable(word) || (word <= WORD_QUEUE_LENGTH) ||
        ((word >= WORD_COUNTERS) && (word < WORD_COUNTERS + WORD_W'(COUNTER_COUNT))) ||
        ((word >= WORD_CLASS_DROPS) && (word < WORD_CLASS_DROPS + WORD_W'(N_CLASSES)));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                              enable;
    logic [CNT_W-1:0]                  shared_size;
    rz_lc_class_ctrl_t [N_CLASSES-1:0] class_ctrl;
    logic [N_CLASSES-1:0][CNT_W-1:0]   min_cells;
    logic [N_CLASSES-1:0][CNT_W-1:0]   headroom;
    logic [N_CLASSES-1:0][CNT_W-1:0]   xon_delta;
  } config_t;

  function automatic logic [31:0] lanes(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  // Bits 31:16 and 3:2 of CLASS_CTRL hold no field
  // verilator lint_off UNUSEDSIGNAL
  function automatic config_t written(input config_t old_set, input logic [WORD_W-1:0] word,
                                      input logic [31:0] data, input logic [3:0] strobe);
    config_t            next_set;
    int unsigned        c;
    logic        [31:0] value;
    next_set = old_set;
    if (word == WORD_CTRL) begin
      next_set.enable = strobe[0] ? data[CTRL_ENABLE_BIT] : old_set.enable;
    end else if (word == WORD_SHARED_SIZE) begin
      next_set.shared_size = CNT_W'(lanes(32'(old_set.shared_size), data, strobe));
    end else if (is_class(word)) begin
      c = int'(WORD_W'(word - WORD_CLASS)) / 4;
      unique case ((word - WORD_CLASS) % 4)
        0: begin
          value = lanes(
              {
                16'd0,
                old_set.class_ctrl[c].weight,
                old_set.class_ctrl[c].alpha,
                2'd0,
                old_set.class_ctrl[c].strict,
                old_set.class_ctrl[c].lossless
              },
              data,
              strobe
          );
          next_set.class_ctrl[c].lossless = value[0];
          next_set.class_ctrl[c].strict = value[1];
          next_set.class_ctrl[c].alpha = value[7:4];
          next_set.class_ctrl[c].weight = value[15:8];
        end
        1: next_set.min_cells[c] = CNT_W'(lanes(32'(old_set.min_cells[c]), data, strobe));
        2: next_set.headroom[c] = CNT_W'(lanes(32'(old_set.headroom[c]), data, strobe));
        default: next_set.xon_delta[c] = CNT_W'(lanes(32'(old_set.xon_delta[c]), data, strobe));
      endcase
    end
    return next_set;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ENABLE, STRICT and XON_DELTA take part in no rule
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic legal(input config_t c);
    logic [SUM_W-1:0] total;
    logic             ok;
    total = SUM_W'(c.shared_size);
    ok    = 1'b1;
    for (int k = 0; k < N_CLASSES; k++) begin
      total += SUM_W'(N_SOURCES) * SUM_W'(c.min_cells[k]);
      if (c.class_ctrl[k].lossless) begin
        total += SUM_W'(N_SOURCES) * SUM_W'(c.headroom[k]);
      end
      ok &= (c.class_ctrl[k].alpha <= 4'(ALPHA_MAX_CODE)) && (c.class_ctrl[k].weight != '0);
    end
    return ok && (total <= SUM_W'(CELLS));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic config_t reset_config();
    config_t c;
    c.enable      = CTRL_ENABLE_RESET;
    c.shared_size = CNT_W'(CELLS);
    c.class_ctrl  = {N_CLASSES{CLASS_CTRL_RESET}};
    c.min_cells   = '0;
    c.headroom    = '0;
    c.xon_delta   = '0;
    return c;
  endfunction

  logic    [  WORD_W-1:0] word;
  logic                   access;
  logic                   read_done;
  logic                   write_done;
  logic                   table_write;
  logic                   flush_write;
  logic    [         7:0] flush_output;
  logic    [         2:0] flush_class;
  logic                   flush_all;
  logic                   flush_refused;
  logic                   refused;
  logic                   applied;
  config_t                model;
  config_t                candidate;
  config_t                actual;
  logic                   refused_q;
  logic                   flush_start_q;
  logic    [SETTLE_W-1:0] settle_q;
  logic                   irq_model_q;
  logic                   phase_q;

  assign word = word_i;
  assign access = psel_i && penable_i && rst_ni;
  assign read_done = access && !pwrite_i;
  assign write_done = access && pwrite_i;
  assign table_write = write_done && (is_class(word) || (word == WORD_SHARED_SIZE));
  assign flush_write = write_done && (word == WORD_FLUSH);
  assign candidate = written(model, word, pwdata_i, pstrb_i);
  assign applied = table_write && legal(candidate);
  assign flush_output = pstrb_i[0] ? pwdata_i[7:0] : '0;
  assign flush_class = pstrb_i[1] ? pwdata_i[10:8] : '0;
  assign flush_all = pstrb_i[1] && pwdata_i[12];
  assign flush_refused = flush_write && (flush_busy_i ||
      (32'(flush_output) >= N_OUTPUTS) ||
      (!flush_all && (32'(flush_class) >= N_CLASSES)));
  assign refused = (table_write && !applied) || flush_refused;

  assign actual.enable = enable_i;
  assign actual.shared_size = shared_size_i;
  assign actual.class_ctrl = class_ctrl_i;
  assign actual.min_cells = min_cells_i;
  assign actual.headroom = headroom_i;
  assign actual.xon_delta = xon_delta_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model         <= reset_config();
      refused_q     <= 1'b0;
      flush_start_q <= 1'b0;
      settle_q      <= '0;
      irq_model_q   <= 1'b0;
      phase_q       <= 1'b1;
    end else begin
      if (applied || (write_done && (word == WORD_CTRL))) begin
        model <= candidate;
      end
      refused_q     <= refused;
      flush_start_q <= flush_write && !flush_refused;
      if (psel_i && !penable_i && pwrite_i && (is_class(word) || (word == WORD_SHARED_SIZE))) begin
        settle_q <= SETTLE_W'(CFG_SETTLE + 1);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      irq_model_q <= |(err_status_i & err_irq_en_i);
      phase_q     <= !phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // APB4 response
  // ---------------------------------------------------------------------------
  a_ready :
  assert property (@(posedge clk_i) pready_o);

  a_reset_response :
  assert property (@(posedge clk_i) !rst_ni |-> (prdata_o == '0) && !pslverr_o);

  a_error_idle :
  assert property (@(posedge clk_i) !access |-> !pslverr_o);

  a_error_write :
  assert property (@(posedge clk_i) write_done |-> pslverr_o == !writable(word));

  a_error_read :
  assert property (@(posedge clk_i) read_done |-> pslverr_o == !readable(word));

  a_read_unmapped :
  assert property (@(posedge clk_i) read_done && !readable(word) |-> prdata_o == '0);

  // ---------------------------------------------------------------------------
  // Configuration, refusal and settle window
  // ---------------------------------------------------------------------------
  // A refused write leaves every field as it was, an applied one changes only
  // what it addresses
  a_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) actual == model);

  a_refused_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |=> $stable(actual));

  a_cfg_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_error_i == refused_q);

  a_flush_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_start_i == flush_start_q);

  a_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settle_i == (settle_q != '0));

  a_settle_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_write |-> settle_i);

  a_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_phase_i == phase_q);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !irq_o);

  a_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == irq_model_q);

endmodule

bind rz_lc_regs rz_lc_regs_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .N_CLASSES(N_CLASSES),
    .N_SOURCES(N_SOURCES),
    .CELLS    (CELLS)
) u_regs_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .word_i       (paddr_i[APB_ADDR_W-1:2]),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .irq_o        (irq_o),
    .enable_i     (cfg.enable),
    .shared_size_i(cfg.shared_size),
    .class_ctrl_i (cfg.class_ctrl),
    .min_cells_i  (cfg.min_cells),
    .headroom_i   (cfg.headroom),
    .xon_delta_i  (cfg.xon_delta),
    .settle_i     (cfg.settle),
    .enq_phase_i  (cfg.enq_phase),
    .flush_busy_i (flush.busy),
    .flush_start_i(flush.start),
    .cfg_error_i  (cfg_error),
    .err_status_i (err_status),
    .err_irq_en_i (err_irq_en)
);
