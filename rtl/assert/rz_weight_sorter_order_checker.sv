// =============================================================================
// rz_weight_sorter_order_checker.sv : sorted list order assertions
// =============================================================================

module rz_weight_sorter_order_checker
  import rz_pkg::*;
  import rz_key_order_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             key_i,
    input logic                                           frozen_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_i,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_i
);

  // ---------------------------------------------------------------------------
  // List decode
  // ---------------------------------------------------------------------------
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0] last_key_q;
  logic    [N_PORTS-1:0]              names_each_once;
  logic    [N_PORTS-1:0]              sorted;
  logic    [N_PORTS-1:0]              keys_live;
  logic    [N_PORTS-1:0]              seen;

  always_ff @(posedge clk_i) begin
    last_key_q <= key_i;
  end

  // Adjacent pairs suffice for the order, because the datasheet order is
  // transitive over the keys of one stamp window
  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      seen         = '0;
      sorted[i]    = 1'b1;
      keys_live[i] = 1'b1;
      for (int r = 0; r < N_PORTS; r++) begin
        seen[entry_output_i[i][r]] = 1'b1;
        keys_live[i] &= entry_key_i[i][r] == last_key_q[i][entry_output_i[i][r]];
        if (r + 1 < N_PORTS) begin
          sorted[i] &= listed_before(entry_key_i[i][r], entry_key_i[i][r+1],
                                     entry_output_i[i][r] < entry_output_i[i][r+1]);
        end
      end
      names_each_once[i] = &seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  a_list_permutation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &names_each_once);

  a_list_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &sorted);

  a_frozen_keys_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(frozen_i) |-> &keys_live);

endmodule
