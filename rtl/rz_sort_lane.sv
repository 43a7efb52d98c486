// =============================================================================
// rz_sort_lane.sv : sorted list and reinsertion of one input
// =============================================================================

module rz_sort_lane
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Keys of this input
    input logic                  fetch_enable_i,
    input rz_key_t [N_PORTS-1:0] key_i,
    input logic    [N_PORTS-1:0] changed_i,

    // Backlog and stage state
    output logic               backlog_full_o,
    output logic [N_PORTS-1:0] dirty_o,
    output logic               insert_valid_o,
    output logic               rank_valid_o,

    // List
    output logic    [N_PORTS-1:0][PORT_W-1:0] entry_output_o,
    output rz_key_t [N_PORTS-1:0]             entry_key_o,
    output logic    [N_PORTS-1:0][PORT_W-1:0] rank_o
);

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
  logic    [N_PORTS-1:0]             dirty_q;
  logic    [N_PORTS-1:0]             after_last_q;
  logic                              backlog_full_q;

  // Insert stage
  logic                              insert_valid_q;
  logic    [ PORT_W-1:0]             insert_output_q;
  rz_key_t                           insert_key_q;

  // Rank stage
  logic                              rank_valid_q;
  logic    [ PORT_W-1:0]             rank_output_q;
  logic    [ PORT_W-1:0]             rank_from_q;
  logic    [ PORT_W-1:0]             rank_to_q;

  // List
  logic    [N_PORTS-1:0][PORT_W-1:0] entry_output_q;
  rz_key_t [N_PORTS-1:0]             entry_key_q;
  logic    [N_PORTS-1:0][PORT_W-1:0] rank_q;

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

  // ---------------------------------------------------------------------------
  // Fetch: pick one dirty entry, read its live key
  // ---------------------------------------------------------------------------
  // Entries whose key changes in this cycle go last, because fetching one
  // would leave it dirty and cost a second reinsertion. The four first-one
  // searches run side by side and are selected at the end.
  always_comb begin
    settled       = dirty_q & ~changed_i;
    settled_after = settled & after_last_q;
    dirty_after   = dirty_q & after_last_q;
    if (!fetch_enable_i) begin
      pick = '0;
    end else if (|settled_after) begin
      pick = settled_after & ~any_below(settled_after);
    end else if (|settled) begin
      pick = settled & ~any_below(settled);
    end else if (|dirty_after) begin
      pick = dirty_after & ~any_below(dirty_after);
    end else begin
      pick = dirty_q & ~any_below(dirty_q);
    end

    for (int b = 0; b < KEY_W; b++) begin
      logic [N_PORTS-1:0] column;
      for (int j = 0; j < N_PORTS; j++) begin
        column[j] = pick[j] && key_i[j][b];
      end
      fetched_key[b] = |column;
    end
  end

  // A fetched entry whose key changes in the same cycle stays dirty. The
  // backlog counts dirty bits only, not the entry being inserted, and a
  // fetch lowers it only when the picked entry was settled.
  assign pending      = dirty_q | changed_i;
  assign settled_pick = fetch_enable_i && |settled;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dirty_q        <= '0;
      after_last_q   <= '0;
      backlog_full_q <= 1'b0;
      insert_valid_q <= 1'b0;
    end else begin
      dirty_q        <= pending & ~(pick & ~changed_i);
      backlog_full_q <= at_least(pending, settled_pick ? BACKLOG_LIMIT + 1 : BACKLOG_LIMIT);
      insert_valid_q <= |pick;
      if (|pick) begin
        after_last_q <= any_below(pick);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|pick) begin
      insert_output_q <= encode(pick);
      insert_key_q    <= rz_key_t'(fetched_key);
    end
  end

  // ---------------------------------------------------------------------------
  // Insert: compare with every entry, shift between old and new rank
  // ---------------------------------------------------------------------------
  // The operands are swapped for entries with a lower output index, so one
  // rz_key_gt per entry gives "ahead of the new entry" with the index
  // tie-break: a >= k is the complement of k > a.
  always_comb begin
    for (int r = 0; r < N_PORTS; r++) begin
      logic lower_index;
      lower_index = entry_output_q[r] < insert_output_q;
      is_moved[r] = entry_output_q[r] == insert_output_q;
      ahead[r] = lower_index ^ rz_key_gt(lower_index ? insert_key_q : entry_key_q[r],
                                         lower_index ? entry_key_q[r] : insert_key_q);
    end

    // List without the moved entry
    before_moved = any_above(is_moved);
    for (int r = 0; r < N_PORTS - 1; r++) begin
      rest_output[r] = before_moved[r] ? entry_output_q[r] : entry_output_q[r+1];
      rest_key[r]    = before_moved[r] ? entry_key_q[r] : entry_key_q[r+1];
      rest_ahead[r]  = before_moved[r] ? ahead[r] : ahead[r+1];
    end
    rest_output[N_PORTS-1] = entry_output_q[N_PORTS-1];
    rest_key[N_PORTS-1]    = entry_key_q[N_PORTS-1];
    rest_ahead[N_PORTS-1]  = 1'b0;

    // The prefix keeps the list a permutation even if keys break transitivity
    keep   = ~(~rest_ahead | any_below(~rest_ahead));
    placed = ~keep & {keep[N_PORTS-2:0], 1'b1};

    next_output[0] = keep[0] ? rest_output[0] : insert_output_q;
    next_key[0]    = keep[0] ? rest_key[0] : insert_key_q;
    for (int r = 1; r < N_PORTS; r++) begin
      if (keep[r]) begin
        next_output[r] = rest_output[r];
        next_key[r]    = rest_key[r];
      end else if (placed[r]) begin
        next_output[r] = insert_output_q;
        next_key[r]    = insert_key_q;
      end else begin
        next_output[r] = rest_output[r-1];
        next_key[r]    = rest_key[r-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int r = 0; r < N_PORTS; r++) begin
        entry_output_q[r] <= PORT_W'(r);
        entry_key_q[r]    <= '0;
      end
      rank_valid_q <= 1'b0;
    end else begin
      if (insert_valid_q) begin
        entry_output_q <= next_output;
        entry_key_q    <= next_key;
      end
      rank_valid_q <= insert_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_valid_q) begin
      rank_output_q <= insert_output_q;
      rank_from_q   <= encode(is_moved);
      rank_to_q     <= encode(placed);
    end
  end

  // ---------------------------------------------------------------------------
  // Rank: apply the move one cycle after the list
  // ---------------------------------------------------------------------------
  // rank trails entry_output by one cycle, which keeps the position encode
  // and the rank compare off the insert path. The freeze waits for it.
  always_comb begin
    for (int j = 0; j < N_PORTS; j++) begin
      logic [PORT_W-1:0] current;
      current = rank_q[j];
      if (PORT_W'(j) == rank_output_q) begin
        next_rank[j] = rank_to_q;
      end else if (rank_to_q < rank_from_q && current >= rank_to_q && current < rank_from_q) begin
        next_rank[j] = current + 1'b1;
      end else if (rank_to_q > rank_from_q && current > rank_from_q && current <= rank_to_q) begin
        next_rank[j] = current - 1'b1;
      end else begin
        next_rank[j] = current;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int j = 0; j < N_PORTS; j++) begin
        rank_q[j] <= PORT_W'(j);
      end
    end else if (rank_valid_q) begin
      rank_q <= next_rank;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign backlog_full_o = backlog_full_q;
  assign dirty_o        = dirty_q;
  assign insert_valid_o = insert_valid_q;
  assign rank_valid_o   = rank_valid_q;
  assign entry_output_o = entry_output_q;
  assign entry_key_o    = entry_key_q;
  assign rank_o         = rank_q;

endmodule
