// =============================================================================
// rz_lc_top_checker.sv : block-level assertions bound into rz_lc_top
// =============================================================================

module rz_lc_top_checker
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
    localparam int CNT_W     = ADDR_W + 1,
    localparam int N_QUEUES  = N_OUTPUTS * N_CLASSES,
    localparam int QUEUE_W   = $clog2(N_QUEUES),
    localparam int N_PGS     = N_SOURCES * N_CLASSES,
    localparam int PG_W      = $clog2(N_PGS),
    localparam int RELEASE_W = $clog2(RELEASE_FIFO_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic [N_PGS-1:0] pause_o,
    input logic grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic m_rep_tvalid_o,
    input logic m_rep_tready_i,
    input logic [TDATA_W-1:0] m_rep_tdata_o,
    input logic rep_resync_i,

    // Configuration
    input logic settle_i,
    input rz_lc_class_ctrl_t [N_CLASSES-1:0] class_ctrl_i,
    input logic [N_CLASSES-1:0][CNT_W-1:0] min_cells_i,
    input logic [N_CLASSES-1:0][CNT_W-1:0] headroom_i,
    input logic [CNT_W-1:0] shared_size_i,

    // Enqueue commits, departures and release checks
    input logic enq_valid_i,
    input logic [QUEUE_W-1:0] enq_queue_i,
    input logic [SOURCE_W-1:0] enq_source_i,
    input logic [ADDR_W-1:0] enq_addr_i,
    input logic depart_valid_i,
    input logic [OUTPUT_W-1:0] depart_output_i,
    input logic [CLASS_W-1:0] depart_class_i,
    input logic [SOURCE_W-1:0] depart_source_i,
    input logic [ADDR_W-1:0] depart_addr_i,
    input logic retire_i,
    input logic [OUTPUT_W-1:0] retire_output_i,
    input logic join_valid_i,
    input logic [ADDR_W-1:0] join_addr_i,

    // Pipeline registers
    input logic enq_phase_i,
    input logic request_valid_i,
    input logic [PG_W-1:0] request_pg_i,
    input logic [SOURCE_W-1:0] request_source_i,
    input logic [CLASS_W-1:0] request_class_i,
    input logic [QUEUE_W-1:0] request_queue_i,
    input logic [CNT_W:0] request_minc_i,
    input logic [CNT_W:0] request_shc_i,
    input logic [CNT_W:0] request_hrc_i,
    input logic commit_valid_i,
    input logic [PG_W-1:0] commit_pg_i,
    input logic [CLASS_W-1:0] commit_class_i,
    input rz_lc_region_e commit_region_i,
    input logic install_i,
    input logic [QUEUE_W-1:0] install_queue_i,
    input logic [RELEASE_W:0] release_count_i,
    input logic [RELEASE_W-1:0] release_read_ptr_i,
    input logic [RELEASE_W-1:0] release_write_ptr_i,
    input logic release_pop_i,
    input logic owned_head_i,
    input logic set_valid_i,

    // Books of the units
    input logic [CNT_W-1:0] free_count_i,
    input logic [CELLS-1:0] owned_i,
    input logic [N_QUEUES-1:0][CNT_W-1:0] length_i,
    input logic [N_QUEUES-1:0] nonempty_i,
    input logic [N_QUEUES-1:0][ADDR_W-1:0] head_i,
    input logic [N_QUEUES-1:0][ADDR_W-1:0] tail_i,
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] count_i,
    input logic [N_PGS-1:0][CNT_W-1:0] minc_i,
    input logic [N_PGS-1:0][CNT_W-1:0] shc_i,
    input logic [N_PGS-1:0][CNT_W-1:0] hrc_i,
    input logic [CNT_W-1:0] shared_used_i,
    input logic grant_full_i
);

  localparam int SUM_W = CNT_W + $clog2(N_QUEUES + N_PGS) + 2;
  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int PEND_W = $clog2(2 * GRANT_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    CELL_FREE   = 2'd0,
    CELL_QUEUED = 2'd1,
    CELL_HELD   = 2'd2
  } cell_state_e;

  // ---------------------------------------------------------------------------
  // Cell model
  // ---------------------------------------------------------------------------
  cell_state_e [   CELLS-1:0]               state_q;
  logic        [   CELLS-1:0][SOURCE_W-1:0] source_q;
  logic        [   CELLS-1:0]               held;
  logic        [  ADDR_W-1:0]               order_q         [N_QUEUES][$];
  logic        [ QUEUE_W-1:0]               depart_queue;
  logic        [    PG_W-1:0]               depart_pg;
  logic        [    PG_W-1:0]               enq_pg;
  logic        [N_QUEUES-1:0]               length_mismatch;
  logic                                     expected_valid;
  logic        [  ADDR_W-1:0]               expected_addr;

  assign depart_queue = {depart_output_i, depart_class_i};
  assign enq_pg       = {enq_source_i, enq_queue_i[CLASS_W-1:0]};
  assign depart_pg    = {source_q[depart_addr_i], depart_class_i};

  always_comb begin
    for (int a = 0; a < CELLS; a++) begin
      held[a] = state_q[a] == CELL_HELD;
    end
    for (int q = 0; q < N_QUEUES; q++) begin
      length_mismatch[q] = order_q[q].size() != int'(length_i[q]);
    end
    expected_valid = order_q[depart_queue].size() != 0;
    expected_addr  = expected_valid ? order_q[depart_queue][0] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int a = 0; a < CELLS; a++) begin
        state_q[a] <= CELL_FREE;
      end
      for (int q = 0; q < N_QUEUES; q++) begin
        order_q[q].delete();
      end
    end else begin
      if (enq_valid_i) begin
        state_q[enq_addr_i]  <= CELL_QUEUED;
        source_q[enq_addr_i] <= enq_source_i;
        order_q[enq_queue_i].push_back(enq_addr_i);
      end
      if (depart_valid_i) begin
        state_q[depart_addr_i] <= CELL_HELD;
        if (expected_valid) begin
          void'(order_q[depart_queue].pop_front());
        end
      end
      if (join_valid_i) begin
        state_q[join_addr_i] <= CELL_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address conservation and one state per address
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] cells_total;
  logic [CELLS-1:0] cells_owned;

  // The macro build has no ownership view, so its sum and its release check
  // use the held cells of the address shadow instead
