// =============================================================================
// rz_lc_report.sv : scheduler reports, shadow counts and resync
// =============================================================================

module rz_lc_report
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CNT_W     = $clog2(CELLS) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler grants and time base
    input logic                grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic                slot_start_i,

    // Report channel
    output logic               m_rep_tvalid_o,
    input  logic               m_rep_tready_i,
    output logic [TDATA_W-1:0] m_rep_tdata_o,
    input  logic               rep_resync_i,

    rz_lc_cfg_if.unit     cfg,
    rz_lc_grant_if.report grant,
    rz_lc_depart_if.unit  depart,
    rz_lc_qstat_if.report qstat,
    rz_lc_event_if.report events
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PEND_W = $clog2(2 * GRANT_FIFO_DEPTH + 1);
  localparam int DIFF_W = CNT_W + 2;
  localparam int STEP_W = 3;
  localparam int GROUP_SIZE = 4;
  localparam int N_GROUPS = (N_CLASSES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int N_PADDED = N_GROUPS * GROUP_SIZE;
  localparam int COUNT_MAX = (1 << REP_COUNT_W) - 1;
  localparam int AGE_W = 3;

  // A head report may carry stamps read up to four cycles before it rises
  localparam logic [AGE_W-1:0] AGE_LOAD = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(3);

  typedef logic [OUTPUT_W-1:0] output_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [STEP_W-1:0] step_t;

  typedef struct packed {
    logic               valid;
    logic [STAMP_W-1:0] stamp;
  } head_t;

  function automatic head_t older_head(input head_t a, input head_t b);
    if (!a.valid) begin
      return b;
    end
    if (b.valid && rz_lc_stamp_older(b.stamp, a.stamp)) begin
      return b;
    end
    return a;
  endfunction

  function automatic logic [REP_COUNT_W-1:0] clamp_count(input count_t value);
    logic [CNT_W+REP_COUNT_W-1:0] wide;
    wide = (CNT_W + REP_COUNT_W)'(value);
    if (wide > (CNT_W + REP_COUNT_W)'(COUNT_MAX)) begin
      return REP_COUNT_W'(COUNT_MAX);
    end
    return wide[REP_COUNT_W-1:0];
  endfunction

  function automatic output_t next_output(input output_t index);
    if (int'(index) == N_OUTPUTS - 1) begin
      return '0;
    end
    return index + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-output state
  // ---------------------------------------------------------------------------
  count_t [N_OUTPUTS-1:0]             shadow_q;
  logic   [N_OUTPUTS-1:0][PEND_W-1:0] pending_q;
  logic   [N_OUTPUTS-1:0]             head_owed_q;
  logic   [N_OUTPUTS-1:0]             work_q;
  count_t [N_OUTPUTS-1:0]             unreported;
  count_t [N_OUTPUTS-1:0]             shadow_granted;
  logic   [N_OUTPUTS-1:0]             shadow_nonzero;

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      shadow_nonzero[j] = shadow_q[j] != '0;
      shadow_granted[j] = shadow_q[j] - CNT_W'(grant_valid_i && grant_port_i == OUTPUT_W'(j) &&
                                                shadow_nonzero[j]);
      if (qstat.count[j] > CNT_W'(pending_q[j])) begin
        unreported[j] = qstat.count[j] - CNT_W'(pending_q[j]);
      end else begin
        unreported[j] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  logic grant_expected;
  logic grant_taken;

  assign grant_expected          = shadow_nonzero[grant_port_i];
  assign grant.push              = grant_valid_i && grant_expected;
  assign grant.out_index         = grant_port_i;
  assign grant_taken             = grant.push && !grant.full;
  assign events.unexpected_grant = grant_valid_i && !grant_expected;

  // Change of G seen by one output this cycle
  function automatic step_t pending_step(input output_t index);
    step_t step;
    step = '0;
    if (grant_taken && grant_port_i == index) begin
      step = step + step_t'(1);
    end
    if (depart.retire && depart.retire_output == index) begin
      step = step - step_t'(1);
    end
    return step;
  endfunction

  function automatic logic granted(input output_t index);
    return grant_valid_i && grant_port_i == index;
  endfunction

  // ---------------------------------------------------------------------------
  // Report register and resync
  // ---------------------------------------------------------------------------
  rz_lc_report_t report_q;
  logic          report_valid_q;
  output_t       report_output_q;
  count_t        report_count_q;
  logic          resync_sent_q;
  logic          slot_start_q;

  logic          accept;
  logic          report_free;
  logic          resync_owed;
  logic          resync_busy;
  logic          resync_accept;
  logic          count_accept;

  assign accept         = report_valid_q && m_rep_tready_i;
  assign report_free    = !report_valid_q || m_rep_tready_i;
  assign resync_owed    = rep_resync_i && !resync_sent_q;
  assign resync_busy    = resync_owed || (report_valid_q && report_q.kind == REP_RESYNC);
  assign resync_accept  = accept && report_q.kind == REP_RESYNC;
  assign count_accept   = accept && (report_q.kind == REP_ARRIVAL || report_q.kind == REP_DISCARD);
  assign m_rep_tvalid_o = report_valid_q && rst_ni;
  assign m_rep_tdata_o  = report_q;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  // Pick stage
  logic                   pick_valid_q;
  output_t                pick_output_q;
  output_t                pointer_q;

  // Fetch stage
  logic                   fetch_valid_q;
  output_t                fetch_output_q;
  logic    [  PEND_W-1:0] fetch_pending_q;
  count_t                 fetch_shadow_q;

  // Stamps read in the previous cycle
  head_t   [N_PADDED-1:0] stamp_q;
  output_t                stamp_output_q;
  logic                   stamp_fresh_q;

  // Compute stage
  logic                   calc_valid_q;
  output_t                calc_output_q;
  diff_t                  calc_pending_q;
  count_t                 calc_shadow_q;
  diff_t                  calc_base_q;
  head_t   [N_GROUPS-1:0] calc_head_q;
  logic                   calc_head_fresh_q;
  logic    [   AGE_W-1:0] calc_head_age_q;

  // Head marks, one cycle after the dequeue commit
  logic                   mark_valid_q;
  output_t                mark_output_q;
  logic                   head_launch_q;
  output_t                head_launch_output_q;
  logic                   head_covered_q;

  // The new head of a dequeued queue is installed in the cycle after the
  // commit, so stamps read up to that cycle no longer count for a head report.
  function automatic logic marking(input output_t index);
    return mark_valid_q && mark_output_q == index;
  endfunction

  // A head rising in the cycle after a commit covers that commit too, so a
  // commit in the launch cycle holds the head back and marks it again.
  function automatic logic departing(input output_t index);
    return depart.valid && depart.out_index == index;
  endfunction

  // ---------------------------------------------------------------------------
  // Launch decision
  // ---------------------------------------------------------------------------
  step_t  calc_pending_step;
  logic   calc_decrement;
  diff_t  pending_next;
  diff_t  base_next;
  diff_t  queue_next;
  diff_t  diff_next;
  count_t shadow_next;
  diff_t  excess_next;
  count_t deficit_next;
  logic   launch_arrival;
  logic   launch_discard;
  count_t launch_count;
  head_t  launch_head;
  logic   launch_head_owed;
  logic   launch_head_usable;
  logic   calc_launch;
  logic   calc_drop;
  logic   calc_head_clear;
  logic   calc_free;
  logic   l2_block;

  always_comb begin
    // Q is read live, so only an enqueue committed in this cycle is missed
    calc_pending_step = pending_step(calc_output_q);
    calc_decrement = granted(calc_output_q) && calc_shadow_q != '0;
    pending_next = calc_pending_q + DIFF_W'(calc_pending_step);
    shadow_next = calc_shadow_q - CNT_W'(calc_decrement);
    base_next = calc_base_q + DIFF_W'(calc_pending_step) - DIFF_W'(signed'({1'b0, calc_decrement}));
    queue_next = DIFF_W'(qstat.count[calc_output_q]) -
        DIFF_W'(signed'({1'b0, departing(calc_output_q)}));
    diff_next = queue_next - pending_next;
    excess_next = queue_next - base_next;
    deficit_next = CNT_W'(base_next - queue_next);

    launch_arrival = 1'b0;
    launch_discard = 1'b0;
    launch_count = '0;
    if (diff_next < 0) begin
      launch_discard = shadow_next != '0;
      launch_count   = shadow_next;
    end else if (excess_next > 0) begin
      launch_arrival = 1'b1;
      launch_count   = CNT_W'(excess_next);
    end else if (excess_next < 0) begin
      launch_discard = 1'b1;
      launch_count   = deficit_next;
    end

    launch_head = calc_head_q[0];
    for (int g = 1; g < N_GROUPS; g++) begin
      launch_head = older_head(launch_head, calc_head_q[g]);
    end
    launch_head_owed = head_owed_q[calc_output_q];
    launch_head_usable = calc_head_fresh_q && !marking(calc_output_q) &&
        !departing(calc_output_q) && calc_head_age_q <= AGE_LAST;
  end

  // A discard launched in B + 1 would rise in B + 2 without the grant of the
  // serve in B + 1, so it waits one cycle and takes that grant in.
  assign l2_block = slot_start_q;

  // Count before head. A head whose stamps predate a newer dequeue is dropped
  // and picked again on a later visit.
  always_comb begin
    calc_launch     = 1'b0;
    calc_drop       = 1'b0;
    calc_head_clear = 1'b0;
    if (calc_valid_q && !resync_busy) begin
      if (launch_arrival || launch_discard) begin
        calc_launch = report_free && !(launch_discard && l2_block);
      end else if (launch_head_owed && launch_head_usable && launch_head.valid) begin
        calc_launch     = report_free;
        calc_head_clear = report_free;
      end else if (launch_head_owed && launch_head_usable) begin
        calc_drop       = 1'b1;
        calc_head_clear = 1'b1;
      end else begin
        calc_drop = 1'b1;
      end
    end
  end

  assign calc_free = !calc_valid_q || calc_launch || calc_drop;

  // ---------------------------------------------------------------------------
  // Round-robin pick
  // ---------------------------------------------------------------------------
  logic    [N_OUTPUTS-1:0] busy;
  logic    [N_OUTPUTS-1:0] candidate;
  logic    [N_OUTPUTS-1:0] candidate_upper;
  logic                    fetch_ready;
  logic                    fetch_free;
  logic                    pick_free;
  logic                    pick_found;
  output_t                 pick_output;
  logic                    upper_found;
  output_t                 upper_output;
  logic                    any_found;
  output_t                 any_output;

  assign fetch_ready = stamp_output_q == fetch_output_q;
  assign fetch_free  = !fetch_valid_q || (calc_free && fetch_ready);
  assign pick_free   = !pick_valid_q || fetch_free;

  always_comb begin
    busy = '0;
    if (pick_valid_q) begin
      busy[pick_output_q] = 1'b1;
    end
    if (fetch_valid_q) begin
      busy[fetch_output_q] = 1'b1;
    end
    if (calc_valid_q) begin
      busy[calc_output_q] = 1'b1;
    end
    if (report_valid_q && report_q.kind != REP_RESYNC) begin
      busy[report_output_q] = 1'b1;
    end
    candidate = work_q & ~busy;

    for (int j = 0; j < N_OUTPUTS; j++) begin
      candidate_upper[j] = candidate[j] && j >= int'(pointer_q);
    end

    upper_found  = 1'b0;
    upper_output = '0;
    any_found    = 1'b0;
    any_output   = '0;
    for (int j = N_OUTPUTS - 1; j >= 0; j--) begin
      if (candidate_upper[j]) begin
        upper_found  = 1'b1;
        upper_output = OUTPUT_W'(j);
      end
      if (candidate[j]) begin
        any_found  = 1'b1;
        any_output = OUTPUT_W'(j);
      end
    end
    pick_found  = any_found && pick_free && !resync_busy;
    pick_output = upper_found ? upper_output : any_output;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      pick_output_q <= '0;
      pointer_q     <= '0;
    end else if (resync_busy) begin
      pick_valid_q <= 1'b0;
    end else if (pick_free) begin
      pick_valid_q <= pick_found;
      if (pick_found) begin
        pick_output_q <= pick_output;
        pointer_q     <= next_output(pick_output);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------
  // The stamp port is steered by registers only. It reads the picked output,
  // or the fetch stage's own output when its last read served another one,
  // or the compute stage's output while the report register is full. The
  // fetch stage moves on only with stamps of its own output.
  output_t stamp_index;
  logic    stamp_refresh;
  logic    stamp_again;

  assign stamp_refresh = calc_valid_q && !report_free;
  assign stamp_again = fetch_valid_q && !fetch_ready;
  assign stamp_index = stamp_refresh ? calc_output_q : stamp_again ? fetch_output_q : pick_output_q;
  assign qstat.stamp_output = stamp_index;

  // Counts of the start of the next cycle, held ones follow this cycle's changes
  logic   [PEND_W-1:0] pick_pending;
  count_t              pick_shadow;
  logic   [PEND_W-1:0] held_pending;
  count_t              held_shadow;

  always_comb begin
    pick_pending = pending_q[pick_output_q] + PEND_W'(pending_step(pick_output_q));
    pick_shadow  = shadow_granted[pick_output_q];
    held_pending = fetch_pending_q + PEND_W'(pending_step(fetch_output_q));
    held_shadow  = fetch_shadow_q - CNT_W'(granted(fetch_output_q) && fetch_shadow_q != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_output_q  <= '0;
      fetch_pending_q <= '0;
      fetch_shadow_q  <= '0;
      stamp_q         <= '0;
      stamp_output_q  <= '0;
      stamp_fresh_q   <= 1'b0;
    end else begin
      if (resync_busy) begin
        fetch_valid_q <= 1'b0;
      end else if (fetch_free) begin
        fetch_valid_q <= pick_valid_q;
      end
      if (fetch_free) begin
        fetch_output_q  <= pick_output_q;
        fetch_pending_q <= pick_pending;
        fetch_shadow_q  <= pick_shadow;
      end else begin
        fetch_pending_q <= held_pending;
        fetch_shadow_q  <= held_shadow;
      end

      stamp_output_q <= stamp_index;
      stamp_fresh_q  <= !marking(stamp_index);
      for (int c = 0; c < N_PADDED; c++) begin
        if (c < N_CLASSES) begin
          stamp_q[c].valid <= qstat.stamp_nonempty[c];
          stamp_q[c].stamp <= qstat.stamp_class[c];
        end else begin
          stamp_q[c] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compute
  // ---------------------------------------------------------------------------
  diff_t                 load_pending;
  count_t                load_shadow;
  head_t  [N_GROUPS-1:0] load_head;
  head_t                 pair_low;
  head_t                 pair_high;
  logic                  calc_load;
  logic                  head_refresh;

  always_comb begin
    load_pending = DIFF_W'(held_pending);
    load_shadow  = held_shadow;
    for (int g = 0; g < N_GROUPS; g++) begin
      pair_low     = older_head(stamp_q[GROUP_SIZE*g], stamp_q[GROUP_SIZE*g+1]);
      pair_high    = older_head(stamp_q[GROUP_SIZE*g+2], stamp_q[GROUP_SIZE*g+3]);
      load_head[g] = older_head(pair_low, pair_high);
    end
  end

  assign calc_load    = calc_free && fetch_valid_q && fetch_ready;
  assign head_refresh = !calc_free && stamp_output_q == calc_output_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      calc_valid_q      <= 1'b0;
      calc_output_q     <= '0;
      calc_pending_q    <= '0;
      calc_shadow_q     <= '0;
      calc_base_q       <= '0;
      calc_head_q       <= '0;
      calc_head_fresh_q <= 1'b0;
      calc_head_age_q   <= '0;
    end else if (resync_busy) begin
      calc_valid_q <= 1'b0;
    end else if (calc_free) begin
      calc_valid_q      <= calc_load;
      calc_output_q     <= fetch_output_q;
      calc_pending_q    <= load_pending;
      calc_shadow_q     <= load_shadow;
      calc_base_q       <= load_pending + DIFF_W'(load_shadow);
      calc_head_q       <= load_head;
      calc_head_fresh_q <= stamp_fresh_q && !marking(fetch_output_q);
      calc_head_age_q   <= AGE_LOAD;
    end else begin
      // Held: follow this cycle's grants and departures
      calc_pending_q <= pending_next;
      calc_shadow_q  <= shadow_next;
      calc_base_q    <= base_next;
      if (head_refresh) begin
        calc_head_q       <= load_head;
        calc_head_fresh_q <= stamp_fresh_q && !marking(calc_output_q);
        calc_head_age_q   <= AGE_LOAD;
      end else begin
        calc_head_fresh_q <= calc_head_fresh_q && !marking(calc_output_q);
        if (calc_head_age_q <= AGE_LAST) begin
          calc_head_age_q <= calc_head_age_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report register
  // ---------------------------------------------------------------------------
  rz_lc_report_t launch_report;

  always_comb begin
    launch_report      = '0;
    launch_report.port = PORT_FIELD_W'(calc_output_q);
    if (launch_arrival || launch_discard) begin
      launch_report.kind  = launch_arrival ? REP_ARRIVAL : REP_DISCARD;
      launch_report.value = STAMP_W'(clamp_count(launch_count));
    end else begin
      launch_report.kind  = REP_HEAD;
      launch_report.value = launch_head.stamp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_q       <= 1'b0;
      report_q             <= '0;
      report_output_q      <= '0;
      report_count_q       <= '0;
      resync_sent_q        <= 1'b0;
      slot_start_q         <= 1'b0;
      mark_valid_q         <= 1'b0;
      mark_output_q        <= '0;
      head_launch_q        <= 1'b0;
      head_launch_output_q <= '0;
      head_covered_q       <= 1'b0;
    end else begin
      slot_start_q         <= slot_start_i;
      mark_valid_q         <= depart.valid;
      mark_output_q        <= depart.out_index;

      // A head that rises in the cycle of a commit of its output covers it
      head_launch_q        <= calc_launch && calc_head_clear;
      head_launch_output_q <= calc_output_q;
      head_covered_q       <= head_launch_q && departing(head_launch_output_q);

      if (!rep_resync_i) begin
        resync_sent_q <= 1'b0;
      end else if (resync_accept) begin
        resync_sent_q <= 1'b1;
      end

      if (report_free && resync_owed && !resync_accept) begin
        report_valid_q  <= 1'b1;
        report_q        <= '0;
        report_q.kind   <= REP_RESYNC;
        report_output_q <= '0;
        report_count_q  <= '0;
      end else if (calc_launch) begin
        report_valid_q  <= 1'b1;
        report_q        <= launch_report;
        report_output_q <= calc_output_q;
        report_count_q  <= CNT_W'(clamp_count(launch_count));
      end else if (accept) begin
        report_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow, pending grants, head owed and work
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q    <= '0;
      pending_q   <= '0;
      head_owed_q <= '0;
      work_q      <= '0;
    end else begin
      for (int j = 0; j < N_OUTPUTS; j++) begin
        // Shadow: grant first, then the accepted report
        if (resync_accept) begin
          shadow_q[j] <= '0;
        end else if (count_accept && report_output_q == output_t'(j)) begin
          if (report_q.kind == REP_ARRIVAL) begin
            shadow_q[j] <= shadow_granted[j] + report_count_q;
          end else if (shadow_granted[j] > report_count_q) begin
            shadow_q[j] <= shadow_granted[j] - report_count_q;
          end else begin
            shadow_q[j] <= '0;
          end
        end else begin
          shadow_q[j] <= shadow_granted[j];
        end

        // Grants taken into the FIFO and not yet retired
        pending_q[j] <= pending_q[j] + PEND_W'(grant_taken && grant_port_i == output_t'(j)) -
                        PEND_W'(depart.retire && depart.retire_output == output_t'(j));

        // Owed after a commit that left the output nonempty, dropped once
        // the output is empty, because the scheduler stamps a refill itself
        if (qstat.head_event && qstat.head_output == output_t'(j) && !head_covered_q) begin
          head_owed_q[j] <= 1'b1;
        end else if (resync_accept) begin
          head_owed_q[j] <= qstat.count[j] != '0;
        end else if (calc_head_clear && calc_output_q == output_t'(j)) begin
          head_owed_q[j] <= 1'b0;
        end else if (qstat.count[j] == '0) begin
          head_owed_q[j] <= 1'b0;
        end

        work_q[j] <= unreported[j] != shadow_q[j] || head_owed_q[j];
      end
    end
  end

  // Tied off: the report unit reads no configuration and no departure detail
  logic unused;
  assign unused = ^{
    cfg.enq_phase,
    depart.discard,
    depart.class_index,
    depart.source,
    depart.addr,
    depart.stale,
    N_SOURCES
  };

endmodule
