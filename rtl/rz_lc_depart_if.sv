// =============================================================================
// rz_lc_depart_if.sv : dequeue commits and grant retirement
// =============================================================================

interface rz_lc_depart_if #(
    parameter int N_OUTPUTS = 64,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);

  // A cell leaves its queue, by grant or by flush step (dequeue-phase cycle)
  logic                valid;
  logic                discard;
  logic [OUTPUT_W-1:0] out_index;
  logic [ CLASS_W-1:0] class_index;
  logic [SOURCE_W-1:0] source;
  logic [  ADDR_W-1:0] addr;

  // A grant leaves the pipeline, served or stale, in the cycle of its commit
  logic                retire;
  logic [OUTPUT_W-1:0] retire_output;
  logic                stale;

  modport dequeue(
      output valid,
      output discard,
      output out_index,
      output class_index,
      output source,
      output addr,
      output retire,
      output retire_output,
      output stale
  );

  modport unit(
      input valid,
      input discard,
      input out_index,
      input class_index,
      input source,
      input addr,
      input retire,
      input retire_output,
      input stale
  );
endinterface
