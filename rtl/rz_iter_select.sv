// =============================================================================
// rz_iter_select.sv : grant and accept selection of one port
// =============================================================================

module rz_iter_select
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    parameter  int RADIX_W = 2,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int LEVELS  = (PORT_W + RADIX_W - 1) / RADIX_W,
    localparam int FIELDS  = (N_PORTS < RAND_FIELDS) ? N_PORTS : RAND_FIELDS
) (
    input logic clk_i,

    // Step and tree level loads
    input logic              accept_i,
    input logic [LEVELS-1:0] load_i,

    // Grant step, requests to this output, one slot per input
    input rz_key_t [N_PORTS-1:0] column_key_i,
    input logic    [N_PORTS-1:0] in_free_i,
    input logic                  out_free_i,

    // Accept step, grants to this input, one slot per output
    input rz_key_t [N_PORTS-1:0] row_key_i,
    input logic    [N_PORTS-1:0] granted_i,

    // Next tie-break fields of this port
    input logic [FIELDS-1:0][RAND_W-1:0] random_next_i,

    // Grant of this output, then accept of this input
    output logic [N_PORTS-1:0] win_hot_o,
    output logic               taken_o,
    output logic [ PORT_W-1:0] index_o
);

  // ---------------------------------------------------------------------------
  // Tie-break fields
  // ---------------------------------------------------------------------------
  logic [FIELDS-1:0][RAND_W-1:0] random_q;

  always_ff @(posedge clk_i) begin
    random_q <= random_next_i;
  end

  // ---------------------------------------------------------------------------
  // Leaves
  // ---------------------------------------------------------------------------
  // Only the first level reads the leaves, so the multiplexer follows the
  // first phase of the accept step alone.
  logic    [N_PORTS-1:0]             request;
  logic    [N_PORTS-1:0]             leaf_valid;
  rz_key_t [N_PORTS-1:0]             leaf_key;
  logic    [N_PORTS-1:0][RAND_W-1:0] random;

  for (genvar slot = 0; slot < N_PORTS; slot++) begin : g_slot
    assign request[slot]    = column_key_i[slot].nonempty && in_free_i[slot] && out_free_i;
    assign leaf_valid[slot] = accept_i ? granted_i[slot] : request[slot];
    assign leaf_key[slot]   = accept_i ? row_key_i[slot] : column_key_i[slot];
    assign random[slot]     = random_q[slot%FIELDS];
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  rz_iter_tree #(
      .N_PORTS(N_PORTS),
      .RADIX_W(RADIX_W)
  ) u_tree (
      .clk_i        (clk_i),
      .load_i       (load_i),
      .leaf_valid_i (leaf_valid),
      .leaf_key_i   (leaf_key),
      .leaf_random_i(random),
      .win_hot_o    (win_hot_o)
  );

  // ---------------------------------------------------------------------------
  // Winner index
  // ---------------------------------------------------------------------------
  always_comb begin
    index_o = '0;
    for (int slot = 0; slot < N_PORTS; slot++) begin
      index_o |= win_hot_o[slot] ? PORT_W'(unsigned'(slot)) : '0;
    end
  end

  assign taken_o = |win_hot_o;

endmodule
