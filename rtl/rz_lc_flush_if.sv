// =============================================================================
// rz_lc_flush_if.sv : flush command and status
// =============================================================================

interface rz_lc_flush_if #(
    parameter int N_OUTPUTS = 64,
    parameter int N_CLASSES = 8
);
  import rz_lc_pkg::*;

  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CLASS_W = $clog2(N_CLASSES);

  // Command, one cycle, never while busy
  logic                start;
  logic [OUTPUT_W-1:0] out_index;
  logic [ CLASS_W-1:0] class_index;
  logic                all;

  logic                busy;

  modport regs(output start, output out_index, output class_index, output all, input busy);

  modport dequeue(input start, input out_index, input class_index, input all, output busy);
endinterface
