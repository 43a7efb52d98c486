// =============================================================================
// rz_weight_sorter_checker.sv : weight sorter assertions
// =============================================================================

module rz_weight_sorter_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           hold_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0]             changed_i,
    input logic    [N_PORTS-1:0]                          backlog_full_i,
    input logic                                           drained_i,
    input logic                                           frozen_i,
    input logic                                           release_lists_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_i,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0]             dirty_i,
    input logic    [N_PORTS-1:0]                          insert_valid_i,
    input logic    [N_PORTS-1:0]                          rank_valid_i
);

  // Position of every output in order is its index in position, which also
  // proves that order is a permutation
  function automatic logic is_inverse(input logic [N_PORTS-1:0][PORT_W-1:0] order,
                                      input logic [N_PORTS-1:0][PORT_W-1:0] position);
    for (int r = 0; r < N_PORTS; r++) begin
      if (position[order[r]] != PORT_W'(r)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference values
  // ---------------------------------------------------------------------------
  logic                                           prev_valid_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] prev_entry_output_q;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             prev_entry_key_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] prev_rank_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0]             prev_changed_q;
  logic    [N_PORTS-1:0]                          rank_matches;
  logic    [N_PORTS-1:0]                          rank_follows;
  logic    [N_PORTS-1:0]                          backlog_matches;
  logic                                           lists_unchanged;
  logic                                           changes_dirty;

  always_ff @(posedge clk_i) begin
    prev_valid_q        <= rst_ni;
    prev_entry_output_q <= entry_output_i;
    prev_entry_key_q    <= entry_key_i;
    prev_rank_q         <= rank_i;
    prev_changed_q      <= changed_i;
  end

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      rank_matches[i]    = is_inverse(entry_output_i[i], rank_i[i]);
      rank_follows[i]    = is_inverse(prev_entry_output_q[i], rank_i[i]);
      backlog_matches[i] = backlog_full_i[i] == ($countones(dirty_i[i]) >= BACKLOG_LIMIT);
    end
    lists_unchanged = entry_output_i == prev_entry_output_q && entry_key_i == prev_entry_key_q
                      && rank_i == prev_rank_q;
    changes_dirty = (dirty_i & prev_changed_q) == prev_changed_q;
  end

  // ---------------------------------------------------------------------------
  // Snapshot handshake
  // ---------------------------------------------------------------------------
  a_drained_is_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_i == frozen_i);

  a_freeze_needs_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(frozen_i) |-> $past(hold_i));

  a_freeze_needs_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(frozen_i) |-> ~|dirty_i);

  a_frozen_pipeline_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frozen_i |-> ~|insert_valid_i && ~|rank_valid_i);

  a_frozen_until_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frozen_i && !release_lists_i |=> frozen_i);

  a_release_ends_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frozen_i && release_lists_i |=> !frozen_i);

  // Environment: the matcher releases only frozen lists, the VOQ state
  // starts no hold during a freeze and changes no key after the first hold
  // cycle (that cycle still shows the snapshot serve)
  a_release_only_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_lists_i |-> frozen_i);

  a_hold_outside_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(hold_i) |-> !frozen_i);

  a_hold_keys_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && $past(hold_i) |-> ~|changed_i);

  // ---------------------------------------------------------------------------
  // Frozen lists
  // ---------------------------------------------------------------------------
  a_lists_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_i |=> lists_unchanged);

  a_rank_inverse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_i |-> &rank_matches);

  // rank trails entry_output by one cycle in every state
  a_rank_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prev_valid_q |-> &rank_follows);

  // ---------------------------------------------------------------------------
  // Backlog
  // ---------------------------------------------------------------------------
  a_backlog_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &backlog_matches);

  a_change_marks_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prev_valid_q |-> changes_dirty);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic stamp_keys;

  always_comb begin
    stamp_keys = 1'b0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (entry_key_i[i][0].nonempty && entry_key_i[i][0].by_stamp) begin
        stamp_keys = 1'b1;
      end
    end
  end

  c_sort_backlog_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) backlog_full_i != '0);

  c_sort_hold_with_backlog :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(hold_i) && (dirty_i != '0));

  c_sort_by_age :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frozen_i && stamp_keys);

endmodule
