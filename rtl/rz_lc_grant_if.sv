// =============================================================================
// rz_lc_grant_if.sv : expected grants into the grant FIFO
// =============================================================================

interface rz_lc_grant_if #(
    parameter int N_OUTPUTS = 64
);
  import rz_lc_pkg::*;

  localparam int OUTPUT_W = $clog2(N_OUTPUTS);

  // A grant whose shadow count was nonzero
  logic                push;
  logic [OUTPUT_W-1:0] out_index;

  // The FIFO is full at the start of the cycle, so a push is dropped
  logic                full;

  modport report(output push, output out_index, input full);

  modport dequeue(input push, input out_index, output full);
endinterface
