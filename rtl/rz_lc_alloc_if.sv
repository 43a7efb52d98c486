// =============================================================================
// rz_lc_alloc_if.sv : free-list allocation and free count
// =============================================================================

interface rz_lc_alloc_if #(
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;

  // Free addresses, and the address the next take hands out
  logic [ CNT_W-1:0] free_count;
  logic [ADDR_W-1:0] addr;

  // Commit of an admitted cell
  logic              take;

  modport buffer(output free_count, output addr, input take);

  modport admit(input free_count, input addr, output take);

  modport monitor(input free_count, input addr, input take);
endinterface
