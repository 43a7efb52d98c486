// =============================================================================
// rz_greedy_matcher.sv : frame-based greedy maximal weight matcher
// =============================================================================

module rz_greedy_matcher
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    rz_snap_if.unit     snap,
    rz_list_if.matcher  lists,
    rz_match_if.matcher result
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Two register stages of wide nodes: GROUPS nodes of GROUP leaves, then one
  // node of GROUPS leaves (8 x 8 at N = 64, 4 x 4 at N = 16, 2 x 2 at N = 4).
  localparam int GROUP_W = (PORT_W + 1) / 2;
  localparam int GROUPS_W = PORT_W - GROUP_W;
  localparam int GROUP = 1 << GROUP_W;
  localparam int GROUPS = 1 << GROUPS_W;
  localparam int STAGE_W = GROUP_W + PORT_W;

  if (N_PORTS < 4 || N_PORTS > 64 || (1 << PORT_W) != N_PORTS) begin : g_size_check
    $error("rz_greedy_matcher: N_PORTS must be a power of two from 4 to 64");
  end

  // ---------------------------------------------------------------------------
  // Control types
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_WAIT    = 3'd1,
    ST_CLEAR   = 3'd2,
    ST_STEP    = 3'd3,
    ST_DELIVER = 3'd4,
    ST_RELEASE = 3'd5
  } state_e;

  typedef enum logic [1:0] {
    PH_SELECT = 2'd0,
    PH_REDUCE = 2'd1,
    PH_COMMIT = 2'd2
  } phase_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                              state_q;
  phase_e                              phase_q;
  logic                                priming_q;
  logic    [  PORT_W-1:0]              pointer_q;
  logic    [ N_PORTS-1:0]              front_q;
  logic    [ N_PORTS-1:0]              in_done_q;
  logic    [ N_PORTS-1:0]              out_done_q;
  logic    [ N_PORTS-1:0]              out_pending_q;
  logic    [ N_PORTS-1:0]              matched_q;
  logic    [ N_PORTS-1:0][ PORT_W-1:0] match_output_q;

  logic                                start;
  logic                                load;
  logic                                commit;
  logic                                record;
  logic                                finish;

  logic    [ N_PORTS-1:0]              pending_before;
  logic    [ N_PORTS-1:0]              pending_first;
  logic    [  PORT_W-1:0]              pending_output;

  logic    [ N_PORTS-1:0]              head_valid;
  logic    [ N_PORTS-1:0][ PORT_W-1:0] head_output;
  rz_key_t [ N_PORTS-1:0]              head_key;
  logic    [ N_PORTS-1:0]              leaf_valid;

  logic    [  GROUPS-1:0]              group_valid;
  rz_key_t [  GROUPS-1:0]              group_key;
  logic    [  GROUPS-1:0]              group_front;
  logic    [  GROUPS-1:0][STAGE_W-1:0] group_payload;
  logic    [  GROUPS-1:0]              stage_valid_q;
  rz_key_t [  GROUPS-1:0]              stage_key_q;
  logic    [  GROUPS-1:0]              stage_front_q;
  logic    [  GROUPS-1:0][STAGE_W-1:0] stage_payload_q;

  logic                                final_valid;
  rz_key_t                             final_key_unused;
  logic                                final_front_unused;
  logic    [GROUPS_W-1:0]              final_group;
  logic    [ STAGE_W-1:0]              final_payload;

  logic                                mask_valid_q;
  logic    [  PORT_W-1:0]              win_input_q;
  logic    [  PORT_W-1:0]              win_output_q;
  logic    [ N_PORTS-1:0]              win_input_bit;
  logic    [ N_PORTS-1:0]              win_output_bit;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A snap is taken only in ST_IDLE. One that arrives while a matching runs,
  // up to and including its release cycle, is ignored and does not advance
  // the pointer, so the running matching and its lists are left alone.
  assign start = (state_q == ST_IDLE) && snap.snap && (snap.mode == MODE_GREEDY);
  assign load = (state_q == ST_WAIT) && lists.frozen;
  assign commit = (state_q == ST_STEP) && (phase_q == PH_COMMIT);
  assign record = commit && !priming_q && mask_valid_q;

  assign win_input_bit = N_PORTS'(1) << win_input_q;
  assign win_output_bit = N_PORTS'(1) << win_output_q;

  assign finish = !mask_valid_q ||
                  (&(in_done_q | win_input_bit)) ||
                  (&(out_done_q | win_output_bit));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      phase_q   <= PH_SELECT;
      priming_q <= 1'b0;
      pointer_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q   <= ST_WAIT;
            pointer_q <= pointer_q + PORT_W'(1);
          end
        end
        ST_WAIT: begin
          if (lists.frozen) begin
            state_q <= ST_CLEAR;
          end
        end
        // The first pass through the step phases offers nothing. Its commit
        // loads every lane's first head from the next-head pipeline.
        ST_CLEAR: begin
          if (out_pending_q == '0) begin
            state_q   <= ST_STEP;
            phase_q   <= PH_SELECT;
            priming_q <= 1'b1;
          end
        end
        ST_STEP: begin
          unique case (phase_q)
            PH_SELECT: phase_q <= PH_REDUCE;
            PH_REDUCE: phase_q <= PH_COMMIT;
            default: begin
              phase_q   <= PH_SELECT;
              priming_q <= 1'b0;
              if (!priming_q && finish) begin
                state_q <= ST_DELIVER;
              end
            end
          endcase
        end
        ST_DELIVER: begin
          state_q <= ST_RELEASE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Port bookkeeping
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      front_q        <= '0;
      in_done_q      <= '0;
      out_done_q     <= '0;
      out_pending_q  <= '0;
      matched_q      <= '0;
      match_output_q <= '0;
    end else if (start) begin
      for (int i = 0; i < N_PORTS; i++) begin
        front_q[i] <= (PORT_W'(i) >= pointer_q);
      end
      in_done_q      <= snap.in_busy;
      out_done_q     <= snap.out_busy;
      out_pending_q  <= snap.out_busy;
      matched_q      <= '0;
      match_output_q <= '0;
    end else begin
      if (state_q == ST_CLEAR) begin
        out_pending_q <= out_pending_q & ~pending_first;
      end
      if (record) begin
        in_done_q                   <= in_done_q | win_input_bit;
        out_done_q                  <= out_done_q | win_output_bit;
        matched_q                   <= matched_q | win_input_bit;
        match_output_q[win_input_q] <= win_output_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy output walk
  // ---------------------------------------------------------------------------
  // Busy outputs go through the same rank clear as matched ones, one per
  // cycle. Each busy output also takes a 3-cycle step off the longest
  // matching, so the walk never adds to the worst case.
  always_comb begin
    pending_before = out_pending_q << 1;
    for (int shift = 1; shift < N_PORTS; shift = shift * 2) begin
      pending_before = pending_before | (pending_before << shift);
    end
    pending_first = out_pending_q & ~pending_before;
  end

  function automatic logic [PORT_W-1:0][N_PORTS-1:0] output_bit_masks();
    logic [PORT_W-1:0][N_PORTS-1:0] masks;
    for (int b = 0; b < PORT_W; b++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        masks[b][j] = 1'((j >> b) & 1);
      end
    end
    return masks;
  endfunction

  localparam logic [PORT_W-1:0][N_PORTS-1:0] OUTPUT_BIT_MASKS = output_bit_masks();

  always_comb begin
    for (int b = 0; b < PORT_W; b++) begin
      pending_output[b] = |(pending_first & OUTPUT_BIT_MASKS[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_lane
    rz_greedy_lane #(
        .N_PORTS(N_PORTS)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .entry_output_i(lists.entry_output[i]),
        .entry_key_i   (lists.entry_key[i]),
        .rank_i        (lists.rank[i]),
        .load_i        (load),
        .mask_valid_i  (mask_valid_q),
        .mask_output_i (win_output_q),
        .commit_i      (commit),
        .head_valid_o  (head_valid[i]),
        .head_output_o (head_output[i]),
        .head_key_o    (head_key[i])
    );

    assign leaf_valid[i] = head_valid[i] && !in_done_q[i];
  end

  // ---------------------------------------------------------------------------
  // Tree stage 1
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP_W-1:0] local_index;
    logic [ PORT_W-1:0] local_output;

    rz_greedy_node #(
        .WIDTH    (GROUP),
        .PAYLOAD_W(PORT_W)
    ) u_node (
        .leaf_valid_i  (leaf_valid[g*GROUP+:GROUP]),
        .leaf_key_i    (head_key[g*GROUP+:GROUP]),
        .leaf_front_i  (front_q[g*GROUP+:GROUP]),
        .leaf_payload_i(head_output[g*GROUP+:GROUP]),
        .win_valid_o   (group_valid[g]),
        .win_key_o     (group_key[g]),
        .win_front_o   (group_front[g]),
        .win_index_o   (local_index),
        .win_payload_o (local_output)
    );

    assign group_payload[g] = {local_index, local_output};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= group_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_key_q     <= group_key;
    stage_front_q   <= group_front;
    stage_payload_q <= group_payload;
  end

  // ---------------------------------------------------------------------------
  // Tree stage 2
  // ---------------------------------------------------------------------------
  rz_greedy_node #(
      .WIDTH    (GROUPS),
      .PAYLOAD_W(STAGE_W)
  ) u_final_node (
      .leaf_valid_i  (stage_valid_q),
      .leaf_key_i    (stage_key_q),
      .leaf_front_i  (stage_front_q),
      .leaf_payload_i(stage_payload_q),
      .win_valid_o   (final_valid),
      .win_key_o     (final_key_unused),
      .win_front_o   (final_front_unused),
      .win_index_o   (final_group),
      .win_payload_o (final_payload)
  );

  // ---------------------------------------------------------------------------
  // Step result and mask
  // ---------------------------------------------------------------------------
  // The winner register doubles as the busy output walk's output, so the
  // lanes see one mask source.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_valid_q <= 1'b0;
    end else if (state_q == ST_CLEAR) begin
      mask_valid_q <= (out_pending_q != '0);
    end else begin
      mask_valid_q <= (state_q == ST_STEP) && (phase_q == PH_REDUCE) && !priming_q && final_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_CLEAR) begin
      win_output_q <= pending_output;
    end else begin
      win_output_q <= final_payload[PORT_W-1:0];
    end
    win_input_q <= {final_group, final_payload[STAGE_W-1:PORT_W]};
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign result.valid        = (state_q == ST_DELIVER);
  assign result.match_valid  = matched_q;
  assign result.match_output = match_output_q;

  assign lists.release_lists = (state_q == ST_RELEASE);

endmodule
