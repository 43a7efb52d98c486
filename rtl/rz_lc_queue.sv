// =============================================================================
// rz_lc_queue.sv : queue table, per-output counts and link RAM
// =============================================================================

module rz_lc_queue
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int N_QUEUES  = N_OUTPUTS * N_CLASSES,
    localparam int QUEUE_W   = $clog2(N_QUEUES),
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    rz_lc_cfg_if.unit cfg,
    rz_lc_enq_if.store enq,
    rz_lc_deq_if.store deq,
    rz_lc_qstat_if.store qstat
);

  // The output of a queue is its upper index bits
  if (N_CLASSES != (1 << CLASS_W)) begin : g_class_check
    $error("N_CLASSES must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Link entries
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]   next;
    logic [STAMP_W-1:0]  stamp;
    logic [SOURCE_W-1:0] source;
  } link_t;

  localparam int LINK_W = $bits(link_t);

  // ---------------------------------------------------------------------------
  // Queue table
  // ---------------------------------------------------------------------------
  logic [ N_QUEUES-1:0][  ADDR_W-1:0] head_q;
  logic [ N_QUEUES-1:0][  ADDR_W-1:0] tail_q;
  logic [ N_QUEUES-1:0][ STAMP_W-1:0] head_stamp_q;
  logic [ N_QUEUES-1:0][SOURCE_W-1:0] head_source_q;
  logic [ N_QUEUES-1:0][   CNT_W-1:0] length_q;
  logic [ N_QUEUES-1:0]               nonempty_q;
  logic [N_OUTPUTS-1:0][   CNT_W-1:0] count_q;

  // ---------------------------------------------------------------------------
  // Enqueue commit
  // ---------------------------------------------------------------------------
  logic                               link_write;

  assign link_write = enq.valid && nonempty_q[enq.queue_index];

  // ---------------------------------------------------------------------------
  // Dequeue commit and head install
  // ---------------------------------------------------------------------------
  // The install in the cycle after a commit is skipped when the commit took
  // the last cell. An enqueue in that cycle then finds the queue empty and
  // takes the head itself.
  logic  [OUTPUT_W-1:0] deq_output;
  logic                 install_q;
  logic  [ QUEUE_W-1:0] install_queue_q;
  logic                 output_event_q;
  logic  [OUTPUT_W-1:0] output_event_index_q;
  link_t                link_read;

  assign deq_output = deq.sel_queue[QUEUE_W-1:CLASS_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      install_q      <= 1'b0;
      output_event_q <= 1'b0;
    end else begin
      install_q      <= deq.sel_valid && (length_q[deq.sel_queue] != CNT_W'(1'b1));
      output_event_q <= deq.sel_valid && (count_q[deq_output] != CNT_W'(1'b1));
    end
  end

  always_ff @(posedge clk_i) begin
    install_queue_q      <= deq.sel_queue;
    output_event_index_q <= deq_output;
  end

  // ---------------------------------------------------------------------------
  // Lengths, nonempty bits and per-output counts
  // ---------------------------------------------------------------------------
  logic [ N_QUEUES-1:0] enq_hit;
  logic [ N_QUEUES-1:0] deq_hit;
  logic [ N_QUEUES-1:0] install_hit;
  logic [N_OUTPUTS-1:0] enq_output_hit;
  logic [N_OUTPUTS-1:0] deq_output_hit;

  for (genvar q = 0; q < N_QUEUES; q++) begin : g_hit
    assign enq_hit[q]     = enq.valid && (enq.queue_index == QUEUE_W'(unsigned'(q)));
    assign deq_hit[q]     = deq.sel_valid && (deq.sel_queue == QUEUE_W'(unsigned'(q)));
    assign install_hit[q] = install_q && (install_queue_q == QUEUE_W'(unsigned'(q)));
  end

  for (genvar j = 0; j < N_OUTPUTS; j++) begin : g_output_hit
    assign enq_output_hit[j] = |enq_hit[j*N_CLASSES+:N_CLASSES];
    assign deq_output_hit[j] = |deq_hit[j*N_CLASSES+:N_CLASSES];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      length_q   <= '0;
      nonempty_q <= '0;
      count_q    <= '0;
    end else begin
      for (int q = 0; q < N_QUEUES; q++) begin
        if (enq_hit[q]) begin
          length_q[q]   <= length_q[q] + 1'b1;
          nonempty_q[q] <= 1'b1;
        end else if (deq_hit[q]) begin
          length_q[q]   <= length_q[q] - 1'b1;
          nonempty_q[q] <= length_q[q] != CNT_W'(1'b1);
        end
      end
      for (int j = 0; j < N_OUTPUTS; j++) begin
        if (enq_output_hit[j]) begin
          count_q[j] <= count_q[j] + 1'b1;
        end else if (deq_output_hit[j]) begin
          count_q[j] <= count_q[j] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Heads and tails
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int q = 0; q < N_QUEUES; q++) begin
      if (enq_hit[q] && !nonempty_q[q]) begin
        head_q[q]        <= enq.addr;
        head_stamp_q[q]  <= enq.stamp;
        head_source_q[q] <= enq.source;
      end else if (install_hit[q]) begin
        head_q[q]        <= link_read.next;
        head_stamp_q[q]  <= link_read.stamp;
        head_source_q[q] <= link_read.source;
      end
      if (enq_hit[q]) begin
        tail_q[q] <= enq.addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link RAM
  // ---------------------------------------------------------------------------
  // Writes come only in enqueue-phase cycles and reads only in dequeue-phase
  // cycles, so one port serves both.
  link_t              link_data;
  logic  [ADDR_W-1:0] link_addr;
  logic  [LINK_W-1:0] link_rdata;

  assign link_data.next   = enq.addr;
  assign link_data.stamp  = enq.stamp;
  assign link_data.source = enq.source;
  assign link_addr        = link_write ? tail_q[enq.queue_index] : head_q[deq.sel_queue];
  assign link_read        = link_t'(link_rdata);

  rz_lc_ram #(
      .DEPTH(CELLS),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .req_i  (link_write || deq.sel_valid),
      .we_i   (link_write),
      .addr_i (link_addr),
      .wdata_i(link_data),
      .rdata_o(link_rdata)
  );

  // ---------------------------------------------------------------------------
  // Dequeue side
  // ---------------------------------------------------------------------------
  assign deq.nonempty    = nonempty_q;
  assign deq.head_addr   = head_q[deq.sel_queue];
  assign deq.head_stamp  = head_stamp_q[deq.sel_queue];
  assign deq.head_source = head_source_q[deq.sel_queue];

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_flush_length
    assign deq.flush_length[c] = length_q[{deq.flush_output, CLASS_W'(unsigned'(c))}];
  end

  // ---------------------------------------------------------------------------
  // Counts, head events and reads
  // ---------------------------------------------------------------------------
  // A head event follows every commit that leaves its output nonempty, also
  // when the queue itself was emptied and no head is installed. An enqueue
  // raises none, because the scheduler stamps an arrival itself.
  assign qstat.count       = count_q;
  assign qstat.head_event  = output_event_q;
  assign qstat.head_output = output_event_index_q;
  assign qstat.length      = length_q[qstat.length_queue];

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_stamp
    assign qstat.stamp_class[c]    = head_stamp_q[{qstat.stamp_output, CLASS_W'(unsigned'(c))}];
    assign qstat.stamp_nonempty[c] = nonempty_q[{qstat.stamp_output, CLASS_W'(unsigned'(c))}];
  end

endmodule
