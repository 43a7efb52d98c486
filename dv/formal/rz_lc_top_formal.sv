// =============================================================================
// rz_lc_top_formal.sv : line-card manager proof harness
// =============================================================================

module rz_lc_top_formal
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 2,
    parameter  int N_CLASSES = 2,
    parameter  int N_SOURCES = 2,
    parameter  int CELLS     = 8,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1,
    localparam int N_QUEUES  = N_OUTPUTS * N_CLASSES,
    localparam int QUEUE_W   = $clog2(N_QUEUES),
    localparam int N_PGS     = N_SOURCES * N_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4, free within the protocol
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [           2:0] pprot_i,

    // Datapath and scheduler, free
    input logic                s_enq_tvalid_i,
    input logic [OUTPUT_W-1:0] s_enq_output_i,
    input logic [ CLASS_W-1:0] s_enq_class_i,
    input logic [SOURCE_W-1:0] s_enq_source_i,
    input logic                grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic                slot_start_i,
    input logic [ STAMP_W-1:0] slot_count_i,
    input logic                s_rel_tvalid_i,
    input logic [  ADDR_W-1:0] s_rel_addr_i,
    input logic                m_rep_tready_i,
    input logic                rep_resync_i,

    // Choice of the report obligation to follow, free
    input logic [N_OUTPUTS-1:0] track_i
);

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                s_enq_tready;
  logic                m_enq_rsp_valid;
  logic                m_enq_rsp_drop;
  logic [REASON_W-1:0] m_enq_rsp_reason;
  logic [  ADDR_W-1:0] m_enq_rsp_addr;
  logic [   N_PGS-1:0] pause;
  logic                m_deq_valid;
  logic [  ADDR_W-1:0] m_deq_addr;
  logic [OUTPUT_W-1:0] m_deq_output;
  logic [ CLASS_W-1:0] m_deq_class;
  logic [SOURCE_W-1:0] m_deq_source;
  logic [ STAMP_W-1:0] m_deq_stamp;
  logic                m_deq_discard;
  logic                s_rel_tready;
  logic                m_rep_tvalid;
  logic [ TDATA_W-1:0] m_rep_tdata;
  logic                irq;

  rz_lc_top #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .s_enq_tvalid_i    (s_enq_tvalid_i),
      .s_enq_tready_o    (s_enq_tready),
      .s_enq_output_i    (s_enq_output_i),
      .s_enq_class_i     (s_enq_class_i),
      .s_enq_source_i    (s_enq_source_i),
      .m_enq_rsp_valid_o (m_enq_rsp_valid),
      .m_enq_rsp_drop_o  (m_enq_rsp_drop),
      .m_enq_rsp_reason_o(m_enq_rsp_reason),
      .m_enq_rsp_addr_o  (m_enq_rsp_addr),
      .pause_o           (pause),
      .grant_valid_i     (grant_valid_i),
      .grant_port_i      (grant_port_i),
      .slot_start_i      (slot_start_i),
      .slot_count_i      (slot_count_i),
      .m_deq_valid_o     (m_deq_valid),
      .m_deq_addr_o      (m_deq_addr),
      .m_deq_output_o    (m_deq_output),
      .m_deq_class_o     (m_deq_class),
      .m_deq_source_o    (m_deq_source),
      .m_deq_stamp_o     (m_deq_stamp),
      .m_deq_discard_o   (m_deq_discard),
      .s_rel_tvalid_i    (s_rel_tvalid_i),
      .s_rel_tready_o    (s_rel_tready),
      .s_rel_addr_i      (s_rel_addr_i),
      .m_rep_tvalid_o    (m_rep_tvalid),
      .m_rep_tready_i    (m_rep_tready_i),
      .m_rep_tdata_o     (m_rep_tdata),
      .rep_resync_i      (rep_resync_i),
      .irq_o             (irq)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start of every trace
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic active;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign active = rst_ni && !first_q;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // An APB access phase follows a setup phase with the same address, write
  // and data (AMBA APB4). Slot boundaries are never in consecutive cycles, as
  // the scheduler spaces them by at least MIN_SLOT_LEN cycles.
  logic                  setup_q;
  logic [APB_ADDR_W-1:0] setup_addr_q;
  logic                  setup_write_q;
  logic [          31:0] setup_wdata_q;
  logic [           3:0] setup_strb_q;
  logic                  slot_start_q;

  always_ff @(posedge clk_i) begin
    setup_q       <= psel_i && !penable_i;
    setup_addr_q  <= paddr_i;
    setup_write_q <= pwrite_i;
    setup_wdata_q <= pwdata_i;
    setup_strb_q  <= pstrb_i;
    slot_start_q  <= slot_start_i;
  end

  always_comb begin
    if (!first_q && penable_i) begin
      assume (psel_i && setup_q);
      assume (paddr_i == setup_addr_q);
      assume (pwrite_i == setup_write_q);
      assume (pwdata_i == setup_wdata_q);
      assume (pstrb_i == setup_strb_q);
    end
    if (!first_q && slot_start_q) begin
      assume (!slot_start_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Internal events
  // ---------------------------------------------------------------------------
  logic                enq_phase;
  logic                enq_valid;
  logic [ QUEUE_W-1:0] enq_queue;
  logic [SOURCE_W-1:0] enq_source;
  logic [  ADDR_W-1:0] enq_addr;
  logic                depart_valid;
  logic [ QUEUE_W-1:0] depart_queue;
  logic [SOURCE_W-1:0] depart_source;
  logic [  ADDR_W-1:0] depart_addr;
  logic                join_valid;
  logic [  ADDR_W-1:0] join_addr;
  logic [   CNT_W-1:0] free_count;
  logic [   CELLS-1:0] owned;

  assign enq_phase     = u_dut.cfg_bus.enq_phase;
  assign enq_valid     = u_dut.enq_bus.valid;
  assign enq_queue     = u_dut.enq_bus.queue_index;
  assign enq_source    = u_dut.enq_bus.source;
  assign enq_addr      = u_dut.enq_bus.addr;
  assign depart_valid  = u_dut.depart_bus.valid;
  assign depart_queue  = {u_dut.depart_bus.out_index, u_dut.depart_bus.class_index};
  assign depart_source = u_dut.depart_bus.source;
  assign depart_addr   = u_dut.depart_bus.addr;
  assign join_valid    = u_dut.u_buffer.join_cell;
  assign join_addr     = u_dut.u_buffer.release_head;
  assign free_count    = u_dut.u_buffer.free_count;
  assign owned         = u_dut.u_buffer.owned;

`ifdef CHECK_CELLS
  `define LC_CELL_MODEL
  `define LC_FREE_MODEL
  `define LC_STAGES
`endif
`ifdef CHECK_COUNTS
  `define LC_CELL_MODEL
  `define LC_FREE_MODEL
  `define LC_STAGES
`endif
`ifdef REPORT_PROOF
  `define LC_STAGES
`endif

`ifdef LC_STAGES
  // ---------------------------------------------------------------------------
  // Stages in their phases
  // ---------------------------------------------------------------------------
  always_comb begin
    if (active) begin
      h_enqueue_phase : assert (!enq_valid || enq_phase);
      h_depart_phase : assert (!depart_valid || !enq_phase);
      h_install_phase : assert (!u_dut.u_queue.install_q || enq_phase);
      h_request_phase : assert (!u_dut.u_admit.request_valid_q || !enq_phase);
      h_commit_phase : assert (!u_dut.u_admit.commit_valid_q || enq_phase);
      h_select_phase :
      assert (!(u_dut.u_dequeue.select_grant_q || u_dut.u_dequeue.select_step_q) || enq_phase);
      h_dequeue_commit_phase :
      assert (!(u_dut.u_dequeue.commit_grant_q || u_dut.u_dequeue.commit_step_q) || !enq_phase);
    end
  end

  // Nonempty bits and per-output counts follow the queue lengths
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_length_helper
    always_comb begin
      if (active) begin
        h_nonempty : assert (u_dut.u_queue.nonempty_q[q] == (u_dut.u_queue.length_q[q] != '0));
      end
    end
  end

  for (genvar j = 0; j < N_OUTPUTS; j++) begin : g_output_helper
    logic [CNT_W-1:0] output_cells;

    always_comb begin
      output_cells = '0;
      for (int c = 0; c < N_CLASSES; c++) begin
        output_cells = output_cells + u_dut.u_queue.length_q[j*N_CLASSES+c];
      end
      if (active) begin
        h_output_count : assert (u_dut.u_queue.count_q[j] == output_cells);
      end
    end
  end
`endif

`ifdef LC_CELL_MODEL
  // ---------------------------------------------------------------------------
  // Cell model
  // ---------------------------------------------------------------------------
  // One state per address. A queued cell keeps its queue, its source and its
  // rank, the number of cells ahead of it in its queue.
  typedef enum logic [1:0] {
    CELL_FREE   = 2'd0,
    CELL_QUEUED = 2'd1,
    CELL_HELD   = 2'd2
  } cell_state_e;

  cell_state_e [   CELLS-1:0]               state_q;
  logic        [   CELLS-1:0][ QUEUE_W-1:0] queue_q;
  logic        [   CELLS-1:0][SOURCE_W-1:0] source_q;
  logic        [   CELLS-1:0][  ADDR_W-1:0] rank_q;
  logic        [N_QUEUES-1:0][   CNT_W-1:0] model_length;
  logic        [   CELLS-1:0]               queued;

  always_comb begin
    model_length = '0;
    for (int a = 0; a < CELLS; a++) begin
      queued[a] = state_q[a] == CELL_QUEUED;
      if (queued[a]) begin
        model_length[queue_q[a]] = model_length[queue_q[a]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      for (int a = 0; a < CELLS; a++) begin
        if (enq_valid && (enq_addr == ADDR_W'(a))) begin
          state_q[a]  <= CELL_QUEUED;
          queue_q[a]  <= enq_queue;
          source_q[a] <= enq_source;
          rank_q[a]   <= ADDR_W'(model_length[enq_queue]);
        end else if (depart_valid && (depart_addr == ADDR_W'(a))) begin
          state_q[a] <= CELL_HELD;
        end else if (join_valid && (join_addr == ADDR_W'(a))) begin
          state_q[a] <= CELL_FREE;
        end else if (depart_valid && queued[a] && (queue_q[a] == depart_queue)) begin
          rank_q[a] <= rank_q[a] - 1'b1;
        end
      end
    end
  end

  // One state per address and FIFO order
  always_comb begin
    if (active) begin
      if (depart_valid) begin
        a_depart_queued : assert (state_q[depart_addr] == CELL_QUEUED);
        a_depart_queue : assert (queue_q[depart_addr] == depart_queue);
        a_fifo_order : assert (rank_q[depart_addr] == '0);
        a_depart_source : assert (source_q[depart_addr] == depart_source);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue table, link RAM and dequeue pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]   next;
    logic [STAMP_W-1:0]  stamp;
    logic [SOURCE_W-1:0] source;
  } link_t;

  logic  [ N_QUEUES-1:0][  ADDR_W-1:0] head;
  logic  [ N_QUEUES-1:0][  ADDR_W-1:0] tail;
  logic  [ N_QUEUES-1:0][SOURCE_W-1:0] head_source;
  logic  [ N_QUEUES-1:0][   CNT_W-1:0] length;
  logic  [ N_QUEUES-1:0]               nonempty;
  logic                                install;
  logic  [  QUEUE_W-1:0]               install_queue;
  link_t                               link_read;
  link_t [    CELLS-1:0]               link_entry;
  logic  [N_CLASSES-1:0][   CNT_W-1:0] flush_left;
  logic  [ OUTPUT_W-1:0]               flush_output;
  logic  [N_CLASSES-1:0]               flush_over;

  assign head          = u_dut.u_queue.head_q;
  assign tail          = u_dut.u_queue.tail_q;
  assign head_source   = u_dut.u_queue.head_source_q;
  assign length        = u_dut.u_queue.length_q;
  assign nonempty      = u_dut.u_queue.nonempty_q;
  assign install       = u_dut.u_queue.install_q;
  assign install_queue = u_dut.u_queue.install_queue_q;
  assign link_read     = link_t'(u_dut.u_queue.u_link_ram.rdata_q);
  assign flush_left    = u_dut.u_dequeue.flush_left_q;
  assign flush_output  = u_dut.u_dequeue.flush_output_q;

  for (genvar a = 0; a < CELLS; a++) begin : g_link_entry
    assign link_entry[a] = link_t'(u_dut.u_queue.u_link_ram.memory[a]);
  end

  // A remaining flush count never exceeds its queue length
  for (genvar c = 0; c < N_CLASSES; c++) begin : g_flush_over
    assign flush_over[c] = flush_left[c] > length[{flush_output, CLASS_W'(unsigned'(c))}];
  end

  // Flush counts and departures
  always_comb begin
    if (active) begin
      h_flush_left : assert (flush_over == '0);
      if (depart_valid) begin
        h_depart_nonempty : assert (nonempty[depart_queue]);
      end
    end
  end

  // Head, tail and the head installed from the link read
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue_helper
    localparam logic [QUEUE_W-1:0] QUEUE = QUEUE_W'(unsigned'(q));

    logic              installing;
    logic [ADDR_W-1:0] head_cell;
    logic [ADDR_W-1:0] tail_cell;
    logic [ADDR_W-1:0] next_cell;

    assign installing = install && (install_queue == QUEUE);
    assign head_cell  = head[q];
    assign tail_cell  = tail[q];
    assign next_cell  = link_read.next;

    always_comb begin
      if (active) begin
        h_length : assert (length[q] == model_length[q]);
        if (installing) begin
          h_install_nonempty : assert (nonempty[q]);
          h_install_cell :
          assert (queued[next_cell] && (queue_q[next_cell] == QUEUE) && (rank_q[next_cell] == '0));
          h_install_source : assert (link_read.source == source_q[next_cell]);
        end
        if (nonempty[q] && !installing) begin
          h_head_cell :
          assert (queued[head_cell] && (queue_q[head_cell] == QUEUE) && (rank_q[head_cell] == '0));
          h_head_source : assert (head_source[q] == source_q[head_cell]);
        end
        if (nonempty[q]) begin
          h_tail_cell :
          assert (queued[tail_cell] && (queue_q[tail_cell] == QUEUE) &&
                  (CNT_W'(rank_q[tail_cell]) == length[q] - 1'b1));
        end
      end
    end
  end

  // Ranks of a queue are distinct and below its length, and every cell but
  // the tail links to the cell of the next rank
  for (genvar a = 0; a < CELLS; a++) begin : g_cell_helper
    logic [QUEUE_W-1:0] queue;
    logic [ ADDR_W-1:0] next_cell;
    logic               has_next;

    assign queue     = queue_q[a];
    assign next_cell = link_entry[a].next;
    assign has_next  = CNT_W'(rank_q[a]) + 1'b1 < length[queue];

    always_comb begin
      if (active) begin
        h_state_known : assert (state_q[a] != 2'd3);
        if (queued[a]) begin
          h_rank_in_queue : assert (CNT_W'(rank_q[a]) < length[queue]);
        end
        if (queued[a] && has_next) begin
          h_link_next :
          assert (queued[next_cell] && (queue_q[next_cell] == queue) &&
                  (rank_q[next_cell] == rank_q[a] + 1'b1));
          h_link_source : assert (link_entry[a].source == source_q[next_cell]);
        end
      end
    end

    for (genvar b = a + 1; b < CELLS; b++) begin : g_pair
      always_comb begin
        if (active && queued[a] && queued[b] && (queue_q[a] == queue_q[b])) begin
          h_rank_distinct : assert (rank_q[a] != rank_q[b]);
        end
      end
    end
  end
`endif

`ifdef LC_FREE_MODEL
  // ---------------------------------------------------------------------------
  // Free structure
  // ---------------------------------------------------------------------------
  // Unused addresses at and above the bump counter, prefetch registers, a RAM
  // read in flight, RAM entries and a RAM write in flight
  localparam int PREFETCH_DEPTH = 2;

  logic [CNT_W-1:0] bump;
  logic bump_done;
  logic [PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch;
  logic [1:0] prefetch_count;
  logic read_pending;
  logic [ADDR_W-1:0] read_data;
  logic [CNT_W-1:0] ram_count;
  logic [ADDR_W-1:0] ram_read_ptr;
  logic [ADDR_W-1:0] ram_write_ptr;
  logic join_pending;
  logic [ADDR_W-1:0] join_pending_addr;
  logic [CELLS-1:0][ADDR_W-1:0] free_entry;
  logic [CNT_W-1:0] ram_stored;
  logic [CELLS-1:0][CNT_W-1:0] free_hits;
  logic [CNT_W-1:0] free_cells;
  logic [CNT_W-1:0] queued_cells;
  logic [CNT_W-1:0] queue_total;

  assign bump              = u_dut.u_buffer.bump;
  assign bump_done         = u_dut.u_buffer.bump_done;
  assign prefetch          = u_dut.u_buffer.prefetch;
  assign prefetch_count    = u_dut.u_buffer.prefetch_count;
  assign read_pending      = u_dut.u_buffer.read_pending;
  assign read_data         = u_dut.u_buffer.u_free_ram.rdata_q;
  assign ram_count         = u_dut.u_buffer.ram_count;
  assign ram_read_ptr      = u_dut.u_buffer.ram_read_ptr;
  assign ram_write_ptr     = u_dut.u_buffer.ram_write_ptr;
  assign join_pending      = u_dut.u_buffer.join_pending;
  assign join_pending_addr = u_dut.u_buffer.join_addr;
  assign ram_stored        = ram_count - CNT_W'(join_pending);

  for (genvar a = 0; a < CELLS; a++) begin : g_free_entry
    assign free_entry[a] = u_dut.u_buffer.u_free_ram.memory[a];
  end

  // Times each address appears in the free structure
  always_comb begin
    for (int a = 0; a < CELLS; a++) begin
      free_hits[a] = '0;
      if (!bump_done && (CNT_W'(a) >= bump)) begin
        free_hits[a] = free_hits[a] + 1'b1;
      end
      for (int i = 0; i < PREFETCH_DEPTH; i++) begin
        if ((2'(i) < prefetch_count) && (prefetch[i] == ADDR_W'(a))) begin
          free_hits[a] = free_hits[a] + 1'b1;
        end
      end
      if (read_pending && (read_data == ADDR_W'(a))) begin
        free_hits[a] = free_hits[a] + 1'b1;
      end
      for (int k = 0; k < CELLS; k++) begin
        if ((CNT_W'(k) < ram_stored) && (free_entry[ram_read_ptr+ADDR_W'(k)] == ADDR_W'(a))) begin
          free_hits[a] = free_hits[a] + 1'b1;
        end
      end
      if (join_pending && (join_pending_addr == ADDR_W'(a))) begin
        free_hits[a] = free_hits[a] + 1'b1;
      end
    end
  end

  // Cells of the model in each state, and the queue lengths of the design
  always_comb begin
    free_cells   = '0;
    queued_cells = '0;
    queue_total  = '0;
    for (int a = 0; a < CELLS; a++) begin
      free_cells   = free_cells + CNT_W'(state_q[a] == CELL_FREE);
      queued_cells = queued_cells + CNT_W'(queued[a]);
    end
    for (int q = 0; q < N_QUEUES; q++) begin
      queue_total = queue_total + length[q];
    end
  end

  always_comb begin
    if (active) begin
      h_join_phase : assert (!join_valid || !enq_phase);
      h_read_phase : assert (!read_pending || enq_phase);
      h_write_phase : assert (!join_pending || enq_phase);
      h_prefetch_count : assert (prefetch_count <= 2'(PREFETCH_DEPTH));
      h_read_room : assert (!read_pending || (prefetch_count < 2'(PREFETCH_DEPTH)));
      h_prefetch_backed : assert (((ram_count == '0) && !read_pending) || (prefetch_count != '0));
      h_prefetch_full :
      assert (!enq_phase || (ram_count == '0) || read_pending ||
              (prefetch_count == 2'(PREFETCH_DEPTH)));
      h_ram_pointers :
      assert (ram_write_ptr + ADDR_W'(join_pending) == ram_read_ptr + ADDR_W'(ram_count));
      h_ram_count : assert (ram_count <= CNT_W'(CELLS));
      h_bump : assert (bump <= CNT_W'(CELLS));
      h_free_count :
      assert ({1'b0, free_count} == (CNT_W + 1)'(CELLS) - (CNT_W + 1)'(bump) +
              (CNT_W + 1)'(prefetch_count) + (CNT_W + 1)'(read_pending) +
              (CNT_W + 1)'(ram_count));
      h_free_cells : assert (free_count == free_cells);
      h_queued_cells : assert (queue_total == queued_cells);
      h_take_backed : assert (!enq_valid || (free_count != '0));

      if (enq_valid) begin
        a_allocate_free : assert (state_q[enq_addr] == CELL_FREE);
      end
      if (join_valid) begin
        a_join_held : assert (state_q[join_addr] == CELL_HELD);
      end
    end
  end

  // Release FIFO and the ownership check read one cycle ahead
  localparam int RELEASE_W = $clog2(RELEASE_FIFO_DEPTH);

  logic [RELEASE_W:0] release_count;
  logic               release_pop;

  assign release_count = u_dut.u_buffer.release_count;
  assign release_pop   = u_dut.u_buffer.release_pop;

  always_comb begin
    if (active) begin
      h_release_count : assert (release_count <= (RELEASE_W + 1)'(RELEASE_FIFO_DEPTH));
      h_release_pointers :
      assert (u_dut.u_buffer.release_write_ptr ==
              u_dut.u_buffer.release_read_ptr + release_count[RELEASE_W-1:0]);
      h_set_phase : assert (!u_dut.u_buffer.set_valid_q || enq_phase);
      h_set_write_phase : assert (!u_dut.u_buffer.set_write_q || !enq_phase);
      h_clear_phase : assert (!u_dut.u_buffer.clear_valid_q || enq_phase);
      if (release_pop) begin
        h_check_owned : assert (u_dut.u_buffer.owned_head == owned[join_addr]);
      end
    end
  end

  // Ownership words seen by the checks
  // A check that meets the clear of the check before it resolves its bit
  // from resolved_word_q, which is not in the register file, so the whole
  // word is tied to the ownership view in both the clear and the check cycle.
  localparam int OWN_WORD_W = (CELLS >= 128) ? 64 : CELLS / 2;
  localparam int OWN_BIT_W = $clog2(OWN_WORD_W);

  logic [OWN_WORD_W-1:0] resolved_word;
  logic [OWN_WORD_W-1:0] check_word;
  logic [OWN_WORD_W-1:0] clear_owned_word;
  logic [OWN_WORD_W-1:0] check_owned_word;
  logic [OWN_WORD_W-1:0] clear_set_bit;
  logic [    ADDR_W-1:0] set_addr;
  logic [    ADDR_W-1:0] clear_addr;
  logic                  set_pending;

  assign set_addr = u_dut.u_buffer.set_addr_q;
  assign clear_addr = u_dut.u_buffer.clear_addr_q;
  assign set_pending = u_dut.u_buffer.set_valid_q || u_dut.u_buffer.set_write_q;
  assign resolved_word = u_dut.u_buffer.resolved_word_q;
  assign check_word = u_dut.u_buffer.check_base | u_dut.u_buffer.forward_bit;

  // Ownership view of the cleared and the checked word
  assign clear_owned_word = owned[clear_addr[ADDR_W-1:OWN_BIT_W]*OWN_WORD_W+:OWN_WORD_W];
  assign check_owned_word = owned[join_addr[ADDR_W-1:OWN_BIT_W]*OWN_WORD_W+:OWN_WORD_W];

  assign clear_set_bit =
      (set_pending && (set_addr[ADDR_W-1:OWN_BIT_W] == clear_addr[ADDR_W-1:OWN_BIT_W]))
    ? (OWN_WORD_W'(1) << set_addr[OWN_BIT_W-1:0]) : '0;

  always_comb begin
    if (active) begin
      if (u_dut.u_buffer.clear_valid_q) begin
        h_clear_word : assert ((resolved_word | clear_set_bit) == clear_owned_word);
      end
      if (release_pop) begin
        h_check_word : assert (check_word == check_owned_word);
      end
    end
  end

  for (genvar a = 0; a < CELLS; a++) begin : g_free_helper
    always_comb begin
      if (active) begin
        h_owned : assert (owned[a] == (state_q[a] == CELL_HELD));
        h_free_once : assert (free_hits[a] == CNT_W'(state_q[a] == CELL_FREE));
      end
    end
  end
`endif

`ifdef CHECK_CELLS
  // ---------------------------------------------------------------------------
  // Address conservation, responses and descriptors
  // ---------------------------------------------------------------------------
  localparam int SUM_W = CNT_W + 2;

  logic [ SUM_W-1:0] cells_total;
  logic              depart_q;
  logic [ADDR_W-1:0] depart_addr_q;

  always_comb begin
    cells_total = SUM_W'(free_count);
    for (int q = 0; q < N_QUEUES; q++) begin
      cells_total = cells_total + SUM_W'(length[q]);
    end
    for (int a = 0; a < CELLS; a++) begin
      cells_total = cells_total + SUM_W'(owned[a]);
    end
  end

  always_ff @(posedge clk_i) begin
    depart_q      <= rst_ni && depart_valid;
    depart_addr_q <= depart_addr;
  end

  always_comb begin
    if (active) begin
      a_cells_conserved : assert (cells_total == SUM_W'(CELLS));
      if (enq_valid) begin
        a_response_address :
        assert (m_enq_rsp_valid && !m_enq_rsp_drop && (m_enq_rsp_addr == enq_addr));
      end
      a_descriptor : assert (m_deq_valid == depart_q);
      if (depart_q) begin
        a_descriptor_address : assert (m_deq_addr == depart_addr_q);
      end
    end
  end
`endif

`ifdef CHECK_COUNTS
  // ---------------------------------------------------------------------------
  // Priority-group and pool counts
  // ---------------------------------------------------------------------------
  localparam int PG_W = $clog2(N_PGS);

  logic [N_PGS-1:0][CNT_W-1:0] minc;
  logic [N_PGS-1:0][CNT_W-1:0] shc;
  logic [N_PGS-1:0][CNT_W-1:0] hrc;
  logic [N_PGS-1:0][CNT_W+1:0] pg_cells;
  logic [CNT_W+1:0] shared_sum;
  logic [CNT_W-1:0] shared_used;
  logic [CNT_W-1:0] shared_size;
  logic [N_CLASSES-1:0][CNT_W-1:0] min_cells;
  logic [N_CLASSES-1:0][CNT_W-1:0] headroom;

  assign minc        = u_dut.u_admit.minc;
  assign shc         = u_dut.u_admit.shc;
  assign hrc         = u_dut.u_admit.hrc;
  assign shared_used = u_dut.u_admit.shared_used_q;
  assign shared_size = u_dut.cfg_bus.shared_size;
  assign min_cells   = u_dut.cfg_bus.min_cells;
  assign headroom    = u_dut.cfg_bus.headroom;

  always_comb begin
    pg_cells   = '0;
    shared_sum = '0;
    for (int a = 0; a < CELLS; a++) begin
      if (queued[a]) begin
        pg_cells[{
          source_q[a], queue_q[a][CLASS_W-1:0]
        }] = pg_cells[{source_q[a], queue_q[a][CLASS_W-1:0]}] + 1'b1;
      end
    end
    for (int pg = 0; pg < N_PGS; pg++) begin
      shared_sum = shared_sum + (CNT_W + 2)'(shc[pg]);
    end
  end

  // A count at or below its limit stays there while the limit is unchanged
  // since the decision cycle. A write that lowers a limit can leave a count
  // above it (Line-Card Specification, section 8.4).
  logic [    N_PGS-1:0]            min_kept_q;
  logic [    N_PGS-1:0]            headroom_kept_q;
  logic                            shared_kept_q;
  logic [N_CLASSES-1:0][CNT_W-1:0] min_cells_q;
  logic [N_CLASSES-1:0][CNT_W-1:0] headroom_q;
  logic [    CNT_W-1:0]            shared_size_q;

  always_ff @(posedge clk_i) begin
    min_cells_q   <= min_cells;
    headroom_q    <= headroom;
    shared_size_q <= shared_size;
    for (int pg = 0; pg < N_PGS; pg++) begin
      min_kept_q[pg] <= active && (min_cells_q[pg%N_CLASSES] == min_cells[pg%N_CLASSES]) &&
          (minc[pg] <= min_cells[pg%N_CLASSES]);
      headroom_kept_q[pg] <= active && (headroom_q[pg%N_CLASSES] == headroom[pg%N_CLASSES]) &&
          (hrc[pg] <= headroom[pg%N_CLASSES]);
    end
    shared_kept_q <= active && (shared_size_q == shared_size) && (shared_used <= shared_size);
  end

  for (genvar pg = 0; pg < N_PGS; pg++) begin : g_pg
    always_comb begin
      if (active) begin
        a_pg_cells :
        assert ((CNT_W + 2)'(minc[pg]) + (CNT_W + 2)'(shc[pg]) +
                             (CNT_W + 2)'(hrc[pg]) == pg_cells[pg]);
        if (min_kept_q[pg]) begin
          a_min_limit : assert (minc[pg] <= min_cells_q[pg%N_CLASSES]);
        end
        if (headroom_kept_q[pg]) begin
          a_headroom_limit : assert (hrc[pg] <= headroom_q[pg%N_CLASSES]);
        end
      end
    end
  end

  always_comb begin
    if (active) begin
      a_shared_used : assert ((CNT_W + 2)'(shared_used) == shared_sum);
      if (shared_kept_q) begin
        a_shared_limit : assert (shared_used <= shared_size_q);
      end
    end
  end

  // Admission pipeline: the request carries the counts of its group at the
  // decision, and an admitted cell fits its region at the commit
  logic          [   PG_W-1:0] request_pg;
  logic          [CLASS_W-1:0] request_class;
  logic          [   PG_W-1:0] commit_pg;
  logic          [CLASS_W-1:0] commit_class;
  rz_lc_region_e               commit_region;

  assign request_pg    = u_dut.u_admit.request_pg_q;
  assign request_class = u_dut.u_admit.request_class_q;
  assign commit_pg     = u_dut.u_admit.commit_pg_q;
  assign commit_class  = u_dut.u_admit.commit_class_q;
  assign commit_region = u_dut.u_admit.commit_region_q;

  always_comb begin
    if (active && u_dut.u_admit.request_valid_q) begin
      h_request_pg : assert (request_pg == {u_dut.u_admit.request_source_q, request_class});
      h_request_queue : assert (u_dut.u_admit.request_queue_q[CLASS_W-1:0] == request_class);
      h_request_minc : assert (u_dut.u_admit.request_minc_q == {1'b0, minc[request_pg]});
      h_request_shc : assert (u_dut.u_admit.request_shc_q == {1'b0, shc[request_pg]});
      h_request_hrc : assert (u_dut.u_admit.request_hrc_q == {1'b0, hrc[request_pg]});
    end
    if (active && u_dut.u_admit.commit_valid_q) begin
      h_commit_pg : assert (commit_pg == {enq_source, commit_class});
      h_commit_queue : assert (enq_queue[CLASS_W-1:0] == commit_class);
      h_commit_region : assert (commit_region != 2'd3);
    end
    if (active && enq_valid) begin
      if (commit_region == REGION_MIN) begin
        h_commit_min : assert (minc[commit_pg] < min_cells_q[commit_class]);
      end else if (commit_region == REGION_SHARED) begin
        h_commit_shared : assert (shared_used < shared_size_q);
      end else if (commit_region == REGION_HEADROOM) begin
        h_commit_headroom : assert (hrc[commit_pg] < headroom_q[commit_class]);
      end
    end
  end
`endif

`ifdef CHECK_PAUSE
  // ---------------------------------------------------------------------------
  // Pause while a lossless group holds headroom
  // ---------------------------------------------------------------------------
  // The condition is taken on the state at the start of t and shows on
  // pause_o in t + 1. In the settle window pause_o holds its value.
  logic [N_PGS-1:0] holds_headroom;
  logic [N_PGS-1:0] holds_headroom_q;
  logic             settle_q;
  logic [N_PGS-1:0] pause_q;

  always_comb begin
    for (int pg = 0; pg < N_PGS; pg++) begin
      holds_headroom[pg] = u_dut.cfg_bus.class_ctrl[pg%N_CLASSES].lossless &&
          (u_dut.u_admit.hrc[pg] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    holds_headroom_q <= rst_ni ? holds_headroom : '0;
    settle_q         <= rst_ni && u_dut.cfg_bus.settle;
    pause_q          <= pause;
  end

  always_comb begin
    if (active) begin
      if (!settle_q) begin
        a_pause_headroom : assert ((holds_headroom_q & ~pause) == '0);
      end else begin
        a_pause_frozen : assert (pause == pause_q);
      end
    end
    if (!rst_ni) begin
      a_pause_reset : assert (pause == '0);
    end
  end
`endif

`ifdef CHECK_REPORT
  // ---------------------------------------------------------------------------
  // Shadow and pending grants
  // ---------------------------------------------------------------------------
  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int AGE_W = $clog2(BOUND + 2);
  localparam int PEND_W = $clog2(2 * GRANT_FIFO_DEPTH + 1);

  rz_lc_report_t report;
  logic accept;
  logic grant_full;
  logic [CNT_W:0] report_count;
  logic [N_OUTPUTS-1:0][CNT_W-1:0] shadow_q;
  logic [N_OUTPUTS-1:0][PEND_W-1:0] granted_q;
  logic [N_OUTPUTS-1:0][CNT_W-1:0] shadow_next;
  logic [N_OUTPUTS-1:0][CNT_W-1:0] unreported;
  logic [N_OUTPUTS-1:0][CNT_W-1:0] queued_cells;

  assign report       = m_rep_tdata;
  assign accept       = m_rep_tvalid && m_rep_tready_i;
  assign grant_full   = u_dut.grant_bus.full;
  assign queued_cells = u_dut.qstat_bus.count;
  assign report_count = (CNT_W + 1)'(report.value[REP_COUNT_W-1:0]);

  // U(j) = max(Q(j) - G(j), 0) and the changes of SH(j) of section 7.2
  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      logic [CNT_W:0] granted_shadow;
      granted_shadow = {1'b0, shadow_q[j]};
      if (grant_valid_i && (grant_port_i == OUTPUT_W'(j)) && (shadow_q[j] != '0)) begin
        granted_shadow = granted_shadow - 1'b1;
      end
      shadow_next[j] = CNT_W'(granted_shadow);
      if (accept && (report.kind == REP_RESYNC)) begin
        shadow_next[j] = '0;
      end else if (accept && (report.kind == REP_ARRIVAL) && (report.port == PORT_FIELD_W'(j))) begin
        shadow_next[j] = CNT_W'(granted_shadow + report_count);
      end else if (accept && (report.kind == REP_DISCARD) && (report.port == PORT_FIELD_W'(j))) begin
        shadow_next[j] = (granted_shadow > report_count) ? CNT_W'(granted_shadow - report_count) : '0;
      end
      unreported[j] = (queued_cells[j] > CNT_W'(granted_q[j])) ?
          queued_cells[j] - CNT_W'(granted_q[j]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q  <= '0;
      granted_q <= '0;
    end else begin
      shadow_q <= shadow_next;
      for (int j = 0; j < N_OUTPUTS; j++) begin
        granted_q[j] <= granted_q[j] +
            PEND_W'(grant_valid_i && (grant_port_i == OUTPUT_W'(j)) && (shadow_q[j] != '0) &&
                    !grant_full) -
            PEND_W'(u_dut.depart_bus.retire && (u_dut.depart_bus.retire_output == OUTPUT_W'(j)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report bound
  // ---------------------------------------------------------------------------
  // The obligation of output j opened at the start of a cycle picked by
  // track_i is followed. Accepted count reports of its kind lower it, and the
  // start of every later cycle cuts it to the difference of its kind standing
  // then. It is late when it is still above 0 after the cut at the start of
  // its cycle plus BOUND + 1. A cycle with m_rep_tready_i low or rep_resync_i
  // high ends it after that check.
  for (genvar j = 0; j < N_OUTPUTS; j++) begin : g_report
    logic             arrival_owed;
    logic             discard_owed;
    logic             arrival_taken;
    logic             discard_taken;
    logic [CNT_W-1:0] arrival_left;
    logic [CNT_W-1:0] discard_left;
    logic             tracking_q;
    logic             arrival_q;
    logic [CNT_W-1:0] left_q;
    logic [AGE_W-1:0] age_q;
    logic [CNT_W-1:0] standing;
    logic [CNT_W-1:0] cut;
    logic             taken;
    logic [  CNT_W:0] open_left;
    logic [  CNT_W:0] kept_left;

    assign arrival_owed = unreported[j] > shadow_q[j];
    assign discard_owed = unreported[j] < shadow_q[j];
    assign arrival_left = arrival_owed ? unreported[j] - shadow_q[j] : '0;
    assign discard_left = discard_owed ? shadow_q[j] - unreported[j] : '0;
    assign arrival_taken = accept && (report.port == PORT_FIELD_W'(j)) &&
        (report.kind == REP_ARRIVAL);
    assign discard_taken = accept && (report.port == PORT_FIELD_W'(j)) &&
        (report.kind == REP_DISCARD);

    // Cut of the followed obligation, then the report of this cycle
    assign standing = arrival_q ? arrival_left : discard_left;
    assign cut = (standing < left_q) ? standing : left_q;
    assign taken = arrival_q ? arrival_taken : discard_taken;
    assign kept_left = {1'b0, cut} - (taken ? report_count : '0);

    // A new obligation starts at the difference of its kind
    assign open_left = arrival_owed ?
        {1'b0, arrival_left} - (arrival_taken ? report_count : '0) :
        {1'b0, discard_left} - (discard_taken ? report_count : '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !m_rep_tready_i || rep_resync_i) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        tracking_q <= !kept_left[CNT_W] && (kept_left != '0) && (age_q <= AGE_W'(BOUND));
        left_q     <= CNT_W'(kept_left);
        age_q      <= age_q + 1'b1;
      end else if (track_i[j] && (arrival_owed || discard_owed)) begin
        tracking_q <= !open_left[CNT_W] && (open_left != '0);
        arrival_q  <= arrival_owed;
        left_q     <= CNT_W'(open_left);
        age_q      <= AGE_W'(1);
      end
    end

    always_comb begin
      if (active) begin
        h_shadow : assert (shadow_q[j] == u_dut.u_report.shadow_q[j]);
        h_granted : assert (granted_q[j] == u_dut.u_report.pending_q[j]);
        a_report_bound : assert (!tracking_q || (age_q <= AGE_W'(BOUND)) || (cut == '0));
      end
    end
  end

  always_comb begin
    if (active && m_rep_tvalid &&
        ((report.kind == REP_ARRIVAL) || (report.kind == REP_DISCARD))) begin
      h_report_count :
      assert (REP_COUNT_W'(u_dut.u_report.report_count_q) == report.value[REP_COUNT_W-1:0]);
      h_report_output : assert (PORT_FIELD_W'(u_dut.u_report.report_output_q) == report.port);
    end
  end

`ifdef REPORT_PROOF
  // ---------------------------------------------------------------------------
  // Report pipeline helpers
  // ---------------------------------------------------------------------------
  // Only the proof asserts them. The bounded run from reset does not need
  // them and takes several times as long with them.
  //
  // The stages hold different outputs, and an output with a report waiting in
  // the report register is in no stage before the compute stage. The fetch
  // and compute stages hold the counts of the start of the current cycle.
  localparam int DIFF_W = CNT_W + 2;
  localparam int HEAD_AGE_LOAD = 2;
  localparam int HEAD_AGE_MAX = 4;

  logic                       pick_valid;
  logic                       fetch_valid;
  logic                       calc_valid;
  logic                       waiting;
  logic        [OUTPUT_W-1:0] pick_output;
  logic        [OUTPUT_W-1:0] fetch_output;
  logic        [OUTPUT_W-1:0] calc_output;
  logic        [OUTPUT_W-1:0] report_output;
  logic signed [  DIFF_W-1:0] calc_diff;

  assign pick_valid    = u_dut.u_report.pick_valid_q;
  assign fetch_valid   = u_dut.u_report.fetch_valid_q;
  assign calc_valid    = u_dut.u_report.calc_valid_q;
  assign waiting       = m_rep_tvalid && !accept && (report.kind != REP_RESYNC);
  assign pick_output   = u_dut.u_report.pick_output_q;
  assign fetch_output  = u_dut.u_report.fetch_output_q;
  assign calc_output   = u_dut.u_report.calc_output_q;
  assign report_output = u_dut.u_report.report_output_q;
  assign calc_diff     = DIFF_W'(queued_cells[calc_output]) - DIFF_W'(granted_q[calc_output]);

  // The queued cells fit the buffer. lc_top.cells proves it through
  // a_cells_conserved, and the induction of the report bound takes it as
  // given so that no length or count wraps.
  logic [CNT_W+1:0] queued_total;

  always_comb begin
    queued_total = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      queued_total = queued_total + (CNT_W + 2)'(u_dut.u_queue.length_q[q]);
    end
    if (!first_q) begin
      assume (queued_total <= (CNT_W + 2)'(CELLS));
    end
  end

  // Grants counted as pending are in the grant FIFO, the select stage or the
  // commit stage of the dequeue unit
  localparam int FIFO_PTR_W = $clog2(GRANT_FIFO_DEPTH);
  localparam int FIFO_CNT_W = $clog2(GRANT_FIFO_DEPTH + 1);

  logic [FIFO_PTR_W-1:0] fifo_read;
  logic [FIFO_PTR_W-1:0] fifo_write;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [N_OUTPUTS-1:0][PEND_W-1:0] staged;

  assign fifo_read  = u_dut.u_dequeue.fifo_read_q;
  assign fifo_write = u_dut.u_dequeue.fifo_write_q;
  assign fifo_count = u_dut.u_dequeue.fifo_count_q;

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      staged[j] = PEND_W'(u_dut.u_dequeue.select_grant_q &&
                          (u_dut.u_dequeue.select_output_q == OUTPUT_W'(j))) +
          PEND_W'(u_dut.u_dequeue.commit_grant_q &&
                  (u_dut.u_dequeue.commit_output_q == OUTPUT_W'(j)));
      for (int k = 0; k < GRANT_FIFO_DEPTH; k++) begin
        if ((FIFO_CNT_W'(k) < fifo_count) &&
            (u_dut.u_dequeue.fifo_entry_q[fifo_read+FIFO_PTR_W'(k)] == OUTPUT_W'(j))) begin
          staged[j] = staged[j] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (active) begin
      h_fifo_count : assert (fifo_count <= FIFO_CNT_W'(GRANT_FIFO_DEPTH));
      h_fifo_full : assert (grant_full == (fifo_count == FIFO_CNT_W'(GRANT_FIFO_DEPTH)));
      h_fifo_pointers : assert (fifo_write == fifo_read + FIFO_PTR_W'(fifo_count));
      h_pending : assert (granted_q == staged);
    end
  end

  always_comb begin
    if (active) begin
      h_fetch_queue : assert (u_dut.u_report.fetch_queue_q == queued_cells[fetch_output]);
      h_fetch_pending : assert (u_dut.u_report.fetch_pending_q == granted_q[fetch_output]);
      h_head_age : assert (u_dut.u_report.calc_head_age_q <= HEAD_AGE_MAX);
      if (calc_valid) begin
        h_head_age_load : assert (u_dut.u_report.calc_head_age_q >= HEAD_AGE_LOAD);
      end
      if (fetch_valid) begin
        h_fetch_shadow : assert (u_dut.u_report.fetch_shadow_q == shadow_q[fetch_output]);
      end
      if (calc_valid) begin
        h_calc_diff : assert (u_dut.u_report.calc_diff_q == calc_diff);
      end
      if (calc_valid && !u_dut.u_report.calc_count_done_q) begin
        h_calc_shadow : assert (u_dut.u_report.calc_shadow_q == shadow_q[calc_output]);
        h_calc_excess :
        assert (u_dut.u_report.calc_excess_q == calc_diff - DIFF_W'(shadow_q[calc_output]));
      end
      if (pick_valid && fetch_valid) begin
        h_pick_fetch : assert (pick_output != fetch_output);
      end
      if (pick_valid && calc_valid) begin
        h_pick_calc : assert (pick_output != calc_output);
      end
      if (fetch_valid && calc_valid) begin
        h_fetch_calc : assert (fetch_output != calc_output);
      end
      if (pick_valid && waiting) begin
        h_pick_waiting : assert (pick_output != report_output);
      end
      if (fetch_valid && waiting) begin
        h_fetch_waiting : assert (fetch_output != report_output);
      end
      if (calc_valid && u_dut.u_report.head_owed_q[calc_output]) begin
        h_calc_head_owed : assert (u_dut.u_report.calc_head_owed_q);
      end
      if (calc_valid && waiting && (calc_output == report_output)) begin
        h_calc_waiting :
        assert ((report.kind == REP_HEAD) ? u_dut.u_report.calc_head_done_q :
                                            u_dut.u_report.calc_count_done_q);
      end
    end
  end

  // SH(j) stays within the buffer, also after a valid arrival report
  for (genvar j = 0; j < N_OUTPUTS; j++) begin : g_shadow_helper
    logic arrival_valid;

    assign arrival_valid = m_rep_tvalid && (report.kind == REP_ARRIVAL) &&
        (report.port == PORT_FIELD_W'(j));

    always_comb begin
      if (active) begin
        h_shadow_cells : assert (shadow_q[j] <= CNT_W'(CELLS));
        if (arrival_valid) begin
          h_arrival_room : assert ({1'b0, shadow_q[j]} + report_count <= (CNT_W + 1)'(CELLS));
        end
      end
    end
  end
`endif
`endif


`ifdef COVER_TURNOVER
  // ---------------------------------------------------------------------------
  // Turnover of every cell
  // ---------------------------------------------------------------------------
  // Reached once every address has been allocated, dequeued and freed by its
  // release check at least twice. Its depth sets the depth of bounded runs.
  localparam int TURNS = 2;
  localparam int TURN_W = $clog2(TURNS + 1);

  // The trace is searched in a plain setting, which shortens the search: one
  // reset, a request offered in every cycle, every descriptor released in its
  // own cycle, every report taken, no resync and no slot boundary, and APB
  // writes to CTRL and FLUSH only
  always_comb begin
    if (!first_q) begin
      assume (rst_ni && s_enq_tvalid_i);
      assume ((s_rel_tvalid_i == m_deq_valid) && (s_rel_addr_i == m_deq_addr));
      assume (m_rep_tready_i && !rep_resync_i && !slot_start_i);
      if (psel_i) begin
        assume (pwrite_i && (pstrb_i == 4'hF));
        assume ((paddr_i == LC_REG_CTRL) || (paddr_i == LC_REG_FLUSH));
      end
    end
  end

  logic [CELLS-1:0][TURN_W-1:0] allocated_q;
  logic [CELLS-1:0][TURN_W-1:0] dequeued_q;
  logic [CELLS-1:0][TURN_W-1:0] freed_q;
  logic                         turned_over;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      allocated_q <= '0;
      dequeued_q  <= '0;
      freed_q     <= '0;
    end else begin
      for (int a = 0; a < CELLS; a++) begin
        if (enq_valid && (enq_addr == ADDR_W'(a)) && (allocated_q[a] != TURN_W'(TURNS))) begin
          allocated_q[a] <= allocated_q[a] + 1'b1;
        end
        if (depart_valid && (depart_addr == ADDR_W'(a)) && (dequeued_q[a] != TURN_W'(TURNS))) begin
          dequeued_q[a] <= dequeued_q[a] + 1'b1;
        end
        if (join_valid && (join_addr == ADDR_W'(a)) && (freed_q[a] != TURN_W'(TURNS))) begin
          freed_q[a] <= freed_q[a] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    turned_over = 1'b1;
    for (int a = 0; a < CELLS; a++) begin
      turned_over &= (allocated_q[a] == TURN_W'(TURNS)) && (dequeued_q[a] == TURN_W'(TURNS)) &&
          (freed_q[a] == TURN_W'(TURNS));
    end
    if (active) begin
      c_turnover : cover (turned_over);
    end
  end
`endif

endmodule
