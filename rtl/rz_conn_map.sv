// =============================================================================
// rz_conn_map.sv : connection map and partial reconfiguration
// =============================================================================

module rz_conn_map
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int COUNT_W = PORT_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_start_i,
    input logic frame_start_i,

    // Change set, a matching or a set of connects
    input logic                           load_i,
    input logic                           load_frame_i,
    input logic [N_PORTS-1:0]             load_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] load_output_i,

    // Map held in the slot
    output logic [N_PORTS-1:0]             conn_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] conn_output_o,
    output logic [N_PORTS-1:0]             conn_valid_next_o,

    // Changes at this boundary
    output logic               apply_frame_o,
    output logic [COUNT_W-1:0] apply_pairs_o,
    output logic [N_PORTS-1:0] in_change_o,
    output logic [N_PORTS-1:0] out_change_o
);

  // ---------------------------------------------------------------------------
  // Staged change set
  // ---------------------------------------------------------------------------
  logic                           set_valid_q;
  logic                           set_frame_q;
  logic [N_PORTS-1:0]             set_pair_q;
  logic [N_PORTS-1:0][PORT_W-1:0] set_output_q;
  logic                           apply;

  assign apply = slot_start_i && set_valid_q && (!set_frame_q || frame_start_i);

  // A load in the apply cycle belongs to the next boundary, so it wins.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      set_valid_q  <= 1'b0;
      set_frame_q  <= 1'b0;
      set_pair_q   <= '0;
      set_output_q <= '0;
    end else if (load_i) begin
      set_valid_q  <= 1'b1;
      set_frame_q  <= load_frame_i;
      set_pair_q   <= load_valid_i;
      set_output_q <= load_output_i;
    end else if (apply) begin
      set_valid_q <= 1'b0;
      set_pair_q  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: new pairs, claimed and vacated outputs
  // ---------------------------------------------------------------------------
  // Recomputed every cycle against the current map. The map changes only at
  // the end of a boundary cycle, so the value registered in the last cycle of
  // a slot always matches the map that the next boundary updates.
  logic [N_PORTS-1:0]             conn_valid_q;
  logic [N_PORTS-1:0][PORT_W-1:0] conn_output_q;

  logic [N_PORTS-1:0]             source_pair;
  logic [N_PORTS-1:0][PORT_W-1:0] source_output;
  logic [N_PORTS-1:0]             same;
  logic [N_PORTS-1:0]             fresh;
  logic [N_PORTS-1:0]             claim;
  logic [N_PORTS-1:0]             vacate;

  assign source_pair   = load_i ? load_valid_i : set_pair_q;
  assign source_output = load_i ? load_output_i : set_output_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      same[i]  = source_pair[i] && conn_valid_q[i] && (conn_output_q[i] == source_output[i]);
      fresh[i] = source_pair[i] && !same[i];
    end
  end

  for (genvar j = 0; j < N_PORTS; j++) begin : g_output
    localparam logic [PORT_W-1:0] OUTPUT_INDEX = PORT_W'(unsigned'(j));

    logic [N_PORTS-1:0] claim_hit;
    logic [N_PORTS-1:0] vacate_hit;

    for (genvar i = 0; i < N_PORTS; i++) begin : g_input
      assign claim_hit[i]  = fresh[i] && (source_output[i] == OUTPUT_INDEX);
      assign vacate_hit[i] = fresh[i] && conn_valid_q[i] && (conn_output_q[i] == OUTPUT_INDEX);
    end

    assign claim[j]  = |claim_hit;
    assign vacate[j] = |vacate_hit;
  end

  logic [N_PORTS-1:0] fresh_q;
  logic [N_PORTS-1:0] claim_q;
  logic [N_PORTS-1:0] vacate_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q  <= '0;
      claim_q  <= '0;
      vacate_q <= '0;
    end else begin
      fresh_q  <= fresh;
      claim_q  <= claim;
      vacate_q <= vacate;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair count of the staged set, one cycle behind
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(N_PORTS);
  localparam int LEAVES = 1 << LEVELS;

  logic [   LEVELS:0][LEAVES-1:0][COUNT_W-1:0] pair_sum;
  logic [COUNT_W-1:0]                          pairs_q;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < N_PORTS) begin : g_port
      assign pair_sum[0][i] = COUNT_W'(set_pair_q[i]);
    end else begin : g_pad
      assign pair_sum[0][i] = '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar k = 0; k < LEAVES; k++) begin : g_node
      if (k < (LEAVES >> (level + 1))) begin : g_add
        assign pair_sum[level+1][k] = pair_sum[level][2*k] + pair_sum[level][2*k+1];
      end else begin : g_pad
        assign pair_sum[level+1][k] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pairs_q <= '0;
    end else begin
      pairs_q <= pair_sum[LEVELS][0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: map update at the boundary
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0]             lost;
  logic [N_PORTS-1:0]             in_change;
  logic [N_PORTS-1:0]             out_change;
  logic [N_PORTS-1:0]             conn_valid_next;
  logic [N_PORTS-1:0][PORT_W-1:0] conn_output_next;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      lost[i]      = conn_valid_q[i] && claim_q[conn_output_q[i]];
      in_change[i] = apply && (fresh_q[i] || lost[i]);
      if (!in_change[i]) begin
        conn_valid_next[i]  = conn_valid_q[i];
        conn_output_next[i] = conn_output_q[i];
      end else if (fresh_q[i]) begin
        conn_valid_next[i]  = 1'b1;
        conn_output_next[i] = set_output_q[i];
      end else begin
        conn_valid_next[i]  = 1'b0;
        conn_output_next[i] = '0;
      end
    end
    out_change = {N_PORTS{apply}} & (claim_q | vacate_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      conn_valid_q  <= '0;
      conn_output_q <= '0;
    end else begin
      conn_valid_q  <= conn_valid_next;
      conn_output_q <= conn_output_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign conn_valid_o      = conn_valid_q;
  assign conn_output_o     = conn_output_q;
  assign conn_valid_next_o = conn_valid_next;
  assign apply_frame_o     = apply && set_frame_q;
  assign apply_pairs_o     = pairs_q;
  assign in_change_o       = in_change;
  assign out_change_o      = out_change;

endmodule
