// =============================================================================
// rz_lc_dequeue_checker.sv : assertions bound into rz_lc_dequeue
// =============================================================================

module rz_lc_dequeue_checker
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS  = 64,
    parameter  int N_CLASSES  = 8,
    parameter  int CELLS      = 8192,
    localparam int CNT_W      = $clog2(CELLS) + 1,
    localparam int FIFO_CNT_W = $clog2(GRANT_FIFO_DEPTH + 1)
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      m_deq_valid_o,
    input logic                                                      m_deq_discard_o,
    input logic                                                      pop,
    input logic                                                      push,
    input logic                   [       FIFO_CNT_W-1:0]            fifo_count_q,
    input logic                   [        N_CLASSES-1:0][CNT_W-1:0] flush_left_q,
    input logic                   [$clog2(N_OUTPUTS)-1:0]            flush_output_q,
          rz_lc_cfg_if.unit                                          cfg,
          rz_lc_grant_if.dequeue                                     grant,
          rz_lc_deq_if.dequeue                                       deq,
          rz_lc_depart_if.dequeue                                    depart,
          rz_lc_flush_if.dequeue                                     flush,
          rz_lc_event_if.dequeue                                     events
);

  localparam logic [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_CNT_W'(unsigned'(GRANT_FIFO_DEPTH));

  // ---------------------------------------------------------------------------
  // Grant FIFO
  // ---------------------------------------------------------------------------
  a_fifo_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= FIFO_FULL);

  a_full_is_registered_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant.full == (fifo_count_q == FIFO_FULL));

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_count_q != FIFO_FULL);

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> fifo_count_q != '0);

  a_pop_in_dequeue_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !cfg.enq_phase);

  a_overflow_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    events.grant_overflow == (grant.push && grant.full));

  // ---------------------------------------------------------------------------
  // Pipeline timing
  // ---------------------------------------------------------------------------
  a_retire_two_after_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> ##2 depart.retire);

  a_retire_needs_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depart.retire |-> $past(pop, 2));

  a_descriptor_three_after_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    depart.retire && !depart.stale |=> m_deq_valid_o && !m_deq_discard_o);

  a_grant_descriptor_needs_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_deq_valid_o && !m_deq_discard_o |-> $past(
      pop, 3
  ));

  a_commit_is_departure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deq.sel_valid == depart.valid);

  a_commit_in_dequeue_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deq.sel_valid |-> !cfg.enq_phase);

  a_commit_of_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deq.sel_valid |-> deq.nonempty[deq.sel_queue]);

  a_stale_without_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    depart.stale |-> depart.retire && !depart.valid);

  a_events_of_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (events.dequeued == (depart.valid && !depart.discard)) &&
    (events.flushed == (depart.valid && depart.discard)) &&
    (events.stale_grant == depart.stale));

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  logic [N_CLASSES-1:0] above_length;

  for (genvar c = 0; c < N_CLASSES; c++) begin : g_flush
    assign above_length[c] = flush_left_q[c] > deq.flush_length[c];
  end

  // Lengths of the flushed output are visible while the command fields name it
  a_flush_count_within_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (deq.flush_output == flush_output_q) |-> above_length == '0);

  a_idle_flush_has_no_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush.busy |-> flush_left_q == '0);

  a_step_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    depart.valid && depart.discard |-> flush.busy);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant.full);

  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.grant_overflow);

  c_stale_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.stale_grant);

  c_grant_during_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.dequeued && flush.busy);

  c_flush_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.flushed);

endmodule

bind rz_lc_dequeue rz_lc_dequeue_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .N_CLASSES(N_CLASSES),
    .CELLS    (CELLS)
) u_dequeue_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .m_deq_valid_o  (m_deq_valid_o),
    .m_deq_discard_o(m_deq_discard_o),
    .pop            (pop),
    .push           (push),
    .fifo_count_q   (fifo_count_q),
    .flush_left_q   (flush_left_q),
    .flush_output_q (flush_output_q),
    .cfg            (cfg),
    .grant          (grant),
    .deq            (deq),
    .depart         (depart),
    .flush          (flush),
    .events         (events)
);