`ifdef RZ_LC_ASAP7_MACROS
  localparam bit OWNED_VIEW = 1'b0;
`else
  localparam bit OWNED_VIEW = 1'b1;
`endif

  assign cells_owned = OWNED_VIEW ? owned_i : held;

  always_comb begin
    cells_total = SUM_W'(free_count_i);
    for (int q = 0; q < N_QUEUES; q++) begin
      cells_total = cells_total + SUM_W'(length_i[q]);
    end
    for (int a = 0; a < CELLS; a++) begin
      cells_total = cells_total + SUM_W'(cells_owned[a]);
    end
  end

  a_cells_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cells_total == SUM_W'(CELLS));

  a_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i |-> state_q[enq_addr_i] == CELL_FREE);

  a_depart_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depart_valid_i |-> state_q[depart_addr_i] == CELL_QUEUED);

  a_join_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_valid_i |-> state_q[join_addr_i] == CELL_HELD);

  if (OWNED_VIEW) begin : g_owned_view
    a_owned_is_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owned_i == held);
  end

  a_length_is_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_mismatch == '0);

  // Free count, heads and tails
  // The head of a queue whose next head is being installed is not checked,
  // because it still names the cell that left.
  logic [   CNT_W-1:0] free_cells;
  logic [N_QUEUES-1:0] head_mismatch;
  logic [N_QUEUES-1:0] tail_mismatch;

  always_comb begin
    free_cells = '0;
    for (int a = 0; a < CELLS; a++) begin
      free_cells = free_cells + CNT_W'(state_q[a] == CELL_FREE);
    end
    for (int q = 0; q < N_QUEUES; q++) begin
      head_mismatch[q] = 1'b0;
      tail_mismatch[q] = 1'b0;
      if ((order_q[q].size() != 0) && !(install_i && (install_queue_i == QUEUE_W'(q)))) begin
        head_mismatch[q] = head_i[q] != order_q[q][0];
      end
      if (order_q[q].size() != 0) begin
        tail_mismatch[q] = tail_i[q] != order_q[q][order_q[q].size()-1];
      end
    end
  end

  a_free_is_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_i == free_cells);

  a_head_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_mismatch == '0);

  a_tail_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_mismatch == '0);

  a_install_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> nonempty_i[install_queue_i]);

  // ---------------------------------------------------------------------------
  // FIFO order per queue
  // ---------------------------------------------------------------------------
  a_fifo_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depart_valid_i |-> expected_valid && (depart_addr_i == expected_addr));

  a_depart_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depart_valid_i |-> depart_source_i == source_q[depart_addr_i]);

  // ---------------------------------------------------------------------------
  // Admission pipeline
  // ---------------------------------------------------------------------------
  // The request carries the counts of its group as they stand at the decision,
  // and an admitted cell fits its region under the limits of the decision
  // cycle at its commit.
  a_request_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_valid_i |->
      (request_pg_i == {request_source_i, request_class_i}) &&
      (request_queue_i[CLASS_W-1:0] == request_class_i));

  a_request_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_valid_i |->
      (request_minc_i == {1'b0, minc_i[request_pg_i]}) &&
      (request_shc_i == {1'b0, shc_i[request_pg_i]}) &&
      (request_hrc_i == {1'b0, hrc_i[request_pg_i]}));

  a_commit_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |->
      (commit_pg_i == {enq_source_i, commit_class_i}) &&
      (enq_queue_i[CLASS_W-1:0] == commit_class_i) && (commit_region_i != 2'd3));

  // A commit writes the queue that its request computed in the cycle before
  logic               request_valid_q;
  logic [QUEUE_W-1:0] request_queue_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= request_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    request_queue_q <= request_queue_i;
  end

  a_commit_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i |-> request_valid_q && (enq_queue_i == request_queue_q));

  // Limits of the decision cycle
  logic [N_CLASSES-1:0][CNT_W-1:0] decision_min_q;
  logic [N_CLASSES-1:0][CNT_W-1:0] decision_headroom_q;
  logic [    CNT_W-1:0]            decision_shared_q;

  always_ff @(posedge clk_i) begin
    decision_min_q      <= min_cells_i;
    decision_headroom_q <= headroom_i;
    decision_shared_q   <= shared_size_i;
  end

  a_commit_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i && (commit_region_i == REGION_MIN) |->
      minc_i[commit_pg_i] < decision_min_q[commit_class_i]);

  a_commit_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i && (commit_region_i == REGION_SHARED) |-> shared_used_i < decision_shared_q);

  a_commit_headroom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i && (commit_region_i == REGION_HEADROOM) |->
      hrc_i[commit_pg_i] < decision_headroom_q[commit_class_i]);

  // ---------------------------------------------------------------------------
  // Release FIFO and ownership check
  // ---------------------------------------------------------------------------
  a_release_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (release_count_i <= (RELEASE_W + 1)'(RELEASE_FIFO_DEPTH)) &&
      (release_write_ptr_i == release_read_ptr_i + release_count_i[RELEASE_W-1:0]));

  a_set_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |-> enq_phase_i);

  a_check_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_pop_i |-> owned_head_i == cells_owned[join_addr_i]);

  // ---------------------------------------------------------------------------
  // Priority-group and pool counts
  // ---------------------------------------------------------------------------
  logic [N_PGS-1:0][CNT_W-1:0] pg_cells_q;
  logic [SUM_W-1:0] shared_sum;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pg_cells_q <= '0;
    end else begin
      for (int pg = 0; pg < N_PGS; pg++) begin
        pg_cells_q[pg] <= pg_cells_q[pg] + CNT_W'(enq_valid_i && (enq_pg == PG_W'(pg)))
                        - CNT_W'(depart_valid_i && (depart_pg == PG_W'(pg)));
      end
    end
  end

  always_comb begin
    shared_sum = '0;
    for (int pg = 0; pg < N_PGS; pg++) begin
      shared_sum = shared_sum + SUM_W'(shc_i[pg]);
    end
  end

  a_shared_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SUM_W'(shared_used_i) == shared_sum);

  // A count at or below its limit stays there while the limit is unchanged
  // since the decision cycle, because a lowered limit can leave a count above
  // it until departures bring it down.
  a_shared_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      shared_size_i
  ) && (shared_used_i <= shared_size_i) |=> shared_used_i <= $past(
      shared_size_i
  ));

  for (genvar pg = 0; pg < N_PGS; pg++) begin : g_pg
    localparam int CLASS = pg % N_CLASSES;

    a_pg_cells :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        SUM_W'(minc_i[pg]) + SUM_W'(shc_i[pg]) + SUM_W'(hrc_i[pg]) == SUM_W'(pg_cells_q[pg]));

    a_min_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
        min_cells_i[CLASS]
    ) && (minc_i[pg] <= min_cells_i[CLASS]) |=> minc_i[pg] <= $past(
        min_cells_i[CLASS]
    ));

    a_headroom_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
        headroom_i[CLASS]
    ) && (hrc_i[pg] <= headroom_i[CLASS]) |=> hrc_i[pg] <= $past(
        headroom_i[CLASS]
    ));

    // -------------------------------------------------------------------------
    // Pause while a lossless group holds headroom
    // -------------------------------------------------------------------------
    a_pause_headroom :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !settle_i && class_ctrl_i[CLASS].lossless && (hrc_i[pg] != '0) |=> pause_o[pg]);

    a_pause_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) settle_i |=> pause_o[pg] == $past(
        pause_o[pg]
    ));
  end

  a_pause_reset :
  assert property (@(posedge clk_i) !rst_ni |-> pause_o == '0);

  // ---------------------------------------------------------------------------
  // Report bound
  // ---------------------------------------------------------------------------
  // SH(j) and G(j) follow the rules of the shadow. Every cycle with a
  // difference opens an obligation for it. Accepted count reports of its kind
  // lower it, and the start of every later cycle cuts it to the difference of
  // its kind then standing. One still above 0 after the cut at the start of
  // its cycle plus BOUND + 1 is late. A cycle with m_rep_tready_i low or
  // rep_resync_i high then drops every obligation.
  typedef struct {
    logic arrival;
    int   left;
    int   age;
  } obligation_t;

  rz_lc_report_t                             report;
  logic                                      accept;
  int                                        report_count;
  logic          [N_OUTPUTS-1:0][ CNT_W-1:0] shadow_q;
  logic          [N_OUTPUTS-1:0][PEND_W-1:0] granted_q;
  logic          [N_OUTPUTS-1:0][ CNT_W-1:0] shadow_next;
  logic          [N_OUTPUTS-1:0][ CNT_W-1:0] unreported;
  obligation_t                               owed_q       [N_OUTPUTS][$];
  logic          [N_OUTPUTS-1:0]             late_q;

  assign report       = m_rep_tdata_o;
  assign accept       = m_rep_tvalid_o && m_rep_tready_i;
  assign report_count = int'(report.value[REP_COUNT_W-1:0]);

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      logic [CNT_W:0] granted_shadow;
      logic [CNT_W:0] count;
      logic count_report;

      granted_shadow = {1'b0, shadow_q[j]};
      if (grant_valid_i && (grant_port_i == OUTPUT_W'(j)) && (shadow_q[j] != '0)) begin
        granted_shadow = granted_shadow - 1'b1;
      end
      count = (CNT_W + 1)'(report.value[REP_COUNT_W-1:0]);
      count_report = accept && (report.port == PORT_FIELD_W'(j)) &&
          ((report.kind == REP_ARRIVAL) || (report.kind == REP_DISCARD));

      shadow_next[j] = CNT_W'(granted_shadow);
      if (accept && (report.kind == REP_RESYNC)) begin
        shadow_next[j] = '0;
      end else if (count_report && (report.kind == REP_ARRIVAL)) begin
        shadow_next[j] = CNT_W'(granted_shadow + count);
      end else if (count_report) begin
        shadow_next[j] = (granted_shadow > count) ? CNT_W'(granted_shadow - count) : '0;
      end

      unreported[j] = (count_i[j] > CNT_W'(granted_q[j])) ? count_i[j] - CNT_W'(granted_q[j]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q  <= '0;
      granted_q <= '0;
      late_q    <= '0;
      for (int j = 0; j < N_OUTPUTS; j++) begin
        owed_q[j].delete();
      end
    end else begin
      shadow_q <= shadow_next;
      for (int j = 0; j < N_OUTPUTS; j++) begin
        logic        arrival_owed;
        logic        discard_owed;
        logic        arrival_taken;
        logic        discard_taken;
        int          arrival_left;
        int          discard_left;
        obligation_t kept          [$];

        kept.delete();
        late_q[j] <= 1'b0;
        granted_q[j] <= granted_q[j] +
            PEND_W'(grant_valid_i && (grant_port_i == OUTPUT_W'(j)) && (shadow_q[j] != '0) &&
                    !grant_full_i) -
            PEND_W'(retire_i && (retire_output_i == OUTPUT_W'(j)));

        arrival_owed = unreported[j] > shadow_q[j];
        discard_owed = unreported[j] < shadow_q[j];
        arrival_taken = accept && (report.port == PORT_FIELD_W'(j)) && (report.kind == REP_ARRIVAL);
        discard_taken = accept && (report.port == PORT_FIELD_W'(j)) && (report.kind == REP_DISCARD);

        arrival_left = arrival_owed ? int'(unreported[j]) - int'(shadow_q[j]) : 0;
        discard_left = discard_owed ? int'(shadow_q[j]) - int'(unreported[j]) : 0;

        // cut, deadline, then the report of this cycle
        foreach (owed_q[j][k]) begin
          obligation_t item;
          int          standing;
          item = owed_q[j][k];
          standing = item.arrival ? arrival_left : discard_left;
          if (standing < item.left) begin
            item.left = standing;
          end
          if (item.left > 0) begin
            if (item.age > BOUND) begin
              late_q[j] <= 1'b1;
            end else begin
              if (item.arrival ? arrival_taken : discard_taken) begin
                item.left -= report_count;
              end
              item.age++;
              if (item.left > 0) begin
                kept.push_back(item);
              end
            end
          end
        end

        if (!m_rep_tready_i || rep_resync_i) begin
          owed_q[j].delete();
        end else begin
          if (arrival_owed || discard_owed) begin
            obligation_t item;
            item.arrival = arrival_owed;
            item.left = arrival_owed ? int'(unreported[j]) - int'(shadow_q[j]) :
                int'(shadow_q[j]) - int'(unreported[j]);
            if (arrival_owed ? arrival_taken : discard_taken) begin
              item.left -= report_count;
            end
            item.age = 1;
            if (item.left > 0) begin
              kept.push_back(item);
            end
          end
          owed_q[j].delete();
          foreach (kept[k]) begin
            owed_q[j].push_back(kept[k]);
          end
        end
      end
    end
  end

  // The reserved field is checked by the report unit's checker
  logic unused;
  assign unused = ^report.reserved;

  a_report_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q == '0);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_pause_headroom :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pause_o != '0) && !settle_i);

  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_count_i == '0);

endmodule

bind rz_lc_top rz_lc_top_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .N_CLASSES(N_CLASSES),
    .N_SOURCES(N_SOURCES),
    .CELLS    (CELLS)
) u_top_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .pause_o            (pause_o),
    .grant_valid_i      (grant_valid_i),
    .grant_port_i       (grant_port_i),
    .m_rep_tvalid_o     (m_rep_tvalid_o),
    .m_rep_tready_i     (m_rep_tready_i),
    .m_rep_tdata_o      (m_rep_tdata_o),
    .rep_resync_i       (rep_resync_i),
    .settle_i           (cfg_bus.settle),
    .class_ctrl_i       (cfg_bus.class_ctrl),
    .min_cells_i        (cfg_bus.min_cells),
    .headroom_i         (cfg_bus.headroom),
    .shared_size_i      (cfg_bus.shared_size),
    .enq_valid_i        (enq_bus.valid),
    .enq_queue_i        (enq_bus.queue_index),
    .enq_source_i       (enq_bus.source),
    .enq_addr_i         (enq_bus.addr),
    .depart_valid_i     (depart_bus.valid),
    .depart_output_i    (depart_bus.out_index),
    .depart_class_i     (depart_bus.class_index),
    .depart_source_i    (depart_bus.source),
    .depart_addr_i      (depart_bus.addr),
    .retire_i           (depart_bus.retire),
    .retire_output_i    (depart_bus.retire_output),
    .join_valid_i       (u_buffer.join_cell),
    .join_addr_i        (u_buffer.release_head),
    .enq_phase_i        (cfg_bus.enq_phase),
    .request_valid_i    (u_admit.request_valid_q),
    .request_pg_i       (u_admit.request_pg_q),
    .request_source_i   (u_admit.request_source_q),
    .request_class_i    (u_admit.request_class_q),
    .request_queue_i    (u_admit.request_queue_q),
    .request_minc_i     (u_admit.request_minc_q),
    .request_shc_i      (u_admit.request_shc_q),
    .request_hrc_i      (u_admit.request_hrc_q),
    .commit_valid_i     (u_admit.commit_valid_q),
    .commit_pg_i        (u_admit.commit_pg_q),
    .commit_class_i     (u_admit.commit_class_q),
    .commit_region_i    (u_admit.commit_region_q),
    .install_i          (u_queue.install_q),
    .install_queue_i    (u_queue.install_queue_q),
    .release_count_i    (u_buffer.release_count),
    .release_read_ptr_i (u_buffer.release_read_ptr),
    .release_write_ptr_i(u_buffer.release_write_ptr),
    .release_pop_i      (u_buffer.release_pop),
    .owned_head_i       (u_buffer.owned_head),
    .set_valid_i        (u_buffer.set_valid_q),
    .free_count_i       (alloc_bus.free_count),
`ifdef RZ_LC_ASAP7_MACROS
    .owned_i            ('0),
`else
    .owned_i            (u_buffer.owned),
`endif
    .length_i           (u_queue.length_q),
    .nonempty_i         (u_queue.nonempty_q),
    .head_i             (u_queue.head_q),
    .tail_i             (u_queue.tail_q),
    .count_i            (qstat_bus.count),
    .minc_i             (u_admit.minc),
    .shc_i              (u_admit.shc),
    .hrc_i              (u_admit.hrc),
    .shared_used_i      (pg_bus.shared_used),
    .grant_full_i       (grant_bus.full)
);
