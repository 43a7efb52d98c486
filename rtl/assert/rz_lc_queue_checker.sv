// =============================================================================
// rz_lc_queue_checker.sv : assertions bound into rz_lc_queue
// =============================================================================

module rz_lc_queue_checker
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int N_QUEUES  = N_OUTPUTS * N_CLASSES,
    localparam int QUEUE_W   = $clog2(N_QUEUES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                [ N_QUEUES-1:0][CNT_W-1:0] length_q,
    input logic                [ N_QUEUES-1:0]            nonempty_q,
    input logic                [N_OUTPUTS-1:0][CNT_W-1:0] count_q,
          rz_lc_cfg_if.unit                               cfg,
          rz_lc_enq_if.store                              enq,
          rz_lc_deq_if.store                              deq,
          rz_lc_qstat_if.store                            qstat
);

  // Queues followed cell by cell, spread over the table
  localparam int TRACKED = (N_QUEUES < 4) ? N_QUEUES : 4;
  localparam int SHADOW_DEPTH = 8;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH + 1);
  localparam int SUM_W = CNT_W + QUEUE_W + 1;

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [STAMP_W-1:0]  stamp;
    logic [SOURCE_W-1:0] source;
  } shadow_t;

  // ---------------------------------------------------------------------------
  // Commit rules
  // ---------------------------------------------------------------------------
  a_enqueue_in_enqueue_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq.valid |-> cfg.enq_phase);

  a_dequeue_in_dequeue_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deq.sel_valid |-> !cfg.enq_phase);

  a_one_commit_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(enq.valid && deq.sel_valid));

  a_no_dequeue_of_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deq.sel_valid |-> nonempty_q[deq.sel_queue]);

  a_one_head_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qstat.head_event |-> !$isunknown(
      qstat.head_output
  ));

  // ---------------------------------------------------------------------------
  // Table invariants
  // ---------------------------------------------------------------------------
  logic [   N_QUEUES-1:0] nonempty_mismatch;
  logic [  N_OUTPUTS-1:0] count_mismatch;
  logic [SUM_W-1:0] total_cells;

  always_comb begin
    nonempty_mismatch = '0;
    count_mismatch    = '0;
    total_cells       = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      nonempty_mismatch[q] = nonempty_q[q] != (length_q[q] != '0);
      total_cells          = total_cells + SUM_W'(length_q[q]);
    end
    for (int j = 0; j < N_OUTPUTS; j++) begin
      logic [SUM_W-1:0] output_cells;
      output_cells = '0;
      for (int c = 0; c < N_CLASSES; c++) begin
        output_cells = output_cells + SUM_W'(length_q[j*N_CLASSES+c]);
      end
      count_mismatch[j] = output_cells != SUM_W'(count_q[j]);
    end
  end

  a_nonempty_is_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_mismatch == '0);

  a_count_is_sum_of_lengths :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_mismatch == '0);

  a_cells_within_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_cells <= SUM_W'(unsigned'(CELLS)));

  a_length_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qstat.length == length_q[qstat.length_queue]);

  // ---------------------------------------------------------------------------
  // Cell order in the tracked queues
  // ---------------------------------------------------------------------------
  // A shadow keeps the oldest cells of a queue. Once a queue outgrows it, new
  // cells are not recorded until the queue has been empty again, so the cells
  // held are always the oldest ones.
  for (genvar t = 0; t < TRACKED; t++) begin : g_track
    localparam logic [QUEUE_W-1:0] QUEUE = QUEUE_W'(unsigned'(t * (N_QUEUES - 1) / 3));

    shadow_t [SHADOW_DEPTH-1:0] shadow_q;
    logic    [    SHADOW_W-1:0] held_q;
    logic                       whole_q;
    logic                       enqueued;
    logic                       dequeued;
    shadow_t                    incoming;
    shadow_t                    head;

    assign enqueued        = enq.valid && (enq.queue_index == QUEUE);
    assign dequeued        = deq.sel_valid && (deq.sel_queue == QUEUE);
    assign incoming.addr   = enq.addr;
    assign incoming.stamp  = enq.stamp;
    assign incoming.source = enq.source;
    assign head.addr       = deq.head_addr;
    assign head.stamp      = deq.head_stamp;
    assign head.source     = deq.head_source;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q  <= '0;
        whole_q <= 1'b1;
      end else if (dequeued) begin
        for (int k = 0; k < SHADOW_DEPTH - 1; k++) begin
          shadow_q[k] <= shadow_q[k+1];
        end
        if (held_q != '0) begin
          held_q <= held_q - 1'b1;
        end
        if (length_q[QUEUE] == CNT_W'(1'b1)) begin
          whole_q <= 1'b1;
        end
      end else if (enqueued) begin
        if (whole_q && (held_q != SHADOW_W'(unsigned'(SHADOW_DEPTH)))) begin
          shadow_q[held_q] <= incoming;
          held_q           <= held_q + 1'b1;
        end else begin
          whole_q <= 1'b0;
        end
      end
    end

    a_fifo_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dequeued && (held_q != '0) |-> head == shadow_q[0]);

    a_length_is_cells_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      whole_q |-> length_q[QUEUE] == CNT_W'({1'b0, held_q}));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic deq_emptied_q;
  logic [QUEUE_W-1:0] deq_queue_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      deq_emptied_q <= 1'b0;
    end else begin
      deq_emptied_q <= deq.sel_valid && (length_q[deq.sel_queue] == CNT_W'(1'b1));
    end
    deq_queue_q <= deq.sel_queue;
  end

  c_refill_after_last_cell :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    deq_emptied_q && enq.valid && (enq.queue_index == deq_queue_q));

  c_append_after_dequeue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !deq_emptied_q && $past(
      deq.sel_valid
  ) && enq.valid && (enq.queue_index == deq_queue_q));

endmodule

bind rz_lc_queue rz_lc_queue_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .N_CLASSES(N_CLASSES),
    .N_SOURCES(N_SOURCES),
    .CELLS    (CELLS)
) u_queue_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .length_q  (length_q),
    .nonempty_q(nonempty_q),
    .count_q   (count_q),
    .cfg       (cfg),
    .enq       (enq),
    .deq       (deq),
    .qstat     (qstat)
);
