// =============================================================================
// rz_sorter_mutant_miter.sv : sorter against a mutant copy, from reset
// =============================================================================

module rz_sorter_mutant_miter
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0] changed_i,
    input logic                               hold_i,
    input logic                               release_i
);

  // ---------------------------------------------------------------------------
  // Sorter and mutant copy
  // ---------------------------------------------------------------------------
  // The copy is the sorter with one mutant line applied and its two modules
  // renamed with the suffix _mutant, so that both fit in one design.
  rz_key_if #(.N_PORTS(N_PORTS)) gold_keys ();
  rz_list_if #(.N_PORTS(N_PORTS)) gold_lists ();
  rz_key_if #(.N_PORTS(N_PORTS)) mutant_keys ();
  rz_list_if #(.N_PORTS(N_PORTS)) mutant_lists ();

  assign gold_keys.key              = key_i;
  assign gold_keys.changed          = changed_i;
  assign gold_keys.hold             = hold_i;
  assign gold_lists.release_lists   = release_i;
  assign mutant_keys.key            = key_i;
  assign mutant_keys.changed        = changed_i;
  assign mutant_keys.hold           = hold_i;
  assign mutant_lists.release_lists = release_i;

  rz_weight_sorter #(
      .N_PORTS(N_PORTS)
  ) u_gold (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .keys  (gold_keys.sorter),
      .lists (gold_lists.sorter)
  );

  rz_weight_sorter_mutant #(
      .N_PORTS(N_PORTS)
  ) u_mutant (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .keys  (mutant_keys.sorter),
      .lists (mutant_lists.sorter)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start of every trace
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane state
  // ---------------------------------------------------------------------------
  // Stage registers without reset are compared only while their stage is
  // valid, because they are read only then.
  logic [N_PORTS-1:0] lanes_equal;
  logic [N_PORTS-1:0] lists_named_once;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_lane
    always_comb begin
      lanes_equal[i] =
          u_gold.g_lane[i].u_lane.dirty_q == u_mutant.g_lane[i].u_lane.dirty_q
          && u_gold.g_lane[i].u_lane.after_last_q == u_mutant.g_lane[i].u_lane.after_last_q
          && u_gold.g_lane[i].u_lane.backlog_full_q == u_mutant.g_lane[i].u_lane.backlog_full_q
          && u_gold.g_lane[i].u_lane.insert_valid_q == u_mutant.g_lane[i].u_lane.insert_valid_q
          && u_gold.g_lane[i].u_lane.rank_valid_q == u_mutant.g_lane[i].u_lane.rank_valid_q
          && u_gold.g_lane[i].u_lane.entry_output_q == u_mutant.g_lane[i].u_lane.entry_output_q
          && u_gold.g_lane[i].u_lane.entry_key_q == u_mutant.g_lane[i].u_lane.entry_key_q
          && u_gold.g_lane[i].u_lane.rank_q == u_mutant.g_lane[i].u_lane.rank_q;
      if (u_gold.g_lane[i].u_lane.insert_valid_q) begin
        lanes_equal[i] &=
            u_gold.g_lane[i].u_lane.insert_output_q == u_mutant.g_lane[i].u_lane.insert_output_q
            && u_gold.g_lane[i].u_lane.insert_key_q == u_mutant.g_lane[i].u_lane.insert_key_q;
      end
      if (u_gold.g_lane[i].u_lane.rank_valid_q) begin
        lanes_equal[i] &=
            u_gold.g_lane[i].u_lane.rank_output_q == u_mutant.g_lane[i].u_lane.rank_output_q
            && u_gold.g_lane[i].u_lane.rank_from_q == u_mutant.g_lane[i].u_lane.rank_from_q
            && u_gold.g_lane[i].u_lane.rank_to_q == u_mutant.g_lane[i].u_lane.rank_to_q;
      end

      lists_named_once[i] = 1'b1;
      for (int r = 0; r < N_PORTS; r++) begin
        for (int s = r + 1; s < N_PORTS; s++) begin
          lists_named_once[i] &= gold_lists.entry_output[i][r] != gold_lists.entry_output[i][s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Equal outputs in every cycle after reset decide the row. The state
  // equality and the list permutation are induction helpers.
  always_comb begin
    if (!first_q) begin
      a_outputs_equal :
      assert (gold_keys.backlog_full == mutant_keys.backlog_full
              && gold_keys.drained == mutant_keys.drained
              && gold_lists.frozen == mutant_lists.frozen
              && gold_lists.entry_output == mutant_lists.entry_output
              && gold_lists.entry_key == mutant_lists.entry_key
              && gold_lists.rank == mutant_lists.rank);
      a_state_equal :
      assert (&lanes_equal && u_gold.frozen_q == u_mutant.frozen_q
              && u_gold.hold_served_q == u_mutant.hold_served_q);
      a_lists_named_once : assert (&lists_named_once);
    end
  end

endmodule
