// =============================================================================
// rz_match_if.sv : frame matching result
// =============================================================================

interface rz_match_if #(
  parameter int N_PORTS = 64
);
  localparam int PORT_W = $clog2(N_PORTS);

  // One-cycle pulse, the pairs are valid with it
  logic                           valid;
  logic [N_PORTS-1:0]             match_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] match_output;

  modport matcher (
    output valid,
    output match_valid,
    output match_output
  );

  modport seq (
    input valid,
    input match_valid,
    input match_output
  );
endinterface
