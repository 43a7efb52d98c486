// =============================================================================
// rz_tb_if.sv : Signals seen by the test sequences
// =============================================================================

interface rz_tb_if (
    input logic clk_i
);

  logic rst_n;
  logic slot_start;
  logic frame_start;
  logic irq;
  logic any_tvalid;
  logic cmd_valid;

endinterface
