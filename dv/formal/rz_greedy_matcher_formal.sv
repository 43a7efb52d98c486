// =============================================================================
// rz_greedy_matcher_formal.sv : greedy matcher proof harness
// =============================================================================

module rz_greedy_matcher_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Snapshot, unconstrained
    input logic                   snap_i,
    input rz_mode_e               mode_i,
    input logic     [N_PORTS-1:0] in_busy_i,
    input logic     [N_PORTS-1:0] out_busy_i,

    // Lists from the sorter
    input logic                                           frozen_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] entry_output_i,
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             entry_key_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] rank_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) match_bus ();

  assign snap_bus.snap         = snap_i;
  assign snap_bus.mode         = mode_i;
  assign snap_bus.in_busy      = in_busy_i;
  assign snap_bus.out_busy     = out_busy_i;

  assign list_bus.frozen       = frozen_i;
  assign list_bus.entry_output = entry_output_i;
  assign list_bus.entry_key    = entry_key_i;
  assign list_bus.rank         = rank_i;

  rz_greedy_matcher #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .snap  (snap_bus.unit),
      .lists (list_bus.matcher),
      .result(match_bus.matcher)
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
  // Matching tracker
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification. A greedy snap opens a
  // matching and the list release closes it. The unit ignores snaps in
  // between, and the busy ports of the opening snap apply (section 7.3).
  logic               accept;
  logic               running_q;
  logic [N_PORTS-1:0] in_busy_q;
  logic [N_PORTS-1:0] out_busy_q;

  assign accept = snap_i && (mode_i == MODE_GREEDY) && !running_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      in_busy_q  <= '0;
      out_busy_q <= '0;
    end else if (accept) begin
      running_q  <= 1'b1;
      in_busy_q  <= in_busy_i;
      out_busy_q <= out_busy_i;
    end else if (list_bus.release_lists) begin
      running_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter guarantees
  // ---------------------------------------------------------------------------
  // The lists hold the snapshot from the first frozen cycle until the release,
  // and frozen stays high until then (section 7.1).
  logic                                           fixed_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] held_output_q;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             held_key_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] held_rank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fixed_q <= 1'b0;
    end else if (list_bus.release_lists) begin
      fixed_q <= 1'b0;
    end else if (frozen_i) begin
      fixed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    held_output_q <= entry_output_i;
    held_key_q    <= entry_key_i;
    held_rank_q   <= rank_i;
  end

  always_comb begin
    if (rst_ni && fixed_q) begin
      assume (frozen_i);
      assume (entry_output_i == held_output_q);
      assume (entry_key_i == held_key_q);
      assume (rank_i == held_rank_q);
    end
  end

  // Every frozen list names each output once, rank is its inverse, and keys
  // are sorted greatest first (section 7.2)
  always_comb begin
    if (rst_ni && frozen_i) begin
      for (int i = 0; i < N_PORTS; i++) begin
        for (int r = 0; r < N_PORTS; r++) begin
          assume (rank_i[i][entry_output_i[i][r]] == PORT_W'(r));
          if (r + 1 < N_PORTS) begin
            assume (!rz_key_gt(entry_key_i[i][r+1], entry_key_i[i][r]));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result decode
  // ---------------------------------------------------------------------------
  logic               shared_output;
  logic               busy_matched;
  logic               empty_matched;
  logic [N_PORTS-1:0] out_used;
  logic [N_PORTS-1:0] out_taken;
  logic               free_pair_left;

  always_comb begin
    shared_output  = 1'b0;
    busy_matched   = 1'b0;
    empty_matched  = 1'b0;
    free_pair_left = 1'b0;
    out_used       = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (match_bus.match_valid[i]) begin
        shared_output |= out_used[match_bus.match_output[i]];
        busy_matched |= in_busy_q[i] || out_busy_q[match_bus.match_output[i]];
        empty_matched |= !entry_key_i[i][rank_i[i][match_bus.match_output[i]]].nonempty;
        out_used[match_bus.match_output[i]] = 1'b1;
      end
    end
    out_taken = out_used | out_busy_q;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int r = 0; r < N_PORTS; r++) begin
        free_pair_left |= !match_bus.match_valid[i] && !in_busy_q[i] &&
                          entry_key_i[i][r].nonempty && !out_taken[entry_output_i[i][r]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // The wait for frozen has no bound, so the state held across it is pinned
  // here, and the port sets only grow after it. The rest of a matching fits
  // in the induction depth.
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_WAIT = 3'd1;
  localparam logic [2:0] STATE_CLEAR = 3'd2;
  localparam logic [2:0] STATE_RELEASE = 3'd5;
  localparam logic [1:0] PHASE_COMMIT = 2'd2;

  logic pair_clash;

  always_comb begin
    if (rst_ni && !first_q) begin
      a_state_legal : assert (u_dut.state_q <= STATE_RELEASE);
      a_phase_legal : assert (u_dut.phase_q <= PHASE_COMMIT);
      a_running_state : assert (running_q == (u_dut.state_q != STATE_IDLE));
      if (u_dut.state_q == STATE_WAIT) begin
        a_wait_in_done : assert (u_dut.in_done_q == in_busy_q);
        a_wait_out_done : assert (u_dut.out_done_q == out_busy_q);
        a_wait_out_pending : assert (u_dut.out_pending_q == out_busy_q);
        a_wait_unmatched : assert (u_dut.matched_q == '0);
        a_wait_no_mask : assert (!u_dut.mask_valid_q);
      end
      if (u_dut.state_q == STATE_CLEAR) begin
        a_clear_in_done : assert (u_dut.in_done_q == in_busy_q);
        a_clear_out_done : assert (u_dut.out_done_q == out_busy_q);
        a_clear_out_pending : assert ((u_dut.out_pending_q & ~out_busy_q) == '0);
        a_clear_unmatched : assert (u_dut.matched_q == '0);
      end
      if (running_q && (u_dut.state_q != STATE_WAIT)) begin
        a_lists_fixed : assert (fixed_q);
      end
      if (running_q) begin
        a_busy_in_done : assert ((in_busy_q & ~u_dut.in_done_q) == '0);
        a_busy_out_done : assert ((out_busy_q & ~u_dut.out_done_q) == '0);
        a_matched_done : assert ((u_dut.matched_q & ~u_dut.in_done_q) == '0);
        a_matched_free : assert ((u_dut.matched_q & in_busy_q) == '0);
        a_pairs_apart : assert (!pair_clash);
      end
    end
  end

  // Matched outputs are done, were not busy, and differ from each other
  logic [N_PORTS-1:0] pair_used;

  always_comb begin
    pair_clash = 1'b0;
    pair_used  = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (u_dut.matched_q[i]) begin
        pair_clash |= pair_used[u_dut.match_output_q[i]] ||
                      !u_dut.out_done_q[u_dut.match_output_q[i]] ||
                      out_busy_q[u_dut.match_output_q[i]];
        pair_used[u_dut.match_output_q[i]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_PERMUTATION
  always_comb begin
    if (rst_ni && match_bus.valid) begin
      a_result_partial_permutation : assert (!shared_output);
    end
  end
`endif

`ifdef CHECK_MAXIMAL
  // No unmatched, unbusy pair is left with a nonempty key (section 7.3)
  always_comb begin
    if (rst_ni && match_bus.valid) begin
      a_result_busy_untouched : assert (!busy_matched);
      a_result_nonempty_pairs : assert (!empty_matched);
      a_result_maximal : assert (!free_pair_left);
    end
  end
`endif

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni && !first_q) begin
      c_full_matching : cover (match_bus.valid && (match_bus.match_valid == '1));
      c_busy_skipped :
      cover (match_bus.valid && (match_bus.match_valid != '0) &&
                               (in_busy_q != '0) && (out_busy_q != '0));
    end
  end
`endif

endmodule
