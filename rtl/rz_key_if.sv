// =============================================================================
// rz_key_if.sv : VOQ sort keys, change notices and snapshot hold
// =============================================================================

interface rz_key_if #(
  parameter int N_PORTS = 64
);
  import rz_pkg::*;

  // Keys and change notices, indexed [input][output]
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key;
  logic    [N_PORTS-1:0][N_PORTS-1:0] changed;

  // Sorter backpressure and snapshot handshake
  logic [N_PORTS-1:0] backlog_full;
  logic               hold;
  logic               drained;

  modport voq (
    output key,
    output changed,
    output hold,
    input  backlog_full,
    input  drained
  );

  modport sorter (
    input  key,
    input  changed,
    input  hold,
    output backlog_full,
    output drained
  );

  modport reader (
    input key
  );
endinterface
