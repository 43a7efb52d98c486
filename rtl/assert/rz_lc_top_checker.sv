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
    localparam int N_PGS     = N_SOURCES * N_CLASSES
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

    // Books of the units
    input logic [CNT_W-1:0] free_count_i,
    input logic [CELLS-1:0] owned_i,
    input logic [N_QUEUES-1:0][CNT_W-1:0] length_i,
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] count_i,
    input logic [N_PGS-1:0][CNT_W-1:0] minc_i,
    input logic [N_PGS-1:0][CNT_W-1:0] shc_i,
    input logic [N_PGS-1:0][CNT_W-1:0] hrc_i,
    input logic [CNT_W-1:0] shared_used_i,
    input logic grant_full_i
);

  localparam int PG_W = $clog2(N_PGS);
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

  always_comb begin
    cells_total = SUM_W'(free_count_i);
    for (int q = 0; q < N_QUEUES; q++) begin
      cells_total = cells_total + SUM_W'(length_i[q]);
    end
    for (int a = 0; a < CELLS; a++) begin
      cells_total = cells_total + SUM_W'(owned_i[a]);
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

  a_owned_is_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned_i == held);

  a_length_is_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_mismatch == '0);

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
  // difference opens an obligation for it. An obligation is met once the
  // accepted count reports of its kind add up to it, and lapses once U(j) -
  // SH(j) loses its sign. A cycle with m_rep_tready_i low or rep_resync_i high
  // drops every obligation.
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

        if (!m_rep_tready_i || rep_resync_i) begin
          owed_q[j].delete();
        end else begin
          foreach (owed_q[j][k]) begin
            obligation_t item;
            item = owed_q[j][k];
            if (item.arrival ? arrival_owed : discard_owed) begin
              if (item.arrival ? arrival_taken : discard_taken) begin
                item.left -= report_count;
              end
              item.age++;
              if (item.left > 0) begin
                kept.push_back(item);
                if (item.age > BOUND) begin
                  late_q[j] <= 1'b1;
                end
              end
            end
          end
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
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pause_o        (pause_o),
    .grant_valid_i  (grant_valid_i),
    .grant_port_i   (grant_port_i),
    .m_rep_tvalid_o (m_rep_tvalid_o),
    .m_rep_tready_i (m_rep_tready_i),
    .m_rep_tdata_o  (m_rep_tdata_o),
    .rep_resync_i   (rep_resync_i),
    .settle_i       (cfg_bus.settle),
    .class_ctrl_i   (cfg_bus.class_ctrl),
    .min_cells_i    (cfg_bus.min_cells),
    .headroom_i     (cfg_bus.headroom),
    .shared_size_i  (cfg_bus.shared_size),
    .enq_valid_i    (enq_bus.valid),
    .enq_queue_i    (enq_bus.queue_index),
    .enq_source_i   (enq_bus.source),
    .enq_addr_i     (enq_bus.addr),
    .depart_valid_i (depart_bus.valid),
    .depart_output_i(depart_bus.out_index),
    .depart_class_i (depart_bus.class_index),
    .depart_source_i(depart_bus.source),
    .depart_addr_i  (depart_bus.addr),
    .retire_i       (depart_bus.retire),
    .retire_output_i(depart_bus.retire_output),
    .join_valid_i   (u_buffer.join_cell),
    .join_addr_i    (u_buffer.release_head),
    .free_count_i   (alloc_bus.free_count),
    .owned_i        (u_buffer.owned),
    .length_i       (u_queue.length_q),
    .count_i        (qstat_bus.count),
    .minc_i         (u_admit.minc),
    .shc_i          (u_admit.shc),
    .hrc_i          (u_admit.hrc),
    .shared_used_i  (pg_bus.shared_used),
    .grant_full_i   (grant_bus.full)
);
