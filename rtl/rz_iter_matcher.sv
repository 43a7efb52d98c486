// =============================================================================
// rz_iter_matcher.sv : iterative weighted request-grant-accept matcher
// =============================================================================

module rz_iter_matcher
  import rz_pkg::*;
#(
    parameter int N_PORTS = 64
) (
    input logic               clk_i,
    input logic               rst_ni,
          rz_cfg_if.unit      cfg,
          rz_snap_if.unit     snap,
          rz_key_if.reader    keys,
          rz_match_if.matcher result
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  localparam int RADIX_W = 2;
  localparam int RADIX = 1 << RADIX_W;

  function automatic int tree_levels(input int leaves);
    int levels;
    levels = 1;
    while ((1 << (RADIX_W * levels)) < leaves) begin
      levels++;
    end
    return levels;
  endfunction

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int PORT_W = $clog2(N_PORTS);
  localparam int ITERATIONS = $clog2(N_PORTS);
  localparam int ITER_W = $clog2(ITERATIONS + 1);
  localparam int LEVELS = tree_levels(N_PORTS);

  // One-hot phases of an iteration
  localparam int PHASES = 2 * LEVELS + 1;
  localparam int PHASE_GRANT = 0;
  localparam int PHASE_ACCEPT = LEVELS;
  localparam int PHASE_UPDATE = 2 * LEVELS;

  localparam logic [ITER_W-1:0] LAST_ITERATION = ITER_W'(ITERATIONS - 1);

  localparam int LATENCY = 2 + ITERATIONS * PHASES;

  if (N_PORTS < 2 || (1 << PORT_W) != N_PORTS) begin : g_bad_ports
    $error("rz_iter_matcher: N_PORTS must be a power of two, at least 2");
  end

  if (LATENCY > int'(rz_iter_bound(ITERATIONS))) begin : g_bad_latency
    $error("rz_iter_matcher: %0d cycles exceed the latency bound", LATENCY);
  end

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

  function automatic logic [LFSR_W-1:0] lfsr_next(input logic [LFSR_W-1:0] state);
    return (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
  endfunction

  function automatic logic [PORT_W-1:0] hot_index(input logic [N_PORTS-1:0] hot);
    logic [PORT_W-1:0] index;
    index = '0;
    for (int port = 0; port < N_PORTS; port++) begin
      index |= hot[port] ? PORT_W'(unsigned'(port)) : '0;
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                            start;
  logic                            capture_q;
  logic [ PHASES-1:0]              phase_q;
  logic [ ITER_W-1:0]              iteration_q;
  logic                            valid_q;
  logic [ LEVELS-1:0]              level_load;
  logic                            accept_step;
  logic                            advance;
  logic                            last_iteration;

  logic [N_PORTS-1:0]              in_free_q;
  logic [N_PORTS-1:0]              out_free_q;
  logic [N_PORTS-1:0]              pair_valid_q;
  logic [N_PORTS-1:0][ PORT_W-1:0] pair_output_q;

  logic [N_PORTS-1:0][N_PORTS-1:0] final_hot;
  logic [N_PORTS-1:0][ PORT_W-1:0] final_index;
  logic [N_PORTS-1:0]              input_taken;
  logic [N_PORTS-1:0]              output_taken;

  assign start          = snap.snap && (snap.mode == MODE_ITER);
  assign accept_step    = phase_q[PHASE_ACCEPT];
  assign advance        = phase_q[PHASE_GRANT] || phase_q[PHASE_ACCEPT];
  assign last_iteration = (iteration_q == LAST_ITERATION);

  for (genvar level = 0; level < LEVELS; level++) begin : g_level_load
    assign level_load[level] = phase_q[PHASE_GRANT+level] || phase_q[PHASE_ACCEPT+level];
  end

  // A snapshot during a matching abandons it and starts over on the new one.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_q   <= 1'b0;
      phase_q     <= '0;
      iteration_q <= '0;
      valid_q     <= 1'b0;
    end else begin
      capture_q <= start;
      valid_q   <= 1'b0;
      if (start) begin
        phase_q     <= '0;
        iteration_q <= '0;
      end else if (capture_q) begin
        phase_q <= PHASES'(1) << PHASE_GRANT;
      end else if (phase_q[PHASE_UPDATE]) begin
        if (last_iteration) begin
          phase_q <= '0;
          valid_q <= 1'b1;
        end else begin
          phase_q     <= PHASES'(1) << PHASE_GRANT;
          iteration_q <= iteration_q + 1'b1;
        end
      end else begin
        phase_q <= phase_q << 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tie-break LFSR
  // ---------------------------------------------------------------------------
  logic [LFSR_W-1:0] lfsr_q;
  logic [LFSR_W-1:0] seed_q;
  logic              reload_q;

  // A reload wins over an advance in the same cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lfsr_q   <= '0;
      seed_q   <= '0;
      reload_q <= 1'b1;
    end else begin
      seed_q   <= cfg.cfg.lfsr_seed;
      reload_q <= 1'b0;
      if (reload_q || (cfg.cfg.lfsr_seed != seed_q)) begin
        lfsr_q <= cfg.cfg.lfsr_seed;
      end else if (advance) begin
        lfsr_q <= lfsr_next(lfsr_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key bank
  // ---------------------------------------------------------------------------
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] bank_q;

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      for (int row = 0; row < N_PORTS; row++) begin
        bank_q[row] <= keys.key[row];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  // Tree t reads column t of the bank in the grant step (output t, inputs as
  // slots) and row t in the accept step (input t, outputs as slots). Pair
  // (i, j) draws random field (i + j) mod 8 in both steps.
  //
  // Trees are elaborated eight to a block. This keeps every procedural block
  // within the loop unroll limit of the synthesis front end, and keeps the
  // simulation model small.
  localparam int GROUP_W = (PORT_W < 3) ? PORT_W : 3;
  localparam int GROUP = 1 << GROUP_W;
  localparam int GROUPS = 1 << (PORT_W - GROUP_W);
  localparam int LEAF_SLOTS = ((N_PORTS + RADIX - 1) >> RADIX_W) * RADIX;

  for (genvar group = 0; group < GROUPS; group++) begin : g_leaf
    localparam int BASE = group * GROUP;

    cand_t [GROUP-1:0][LEAF_SLOTS-1:0] leaf;

    always_comb begin
      for (int member = 0; member < GROUP; member++) begin
        for (int slot = 0; slot < N_PORTS; slot++) begin
          if (accept_step) begin
            leaf[member][slot].valid = final_hot[slot][BASE+member];
            leaf[member][slot].key   = bank_q[BASE+member][slot];
          end else begin
            leaf[member][slot].valid = bank_q[slot][BASE+member].nonempty && in_free_q[slot] &&
                out_free_q[BASE+member];
            leaf[member][slot].key = bank_q[slot][BASE+member];
          end
          leaf[member][slot].random = lfsr_q[RAND_W*((BASE+member+slot)%RAND_FIELDS)+:RAND_W];
        end
        for (int slot = N_PORTS; slot < LEAF_SLOTS; slot++) begin
          leaf[member][slot] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Max tree bank
  // ---------------------------------------------------------------------------
  // One four-way node per tree and level per cycle. Each level also keeps a
  // positional one-hot of its winners over all N slots, so the last level
  // holds the grant (or accept) vector of its tree.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SHIFT = RADIX_W * level;
    localparam int SPAN = 1 << SHIFT;
    localparam int CHILDREN = N_PORTS >> SHIFT;
    localparam int NODES = (CHILDREN + RADIX - 1) >> RADIX_W;
    localparam int SLOTS = NODES * RADIX;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      cand_t [GROUP-1:0][  SLOTS-1:0] child;
      logic  [GROUP-1:0][N_PORTS-1:0] child_hot;
      logic  [GROUP-1:0][  SLOTS-1:0] select;
      logic  [GROUP-1:0][N_PORTS-1:0] hot_d;
      logic  [GROUP-1:0][N_PORTS-1:0] hot_q;

      // Children
      if (level == 0) begin : g_from_leaf
        assign child     = g_leaf[group].leaf;
        assign child_hot = '1;
      end else begin : g_from_node
        always_comb begin
          for (int member = 0; member < GROUP; member++) begin
            for (int slot = 0; slot < CHILDREN; slot++) begin
              child[member][slot] = g_level[level-1].g_group[group].g_keep.node_q[member][slot];
            end
            for (int slot = CHILDREN; slot < SLOTS; slot++) begin
              child[member][slot] = '0;
            end
          end
        end
        assign child_hot = g_level[level-1].g_group[group].hot_q;
      end

      // Nodes
      always_comb begin
        for (int member = 0; member < GROUP; member++) begin
          for (int node = 0; node < NODES; node++) begin
            select[member][node*RADIX+:RADIX] = pick(child[member][node*RADIX+:RADIX]);
          end
          for (int child_index = 0; child_index < CHILDREN; child_index++) begin
            hot_d[member][child_index*SPAN+:SPAN] = child_hot[member][child_index*SPAN+:SPAN] &
                {SPAN{select[member][child_index]}};
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (level_load[level]) begin
          hot_q <= hot_d;
        end
      end

      // Winners go on to the next level
      if (level < LEVELS - 1) begin : g_keep
        cand_t [GROUP-1:0][NODES-1:0] node_d;
        cand_t [GROUP-1:0][NODES-1:0] node_q;

        always_comb begin
          for (int member = 0; member < GROUP; member++) begin
            for (int node = 0; node < NODES; node++) begin
              node_d[member][node] =
                  merge(child[member][node*RADIX+:RADIX], select[member][node*RADIX+:RADIX]);
            end
          end
        end

        always_ff @(posedge clk_i) begin
          if (level_load[level]) begin
            node_q <= node_d;
          end
        end
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_final
    assign final_hot[group*GROUP+:GROUP] = g_level[LEVELS-1].g_group[group].hot_q;
  end

  for (genvar port = 0; port < N_PORTS; port++) begin : g_index
    assign final_index[port] = hot_index(final_hot[port]);
  end

  // ---------------------------------------------------------------------------
  // Matched ports
  // ---------------------------------------------------------------------------
  always_comb begin
    output_taken = '0;
    for (int port = 0; port < N_PORTS; port++) begin
      input_taken[port] = |final_hot[port];
      output_taken |= final_hot[port];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_free_q     <= '0;
      out_free_q    <= '0;
      pair_valid_q  <= '0;
      pair_output_q <= '0;
    end else if (start) begin
      in_free_q     <= ~snap.in_busy;
      out_free_q    <= ~snap.out_busy;
      pair_valid_q  <= '0;
      pair_output_q <= '0;
    end else if (phase_q[PHASE_UPDATE]) begin
      in_free_q    <= in_free_q & ~input_taken;
      out_free_q   <= out_free_q & ~output_taken;
      pair_valid_q <= pair_valid_q | input_taken;
      for (int port = 0; port < N_PORTS; port++) begin
        if (input_taken[port]) begin
          pair_output_q[port] <= final_index[port];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign result.valid        = valid_q;
  assign result.match_valid  = pair_valid_q;
  assign result.match_output = pair_output_q;

endmodule
