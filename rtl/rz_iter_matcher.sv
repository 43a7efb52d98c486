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
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int RADIX_W = 2;
  localparam int PORT_W = $clog2(N_PORTS);
  localparam int ITERATIONS = $clog2(N_PORTS);
  localparam int ITER_W = $clog2(ITERATIONS + 1);
  localparam int LEVELS = (PORT_W + RADIX_W - 1) / RADIX_W;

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

  logic [N_PORTS-1:0][N_PORTS-1:0] win_hot;
  logic [N_PORTS-1:0][ PORT_W-1:0] win_index;
  logic [N_PORTS-1:0]              input_taken;
  logic [N_PORTS-1:0]              output_taken;

  assign start          = snap.snap && (snap.mode == MODE_ITER);
  assign level_load     = phase_q[PHASE_GRANT+:LEVELS] | phase_q[PHASE_ACCEPT+:LEVELS];
  assign accept_step    = phase_q[PHASE_ACCEPT];
  assign advance        = phase_q[PHASE_GRANT] || phase_q[PHASE_ACCEPT];
  assign last_iteration = (iteration_q == LAST_ITERATION);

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
  logic [LFSR_W-1:0] lfsr_d;
  logic [LFSR_W-1:0] seed_q;
  logic              reload_q;

  function automatic logic [LFSR_W-1:0] lfsr_next(input logic [LFSR_W-1:0] state);
    return (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
  endfunction

  // The reset is part of the next state, so that the selections' copies of
  // the state follow it without a reset of their own. A reload wins over an
  // advance in the same cycle.
  always_comb begin
    lfsr_d = lfsr_q;
    if (!rst_ni) begin
      lfsr_d = '0;
    end else if (reload_q || (cfg.cfg.lfsr_seed != seed_q)) begin
      lfsr_d = cfg.cfg.lfsr_seed;
    end else if (advance) begin
      lfsr_d = lfsr_next(lfsr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    lfsr_q <= lfsr_d;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_q   <= '0;
      reload_q <= 1'b1;
    end else begin
      seed_q   <= cfg.cfg.lfsr_seed;
      reload_q <= 1'b0;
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
  // Tie-break fields
  // ---------------------------------------------------------------------------
  // Pair (i, j) draws random field (i + j) mod 8 in both steps. Each port gets
  // the LFSR state rotated by its own index, so that its selection reads field
  // (slot mod 8) with fixed wiring. Below eight ports only N fields are read.
  // The selections register their own copy of the rotated next state, because
  // one LFSR register would drive about 2,000 tree inputs at N = 64.
  localparam int FIELDS = (N_PORTS < RAND_FIELDS) ? N_PORTS : RAND_FIELDS;

  logic [N_PORTS-1:0][FIELDS-1:0][RAND_W-1:0] random_next;

  for (genvar port = 0; port < N_PORTS; port++) begin : g_random
    assign random_next[port] = (FIELDS * RAND_W)'({lfsr_d, lfsr_d} >> (RAND_W * (port % RAND_FIELDS)));
  end

  // ---------------------------------------------------------------------------
  // Selection, one per port
  // ---------------------------------------------------------------------------
  // Select t grants for output t over column t of the bank, then accepts for
  // input t over row t, in the same tree. The accept step reads the grants of
  // all trees from their last level as its first level loads, before the
  // accept overwrites them.
  for (genvar port = 0; port < N_PORTS; port++) begin : g_select
    rz_key_t [N_PORTS-1:0] column_key;
    logic    [N_PORTS-1:0] granted;

    for (genvar slot = 0; slot < N_PORTS; slot++) begin : g_slot
      assign column_key[slot] = bank_q[slot][port];
      assign granted[slot]    = win_hot[slot][port];
    end

    rz_iter_select #(
        .N_PORTS(N_PORTS),
        .RADIX_W(RADIX_W)
    ) u_select (
        .clk_i        (clk_i),
        .accept_i     (accept_step),
        .load_i       (level_load),
        .column_key_i (column_key),
        .in_free_i    (in_free_q),
        .out_free_i   (out_free_q[port]),
        .row_key_i    (bank_q[port]),
        .granted_i    (granted),
        .random_next_i(random_next[port]),
        .win_hot_o    (win_hot[port]),
        .taken_o      (input_taken[port]),
        .index_o      (win_index[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Matched ports
  // ---------------------------------------------------------------------------
  always_comb begin
    output_taken = '0;
    for (int port = 0; port < N_PORTS; port++) begin
      output_taken |= win_hot[port];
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
          pair_output_q[port] <= win_index[port];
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
