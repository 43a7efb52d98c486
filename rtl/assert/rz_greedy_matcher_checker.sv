// =============================================================================
// rz_greedy_matcher_checker.sv : greedy matcher protocol and result checks
// =============================================================================

module rz_greedy_matcher_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Snapshot
    input logic                   snap_i,
    input rz_mode_e               mode_i,
    input logic     [N_PORTS-1:0] in_busy_i,
    input logic     [N_PORTS-1:0] out_busy_i,

    // Lists
    input logic                                           frozen_i,
    input logic                                           release_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_i,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank_i,

    // Result
    input logic                           valid_i,
    input logic [N_PORTS-1:0]             match_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] match_output_i
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BOUND = int'(rz_greedy_bound(N_PORTS));
  localparam int DRAIN_LIMIT = 8;
  localparam int ELAPSED_W = $clog2(BOUND + 2);

  typedef logic [N_PORTS-1:0][PORT_W-1:0] port_list_t;

  // ---------------------------------------------------------------------------
  // Matching tracker
  // ---------------------------------------------------------------------------
  // A greedy snap opens a matching, and its release closes it. Snaps in
  // between are ignored by contract.
  logic                 accept;
  logic                 pending_q;
  logic                 delivered_q;
  logic                 frozen_in_time_q;
  logic                 frozen_held_q;
  logic [ELAPSED_W-1:0] elapsed_q;
  logic [  N_PORTS-1:0] in_busy_q;
  logic [  N_PORTS-1:0] out_busy_q;

  assign accept = snap_i && (mode_i == MODE_GREEDY) && !pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q        <= 1'b0;
      delivered_q      <= 1'b0;
      frozen_in_time_q <= 1'b0;
      frozen_held_q    <= 1'b0;
      elapsed_q        <= '0;
      in_busy_q        <= '0;
      out_busy_q       <= '0;
    end else if (accept) begin
      pending_q        <= 1'b1;
      delivered_q      <= 1'b0;
      frozen_in_time_q <= frozen_i;
      frozen_held_q    <= frozen_i;
      elapsed_q        <= ELAPSED_W'(1);
      in_busy_q        <= in_busy_i;
      out_busy_q       <= out_busy_i;
    end else if (pending_q) begin
      if (release_i) begin
        pending_q     <= 1'b0;
        frozen_held_q <= 1'b0;
      end else if (frozen_i) begin
        frozen_held_q <= 1'b1;
      end
      if (valid_i) begin
        delivered_q <= 1'b1;
      end
      if (frozen_i && (elapsed_q <= ELAPSED_W'(DRAIN_LIMIT))) begin
        frozen_in_time_q <= 1'b1;
      end
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + ELAPSED_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  function automatic logic is_partial_permutation(input logic [N_PORTS-1:0] match_valid,
                                                  input port_list_t match_output);
    logic [N_PORTS-1:0] used;
    used = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (match_valid[i]) begin
        if (used[match_output[i]]) begin
          return 1'b0;
        end
        used[match_output[i]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic busy_untouched(
      input logic [N_PORTS-1:0] match_valid, input port_list_t match_output,
      input logic [N_PORTS-1:0] in_busy, input logic [N_PORTS-1:0] out_busy);
    for (int i = 0; i < N_PORTS; i++) begin
      if (match_valid[i] && (in_busy[i] || out_busy[match_output[i]])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic permutation_ok;
  logic busy_ok;

  always_comb begin
    permutation_ok = 1'b1;
    busy_ok        = 1'b1;
    if (valid_i) begin
      permutation_ok = is_partial_permutation(match_valid_i, match_output_i);
      busy_ok        = busy_untouched(match_valid_i, match_output_i, in_busy_q, out_busy_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Maximality
  // ---------------------------------------------------------------------------
  // No unmatched, unbusy input keeps a nonempty entry whose output is free.
  // Written per input row rather than as one nested loop, so the simulator
  // builds it once.
  logic [N_PORTS-1:0] out_taken;
  logic [N_PORTS-1:0] input_open;
  logic               maximal_ok;

  always_comb begin
    out_taken = out_busy_q;
    for (int i = 0; i < N_PORTS; i++) begin
      if (match_valid_i[i]) begin
        out_taken[match_output_i[i]] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_input
    logic [N_PORTS-1:0] row_open;
    always_comb begin
      for (int r = 0; r < N_PORTS; r++) begin
        row_open[r] = entry_key_i[i][r].nonempty && !out_taken[entry_output_i[i][r]];
      end
    end
    assign input_open[i] = !match_valid_i[i] && !in_busy_q[i] && (|row_open);
  end

  assign maximal_ok = !(|input_open);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  localparam int LISTS_W = N_PORTS * N_PORTS * (2 * PORT_W + KEY_W);

  logic [LISTS_W-1:0] lists_now;

  assign lists_now = {entry_output_i, entry_key_i, rank_i};

  default clocking cb @(posedge clk_i);
  endclocking

  valid_single_cycle :
  assert property (disable iff (!rst_ni) valid_i |=> !valid_i);

  valid_only_when_pending :
  assert property (disable iff (!rst_ni) valid_i |-> pending_q && !delivered_q);

  release_follows_valid :
  assert property (disable iff (!rst_ni) valid_i |=> release_i);

  release_only_after_valid :
  assert property (disable iff (!rst_ni) release_i |-> $past(valid_i) && pending_q);

  result_partial_permutation :
  assert property (disable iff (!rst_ni) valid_i |-> permutation_ok);

  result_busy_untouched :
  assert property (disable iff (!rst_ni) valid_i |-> busy_ok);

  result_maximal :
  assert property (disable iff (!rst_ni) valid_i |-> maximal_ok);

  // Holds when the sorter froze within its drain limit
  result_within_bound :
  assert property (disable iff (!rst_ni)
    pending_q && !delivered_q && frozen_in_time_q |-> elapsed_q <= ELAPSED_W'(BOUND));

  // Lists must not move between frozen and release
  lists_stay_frozen :
  assert property (disable iff (!rst_ni) frozen_held_q |-> $stable(lists_now));

  // ---------------------------------------------------------------------------
  // Matched pairs nonempty
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_pair_key
    result_pair_nonempty :
    assert property (disable iff (!rst_ni) valid_i && match_valid_i[i]
                     |-> entry_key_i[i][rank_i[i][match_output_i[i]]].nonempty);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic equal_heads;

  always_comb begin
    equal_heads = 1'b0;
    for (int i = 0; i + 1 < N_PORTS; i++) begin
      if (entry_key_i[i][0].nonempty && (entry_key_i[i][0] == entry_key_i[i+1][0])) begin
        equal_heads = 1'b1;
      end
    end
  end

  c_greedy_full_matching :
  cover property (disable iff (!rst_ni) valid_i && (match_valid_i == '1));

  c_greedy_busy_masked :
  cover property (disable iff (!rst_ni) snap_i && (mode_i == MODE_GREEDY) && ((in_busy_i | out_busy_i) != '0)
                  && ((in_busy_i & out_busy_i) != '1));

  c_greedy_equal_heads :
  cover property (disable iff (!rst_ni) frozen_i && equal_heads);

endmodule
