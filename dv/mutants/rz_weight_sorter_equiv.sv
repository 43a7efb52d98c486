// =============================================================================
// rz_weight_sorter_equiv.sv : flat-port sorter wrapper for equivalence runs
// =============================================================================

module rz_weight_sorter_equiv
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Keys and handshake
    input  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input  logic    [N_PORTS-1:0][N_PORTS-1:0] changed_i,
    input  logic                               hold_i,
    output logic    [N_PORTS-1:0]              backlog_full_o,
    output logic                               drained_o,

    // Lists
    input  logic                                           release_i,
    output logic                                           frozen_o,
    output logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_o,
    output rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_o,
    output logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank_o
);

  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();

  assign key_bus.key            = key_i;
  assign key_bus.changed        = changed_i;
  assign key_bus.hold           = hold_i;
  assign list_bus.release_lists = release_i;

  rz_weight_sorter #(
      .N_PORTS(N_PORTS)
  ) u_sorter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .keys  (key_bus.sorter),
      .lists (list_bus.sorter)
  );

  assign backlog_full_o = key_bus.backlog_full;
  assign drained_o      = key_bus.drained;
  assign frozen_o       = list_bus.frozen;
  assign entry_output_o = list_bus.entry_output;
  assign entry_key_o    = list_bus.entry_key;
  assign rank_o         = list_bus.rank;

endmodule
