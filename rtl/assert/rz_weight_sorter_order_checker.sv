// =============================================================================
// rz_weight_sorter_order_checker.sv : sorted list order assertions
// =============================================================================

module rz_weight_sorter_order_checker
  import rz_pkg::*;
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
  // Datasheet key order
  // ---------------------------------------------------------------------------
  // Kept apart from rz_key_gt so that the package compare is checked as well
  localparam logic [STAMP_W-1:0] STAMP_HALF = STAMP_W'(1) << (STAMP_W - 1);

  function automatic logic stamp_older(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] distance;
    distance = b - a;
    return (distance >= STAMP_W'(1)) && (distance < STAMP_HALF);
  endfunction

  function automatic logic key_greater(input rz_key_t a, input rz_key_t b);
    if (a.nonempty != b.nonempty) begin
      return a.nonempty;
    end else if (!a.nonempty) begin
      return 1'b0;
    end else if (a.urgent != b.urgent) begin
      return a.urgent;
    end else if (a.by_stamp != b.by_stamp) begin
      return a.by_stamp;
    end else if (!a.by_stamp) begin
      return a.value > b.value;
    end else if (a.saturated || b.saturated) begin
      return a.saturated && !b.saturated;
    end
    return stamp_older(a.value, b.value);
  endfunction

  function automatic logic listed_before(input rz_key_t a, input logic [PORT_W-1:0] a_output,
                                         input rz_key_t b, input logic [PORT_W-1:0] b_output);
    if (key_greater(a, b)) begin
      return 1'b1;
    end else if (key_greater(b, a)) begin
      return 1'b0;
    end
    return a_output < b_output;
  endfunction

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
          sorted[i] &= listed_before(entry_key_i[i][r], entry_output_i[i][r], entry_key_i[i][r+1],
                                     entry_output_i[i][r+1]);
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
