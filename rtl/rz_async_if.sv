// =============================================================================
// rz_async_if.sv : asynchronous engine to sequencer connection changes
// =============================================================================

interface rz_async_if #(
  parameter int N_PORTS = 64
);
  localparam int PORT_W = $clog2(N_PORTS);

  // Connection map and busy ports as held in the current slot
  logic [N_PORTS-1:0]             conn_valid;
  logic [N_PORTS-1:0][PORT_W-1:0] conn_output;
  logic [N_PORTS-1:0]             in_busy;
  logic [N_PORTS-1:0]             out_busy;

  // Async mode active this slot; pulse at the boundary that enters it
  logic                           active;
  logic                           load_locks;

  // New connections, applied at the next slot boundary
  logic                           connect_valid;
  logic [N_PORTS-1:0]             connect;
  logic [N_PORTS-1:0][PORT_W-1:0] connect_output;

  modport seq (
    output conn_valid,
    output conn_output,
    output in_busy,
    output out_busy,
    output active,
    output load_locks,
    input  connect_valid,
    input  connect,
    input  connect_output
  );

  modport engine (
    input  conn_valid,
    input  conn_output,
    input  in_busy,
    input  out_busy,
    input  active,
    input  load_locks,
    output connect_valid,
    output connect,
    output connect_output
  );
endinterface
