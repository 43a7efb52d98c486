// =============================================================================
// rz_lc_regs.sv : line-card APB4 registers, class table and counters
// =============================================================================

module rz_lc_regs
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1,
    localparam int PG_W      = $clog2(N_SOURCES * N_CLASSES),
    localparam int QUEUE_W   = $clog2(N_OUTPUTS * N_CLASSES)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o,

    rz_lc_cfg_if.regs      cfg,
    rz_lc_alloc_if.monitor alloc,
    rz_lc_pg_if.regs       pg,
    rz_lc_qstat_if.regs    qstat,
    rz_lc_flush_if.regs    flush,
    rz_lc_event_if.regs    events
);

  localparam int COUNTER_W = 32;
  localparam int EVENT_W = PG_W + 1;
  localparam int SETTLE_W = $clog2(CFG_SETTLE + 2);
  localparam int RES_W = CNT_W + $clog2(2 * N_SOURCES * N_CLASSES + 1) + 1;
  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int CLASS_OFFSET_W = $clog2(CLASS_STRIDE);

  // FLUSH fields OUTPUT [7:0] and CLASS [10:8]
  localparam int FLUSH_OUTPUT_W = FLUSH_CLASS_LSB - FLUSH_OUTPUT_LSB;
  localparam int FLUSH_CLASS_W = 3;

  localparam logic [APB_ADDR_W-1:0] CLASS_END = LC_REG_CLASS_BASE + APB_ADDR_W'(CLASS_STRIDE * N_CLASSES);
  localparam logic [APB_ADDR_W-1:0] COUNTER_END = LC_REG_COUNTER_BASE + APB_ADDR_W'(4 * COUNTER_COUNT);
  localparam logic [APB_ADDR_W-1:0] CLASS_DROP_END = LC_REG_CLASS_DROP_BASE + APB_ADDR_W'(4 * N_CLASSES);

  localparam logic [31:0] PARAM_VALUE = (32'(N_OUTPUTS) << PARAM_OUTPUTS_LSB)
                                      | (32'(N_CLASSES) << PARAM_CLASSES_LSB)
                                      | (32'(N_SOURCES) << PARAM_SOURCES_LSB)
                                      | (32'(ADDR_W) << PARAM_CELLS_LSB);

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  logic                      access;
  logic                      write_access;
  logic                      read_access;
  logic [    APB_ADDR_W-1:0] addr;
  logic [              31:0] byte_mask;
  logic [              31:0] write_bits;
  logic                      in_class;
  logic                      in_counters;
  logic                      in_class_drops;
  logic [       CLASS_W-1:0] class_index;
  logic [CLASS_OFFSET_W-1:0] class_offset;
  logic [        WORD_W-1:0] counter_index;
  logic [        WORD_W-1:0] class_drop_index;

  assign access       = psel_i && penable_i && rst_ni;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;
  assign addr         = {paddr_i[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  // Write-only registers take a lane whose strobe is low as zero
  assign write_bits = pwdata_i & byte_mask;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign in_class         = (addr >= LC_REG_CLASS_BASE) && (addr < CLASS_END);
  assign in_counters      = (addr >= LC_REG_COUNTER_BASE) && (addr < COUNTER_END);
  assign in_class_drops   = (addr >= LC_REG_CLASS_DROP_BASE) && (addr < CLASS_DROP_END);
  assign class_index      = CLASS_W'((addr - LC_REG_CLASS_BASE) >> CLASS_OFFSET_W);
  assign class_offset     = CLASS_OFFSET_W'(addr);
  assign counter_index    = WORD_W'((addr - LC_REG_COUNTER_BASE) >> 2);
  assign class_drop_index = WORD_W'((addr - LC_REG_CLASS_DROP_BASE) >> 2);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic                                         enable;
  logic              [    CNT_W-1:0]            shared_size;
  rz_lc_class_ctrl_t [N_CLASSES-1:0]            class_ctrl;
  logic              [N_CLASSES-1:0][CNT_W-1:0] min_cells;
  logic              [N_CLASSES-1:0][CNT_W-1:0] headroom;
  logic              [N_CLASSES-1:0][CNT_W-1:0] xon_delta;
  logic              [     PG_W-1:0]            pg_index;
  logic              [  QUEUE_W-1:0]            queue_index;
  logic              [ERR_COUNT-1:0]            err_status;
  logic              [ERR_COUNT-1:0]            err_irq_en;

  function automatic logic [31:0] class_word(input rz_lc_class_ctrl_t ctrl);
    logic [31:0] word;
    word                             = '0;
    word[CLASS_LOSSLESS_BIT]         = ctrl.lossless;
    word[CLASS_STRICT_BIT]           = ctrl.strict;
    word[CLASS_ALPHA_LSB+:ALPHA_W]   = ctrl.alpha;
    word[CLASS_WEIGHT_LSB+:WEIGHT_W] = ctrl.weight;
    return word;
  endfunction

  function automatic rz_lc_class_ctrl_t class_fields(input logic [31:0] word);
    rz_lc_class_ctrl_t ctrl;
    ctrl.lossless = word[CLASS_LOSSLESS_BIT];
    ctrl.strict   = word[CLASS_STRICT_BIT];
    ctrl.alpha    = word[CLASS_ALPHA_LSB+:ALPHA_W];
    ctrl.weight   = word[CLASS_WEIGHT_LSB+:WEIGHT_W];
    return ctrl;
  endfunction

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  logic [COUNTER_COUNT-1:0][COUNTER_W-1:0] counter;
  logic [    N_CLASSES-1:0][COUNTER_W-1:0] class_drops;
  logic [             31:0]                class_data;
  logic [             31:0]                read_data;
  logic                                    read_ok;
  logic                                    write_ok;

  always_comb begin
    unique case (class_offset)
      CLASS_OFFSET_W'(CLASS_CTRL_OFFSET):     class_data = class_word(class_ctrl[class_index]);
      CLASS_OFFSET_W'(CLASS_MIN_OFFSET):      class_data = 32'(min_cells[class_index]);
      CLASS_OFFSET_W'(CLASS_HEADROOM_OFFSET): class_data = 32'(headroom[class_index]);
      default:                                class_data = 32'(xon_delta[class_index]);
    endcase
  end

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    if (in_class) begin
      write_ok  = 1'b1;
      read_data = class_data;
    end else if (in_counters) begin
      read_data = counter[counter_index];
    end else if (in_class_drops) begin
      read_data = class_drops[class_drop_index];
    end else begin
      unique case (addr)
        LC_REG_ID:           read_data = LC_ID_VALUE;
        LC_REG_PARAM:        read_data = PARAM_VALUE;
        LC_REG_CTRL: begin
          read_data[CTRL_ENABLE_BIT] = enable;
          write_ok                   = 1'b1;
        end
        LC_REG_COMMAND:      write_ok = 1'b1;
        LC_REG_SHARED_SIZE: begin
          read_data = 32'(shared_size);
          write_ok  = 1'b1;
        end
        LC_REG_FLUSH:        write_ok = 1'b1;
        LC_REG_STATUS:       read_data[STATUS_FLUSH_BUSY_BIT] = flush.busy;
        LC_REG_FREE_CELLS:   read_data = 32'(alloc.free_count);
        LC_REG_SHARED_USED:  read_data = 32'(pg.shared_used);
        LC_REG_PG_INDEX: begin
          read_data = 32'(pg_index);
          write_ok  = 1'b1;
        end
        LC_REG_PG_MIN:       read_data = 32'(pg.pg_min);
        LC_REG_PG_SHARED:    read_data = 32'(pg.pg_shared);
        LC_REG_PG_HEADROOM:  read_data = 32'(pg.pg_headroom);
        LC_REG_QUEUE_INDEX: begin
          read_data = 32'(queue_index);
          write_ok  = 1'b1;
        end
        LC_REG_QUEUE_LENGTH: read_data = 32'(qstat.length);
        LC_REG_ERR_STATUS: begin
          read_data = 32'(err_status);
          write_ok  = 1'b1;
        end
        LC_REG_ERR_IRQ_EN: begin
          read_data = 32'(err_irq_en);
          write_ok  = 1'b1;
        end
        default:             read_ok = 1'b0;
      endcase
    end
  end

  assign pready_o  = 1'b1;
  assign prdata_o  = read_access ? read_data : '0;
  assign pslverr_o = access && (pwrite_i ? !write_ok : !read_ok);

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic              [              31:0] old_word;
  logic              [              31:0] merged;
  logic              [         CNT_W-1:0] written_count;
  rz_lc_class_ctrl_t                      written_ctrl;
  logic                                   class_write;
  logic                                   class_ctrl_write;
  logic                                   min_write;
  logic                                   headroom_write;
  logic                                   xon_write;
  logic                                   shared_write;
  logic                                   flush_write;
  logic              [FLUSH_OUTPUT_W-1:0] flush_output_field;
  logic              [ FLUSH_CLASS_W-1:0] flush_class_field;
  logic                                   flush_all_field;

  // The merge takes the old value from the writable registers only, to keep
  // the status and counter read mux off the reservation check path
  always_comb begin
    old_word = '0;
    if (in_class) begin
      old_word = class_data;
    end else begin
      unique case (addr)
        LC_REG_CTRL:        old_word[CTRL_ENABLE_BIT] = enable;
        LC_REG_SHARED_SIZE: old_word = 32'(shared_size);
        LC_REG_PG_INDEX:    old_word = 32'(pg_index);
        LC_REG_QUEUE_INDEX: old_word = 32'(queue_index);
        LC_REG_ERR_IRQ_EN:  old_word = 32'(err_irq_en);
        default:            ;
      endcase
    end
  end

  assign merged = merge(old_word, pwdata_i, byte_mask);
  assign written_count = merged[CNT_W-1:0];
  assign written_ctrl = class_fields(merged);

  assign class_write = write_access && in_class;
  assign class_ctrl_write = class_write && (class_offset == CLASS_OFFSET_W'(CLASS_CTRL_OFFSET));
  assign min_write = class_write && (class_offset == CLASS_OFFSET_W'(CLASS_MIN_OFFSET));
  assign headroom_write = class_write && (class_offset == CLASS_OFFSET_W'(CLASS_HEADROOM_OFFSET));
  assign xon_write = class_write && (class_offset == CLASS_OFFSET_W'(CLASS_XON_OFFSET));
  assign shared_write = write_access && (addr == LC_REG_SHARED_SIZE);
  assign flush_write = write_access && (addr == LC_REG_FLUSH);

  assign flush_output_field = write_bits[FLUSH_OUTPUT_LSB+:FLUSH_OUTPUT_W];
  assign flush_class_field = write_bits[FLUSH_CLASS_LSB+:FLUSH_CLASS_W];
  assign flush_all_field = write_bits[FLUSH_ALL_BIT];

  // ---------------------------------------------------------------------------
  // Reservation check
  // ---------------------------------------------------------------------------
  // reserved holds N_SOURCES x (sum of MIN + sum of lossless HEADROOM), so a
  // write needs one subtraction and one addition against it, not a full sum.
  logic [RES_W-1:0] reserved;
  logic [RES_W-1:0] old_term;
  logic [RES_W-1:0] new_term;
  logic [RES_W-1:0] reserved_next;
  logic [RES_W-1:0] total_next;
  logic [CNT_W-1:0] shared_next;
  logic             fields_ok;
  logic             cfg_write;
  logic             cfg_apply;
  logic             flush_refused;
  logic             cfg_refused;

  function automatic logic [RES_W-1:0] per_sources(input logic [CNT_W-1:0] count);
    return RES_W'(N_SOURCES) * RES_W'(count);
  endfunction

  always_comb begin
    old_term    = '0;
    new_term    = '0;
    shared_next = shared_size;
    fields_ok   = 1'b1;
    if (class_ctrl_write) begin
      if (class_ctrl[class_index].lossless) begin
        old_term = per_sources(headroom[class_index]);
      end
      if (written_ctrl.lossless) begin
        new_term = per_sources(headroom[class_index]);
      end
      fields_ok = (written_ctrl.alpha <= ALPHA_W'(ALPHA_MAX_CODE)) && (written_ctrl.weight != '0);
    end
    if (min_write) begin
      old_term = per_sources(min_cells[class_index]);
      new_term = per_sources(written_count);
    end
    if (headroom_write && class_ctrl[class_index].lossless) begin
      old_term = per_sources(headroom[class_index]);
      new_term = per_sources(written_count);
    end
    if (shared_write) begin
      shared_next = written_count;
    end
  end

  assign reserved_next = reserved - old_term + new_term;
  assign total_next = reserved_next + RES_W'(shared_next);

  assign cfg_write = class_write || shared_write;
  assign cfg_apply = cfg_write && fields_ok && (total_next <= RES_W'(CELLS));
  assign flush_refused = flush_write && (flush.busy
                       || (32'(flush_output_field) >= N_OUTPUTS)
                       || (!flush_all_field && (32'(flush_class_field) >= N_CLASSES)));
  assign cfg_refused = (cfg_write && !cfg_apply) || flush_refused;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable      <= CTRL_ENABLE_RESET;
      shared_size <= CNT_W'(CELLS);
      class_ctrl  <= {N_CLASSES{CLASS_CTRL_RESET}};
      min_cells   <= '0;
      headroom    <= '0;
      xon_delta   <= '0;
      reserved    <= '0;
      pg_index    <= '0;
      queue_index <= '0;
    end else begin
      if (write_access && (addr == LC_REG_CTRL)) begin
        enable <= merged[CTRL_ENABLE_BIT];
      end
      if (write_access && (addr == LC_REG_PG_INDEX)) begin
        pg_index <= PG_W'(merged);
      end
      if (write_access && (addr == LC_REG_QUEUE_INDEX)) begin
        queue_index <= QUEUE_W'(merged);
      end
      if (cfg_apply) begin
        reserved    <= reserved_next;
        shared_size <= shared_next;
        if (class_ctrl_write) begin
          class_ctrl[class_index] <= written_ctrl;
        end
        if (min_write) begin
          min_cells[class_index] <= written_count;
        end
        if (headroom_write) begin
          headroom[class_index] <= written_count;
        end
        if (xon_write) begin
          xon_delta[class_index] <= written_count;
        end
      end
    end
  end

  assign cfg.enable         = enable;
  assign cfg.shared_size    = shared_size;
  assign cfg.class_ctrl     = class_ctrl;
  assign cfg.min_cells      = min_cells;
  assign cfg.headroom       = headroom;
  assign cfg.xon_delta      = xon_delta;
  assign pg.pg_index        = pg_index;
  assign qstat.length_queue = queue_index;

  // ---------------------------------------------------------------------------
  // Phase and settle window
  // ---------------------------------------------------------------------------
  // The window is decoded from the setup phase, so that it already holds
  // s_enq_tready_o low in the access cycle, whose request would be decided
  // on the new values. Refused writes open it too.
  logic                enq_phase;
  logic                settle_setup;
  logic [SETTLE_W-1:0] settle_count;

  assign settle_setup = psel_i && !penable_i && pwrite_i && rst_ni
                     && (in_class || (addr == LC_REG_SHARED_SIZE));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enq_phase    <= 1'b1;
      settle_count <= '0;
    end else begin
      enq_phase <= !enq_phase;
      if (settle_setup) begin
        settle_count <= SETTLE_W'(CFG_SETTLE + 1);
      end else if (settle_count != '0) begin
        settle_count <= settle_count - 1'b1;
      end
    end
  end

  assign cfg.enq_phase = enq_phase;
  assign cfg.settle    = settle_count != '0;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic                clear_counters;
  logic                flush_start;
  logic [OUTPUT_W-1:0] flush_output;
  logic [ CLASS_W-1:0] flush_class;
  logic                flush_all;
  logic                cfg_error;

  assign clear_counters = write_access && (addr == LC_REG_COMMAND)
                       && write_bits[COMMAND_CLEAR_COUNTERS_BIT];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_start <= 1'b0;
      cfg_error   <= 1'b0;
    end else begin
      flush_start <= flush_write && !flush_refused;
      cfg_error   <= cfg_refused;
    end
  end

  // Held for the whole flush, so only an accepted write loads them
  always_ff @(posedge clk_i) begin
    if (flush_write && !flush_refused) begin
      flush_output <= OUTPUT_W'(flush_output_field);
      flush_class  <= CLASS_W'(flush_class_field);
      flush_all    <= flush_all_field;
    end
  end

  assign flush.start       = flush_start;
  assign flush.out_index   = flush_output;
  assign flush.class_index = flush_class;
  assign flush.all         = flush_all;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // An event counts in the cycle it is raised; the clearing write drops the
  // events of its own cycle
  logic [COUNTER_COUNT-1:0][EVENT_W-1:0] increment;

  always_comb begin
    increment                        = '0;
    increment[CNT_ENQUEUED]          = EVENT_W'(events.enqueued);
    increment[CNT_DROPPED]           = EVENT_W'(events.dropped);
    increment[CNT_LOSSLESS_DROPS]    = EVENT_W'(events.lossless_drop);
    increment[CNT_DEQUEUED]          = EVENT_W'(events.dequeued);
    increment[CNT_FLUSHED]           = EVENT_W'(events.flushed);
    increment[CNT_STALE_GRANTS]      = EVENT_W'(events.stale_grant);
    increment[CNT_UNEXPECTED_GRANTS] = EVENT_W'(events.unexpected_grant);
    increment[CNT_GRANT_OVERFLOWS]   = EVENT_W'(events.grant_overflow);
    increment[CNT_RELEASE_ERRORS]    = EVENT_W'(events.release_error);
    increment[CNT_PAUSE_ASSERTIONS]  = events.pause_rises;
    increment[CNT_CFG_ERRORS]        = EVENT_W'(cfg_error);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter     <= '0;
      class_drops <= '0;
    end else if (clear_counters) begin
      counter     <= '0;
      class_drops <= '0;
    end else begin
      for (int k = 0; k < COUNTER_COUNT; k++) begin
        counter[k] <= counter[k] + COUNTER_W'(increment[k]);
      end
      for (int c = 0; c < N_CLASSES; c++) begin
        if (events.dropped && (events.drop_class == CLASS_W'(c))) begin
          class_drops[c] <= class_drops[c] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error status and interrupt
  // ---------------------------------------------------------------------------
  logic [ERR_COUNT-1:0] error_events;
  logic [ERR_COUNT-1:0] err_clear;
  logic                 irq_q;

  always_comb begin
    error_events                       = '0;
    error_events[ERR_LOSSLESS_DROP]    = events.lossless_drop;
    error_events[ERR_UNEXPECTED_GRANT] = events.unexpected_grant;
    error_events[ERR_GRANT_OVERFLOW]   = events.grant_overflow;
    error_events[ERR_RELEASE]          = events.release_error;
    error_events[ERR_CFG]              = cfg_error;
  end

  assign err_clear = (write_access && (addr == LC_REG_ERR_STATUS)) ? ERR_COUNT'(write_bits) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_status <= '0;
      err_irq_en <= '0;
      irq_q      <= 1'b0;
    end else begin
      err_status <= (err_status & ~err_clear) | error_events;
      if (write_access && (addr == LC_REG_ERR_IRQ_EN)) begin
        err_irq_en <= ERR_COUNT'(merged);
      end
      irq_q <= |(err_status & err_irq_en);
    end
  end

  // Gated so that irq_o is low from the first cycle of a reset, one cycle
  // before the synchronous reset clears irq_q
  assign irq_o = irq_q && rst_ni;

  // pprot and the byte offset within a word carry nothing
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

endmodule
