// =============================================================================
// rz_iter_tree.sv : pipelined four-way max tree of the iterative matcher
// =============================================================================

module rz_iter_tree
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    parameter  int RADIX_W = 2,
    localparam int LEVELS  = ($clog2(N_PORTS) + RADIX_W - 1) / RADIX_W
) (
    input logic clk_i,

    input logic [LEVELS-1:0] load_i,

    input logic    [N_PORTS-1:0]             leaf_valid_i,
    input rz_key_t [N_PORTS-1:0]             leaf_key_i,
    input logic    [N_PORTS-1:0][RAND_W-1:0] leaf_random_i,

    output logic [N_PORTS-1:0] win_hot_o
);

  localparam int RADIX = 1 << RADIX_W;
  localparam int LEAF_SLOTS = ((N_PORTS + RADIX - 1) >> RADIX_W) * RADIX;

  // ---------------------------------------------------------------------------
  // Candidates and selection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    rz_key_t           key;
    logic [RAND_W-1:0] random;
  } cand_t;

  localparam int CAND_W = $bits(cand_t);

  // The lower slot stays ahead on equal {key, random}
  function automatic logic stays_ahead(input cand_t low, input cand_t high);
    logic low_greater;
    logic high_greater;
    low_greater  = rz_key_gt(low.key, high.key);
    high_greater = rz_key_gt(high.key, low.key);
    return low.valid && (!high.valid || low_greater ||
                         (!high_greater && (low.random >= high.random)));
  endfunction

  // All pairs are compared at once, so a node costs one compare level
  function automatic logic [RADIX-1:0] pick(input cand_t [RADIX-1:0] group);
    logic [RADIX-1:0][RADIX-1:0] ahead;
    logic [RADIX-1:0]            select;
    ahead = '1;
    for (int low = 0; low < RADIX; low++) begin
      for (int high = low + 1; high < RADIX; high++) begin
        ahead[low][high] = stays_ahead(group[low], group[high]);
        ahead[high][low] = !ahead[low][high];
      end
    end
    for (int slot = 0; slot < RADIX; slot++) begin
      select[slot] = group[slot].valid && (&ahead[slot]);
    end
    return select;
  endfunction

  function automatic cand_t merge(input cand_t [RADIX-1:0] group, input logic [RADIX-1:0] select);
    logic [CAND_W-1:0] winner;
    winner = '0;
    for (int slot = 0; slot < RADIX; slot++) begin
      winner |= CAND_W'(group[slot]) & {CAND_W{select[slot]}};
    end
    return cand_t'(winner);
  endfunction

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  cand_t [LEAF_SLOTS-1:0] leaf;

  for (genvar slot = 0; slot < LEAF_SLOTS; slot++) begin : g_leaf
    if (slot < N_PORTS) begin : g_port
      assign leaf[slot].valid  = leaf_valid_i[slot];
      assign leaf[slot].key    = leaf_key_i[slot];
      assign leaf[slot].random = leaf_random_i[slot];
    end else begin : g_pad
      assign leaf[slot] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  // One four-way node per level and cycle. Each level also keeps a positional
  // one-hot of its winners over all N slots, so the last level holds the
  // winner of the whole tree.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SHIFT = RADIX_W * level;
    localparam int SPAN = 1 << SHIFT;
    localparam int CHILDREN = N_PORTS >> SHIFT;
    localparam int NODES = (CHILDREN + RADIX - 1) >> RADIX_W;
    localparam int SLOTS = NODES * RADIX;

    cand_t [  SLOTS-1:0] child;
    logic  [N_PORTS-1:0] child_hot;
    logic  [  SLOTS-1:0] select;
    logic  [N_PORTS-1:0] hot_d;
    logic  [N_PORTS-1:0] hot_q;

    // Children
    if (level == 0) begin : g_from_leaf
      assign child     = leaf;
      assign child_hot = '1;
    end else begin : g_from_node
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_child
        if (slot < CHILDREN) begin : g_winner
          assign child[slot] = g_level[level-1].g_keep.node_q[slot];
        end else begin : g_pad
          assign child[slot] = '0;
        end
      end
      assign child_hot = g_level[level-1].hot_q;
    end

    // Nodes
    for (genvar node = 0; node < NODES; node++) begin : g_node
      assign select[node*RADIX+:RADIX] = pick(child[node*RADIX+:RADIX]);
    end

    for (genvar index = 0; index < CHILDREN; index++) begin : g_hot
      assign hot_d[index*SPAN+:SPAN] = child_hot[index*SPAN+:SPAN] & {SPAN{select[index]}};
    end

    always_ff @(posedge clk_i) begin
      if (load_i[level]) begin
        hot_q <= hot_d;
      end
    end

    // Winners go on to the next level
    if (level < LEVELS - 1) begin : g_keep
      cand_t [NODES-1:0] node_d;
      cand_t [NODES-1:0] node_q;

      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign node_d[node] = merge(child[node*RADIX+:RADIX], select[node*RADIX+:RADIX]);
      end

      always_ff @(posedge clk_i) begin
        if (load_i[level]) begin
          node_q <= node_d;
        end
      end
    end
  end

  assign win_hot_o = g_level[LEVELS-1].hot_q;

endmodule
