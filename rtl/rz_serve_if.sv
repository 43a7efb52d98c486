// =============================================================================
// rz_serve_if.sv : per-slot serve requests and results
// =============================================================================

interface rz_serve_if #(
  parameter int N_PORTS = 64
);
  import rz_pkg::*;

  localparam int PORT_W = $clog2(N_PORTS);

  // Request, in the serve cycle
  logic [N_PORTS-1:0]             req;
  logic [N_PORTS-1:0][PORT_W-1:0] req_output;

  // Result, one cycle later
  logic                           done;
  logic [N_PORTS-1:0]             granted;
  logic [N_PORTS-1:0][PORT_W-1:0] granted_output;
  logic [N_PORTS-1:0][OCC_W-1:0]  occupancy;

  modport seq (
    output req,
    output req_output,
    input  done,
    input  granted,
    input  granted_output,
    input  occupancy
  );

  modport voq (
    input  req,
    input  req_output,
    output done,
    output granted,
    output granted_output,
    output occupancy
  );

  modport monitor (
    input req,
    input req_output,
    input done,
    input granted,
    input granted_output,
    input occupancy
  );
endinterface
