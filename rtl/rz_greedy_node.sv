// =============================================================================
// rz_greedy_node.sv : wide max-tree node for the greedy matcher
// =============================================================================

module rz_greedy_node
  import rz_pkg::*;
#(
    parameter  int WIDTH     = 8,
    parameter  int PAYLOAD_W = 6,
    localparam int INDEX_W   = $clog2(WIDTH)
) (
    input logic    [WIDTH-1:0]                leaf_valid_i,
    input rz_key_t [WIDTH-1:0]                leaf_key_i,
    input logic    [WIDTH-1:0]                leaf_front_i,
    input logic    [WIDTH-1:0][PAYLOAD_W-1:0] leaf_payload_i,

    output logic                    win_valid_o,
    output rz_key_t                 win_key_o,
    output logic                    win_front_o,
    output logic    [  INDEX_W-1:0] win_index_o,
    output logic    [PAYLOAD_W-1:0] win_payload_o
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 2) begin : g_width_check
    $error("rz_greedy_node: WIDTH must be at least 2");
  end

  // ---------------------------------------------------------------------------
  // Pairwise contests
  // ---------------------------------------------------------------------------
  // beats[x][y] is set when leaf x beats leaf y. Leaves are in input order, so
  // an equal key goes to the earlier leaf unless only the later one is at or
  // after the rotation pointer (front). A leaf counts as beating itself.
  logic [WIDTH-1:0][WIDTH-1:0] beats;

  for (genvar x = 0; x < WIDTH; x++) begin : g_earlier
    for (genvar y = x; y < WIDTH; y++) begin : g_later
      if (y == x) begin : g_self
        assign beats[x][x] = 1'b1;
      end else begin : g_pair
        logic later_greater;
        logic earlier_greater;
        logic later_wins;
        assign later_greater = rz_key_gt(leaf_key_i[y], leaf_key_i[x]);
        assign earlier_greater = rz_key_gt(leaf_key_i[x], leaf_key_i[y]);
        assign later_wins = leaf_valid_i[y] &&
            (!leaf_valid_i[x] || later_greater ||
             (!earlier_greater && leaf_front_i[y] && !leaf_front_i[x]));
        assign beats[y][x] = later_wins;
        assign beats[x][y] = !later_wins;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Winner
  // ---------------------------------------------------------------------------
  // The contests form a tournament, so at most one leaf beats all others.
  // Exactly one does while all stamps lie within 2^16 slots of each other,
  // which SAT_AGE guarantees. Otherwise the node may offer nothing, but it
  // never offers two leaves.
  logic [WIDTH-1:0] select;

  for (genvar x = 0; x < WIDTH; x++) begin : g_select
    assign select[x] = &beats[x];
  end

  // ---------------------------------------------------------------------------
  // One-hot selection
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < KEY_W; b++) begin : g_key_bit
    logic [WIDTH-1:0] column;
    for (genvar x = 0; x < WIDTH; x++) begin : g_leaf
      assign column[x] = leaf_key_i[x][b];
    end
    assign win_key_o[b] = |(column & select);
  end

  for (genvar b = 0; b < PAYLOAD_W; b++) begin : g_payload_bit
    logic [WIDTH-1:0] column;
    for (genvar x = 0; x < WIDTH; x++) begin : g_leaf
      assign column[x] = leaf_payload_i[x][b];
    end
    assign win_payload_o[b] = |(column & select);
  end

  for (genvar b = 0; b < INDEX_W; b++) begin : g_index_bit
    logic [WIDTH-1:0] leaf_has_bit;
    for (genvar x = 0; x < WIDTH; x++) begin : g_leaf
      assign leaf_has_bit[x] = 1'((x >> b) & 1);
    end
    assign win_index_o[b] = |(leaf_has_bit & select);
  end

  assign win_valid_o = |(leaf_valid_i & select);
  assign win_front_o = |(leaf_front_i & select);

endmodule
