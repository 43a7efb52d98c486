// =============================================================================
// rz_iter_accept.sv : accept selection of one input
// =============================================================================

module rz_iter_accept
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    parameter  int RADIX_W = 2,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int LEVELS  = (PORT_W + RADIX_W - 1) / RADIX_W,
    localparam int FIELDS  = (N_PORTS < RAND_FIELDS) ? N_PORTS : RAND_FIELDS
) (
    input logic clk_i,

    // Tree level loads of the accept step
    input logic [LEVELS-1:0] load_i,

    // Grants to this input, one slot per output
    input rz_key_t [N_PORTS-1:0]             key_i,
    input logic    [N_PORTS-1:0]             grant_i,
    input logic    [ FIELDS-1:0][RAND_W-1:0] random_i,

    // Accepted output
    output logic [N_PORTS-1:0] accept_o,
    output logic               taken_o,
    output logic [ PORT_W-1:0] output_o
);

  // ---------------------------------------------------------------------------
  // Tie-break fields
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][RAND_W-1:0] random;

  for (genvar slot = 0; slot < N_PORTS; slot++) begin : g_slot
    assign random[slot] = random_i[slot%FIELDS];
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
      .leaf_valid_i (grant_i),
      .leaf_key_i   (key_i),
      .leaf_random_i(random),
      .win_hot_o    (accept_o)
  );

  // ---------------------------------------------------------------------------
  // Accepted output index
  // ---------------------------------------------------------------------------
  always_comb begin
    output_o = '0;
    for (int slot = 0; slot < N_PORTS; slot++) begin
      output_o |= accept_o[slot] ? PORT_W'(unsigned'(slot)) : '0;
    end
  end

  assign taken_o = |accept_o;

endmodule
