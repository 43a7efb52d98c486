// =============================================================================
// rz_iter_grant.sv : grant selection of one output
// =============================================================================

module rz_iter_grant
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    parameter  int RADIX_W = 2,
    localparam int LEVELS  = ($clog2(N_PORTS) + RADIX_W - 1) / RADIX_W,
    localparam int FIELDS  = (N_PORTS < RAND_FIELDS) ? N_PORTS : RAND_FIELDS
) (
    input logic clk_i,

    // Tree level loads of the grant step
    input logic [LEVELS-1:0] load_i,

    // Requests, one slot per input
    input rz_key_t [N_PORTS-1:0]             key_i,
    input logic    [N_PORTS-1:0]             in_free_i,
    input logic                              out_free_i,
    input logic    [ FIELDS-1:0][RAND_W-1:0] random_i,

    // One-hot grant over the inputs
    output logic [N_PORTS-1:0] grant_o
);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0]             request;
  logic [N_PORTS-1:0][RAND_W-1:0] random;

  for (genvar slot = 0; slot < N_PORTS; slot++) begin : g_slot
    assign request[slot] = key_i[slot].nonempty && in_free_i[slot] && out_free_i;
    assign random[slot]  = random_i[slot%FIELDS];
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
      .leaf_valid_i (request),
      .leaf_key_i   (key_i),
      .leaf_random_i(random),
      .win_hot_o    (grant_o)
  );

endmodule
