// =============================================================================
// rz_lc_cfg_if.sv : phase, enable and class table to the units
// =============================================================================

interface rz_lc_cfg_if #(
    parameter int N_CLASSES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int CNT_W = $clog2(CELLS) + 1;

  // Time base
  logic                                         enq_phase;

  // Global settings
  logic                                         enable;
  logic              [    CNT_W-1:0]            shared_size;

  // Class table, and the window after a write to it or to SHARED_SIZE
  logic                                         settle;
  rz_lc_class_ctrl_t [N_CLASSES-1:0]            class_ctrl;
  logic              [N_CLASSES-1:0][CNT_W-1:0] min_cells;
  logic              [N_CLASSES-1:0][CNT_W-1:0] headroom;
  logic              [N_CLASSES-1:0][CNT_W-1:0] xon_delta;

  modport regs(
      output enq_phase,
      output enable,
      output settle,
      output class_ctrl,
      output min_cells,
      output headroom,
      output xon_delta,
      output shared_size
  );

  modport unit(
      input enq_phase,
      input enable,
      input settle,
      input class_ctrl,
      input min_cells,
      input headroom,
      input xon_delta,
      input shared_size
  );
endinterface
