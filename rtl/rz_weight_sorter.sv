// =============================================================================
// rz_weight_sorter.sv : per-input incremental VOQ sort
// =============================================================================

module rz_weight_sorter
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic             clk_i,
    input logic             rst_ni,
          rz_cfg_if.unit    cfg,
          rz_key_if.sorter  keys,
          rz_list_if.sorter lists
);

  // The keys already carry the weight selection, so cfg is not read

  localparam int TALLY_W = BACKLOG_LIMIT + 1;

  // ---------------------------------------------------------------------------
  // Helper functions
  // ---------------------------------------------------------------------------
  // Bit k is set when any bit below k is set
  function automatic logic [N_PORTS-1:0] any_below(input logic [N_PORTS-1:0] bits);
    logic [N_PORTS-1:0] acc;
    acc = bits << 1;
    for (int span = 1; span < N_PORTS; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  // Bit k is set when any bit above k is set
  function automatic logic [N_PORTS-1:0] any_above(input logic [N_PORTS-1:0] bits);
    logic [N_PORTS-1:0] acc;
    acc = bits >> 1;
    for (int span = 1; span < N_PORTS; span = span * 2) begin
      acc = acc | (acc >> span);
    end
    return acc;
  endfunction

  // One OR reduction per index bit, so no priority chain is built
  function automatic logic [PORT_W-1:0] encode(input logic [N_PORTS-1:0] one_hot);
    logic [ PORT_W-1:0] index;
    logic [N_PORTS-1:0] select;
    for (int b = 0; b < PORT_W; b++) begin
      for (int k = 0; k < N_PORTS; k++) begin
        select[k] = one_hot[k] && ((k >> b) & 1) == 1;
      end
      index[b] = |select;
    end
    return index;
  endfunction

  // At least `limit` bits set, from a tree of thermometer counts that
  // saturate at the limit, so no full popcount is built
  function automatic logic at_least(input logic [N_PORTS-1:0] bits, input int limit);
    logic [N_PORTS-1:0][TALLY_W:1] tally;
    logic [  TALLY_W:0]            left;
    logic [  TALLY_W:0]            right;
    logic [  TALLY_W:1]            sum;
    for (int k = 0; k < N_PORTS; k++) begin
      tally[k] = {{(TALLY_W - 1) {1'b0}}, bits[k]};
    end
    for (int width = N_PORTS; width > 1; width = (width + 1) >> 1) begin
      for (int k = 0; k < (width >> 1); k++) begin
        left  = {tally[2*k], 1'b1};
        right = {tally[2*k+1], 1'b1};
        for (int c = 1; c <= TALLY_W; c++) begin
          sum[c] = 1'b0;
          for (int a = 0; a <= c; a++) begin
            sum[c] = sum[c] | (left[a] & right[c-a]);
          end
        end
        tally[k] = sum;
      end
      if ((width & 1) == 1) begin
        tally[width>>1] = tally[width-1];
      end
    end
    return tally[0][limit];
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Dirty bitmap and round-robin mask of the outputs after the last fetch
  logic    [N_PORTS-1:0][N_PORTS-1:0]             dirty_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0]             after_last_q;
  logic    [N_PORTS-1:0]                          backlog_full_q;

  // Insert stage
  logic    [N_PORTS-1:0]                          insert_valid_q;
  logic    [N_PORTS-1:0][ PORT_W-1:0]             insert_output_q;
  rz_key_t [N_PORTS-1:0]                          insert_key_q;

  // Rank stage
  logic    [N_PORTS-1:0]                          rank_valid_q;
  logic    [N_PORTS-1:0][ PORT_W-1:0]             rank_output_q;
  logic    [N_PORTS-1:0][ PORT_W-1:0]             rank_from_q;
  logic    [N_PORTS-1:0][ PORT_W-1:0]             rank_to_q;

  // Lists
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_q;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank_q;

  logic                                           frozen_q;
  logic                                           hold_served_q;
  logic                                           fetch_enable;
  logic                                           pipeline_idle;
  logic                                           freeze;

  // ---------------------------------------------------------------------------
  // Freeze handshake
  // ---------------------------------------------------------------------------
  // The rank stage may still be busy in the deciding cycle. It finishes in
  // that same cycle, so the lists and ranks agree once frozen is seen.
  assign fetch_enable  = !frozen_q;
  assign pipeline_idle = ~|dirty_q && ~|keys.changed && ~|insert_valid_q;
  assign freeze        = !frozen_q && keys.hold && !hold_served_q && pipeline_idle;

  // A hold gives one freeze only. The VOQ state can still show hold in the
  // cycle after an early release, which must not freeze the lists again.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frozen_q      <= 1'b0;
      hold_served_q <= 1'b0;
    end else begin
      if (freeze) begin
        frozen_q <= 1'b1;
      end else if (lists.release_lists) begin
        frozen_q <= 1'b0;
      end
      hold_served_q <= keys.hold && (hold_served_q || freeze);
    end
  end

  assign keys.drained = frozen_q;
  assign lists.frozen = frozen_q;

  // ---------------------------------------------------------------------------
  // Per-input sort
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : gen_input

    // Fetch stage
    logic    [N_PORTS-1:0]             settled;
    logic    [N_PORTS-1:0]             settled_after;
    logic    [N_PORTS-1:0]             dirty_after;
    logic    [N_PORTS-1:0]             pick;
    logic    [N_PORTS-1:0]             pending;
    logic                              settled_pick;
    logic    [  KEY_W-1:0]             fetched_key;

    // Insert stage
    logic    [N_PORTS-1:0]             is_moved;
    logic    [N_PORTS-1:0]             ahead;
    logic    [N_PORTS-1:0]             before_moved;
    logic    [N_PORTS-1:0]             rest_ahead;
    logic    [N_PORTS-1:0]             keep;
    logic    [N_PORTS-1:0]             placed;
    logic    [N_PORTS-1:0][PORT_W-1:0] rest_output;
    rz_key_t [N_PORTS-1:0]             rest_key;
    logic    [N_PORTS-1:0][PORT_W-1:0] next_output;
    rz_key_t [N_PORTS-1:0]             next_key;

    // Rank stage
    logic    [N_PORTS-1:0][PORT_W-1:0] next_rank;

    // -------------------------------------------------------------------------
    // Fetch: pick one dirty entry, read its live key
    // -------------------------------------------------------------------------
    // Entries whose key changes in this cycle go last, because fetching one
    // would leave it dirty and cost a second reinsertion. The four first-one
    // searches run side by side and are selected at the end.
    always_comb begin
      settled       = dirty_q[i] & ~keys.changed[i];
      settled_after = settled & after_last_q[i];
      dirty_after   = dirty_q[i] & after_last_q[i];
      if (!fetch_enable) begin
        pick = '0;
      end else if (|settled_after) begin
        pick = settled_after & ~any_below(settled_after);
      end else if (|settled) begin
        pick = settled & ~any_below(settled);
      end else if (|dirty_after) begin
        pick = dirty_after & ~any_below(dirty_after);
      end else begin
        pick = dirty_q[i] & ~any_below(dirty_q[i]);
      end

      for (int b = 0; b < KEY_W; b++) begin
        logic [N_PORTS-1:0] column;
        for (int j = 0; j < N_PORTS; j++) begin
          column[j] = pick[j] && keys.key[i][j][b];
        end
        fetched_key[b] = |column;
      end
    end

    // A fetched entry whose key changes in the same cycle stays dirty. The
    // backlog counts dirty bits only, not the entry being inserted, and a
    // fetch lowers it only when the picked entry was settled.
    assign pending      = dirty_q[i] | keys.changed[i];
    assign settled_pick = fetch_enable && |settled;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        dirty_q[i]        <= '0;
        after_last_q[i]   <= '0;
        backlog_full_q[i] <= 1'b0;
        insert_valid_q[i] <= 1'b0;
      end else begin
        dirty_q[i]        <= pending & ~(pick & ~keys.changed[i]);
        backlog_full_q[i] <= at_least(pending, settled_pick ? BACKLOG_LIMIT + 1 : BACKLOG_LIMIT);
        insert_valid_q[i] <= |pick;
        if (|pick) begin
          after_last_q[i] <= any_below(pick);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (|pick) begin
        insert_output_q[i] <= encode(pick);
        insert_key_q[i]    <= rz_key_t'(fetched_key);
      end
    end

    // -------------------------------------------------------------------------
    // Insert: compare with every entry, shift between old and new rank
    // -------------------------------------------------------------------------
    // The operands are swapped for entries with a lower output index, so one
    // rz_key_gt per entry gives "ahead of the new entry" with the index
    // tie-break: a >= k is the complement of k > a.
    always_comb begin
      for (int r = 0; r < N_PORTS; r++) begin
        logic lower_index;
        lower_index = entry_output_q[i][r] < insert_output_q[i];
        is_moved[r] = entry_output_q[i][r] == insert_output_q[i];
        ahead[r] = lower_index ^ rz_key_gt(
          lower_index ? insert_key_q[i] : entry_key_q[i][r],
          lower_index ? entry_key_q[i][r] : insert_key_q[i]
        );
      end

      // List without the moved entry
      before_moved = any_above(is_moved);
      for (int r = 0; r < N_PORTS - 1; r++) begin
        rest_output[r] = before_moved[r] ? entry_output_q[i][r] : entry_output_q[i][r+1];
        rest_key[r]    = before_moved[r] ? entry_key_q[i][r] : entry_key_q[i][r+1];
        rest_ahead[r]  = before_moved[r] ? ahead[r] : ahead[r+1];
      end
      rest_output[N_PORTS-1] = entry_output_q[i][N_PORTS-1];
      rest_key[N_PORTS-1]    = entry_key_q[i][N_PORTS-1];
      rest_ahead[N_PORTS-1]  = 1'b0;

      // The prefix keeps the list a permutation even if keys break transitivity
      keep   = ~(~rest_ahead | any_below(~rest_ahead));
      placed = ~keep & {keep[N_PORTS-2:0], 1'b1};

      next_output[0] = keep[0] ? rest_output[0] : insert_output_q[i];
      next_key[0]    = keep[0] ? rest_key[0] : insert_key_q[i];
      for (int r = 1; r < N_PORTS; r++) begin
        if (keep[r]) begin
          next_output[r] = rest_output[r];
          next_key[r]    = rest_key[r];
        end else if (placed[r]) begin
          next_output[r] = insert_output_q[i];
          next_key[r]    = insert_key_q[i];
        end else begin
          next_output[r] = rest_output[r-1];
          next_key[r]    = rest_key[r-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        for (int r = 0; r < N_PORTS; r++) begin
          entry_output_q[i][r] <= PORT_W'(r);
          entry_key_q[i][r]    <= '0;
        end
        rank_valid_q[i] <= 1'b0;
      end else begin
        if (insert_valid_q[i]) begin
          entry_output_q[i] <= next_output;
          entry_key_q[i]    <= next_key;
        end
        rank_valid_q[i] <= insert_valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (insert_valid_q[i]) begin
        rank_output_q[i] <= insert_output_q[i];
        rank_from_q[i]   <= encode(is_moved);
        rank_to_q[i]     <= encode(placed);
      end
    end

    // -------------------------------------------------------------------------
    // Rank: apply the move one cycle after the list
    // -------------------------------------------------------------------------
    // rank trails entry_output by one cycle, which keeps the position encode
    // and the rank compare off the insert path. The freeze waits for it.
    always_comb begin
      for (int j = 0; j < N_PORTS; j++) begin
        logic [PORT_W-1:0] current;
        current = rank_q[i][j];
        if (PORT_W'(j) == rank_output_q[i]) begin
          next_rank[j] = rank_to_q[i];
        end else if (rank_to_q[i] < rank_from_q[i] && current >= rank_to_q[i]
                     && current < rank_from_q[i]) begin
          next_rank[j] = current + 1'b1;
        end else if (rank_to_q[i] > rank_from_q[i] && current > rank_from_q[i]
                     && current <= rank_to_q[i]) begin
          next_rank[j] = current - 1'b1;
        end else begin
          next_rank[j] = current;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        for (int j = 0; j < N_PORTS; j++) begin
          rank_q[i][j] <= PORT_W'(j);
        end
      end else if (rank_valid_q[i]) begin
        rank_q[i] <= next_rank;
      end
    end

  end : gen_input

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign keys.backlog_full  = backlog_full_q;
  assign lists.entry_output = entry_output_q;
  assign lists.entry_key    = entry_key_q;
  assign lists.rank         = rank_q;

endmodule
