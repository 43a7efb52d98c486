// =============================================================================
// rz_lc_admit.sv : admission, priority-group counts and pause_o
// =============================================================================

module rz_lc_admit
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
    localparam int N_PGS     = N_SOURCES * N_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                s_enq_tvalid_i,
    output logic                s_enq_tready_o,
    input  logic [OUTPUT_W-1:0] s_enq_output_i,
    input  logic [ CLASS_W-1:0] s_enq_class_i,
    input  logic [SOURCE_W-1:0] s_enq_source_i,
    input  logic [ STAMP_W-1:0] slot_count_i,
    output logic                m_enq_rsp_valid_o,
    output logic                m_enq_rsp_drop_o,
    output logic [REASON_W-1:0] m_enq_rsp_reason_o,
    output logic [  ADDR_W-1:0] m_enq_rsp_addr_o,
    output logic [   N_PGS-1:0] pause_o,

    rz_lc_cfg_if.unit    cfg,
    rz_lc_alloc_if.admit alloc,
    rz_lc_enq_if.admit   enq,
    rz_lc_depart_if.unit depart,
    rz_lc_pg_if.admit    pg,
    rz_lc_event_if.admit events
);

  localparam int CNT_W = ADDR_W + 1;
  localparam int PG_W = $clog2(N_PGS);
  localparam int QUEUE_W = $clog2(N_OUTPUTS * N_CLASSES);

  // Threshold compare: SHC scaled against the free shared room
  localparam int SHIFT_UP_MAX = ALPHA_MAX_CODE - ALPHA_ONE;
  localparam int SCALED_W = CNT_W + 1 + ALPHA_ONE;
  localparam int LIMIT_W = CNT_W + SHIFT_UP_MAX;

  // Reservation tree
  localparam int RADIX = 4;
  localparam int RESERVE_W = CNT_W + 1 + PG_W;

  function automatic int tree_nodes(input int level);
    int nodes;
    nodes = N_PGS;
    for (int step = 0; step < level; step++) begin
      nodes = (nodes + RADIX - 1) / RADIX;
    end
    return nodes;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 1;
    for (int nodes = tree_nodes(1); nodes > 1; nodes = (nodes + RADIX - 1) / RADIX) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  // Count changes that are not yet in the tree output: the current cycle, the
  // leaf register and one per tree level
  localparam int HISTORY = LEVELS + 1;
  localparam int CORRECTION_W = $clog2(HISTORY + 2) + 1;

  typedef logic [CNT_W-1:0] count_t;

  // T(c) = ALPHA(c) x room, truncated toward zero
  function automatic logic [LIMIT_W-1:0] shared_limit(input count_t room,
                                                      input logic [ALPHA_W-1:0] code);
    logic [ALPHA_W-1:0] bounded;
    logic [LIMIT_W-1:0] wide;
    bounded = (code > ALPHA_W'(ALPHA_MAX_CODE)) ? ALPHA_W'(ALPHA_MAX_CODE) : code;
    wide    = LIMIT_W'(room);
    if (bounded >= ALPHA_W'(ALPHA_ONE)) begin
      return wide << (bounded - ALPHA_W'(ALPHA_ONE));
    end
    return wide >> (ALPHA_W'(ALPHA_ONE) - bounded);
  endfunction

  // count < T(c) is tested as scaled < room, so T is never formed in A + 1.
  // For ALPHA = 2^s the count is shifted right by s. For ALPHA = 2^-s the test
  // is (count + 1) x 2^s <= room, so the count is shifted left by s with ones
  // in the freed bits.
  function automatic logic [SCALED_W-1:0] scaled_count(input logic [CNT_W:0] count,
                                                       input logic [ALPHA_W-1:0] code);
    logic [ ALPHA_W-1:0] bounded;
    logic [SCALED_W-1:0] wide;
    logic [ ALPHA_W-1:0] down;
    bounded = (code > ALPHA_W'(ALPHA_MAX_CODE)) ? ALPHA_W'(ALPHA_MAX_CODE) : code;
    wide    = SCALED_W'(count);
    if (bounded >= ALPHA_W'(ALPHA_ONE)) begin
      return wide >> (bounded - ALPHA_W'(ALPHA_ONE));
    end
    down = ALPHA_W'(ALPHA_ONE) - bounded;
    return (wide << down) | ((SCALED_W'(1) << down) - SCALED_W'(1));
  endfunction

  // ---------------------------------------------------------------------------
  // Priority-group state
  // ---------------------------------------------------------------------------
  count_t [    N_PGS-1:0] minc;
  count_t [    N_PGS-1:0] shc;
  count_t [    N_PGS-1:0] hrc;
  count_t                 shared_used_q;
  logic   [    N_PGS-1:0] pause_q;

  logic   [RESERVE_W-1:0] reserve_total;
  count_t                 free_count;
  logic                   reserve_clear;
  logic                   shared_full;
  count_t                 shared_room;

  assign free_count    = alloc.free_count;
  assign reserve_clear = RESERVE_W'(free_count) > reserve_total;
  assign shared_full   = shared_used_q >= cfg.shared_size;
  assign shared_room   = shared_full ? '0 : cfg.shared_size - shared_used_q;

  // ---------------------------------------------------------------------------
  // Acceptance (cycle A)
  // ---------------------------------------------------------------------------
  logic               accept;
  logic [   PG_W-1:0] request_pg;
  logic [QUEUE_W-1:0] request_queue;

  assign s_enq_tready_o = rst_ni && cfg.enq_phase && !cfg.settle;
  assign accept         = s_enq_tvalid_i && s_enq_tready_o;
  assign request_pg     = PG_W'(s_enq_source_i) * PG_W'(N_CLASSES) + PG_W'(s_enq_class_i);
  assign request_queue  = QUEUE_W'(s_enq_output_i) * QUEUE_W'(N_CLASSES) + QUEUE_W'(s_enq_class_i);

  // Counts of the requested group after the commit of this cycle
  logic                     commit_take;
  rz_lc_region_e            commit_region_q;
  logic          [PG_W-1:0] commit_pg_q;
  logic                     forward;
  logic          [ CNT_W:0] request_minc;
  logic          [ CNT_W:0] request_shc;
  logic          [ CNT_W:0] request_hrc;

  assign forward = commit_take && (commit_pg_q == request_pg);
  assign request_minc = {1'b0, minc[request_pg]} +
      (CNT_W + 1)'(forward && (commit_region_q == REGION_MIN));
  assign request_shc = {1'b0, shc[request_pg]} +
      (CNT_W + 1)'(forward && (commit_region_q == REGION_SHARED));
  assign request_hrc = {1'b0, hrc[request_pg]} +
      (CNT_W + 1)'(forward && (commit_region_q == REGION_HEADROOM));

  logic                request_valid_q;
  logic [ CLASS_W-1:0] request_class_q;
  logic [SOURCE_W-1:0] request_source_q;
  logic [    PG_W-1:0] request_pg_q;
  logic [ QUEUE_W-1:0] request_queue_q;
  logic [ STAMP_W-1:0] request_stamp_q;
  logic [     CNT_W:0] request_minc_q;
  logic [     CNT_W:0] request_shc_q;
  logic [     CNT_W:0] request_hrc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      request_class_q  <= s_enq_class_i;
      request_source_q <= s_enq_source_i;
      request_pg_q     <= request_pg;
      request_queue_q  <= request_queue;
      request_stamp_q  <= slot_count_i;
      request_minc_q   <= request_minc;
      request_shc_q    <= request_shc;
      request_hrc_q    <= request_hrc;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision (cycle A + 1)
  // ---------------------------------------------------------------------------
  logic          [ALPHA_W-1:0] request_alpha;
  logic                        request_lossless;
  logic                        min_open;
  logic                        shared_open;
  logic                        headroom_open;
  logic                        decide_drop;
  rz_lc_reason_e               decide_reason;
  rz_lc_region_e               decide_region;

  assign request_alpha = cfg.class_ctrl[request_class_q].alpha;
  assign request_lossless = cfg.class_ctrl[request_class_q].lossless;
  assign min_open = request_minc_q < {1'b0, cfg.min_cells[request_class_q]};
  assign headroom_open = request_hrc_q < {1'b0, cfg.headroom[request_class_q]};
  assign shared_open = (scaled_count(
      request_shc_q, request_alpha
  ) < SCALED_W'(shared_room)) && !shared_full && reserve_clear;

  always_comb begin
    decide_drop   = 1'b1;
    decide_region = REGION_MIN;
    if (!cfg.enable) begin
      decide_reason = REASON_DISABLED;
    end else if (free_count == '0) begin
      decide_reason = REASON_NO_BUFFER;
    end else if (min_open) begin
      decide_drop   = 1'b0;
      decide_reason = REASON_NONE;
    end else if (shared_open) begin
      decide_drop   = 1'b0;
      decide_reason = REASON_NONE;
      decide_region = REGION_SHARED;
    end else if (request_lossless && headroom_open) begin
      decide_drop   = 1'b0;
      decide_reason = REASON_NONE;
      decide_region = REGION_HEADROOM;
    end else if (request_lossless) begin
      decide_reason = REASON_HEADROOM_FULL;
    end else begin
      decide_reason = REASON_SHARED_LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit and response (cycle A + 2)
  // ---------------------------------------------------------------------------
  logic                         commit_valid_q;
  logic                         commit_drop_q;
  rz_lc_reason_e                commit_reason_q;
  logic                         commit_lossless_q;
  logic          [ CLASS_W-1:0] commit_class_q;
  logic          [SOURCE_W-1:0] commit_source_q;
  logic          [ QUEUE_W-1:0] commit_queue_q;
  logic          [ STAMP_W-1:0] commit_stamp_q;
  logic                         response_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= request_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_valid_q) begin
      commit_drop_q     <= decide_drop;
      commit_reason_q   <= decide_reason;
      commit_region_q   <= decide_region;
      commit_lossless_q <= request_lossless;
      commit_class_q    <= request_class_q;
      commit_source_q   <= request_source_q;
      commit_pg_q       <= request_pg_q;
      commit_queue_q    <= request_queue_q;
      commit_stamp_q    <= request_stamp_q;
    end
  end

  assign response_valid = rst_ni && commit_valid_q;
  assign commit_take = response_valid && !commit_drop_q;

  assign m_enq_rsp_valid_o = response_valid;
  assign m_enq_rsp_drop_o = commit_drop_q;
  assign m_enq_rsp_reason_o = commit_reason_q;
  assign m_enq_rsp_addr_o = alloc.addr;

  assign alloc.take = commit_take;

  assign enq.valid = commit_take;
  assign enq.queue_index = commit_queue_q;
  assign enq.source = commit_source_q;
  assign enq.addr = alloc.addr;
  assign enq.stamp = commit_stamp_q;

  assign events.enqueued = commit_take;
  assign events.dropped = response_valid && commit_drop_q;
  assign events.drop_class = commit_class_q;
  assign events.lossless_drop = response_valid && commit_drop_q && commit_lossless_q &&
      ((commit_reason_q == REASON_NO_BUFFER) || (commit_reason_q == REASON_HEADROOM_FULL));

  // ---------------------------------------------------------------------------
  // Count updates
  // ---------------------------------------------------------------------------
  logic [PG_W-1:0] depart_pg;

  assign depart_pg = PG_W'(depart.source) * PG_W'(N_CLASSES) + PG_W'(depart.class_index);

  logic [N_PGS-1:0] depart_shared;
  logic [N_PGS-1:0] reserve_up;
  logic [N_PGS-1:0] reserve_down;
  logic [N_PGS-1:0] pause_d;
  logic [N_PGS-1:0][CNT_W:0] reserve_leaf;

  for (genvar source = 0; source < N_SOURCES; source++) begin : g_source
    for (genvar class_index = 0; class_index < N_CLASSES; class_index++) begin : g_class
      localparam int PG = source * N_CLASSES + class_index;

      logic                 lossless;
      logic   [ALPHA_W-1:0] alpha;
      count_t               minc_q;
      count_t               shc_q;
      count_t               hrc_q;
      count_t               min_cells;
      count_t               headroom;
      logic                 enqueue_hit;
      logic                 depart_hit;
      logic                 from_headroom;
      logic                 from_shared;
      logic                 from_min;
      logic                 below_min;
      logic                 below_headroom;
      logic   [    CNT_W:0] min_gap;
      logic   [    CNT_W:0] headroom_gap;
      logic   [LIMIT_W-1:0] limit;
      logic   [  LIMIT_W:0] xon_level;
      logic                 xoff;
      logic                 xon;

      assign lossless       = cfg.class_ctrl[class_index].lossless;
      assign alpha          = cfg.class_ctrl[class_index].alpha;
      assign min_cells      = cfg.min_cells[class_index];
      assign headroom       = cfg.headroom[class_index];
      assign enqueue_hit    = commit_take && (commit_pg_q == PG_W'(PG));
      assign depart_hit     = depart.valid && (depart_pg == PG_W'(PG));
      assign from_headroom  = hrc_q != '0;
      assign from_shared    = !from_headroom && (shc_q != '0);
      assign from_min       = !from_headroom && !from_shared && (minc_q != '0);
      assign below_min      = minc_q < min_cells;
      assign below_headroom = hrc_q < headroom;

      // Counts
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          minc_q <= '0;
          shc_q  <= '0;
          hrc_q  <= '0;
        end else if (enqueue_hit) begin
          case (commit_region_q)
            REGION_SHARED:   shc_q <= shc_q + 1'b1;
            REGION_HEADROOM: hrc_q <= hrc_q + 1'b1;
            default:         minc_q <= minc_q + 1'b1;
          endcase
        end else if (depart_hit) begin
          if (from_headroom) begin
            hrc_q <= hrc_q - 1'b1;
          end else if (from_shared) begin
            shc_q <= shc_q - 1'b1;
          end else if (from_min) begin
            minc_q <= minc_q - 1'b1;
          end
        end
      end

      assign minc[PG] = minc_q;
      assign shc[PG] = shc_q;
      assign hrc[PG] = hrc_q;

      assign depart_shared[PG] = depart_hit && from_shared;

      // Reservation change of this cycle's count update
      assign reserve_down[PG] = enqueue_hit &&
          (((commit_region_q == REGION_MIN) && below_min) ||
           ((commit_region_q == REGION_HEADROOM) && lossless && below_headroom));
      assign reserve_up[PG] = depart_hit &&
          ((from_headroom && lossless && (hrc_q <= headroom)) ||
           (from_min && (minc_q <= min_cells)));

      // Unused reservation of this group
      assign min_gap = below_min ? {1'b0, min_cells - minc_q} : '0;
      assign headroom_gap = (lossless && below_headroom) ? {1'b0, headroom - hrc_q} : '0;
      assign reserve_leaf[PG] = min_gap + headroom_gap;

      // Pause
      assign limit = shared_limit(shared_room, alpha);
      assign xon_level = {1'b0, LIMIT_W'(shc_q)} + {1'b0, LIMIT_W'(cfg.xon_delta[class_index])};
      assign xoff = from_headroom ||
          (!below_min && ((LIMIT_W'(shc_q) >= limit) || shared_full || !reserve_clear));
      assign xon = !from_headroom &&
          (below_min || ((xon_level <= {1'b0, limit}) && !shared_full && reserve_clear));
      assign pause_d[PG] = lossless && (xoff || (!xon && pause_q[PG]));
    end
  end

  // ---------------------------------------------------------------------------
  // Shared pool
  // ---------------------------------------------------------------------------
  logic shared_up;
  logic shared_down;

  assign shared_up   = commit_take && (commit_region_q == REGION_SHARED);
  assign shared_down = |depart_shared;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shared_used_q <= '0;
    end else if (shared_up && !shared_down) begin
      shared_used_q <= shared_used_q + 1'b1;
    end else if (shared_down && !shared_up) begin
      shared_used_q <= shared_used_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unused reservations R
  // ---------------------------------------------------------------------------
  // The tree sums the group reservations of cycle u into R of cycle
  // u + LEVELS + 2. The count changes made in between are added from a short
  // history, which keeps R exact whenever the class table was unchanged over
  // those cycles. A class-table change reaches R after LEVELS + 2 cycles.
  logic [N_PGS-1:0][RESERVE_W-1:0] leaf_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      leaf_q <= '0;
    end else begin
      for (int index = 0; index < N_PGS; index++) begin
        leaf_q[index] <= RESERVE_W'(reserve_leaf[index]);
      end
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int NODES = tree_nodes(level);
    localparam int INPUTS = tree_nodes(level - 1);

    logic [INPUTS-1:0][RESERVE_W-1:0] operand;
    logic [ NODES-1:0][RESERVE_W-1:0] sum_d;
    logic [ NODES-1:0][RESERVE_W-1:0] sum_q;

    if (level == 1) begin : g_leaves
      assign operand = leaf_q;
    end else begin : g_inner
      assign operand = g_level[level-1].sum_q;
    end

    always_comb begin
      for (int node = 0; node < NODES; node++) begin
        sum_d[node] = '0;
        for (int input_index = 0; input_index < RADIX; input_index++) begin
          if (RADIX * node + input_index < INPUTS) begin
            sum_d[node] = sum_d[node] + operand[RADIX*node+input_index];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        sum_q <= '0;
      end else begin
        sum_q <= sum_d;
      end
    end
  end

  logic                           change_up;
  logic                           change_down;
  logic        [     HISTORY-1:0] history_up_q;
  logic        [     HISTORY-1:0] history_down_q;
  logic signed [CORRECTION_W-1:0] correction;
  logic signed [     RESERVE_W:0] reserve_sum;

  assign change_up   = |reserve_up;
  assign change_down = |reserve_down;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      history_up_q   <= '0;
      history_down_q <= '0;
    end else begin
      history_up_q   <= {history_up_q[HISTORY-2:0], change_up};
      history_down_q <= {history_down_q[HISTORY-2:0], change_down};
    end
  end

  always_comb begin
    correction = CORRECTION_W'(change_up) - CORRECTION_W'(change_down);
    for (int index = 0; index < HISTORY; index++) begin
      correction = correction + CORRECTION_W'(history_up_q[index]) -
          CORRECTION_W'(history_down_q[index]);
    end
    reserve_sum = signed'({1'b0, g_level[LEVELS].sum_q[0]}) + (RESERVE_W + 1)'(correction);
  end

  // Clamped because the history can run ahead of a tree that still sums the
  // old class table
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserve_total <= '0;
    end else if (reserve_sum < 0) begin
      reserve_total <= '0;
    end else begin
      reserve_total <= reserve_sum[RESERVE_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Pause
  // ---------------------------------------------------------------------------
  // The rising bits are registered and counted after the register, to keep
  // the population count off the pause path. pause_o holds through the
  // settle window, because the reservation total catches up with a class
  // change only a few cycles after it and no cell is admitted meanwhile.
  logic [N_PGS-1:0] rising_q;
  logic [   PG_W:0] rises;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pause_q  <= '0;
      rising_q <= '0;
    end else if (cfg.settle) begin
      rising_q <= '0;
    end else begin
      pause_q  <= pause_d;
      rising_q <= pause_d & ~pause_q;
    end
  end

  always_comb begin
    rises = '0;
    for (int index = 0; index < N_PGS; index++) begin
      rises = rises + (PG_W + 1)'(rising_q[index]);
    end
  end

  assign pause_o            = rst_ni ? pause_q : '0;
  assign events.pause_rises = rises;

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  assign pg.pg_min          = minc[pg.pg_index];
  assign pg.pg_shared       = shc[pg.pg_index];
  assign pg.pg_headroom     = hrc[pg.pg_index];
  assign pg.shared_used     = shared_used_q;

endmodule
