// =============================================================================
// rz_lc_admit_checker.sv : assertions bound into rz_lc_admit
// =============================================================================

module rz_lc_admit_checker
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
    localparam int N_PGS     = N_SOURCES * N_CLASSES,
    localparam int PG_W      = $clog2(N_PGS),
    localparam int RESERVE_W = CNT_W + 1 + PG_W,
    localparam int QUEUE_W   = $clog2(N_OUTPUTS * N_CLASSES)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           s_enq_tvalid_i,
    input logic                                           s_enq_tready_o,
    input logic                [ OUTPUT_W-1:0]            s_enq_output_i,
    input logic                [  CLASS_W-1:0]            s_enq_class_i,
    input logic                [ SOURCE_W-1:0]            s_enq_source_i,
    input logic                                           m_enq_rsp_valid_o,
    input logic                                           m_enq_rsp_drop_o,
    input logic                [ REASON_W-1:0]            m_enq_rsp_reason_o,
    input logic                [    N_PGS-1:0]            pause_o,
    input logic                [    N_PGS-1:0][CNT_W-1:0] minc,
    input logic                [    N_PGS-1:0][CNT_W-1:0] shc,
    input logic                [    N_PGS-1:0][CNT_W-1:0] hrc,
    input logic                [    CNT_W-1:0]            shared_used_q,
    input logic                [RESERVE_W-1:0]            reserve_total,
          rz_lc_cfg_if.unit                               cfg,
          rz_lc_alloc_if.admit                            alloc,
          rz_lc_enq_if.admit                              enq,
          rz_lc_depart_if.unit                            depart,
          rz_lc_event_if.admit                            events
);

  localparam int WARM_CYCLES = CFG_SETTLE;
  localparam int WARM_W = $clog2(WARM_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                                  accept;
  longint unsigned                       reserve_reference;
  longint unsigned                       free_cells;
  longint unsigned                       room;
  logic            [N_CLASSES-1:0][63:0] limit;
  longint unsigned                       shared_sum;
  logic            [    N_PGS-1:0]       pause_next;
  logic            [    N_PGS-1:0]       pause_rising;
  logic            [    N_PGS-1:0]       pause_q;
  int unsigned                           rising_count;
  logic            [   WARM_W-1:0]       warm_q;
  logic                                  warm;

  assign accept = s_enq_tvalid_i && s_enq_tready_o;
  assign free_cells = longint'(alloc.free_count);
  assign room       = (cfg.shared_size > shared_used_q) ?
      longint'(cfg.shared_size) - longint'(shared_used_q) : 0;
  assign warm = warm_q == WARM_W'(WARM_CYCLES);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (!warm) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < N_CLASSES; c++) begin
      limit[c] = (room << cfg.class_ctrl[c].alpha) >> ALPHA_ONE;
    end
    reserve_reference = 0;
    shared_sum        = 0;
    for (int p = 0; p < N_PGS; p++) begin
      int c;
      c = p % N_CLASSES;
      shared_sum = shared_sum + longint'(shc[p]);
      if (cfg.min_cells[c] > minc[p]) begin
        reserve_reference = reserve_reference + longint'(cfg.min_cells[c]) - longint'(minc[p]);
      end
      if (cfg.class_ctrl[c].lossless && (cfg.headroom[c] > hrc[p])) begin
        reserve_reference = reserve_reference + longint'(cfg.headroom[c]) - longint'(hrc[p]);
      end
    end
  end

  // Pause rule, one step from the present bits
  always_comb begin
    for (int p = 0; p < N_PGS; p++) begin
      int   c;
      logic min_full;
      logic refused;
      logic xoff;
      logic xon;
      c = p % N_CLASSES;
      min_full = minc[p] >= cfg.min_cells[c];
      refused = (longint'(shc[p]) >= limit[c]) || (shared_used_q >= cfg.shared_size) ||
          (free_cells <= reserve_reference);
      xoff = (hrc[p] != '0) || (min_full && refused);
      xon = (hrc[p] == '0) && (!min_full ||
          ((longint'(shc[p]) + longint'(cfg.xon_delta[c]) <= limit[c]) &&
           (shared_used_q < cfg.shared_size) && (free_cells > reserve_reference)));
      pause_next[p] = cfg.class_ctrl[c].lossless && (xoff || (!xon && pause_o[p]));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference decision in A + 1
  // ---------------------------------------------------------------------------
  logic                        request_valid_q;
  logic          [CLASS_W-1:0] request_class_q;
  logic          [   PG_W-1:0] request_pg_q;
  logic          [QUEUE_W-1:0] request_queue_q;
  logic          [QUEUE_W-1:0] commit_queue_q;
  logic                        expect_drop;
  rz_lc_reason_e               expect_reason;
  logic                        expect_valid_q;
  logic                        expect_drop_q;
  rz_lc_reason_e               expect_reason_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      expect_valid_q  <= 1'b0;
    end else begin
      request_valid_q <= accept;
      expect_valid_q  <= request_valid_q && !cfg.settle;
    end
    request_class_q <= s_enq_class_i;
    request_pg_q    <= PG_W'(s_enq_source_i) * PG_W'(N_CLASSES) + PG_W'(s_enq_class_i);
    request_queue_q <= QUEUE_W'(s_enq_output_i) * QUEUE_W'(N_CLASSES) + QUEUE_W'(s_enq_class_i);
    commit_queue_q  <= request_queue_q;
    expect_drop_q   <= expect_drop;
    expect_reason_q <= expect_reason;
  end

  always_comb begin
    int c;
    int p;
    c             = int'(request_class_q);
    p             = int'(request_pg_q);
    expect_drop   = 1'b1;
    expect_reason = REASON_NONE;
    if (!cfg.enable) begin
      expect_reason = REASON_DISABLED;
    end else if (alloc.free_count == '0) begin
      expect_reason = REASON_NO_BUFFER;
    end else if (minc[p] < cfg.min_cells[c]) begin
      expect_drop = 1'b0;
    end else if ((longint'(shc[p]) < limit[c]) && (shared_used_q < cfg.shared_size) &&
                 (free_cells > reserve_reference)) begin
      expect_drop = 1'b0;
    end else if (cfg.class_ctrl[c].lossless && (hrc[p] < cfg.headroom[c])) begin
      expect_drop = 1'b0;
    end else if (cfg.class_ctrl[c].lossless) begin
      expect_reason = REASON_HEADROOM_FULL;
    end else begin
      expect_reason = REASON_SHARED_LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue handshake and response
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_enq_tready_o);

  a_ready_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_enq_tready_o == (cfg.enq_phase && !cfg.settle));

  a_response_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_enq_rsp_valid_o && (pause_o == '0));

  // Accepts before a reset must not reach past it, so the history is reset
  // rather than taken with $past.
  logic [ENQ_RSP_LATENCY-1:0] accept_history_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= ENQ_RSP_LATENCY'({accept_history_q, accept});
    end
  end

  a_response_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_enq_rsp_valid_o == accept_history_q[ENQ_RSP_LATENCY-1]);

  a_response_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_enq_rsp_valid_o |-> m_enq_rsp_drop_o == (m_enq_rsp_reason_o != REASON_NONE));

  a_response_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_valid_q |->
      (m_enq_rsp_drop_o == expect_drop_q) && (m_enq_rsp_reason_o == expect_reason_q));

  a_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc.take == (m_enq_rsp_valid_o && !m_enq_rsp_drop_o));

  a_enqueue_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq.valid == alloc.take);

  a_enqueue_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enq.valid |-> enq.queue_index == commit_queue_q);

  a_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (events.enqueued == alloc.take) &&
      (events.dropped == (m_enq_rsp_valid_o && m_enq_rsp_drop_o)));

  a_commit_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_enq_rsp_valid_o |-> cfg.enq_phase && !depart.valid);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  a_shared_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) longint'(shared_used_q) == shared_sum);

  // R lags a class-table change by up to LEVELS + 2 cycles, all inside settle
  a_reserve_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm && !cfg.settle |-> longint'(reserve_total) == reserve_reference);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depart.valid |->
      (minc[PG_W'(depart.source)*PG_W'(N_CLASSES)+PG_W'(depart.class_index)] != '0) ||
      (shc[PG_W'(depart.source)*PG_W'(N_CLASSES)+PG_W'(depart.class_index)] != '0) ||
      (hrc[PG_W'(depart.source)*PG_W'(N_CLASSES)+PG_W'(depart.class_index)] != '0));

  for (genvar p = 0; p < N_PGS; p++) begin : g_pg
    localparam int C = p % N_CLASSES;

    // A count rises by one, in a commit, only below its limit in A + 1
    a_min_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) minc[p] > $past(
        minc[p]
    ) |-> (minc[p] == $past(
        minc[p]
    ) + 1'b1) && $past(
        m_enq_rsp_valid_o
    ) && ($past(
        minc[p]
    ) < $past(
        cfg.min_cells[C], 2
    )));

    a_shared_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shc[p] > $past(
        shc[p]
    ) |-> (shc[p] == $past(
        shc[p]
    ) + 1'b1) && $past(
        m_enq_rsp_valid_o
    ) && ($past(
        shared_used_q
    ) < $past(
        cfg.shared_size, 2
    )) && (longint'($past(
        shc[p], 2
    )) < $past(
        limit[C], 2
    )));

    a_headroom_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hrc[p] > $past(
        hrc[p]
    ) |-> (hrc[p] == $past(
        hrc[p]
    ) + 1'b1) && $past(
        m_enq_rsp_valid_o
    ) && $past(
        cfg.class_ctrl[C].lossless, 2
    ) && ($past(
        hrc[p]
    ) < $past(
        cfg.headroom[C], 2
    )));

    // Pause
    // pause_o holds through the settle window
    a_pause_headroom :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni && !cfg.settle && cfg.class_ctrl[C].lossless && (hrc[p] != '0)
    ) |-> pause_o[p]);

    a_pause_lossy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        !cfg.settle && !cfg.class_ctrl[C].lossless
    ) |-> !pause_o[p]);

    a_pause_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni && warm && !cfg.settle
    ) |-> pause_o[p] == $past(
        pause_next[p]
    ));
  end

  always_comb begin
    rising_count = 0;
    for (int p = 0; p < N_PGS; p++) begin
      rising_count = rising_count + int'(pause_rising[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    pause_q <= pause_o;
  end

  assign pause_rising = pause_o & ~pause_q;

  a_pause_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(events.pause_rises) == rising_count);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_admit_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni) minc != $past(minc));

  c_admit_headroom :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hrc != $past(hrc));

  c_drop_headroom_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_enq_rsp_valid_o && (m_enq_rsp_reason_o == REASON_HEADROOM_FULL));

  c_drop_shared_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_enq_rsp_valid_o && (m_enq_rsp_reason_o == REASON_SHARED_LIMIT));

  c_pause_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events.pause_rises != '0);

  c_reserve_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (free_cells <= reserve_reference) && (shared_used_q < cfg.shared_size));

endmodule

bind rz_lc_admit rz_lc_admit_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .N_CLASSES(N_CLASSES),
    .N_SOURCES(N_SOURCES),
    .CELLS    (CELLS)
) u_admit_checker (.*);
