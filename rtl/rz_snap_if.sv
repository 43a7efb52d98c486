// =============================================================================
// rz_snap_if.sv : snapshot trigger and busy ports for the frame matchers
// =============================================================================

interface rz_snap_if #(
  parameter int N_PORTS = 64
);
  // Pulse in the serve cycle of the snapshot slot
  logic               snap;
  rz_pkg::rz_mode_e   mode;

  // Busy ports, valid in the snap cycle
  logic [N_PORTS-1:0] in_busy;
  logic [N_PORTS-1:0] out_busy;

  modport seq (
    output snap,
    output mode,
    output in_busy,
    output out_busy
  );

  modport unit (
    input snap,
    input mode,
    input in_busy,
    input out_busy
  );
endinterface
