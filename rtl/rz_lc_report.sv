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
    rz_lc_enq_if.monitor  enq,
    rz_lc_grant_if.report grant,
    rz_lc_depart_if.unit  depart,
    rz_lc_qstat_if.report qstat,
    rz_lc_event_if.report events
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int QUEUE_W = OUTPUT_W + CLASS_W;
  localparam int PEND_W = $clog2(2 * GRANT_FIFO_DEPTH + 1);
  localparam int DIFF_W = CNT_W + 2;
  localparam int STEP_W = 3;
  localparam int GROUP_SIZE = 4;
  localparam int N_GROUPS = (N_CLASSES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int N_PADDED = N_GROUPS * GROUP_SIZE;
  localparam int COUNT_MAX = (1 << REP_COUNT_W) - 1;
  localparam int AGE_W = 3;

  // Stamp age in cycles since the read. A head report rises one cycle after
  // its launch and may carry the state of four cycles before that, and a read
  // in the cycle after a commit of its output shows the state one cycle older.
  localparam logic [AGE_W-1:0] AGE_LOAD = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(3);
  localparam logic [AGE_W-1:0] AGE_LAG_LAST = AGE_W'(2);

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

  // Change of Q seen by one output this cycle
  output_t enq_output;

  assign enq_output = enq.queue_index[QUEUE_W-1:CLASS_W];

  function automatic step_t queue_step(input output_t index);
    step_t step;
    step = '0;
    if (enq.valid && enq_output == index) begin
      step = step + step_t'(1);
    end
    if (depart.valid && depart.out_index == index) begin
      step = step - step_t'(1);
    end
    return step;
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

  // Fetch stage, counts of the start of the current cycle
  logic                   fetch_valid_q;
  output_t                fetch_output_q;
  count_t                 fetch_queue_q;
  logic    [  PEND_W-1:0] fetch_pending_q;
  count_t                 fetch_shadow_q;

  // Stamps read in the previous cycle
  head_t   [N_PADDED-1:0] stamp_q;
  output_t                stamp_output_q;
  logic                   stamp_lag_q;

  // Compute stage. The differences are those of the start of the current
  // cycle: calc_diff_q is Q - G and calc_excess_q is Q - G - SH.
  logic                   calc_valid_q;
  output_t                calc_output_q;
  diff_t                  calc_diff_q;
  diff_t                  calc_excess_q;
  count_t                 calc_shadow_q;
  logic                   calc_count_done_q;
  logic                   calc_head_done_q;
  logic                   calc_head_owed_q;
  head_t   [N_GROUPS-1:0] calc_head_q;
  logic    [   AGE_W-1:0] calc_head_age_q;
  logic                   calc_head_lag_q;
  logic                   calc_head_clean_q;

  // Commits seen one cycle late, when the queue installs the next head
  logic                   mark_valid_q;
  output_t                mark_output_q;

  // A read in a marking cycle still shows the head that the commit removed
  function automatic logic marking(input output_t index);
    return mark_valid_q && mark_output_q == index;
  endfunction

  function automatic logic heading(input output_t index);
    return qstat.head_event && qstat.head_output == index;
  endfunction

  // ---------------------------------------------------------------------------
  // Launch decision
  // ---------------------------------------------------------------------------
  step_t  calc_queue_step;
  step_t  calc_pending_step;
  logic   calc_decrement;
  diff_t  diff_next;
  diff_t  excess_next;
  count_t shadow_next;
  count_t deficit_next;
  logic   launch_arrival;
  logic   launch_discard;
  count_t launch_count;
  logic   count_todo;
  logic   count_go;
  head_t  launch_head;
  logic   launch_head_owed;
  logic   head_todo;
  logic   head_age_ok;
  logic   head_ready;
  logic   head_gone;
  logic   arrival_first;
  logic   head_go;
  logic   calc_launch;
  logic   launch_is_head;
  logic   calc_stay;
  logic   calc_drop;
  logic   calc_head_clear;
  logic   calc_free;
  logic   l2_block;

  always_comb begin
    // Values of the start of the next cycle, the one in which a launch rises
    calc_queue_step = queue_step(calc_output_q);
    calc_pending_step = pending_step(calc_output_q);
    calc_decrement = granted(calc_output_q) && calc_shadow_q != '0;
    diff_next = calc_diff_q + DIFF_W'(calc_queue_step) - DIFF_W'(calc_pending_step);
    excess_next = calc_excess_q + DIFF_W'(calc_queue_step) - DIFF_W'(calc_pending_step) +
        DIFF_W'(signed'({1'b0, calc_decrement}));
    shadow_next = calc_shadow_q - CNT_W'(calc_decrement);
    deficit_next = CNT_W'(-excess_next);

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
    count_todo = (launch_arrival || launch_discard) && !calc_count_done_q;
    count_go = count_todo && !(launch_discard && l2_block);

    launch_head = calc_head_q[0];
    for (int g = 1; g < N_GROUPS; g++) begin
      launch_head = older_head(launch_head, calc_head_q[g]);
    end
    launch_head_owed = head_owed_q[calc_output_q];
    head_todo = launch_head_owed && !calc_head_done_q;
    head_age_ok = calc_head_age_q <= (calc_head_lag_q ? AGE_LAG_LAST : AGE_LAST);
    head_ready = head_age_ok && launch_head.valid;
    head_gone = head_age_ok && !launch_head.valid && calc_head_clean_q;
    arrival_first = launch_arrival && shadow_next == '0;
    head_go = head_todo && head_ready && !arrival_first;
  end

  // A discard launched in B + 1 would rise in B + 2 without the grant of the
  // serve in B + 1, so it waits one cycle and takes that grant in.
  assign l2_block = slot_start_q;

  // One visit sends the head and the count, the head first unless the
  // scheduler's count is 0, in which case it would drop the head. A head built
  // from stamps read before a later commit is sent but leaves the head owed.
  // A head whose stamps are too old waits for new ones from the stamp port.
  always_comb begin
    calc_launch     = 1'b0;
    launch_is_head  = 1'b0;
    calc_stay       = 1'b0;
    calc_drop       = 1'b0;
    calc_head_clear = 1'b0;
    if (calc_valid_q && !resync_busy) begin
      if (head_go) begin
        calc_launch     = report_free;
        launch_is_head  = 1'b1;
        calc_stay       = count_todo;
        calc_head_clear = report_free && calc_head_clean_q;
      end else if (count_go) begin
        calc_launch = report_free;
        calc_stay   = head_todo;
      end else if (!count_todo && head_todo && head_gone) begin
        calc_drop       = 1'b1;
        calc_head_clear = 1'b1;
      end else if (!count_todo && (!head_todo || arrival_first)) begin
        calc_drop = 1'b1;
      end
    end
  end

  assign calc_free = !calc_valid_q || (calc_launch && !calc_stay) || calc_drop;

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
    // A report accepted now is in the shadow before a new pick reads it
    if (report_valid_q && !accept && report_q.kind != REP_RESYNC) begin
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
  // Stamp port
  // ---------------------------------------------------------------------------
  // The port is steered by registers and tready only. It reads the picked
  // output, the fetch stage's output while the compute stage is expected to
  // hold, or the compute stage's output while that stage needs newer stamps
  // for its head. The fetch stage moves on only with stamps of its own output.
  logic calc_diff_negative;
  logic calc_count_likely;
  logic calc_discard_likely;
  logic calc_arrival_first;
  logic calc_age_ok_next;
  logic calc_head_pending;
  logic calc_head_waits;
  logic stamp_refresh;
  logic stamp_renew;
  logic stamp_again;
  logic stamp_hold;
  output_t stamp_index;

  always_comb begin
    calc_diff_negative = calc_diff_q < 0;
    calc_count_likely = !calc_count_done_q &&
        (calc_diff_negative ? calc_shadow_q != '0 : calc_excess_q != '0);
    calc_discard_likely = calc_diff_negative || calc_excess_q < 0;
    calc_arrival_first = calc_count_likely && !calc_diff_negative && calc_excess_q > 0 &&
        calc_shadow_q == '0;
    calc_age_ok_next = calc_head_age_q < (calc_head_lag_q ? AGE_LAG_LAST : AGE_LAST);
    calc_head_pending = calc_valid_q && calc_head_owed_q && !calc_head_done_q;
    calc_head_waits = calc_head_pending && (calc_arrival_first || !head_age_ok);
  end

  assign stamp_refresh = calc_valid_q && !report_free;
  assign stamp_renew = calc_head_waits && !calc_age_ok_next && stamp_output_q != calc_output_q;
  assign stamp_again = fetch_valid_q && !fetch_ready;
  assign stamp_hold = fetch_valid_q && (calc_head_waits ||
                                        (calc_head_pending && calc_count_likely) ||
                                        (calc_valid_q && calc_count_likely &&
                                         calc_discard_likely && slot_start_q));
  assign stamp_index = (stamp_refresh || stamp_renew) ? calc_output_q :
      (stamp_again || stamp_hold) ? fetch_output_q : pick_output_q;
  assign qstat.stamp_output = stamp_index;

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------
  // Counts of the start of the next cycle, held ones follow this cycle's changes
  count_t              pick_queue;
  logic   [PEND_W-1:0] pick_pending;
  count_t              pick_shadow;
  count_t              held_queue;
  logic   [PEND_W-1:0] held_pending;
  count_t              held_shadow;

  always_comb begin
    pick_queue   = qstat.count[pick_output_q] + CNT_W'(queue_step(pick_output_q));
    pick_pending = pending_q[pick_output_q] + PEND_W'(pending_step(pick_output_q));
    pick_shadow  = shadow_granted[pick_output_q];
    held_queue   = fetch_queue_q + CNT_W'(queue_step(fetch_output_q));
    held_pending = fetch_pending_q + PEND_W'(pending_step(fetch_output_q));
    held_shadow  = fetch_shadow_q - CNT_W'(granted(fetch_output_q) && fetch_shadow_q != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_output_q  <= '0;
      fetch_queue_q   <= '0;
      fetch_pending_q <= '0;
      fetch_shadow_q  <= '0;
      stamp_q         <= '0;
      stamp_output_q  <= '0;
      stamp_lag_q     <= 1'b0;
    end else begin
      if (resync_busy) begin
        fetch_valid_q <= 1'b0;
      end else if (fetch_free) begin
        fetch_valid_q <= pick_valid_q;
      end
      if (fetch_free) begin
        fetch_output_q  <= pick_output_q;
        fetch_queue_q   <= pick_queue;
        fetch_pending_q <= pick_pending;
        fetch_shadow_q  <= pick_shadow;
      end else begin
        fetch_queue_q   <= held_queue;
        fetch_pending_q <= held_pending;
        fetch_shadow_q  <= held_shadow;
      end

      stamp_output_q <= stamp_index;
      stamp_lag_q    <= marking(stamp_index);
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
  diff_t                load_diff;
  diff_t                load_excess;
  head_t [N_GROUPS-1:0] load_head;
  head_t                pair_low;
  head_t                pair_high;
  logic                 calc_load;
  logic                 head_refresh;

  always_comb begin
    load_diff   = diff_t'(held_queue) - diff_t'(held_pending);
    load_excess = load_diff - diff_t'(held_shadow);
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
      calc_diff_q       <= '0;
      calc_excess_q     <= '0;
      calc_shadow_q     <= '0;
      calc_count_done_q <= 1'b0;
      calc_head_done_q  <= 1'b0;
      calc_head_owed_q  <= 1'b0;
      calc_head_q       <= '0;
      calc_head_age_q   <= '0;
      calc_head_lag_q   <= 1'b0;
      calc_head_clean_q <= 1'b0;
    end else if (resync_busy) begin
      calc_valid_q <= 1'b0;
    end else if (calc_free) begin
      calc_valid_q      <= calc_load;
      calc_output_q     <= fetch_output_q;
      calc_diff_q       <= load_diff;
      calc_excess_q     <= load_excess;
      calc_shadow_q     <= held_shadow;
      calc_count_done_q <= 1'b0;
      calc_head_done_q  <= 1'b0;
      calc_head_owed_q  <= head_owed_q[fetch_output_q] || heading(fetch_output_q);
      calc_head_q       <= load_head;
      calc_head_age_q   <= AGE_LOAD;
      calc_head_lag_q   <= stamp_lag_q;
      calc_head_clean_q <= !stamp_lag_q && !marking(fetch_output_q);
    end else begin
      // Held: follow this cycle's enqueues, grants and departures
      calc_diff_q      <= diff_next;
      calc_excess_q    <= excess_next;
      calc_shadow_q    <= shadow_next;
      calc_head_owed_q <= calc_head_owed_q || heading(calc_output_q);
      // A head after the count rises once the count is accepted, so it sees
      // the shadow with the count applied
      if (calc_launch && launch_is_head) begin
        calc_head_done_q <= 1'b1;
      end else if (calc_launch) begin
        calc_count_done_q <= 1'b1;
        if (launch_arrival) begin
          calc_shadow_q <= shadow_next + launch_count;
        end else if (shadow_next > launch_count) begin
          calc_shadow_q <= shadow_next - launch_count;
        end else begin
          calc_shadow_q <= '0;
        end
      end
      if (head_refresh) begin
        calc_head_q       <= load_head;
        calc_head_age_q   <= AGE_LOAD;
        calc_head_lag_q   <= stamp_lag_q;
        calc_head_clean_q <= !stamp_lag_q && !marking(calc_output_q);
      end else begin
        calc_head_clean_q <= calc_head_clean_q && !marking(calc_output_q);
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
    if (!launch_is_head) begin
      launch_report.kind  = launch_arrival ? REP_ARRIVAL : REP_DISCARD;
      launch_report.value = STAMP_W'(clamp_count(launch_count));
    end else begin
      launch_report.kind  = REP_HEAD;
      launch_report.value = launch_head.stamp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_q  <= 1'b0;
      report_q        <= '0;
      report_output_q <= '0;
      report_count_q  <= '0;
      resync_sent_q   <= 1'b0;
      slot_start_q    <= 1'b0;
      mark_valid_q    <= 1'b0;
      mark_output_q   <= '0;
    end else begin
      slot_start_q  <= slot_start_i;
      mark_valid_q  <= depart.valid;
      mark_output_q <= depart.out_index;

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
        if (heading(output_t'(j))) begin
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

  // Tied off: the report unit reads no configuration and no cell detail
  logic unused;
  assign unused = ^{
    cfg.enq_phase,
    enq.source,
    enq.addr,
    enq.stamp,
    depart.discard,
    depart.class_index,
    depart.source,
    depart.addr,
    depart.stale,
    N_SOURCES
  };

endmodule
