// =============================================================================
// rz_lc_dequeue.sv : grant FIFO, class selection, flush and descriptors
// =============================================================================

module rz_lc_dequeue
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Dequeue descriptors
    output logic                m_deq_valid_o,
    output logic [  ADDR_W-1:0] m_deq_addr_o,
    output logic [OUTPUT_W-1:0] m_deq_output_o,
    output logic [ CLASS_W-1:0] m_deq_class_o,
    output logic [SOURCE_W-1:0] m_deq_source_o,
    output logic [ STAMP_W-1:0] m_deq_stamp_o,
    output logic                m_deq_discard_o,

    rz_lc_cfg_if.unit       cfg,
    rz_lc_grant_if.dequeue  grant,
    rz_lc_deq_if.dequeue    deq,
    rz_lc_depart_if.dequeue depart,
    rz_lc_flush_if.dequeue  flush,
    rz_lc_event_if.dequeue  events
);

  if (N_CLASSES != (1 << CLASS_W)) begin : g_class_check
    $error("N_CLASSES must be a power of two");
  end

  localparam int FIFO_PTR_W = $clog2(GRANT_FIFO_DEPTH);
  localparam int FIFO_CNT_W = $clog2(GRANT_FIFO_DEPTH + 1);
  localparam int CREDIT_W = WEIGHT_W + 1;

  localparam logic [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_CNT_W'(unsigned'(GRANT_FIFO_DEPTH));
  localparam logic [CLASS_W-1:0] LAST_CLASS = CLASS_W'(unsigned'(N_CLASSES - 1));

  logic dequeue_phase;

  assign dequeue_phase = !cfg.enq_phase;

  // ---------------------------------------------------------------------------
  // Grant FIFO
  // ---------------------------------------------------------------------------
  logic [GRANT_FIFO_DEPTH-1:0][OUTPUT_W-1:0] fifo_entry_q;
  logic [      FIFO_PTR_W-1:0]               fifo_read_q;
  logic [      FIFO_PTR_W-1:0]               fifo_write_q;
  logic [      FIFO_CNT_W-1:0]               fifo_count_q;
  logic                                      fifo_full_q;
  logic                                      push;
  logic                                      pop;
  logic [      FIFO_CNT_W-1:0]               fifo_count_next;

  assign push = grant.push && !fifo_full_q;
  assign pop  = dequeue_phase && (fifo_count_q != '0);

  always_comb begin
    fifo_count_next = fifo_count_q;
    if (push && !pop) begin
      fifo_count_next = fifo_count_q + 1'b1;
    end else if (pop && !push) begin
      fifo_count_next = fifo_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
      fifo_full_q  <= 1'b0;
    end else begin
      fifo_count_q <= fifo_count_next;
      fifo_full_q  <= fifo_count_next == FIFO_FULL;
      if (push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_entry_q[fifo_write_q] <= grant.out_index;
    end
  end

  assign grant.full            = fifo_full_q;
  assign events.grant_overflow = grant.push && fifo_full_q;

  // ---------------------------------------------------------------------------
  // Flush state
  // ---------------------------------------------------------------------------
  logic [N_CLASSES-1:0][CNT_W-1:0] flush_left_q;
  logic [ OUTPUT_W-1:0]            flush_output_q;
  logic [N_CLASSES-1:0]            flush_pending;
  logic                            flush_active;

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_flush_pending
    assign flush_pending[c] = flush_left_q[c] != '0;
  end

  assign flush_active = |flush_pending;

  // ---------------------------------------------------------------------------
  // Pop or flush step (P)
  // ---------------------------------------------------------------------------
  // A step is taken in every dequeue-phase cycle without a pop while a flush
  // may have work. It is dropped in P + 1 when the commit in P took the last
  // counted cell.
  logic                select_grant_q;
  logic                select_step_q;
  logic [OUTPUT_W-1:0] select_output_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      select_grant_q <= 1'b0;
      select_step_q  <= 1'b0;
    end else begin
      select_grant_q <= pop;
      select_step_q  <= dequeue_phase && !pop && (flush.start || flush_active);
    end
  end

  always_ff @(posedge clk_i) begin
    select_output_q <= fifo_entry_q[fifo_read_q];
  end

  // ---------------------------------------------------------------------------
  // Class selection (P + 1)
  // ---------------------------------------------------------------------------
  logic [N_OUTPUTS-1:0][ CLASS_W-1:0] pointer_q;
  logic [N_OUTPUTS-1:0][WEIGHT_W-1:0] credit_q;
  logic [N_CLASSES-1:0]               row;
  logic [N_CLASSES-1:0]               strict_mask;
  logic [N_CLASSES-1:0]               strict_row;
  logic [N_CLASSES-1:0]               shared_row;
  logic [N_CLASSES-1:0]               shared_upper;
  logic [  CLASS_W-1:0]               pointer;
  logic [ WEIGHT_W-1:0]               credit;
  logic [  CLASS_W-1:0]               strict_class;
  logic [  CLASS_W-1:0]               shared_class;
  logic [  CLASS_W-1:0]               step_class;
  logic [ CREDIT_W-1:0]               credit_next;
  logic [ WEIGHT_W-1:0]               weight;
  logic                               weight_reached;
  logic                               grant_stale;
  logic                               step_valid;
  logic [  CLASS_W-1:0]               chosen_class;
  logic [ OUTPUT_W-1:0]               chosen_output;

  assign pointer = pointer_q[select_output_q];
  assign credit  = credit_q[select_output_q];

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_row
    assign row[c]         = deq.nonempty[{select_output_q, CLASS_W'(unsigned'(c))}];
    assign strict_mask[c] = cfg.class_ctrl[c].strict;
  end

  assign strict_row   = row & strict_mask;
  assign shared_row   = row & ~strict_mask;
  assign shared_upper = shared_row & ({N_CLASSES{1'b1}} << pointer);

  // Highest strict class, lowest shared class at or after the pointer, and
  // lowest class with a flush count
  always_comb begin
    strict_class = '0;
    for (int c = 0; c < N_CLASSES; c++) begin
      if (strict_row[c]) begin
        strict_class = CLASS_W'(unsigned'(c));
      end
    end
  end

  always_comb begin
    shared_class = '0;
    for (int c = N_CLASSES - 1; c >= 0; c--) begin
      if (shared_row[c]) begin
        shared_class = CLASS_W'(unsigned'(c));
      end
    end
    for (int c = N_CLASSES - 1; c >= 0; c--) begin
      if (shared_upper[c]) begin
        shared_class = CLASS_W'(unsigned'(c));
      end
    end
  end

  always_comb begin
    step_class = '0;
    for (int c = N_CLASSES - 1; c >= 0; c--) begin
      if (flush_pending[c]) begin
        step_class = CLASS_W'(unsigned'(c));
      end
    end
  end

  assign weight = cfg.class_ctrl[shared_class].weight;
  assign credit_next = (shared_class == pointer) ? CREDIT_W'(credit) + 1'b1 : CREDIT_W'(1);
  assign weight_reached = credit_next >= CREDIT_W'(weight);
  assign grant_stale = row == '0;
  assign step_valid = select_step_q && flush_active;
  assign chosen_class   = select_grant_q ? ((strict_row != '0) ? strict_class : shared_class) :
                          step_class;
  assign chosen_output = select_grant_q ? select_output_q : flush_output_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      credit_q  <= '0;
    end else if (select_grant_q && (strict_row == '0) && (shared_row != '0)) begin
      if (weight_reached) begin
        pointer_q[select_output_q] <= (shared_class == LAST_CLASS) ? '0 : shared_class + 1'b1;
        credit_q[select_output_q]  <= '0;
      end else begin
        pointer_q[select_output_q] <= shared_class;
        credit_q[select_output_q]  <= credit_next[WEIGHT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit (P + 2)
  // ---------------------------------------------------------------------------
  logic                commit_grant_q;
  logic                commit_step_q;
  logic                commit_stale_q;
  logic [OUTPUT_W-1:0] commit_output_q;
  logic [ CLASS_W-1:0] commit_class_q;
  logic                commit_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_grant_q <= 1'b0;
      commit_step_q  <= 1'b0;
      commit_stale_q <= 1'b0;
    end else begin
      commit_grant_q <= select_grant_q;
      commit_step_q  <= !select_grant_q && step_valid;
      commit_stale_q <= select_grant_q && grant_stale;
    end
  end

  always_ff @(posedge clk_i) begin
    commit_output_q <= chosen_output;
    commit_class_q  <= chosen_class;
  end

  assign commit_valid         = (commit_grant_q && !commit_stale_q) || commit_step_q;

  assign deq.sel_valid        = commit_valid;
  assign deq.sel_queue        = {commit_output_q, commit_class_q};

  assign depart.valid         = commit_valid;
  assign depart.discard       = commit_step_q;
  assign depart.out_index     = commit_output_q;
  assign depart.class_index   = commit_class_q;
  assign depart.source        = deq.head_source;
  assign depart.addr          = deq.head_addr;
  assign depart.retire        = commit_grant_q;
  assign depart.retire_output = commit_output_q;
  assign depart.stale         = commit_stale_q;

  assign events.dequeued      = commit_grant_q && !commit_stale_q;
  assign events.flushed       = commit_step_q;
  assign events.stale_grant   = commit_stale_q;

  // ---------------------------------------------------------------------------
  // Flush counts
  // ---------------------------------------------------------------------------
  // Counts are sampled in the start cycle, less a commit to the same queue in
  // that cycle, so only cells present at the command are flushed.
  logic [N_CLASSES-1:0] start_target;
  logic [N_CLASSES-1:0] commit_hit;
  logic [N_CLASSES-1:0] start_hit;

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_flush_hit
    assign start_target[c] = flush.all || (flush.class_index == CLASS_W'(unsigned'(c)));
    assign commit_hit[c]   = commit_valid && (commit_output_q == flush_output_q) &&
                             (commit_class_q == CLASS_W'(unsigned'(c)));
    assign start_hit[c]    = commit_valid && (commit_output_q == flush.out_index) &&
                             (commit_class_q == CLASS_W'(unsigned'(c)));
  end

  assign deq.flush_output = flush.out_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_left_q   <= '0;
      flush_output_q <= '0;
    end else if (flush.start) begin
      flush_output_q <= flush.out_index;
      for (int c = 0; c < N_CLASSES; c++) begin
        if (!start_target[c]) begin
          flush_left_q[c] <= '0;
        end else if (start_hit[c] && (deq.flush_length[c] != '0)) begin
          flush_left_q[c] <= deq.flush_length[c] - 1'b1;
        end else begin
          flush_left_q[c] <= deq.flush_length[c];
        end
      end
    end else begin
      for (int c = 0; c < N_CLASSES; c++) begin
        if (commit_hit[c] && flush_pending[c]) begin
          flush_left_q[c] <= flush_left_q[c] - 1'b1;
        end
      end
    end
  end

  assign flush.busy = flush.start || flush_active;

  // ---------------------------------------------------------------------------
  // Descriptor (P + 3)
  // ---------------------------------------------------------------------------
  // The valid is gated by the reset as well, so that a descriptor committed
  // just before the reset does not appear in its first cycle
  logic descriptor_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      descriptor_valid_q <= 1'b0;
    end else begin
      descriptor_valid_q <= commit_valid;
    end
  end

  assign m_deq_valid_o = descriptor_valid_q && rst_ni;

  always_ff @(posedge clk_i) begin
    m_deq_addr_o    <= deq.head_addr;
    m_deq_output_o  <= commit_output_q;
    m_deq_class_o   <= commit_class_q;
    m_deq_source_o  <= deq.head_source;
    m_deq_stamp_o   <= deq.head_stamp;
    m_deq_discard_o <= commit_step_q;
  end

endmodule
