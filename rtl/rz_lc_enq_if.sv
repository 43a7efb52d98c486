// =============================================================================
// rz_lc_enq_if.sv : admitted cells from admission to the queues
// =============================================================================

interface rz_lc_enq_if #(
    parameter int N_OUTPUTS = 64,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int QUEUE_W = $clog2(N_OUTPUTS * N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);

  // One commit per enqueue-phase cycle at most
  logic                valid;
  logic [ QUEUE_W-1:0] queue_index;
  logic [SOURCE_W-1:0] source;
  logic [  ADDR_W-1:0] addr;
  logic [ STAMP_W-1:0] stamp;

  modport admit(output valid, output queue_index, output source, output addr, output stamp);

  modport store(input valid, input queue_index, input source, input addr, input stamp);

  modport monitor(input valid, input queue_index, input source, input addr, input stamp);
endinterface
