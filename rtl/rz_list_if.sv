// =============================================================================
// rz_list_if.sv : frozen per-input rank lists for the greedy matcher
// =============================================================================

interface rz_list_if #(
  parameter int N_PORTS = 64
);
  import rz_pkg::*;

  localparam int PORT_W = $clog2(N_PORTS);

  // Per input: output and key at each rank, and the rank of each output
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank;

  // Lists stay fixed from frozen until the matcher releases them
  logic frozen;
  logic release_lists;

  modport sorter (
    output entry_output,
    output entry_key,
    output rank,
    output frozen,
    input  release_lists
  );

  modport matcher (
    input  entry_output,
    input  entry_key,
    input  rank,
    input  frozen,
    output release_lists
  );
endinterface
