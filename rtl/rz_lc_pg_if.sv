// =============================================================================
// rz_lc_pg_if.sv : priority-group counts for the registers
// =============================================================================

interface rz_lc_pg_if #(
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int PG_W = $clog2(N_SOURCES * N_CLASSES);
  localparam int CNT_W = $clog2(CELLS) + 1;

  // Indexed read of one priority group's three counts
  logic [ PG_W-1:0] pg_index;
  logic [CNT_W-1:0] pg_min;
  logic [CNT_W-1:0] pg_shared;
  logic [CNT_W-1:0] pg_headroom;

  // Cells in the shared pool
  logic [CNT_W-1:0] shared_used;

  modport admit(
      input pg_index,
      output pg_min,
      output pg_shared,
      output pg_headroom,
      output shared_used
  );

  modport regs(
      output pg_index,
      input pg_min,
      input pg_shared,
      input pg_headroom,
      input shared_used
  );
endinterface
