// =============================================================================
// rz_tb_if.sv : Signals seen by the test sequences
// =============================================================================

interface rz_tb_if (
    input logic clk_i
);

  logic                            rst_n;
  logic                            slot_start;
  logic                            frame_start;
  logic                            irq;
  logic                            any_tvalid;
  logic                            cmd_valid;
  logic                            ack_valid;

  // Port views for the reset checks
  logic [rz_tb_pkg::MAX_PORTS-1:0] tvalid;
  logic [rz_tb_pkg::MAX_PORTS-1:0] tready;
  logic                            any_grant;

endinterface
