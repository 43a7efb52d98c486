// =============================================================================
// rz_weight_sorter_formal.sv : weight sorter proof harness
// =============================================================================

module rz_weight_sorter_formal
  import rz_pkg::*;
  import rz_key_order_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Keys and change notices from the VOQ state
    input rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input logic    [N_PORTS-1:0][N_PORTS-1:0] changed_i,
    input logic                               hold_i,

    // Matcher release, unconstrained
    input logic release_i,

    // Oldest stamp of the window that holds every unsaturated stamp
    input logic [STAMP_W-1:0] window_base_i,

    // Input whose list is checked, free but fixed for the trace
    input logic [PORT_W-1:0] probe_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();

  assign key_bus.key            = key_i;
  assign key_bus.changed        = changed_i;
  assign key_bus.hold           = hold_i;
  assign list_bus.release_lists = release_i;

  rz_weight_sorter #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .keys  (key_bus.sorter),
      .lists (list_bus.sorter)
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
  // Previous cycle
  // ---------------------------------------------------------------------------
  // A reset empties every VOQ, so the keys seen through a reset are zero
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             last_key_q;
  logic    [STAMP_W-1:0]                          window_base_q;
  logic    [ PORT_W-1:0]                          probe_q;
  logic                                           last_reset_q;
  logic                                           last_frozen_q;
  logic                                           last_release_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] last_output_q;
  rz_key_t [N_PORTS-1:0][N_PORTS-1:0]             last_entry_key_q;
  logic    [N_PORTS-1:0][N_PORTS-1:0][PORT_W-1:0] last_rank_q;

  always_ff @(posedge clk_i) begin
    last_key_q       <= rst_ni ? key_i : '0;
    window_base_q    <= window_base_i;
    probe_q          <= probe_i;
    last_reset_q     <= !rst_ni;
    last_frozen_q    <= list_bus.frozen;
    last_release_q   <= release_i;
    last_output_q    <= list_bus.entry_output;
    last_entry_key_q <= list_bus.entry_key;
    last_rank_q      <= list_bus.rank;
  end

  // ---------------------------------------------------------------------------
  // VOQ state guarantees
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification. An empty VOQ has the zero
  // key (5.2), and a key differs from the cycle before only with its change
  // notice raised (7.2).
  //
  // Unsaturated stamps are taken from one window of 2^16 slots whose position
  // is free but fixed for the trace. The saturation flags of section 5.4 keep
  // every live stamp inside such a window, and the wrap-safe compare is a
  // total order only there.
  function automatic logic in_window(input rz_key_t key, input logic [STAMP_W-1:0] base);
    logic [STAMP_W-1:0] offset;
    offset = key.value - base;
    if (!key.nonempty) begin
      return key == '0;
    end else if (key.by_stamp && !key.saturated) begin
      return offset < STAMP_HALF;
    end
    return 1'b1;
  endfunction

  always_comb begin
    if (!first_q) begin
      assume (window_base_i == window_base_q);
      assume (probe_i == probe_q);
    end
    if (rst_ni) begin
      for (int i = 0; i < N_PORTS; i++) begin
        for (int j = 0; j < N_PORTS; j++) begin
          assume (in_window(key_i[i][j], window_base_i));
          if (key_i[i][j] != last_key_q[i][j]) begin
            assume (changed_i[i][j]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane stages
  // ---------------------------------------------------------------------------
  logic    [N_PORTS-1:0][PORT_W-1:0] lane_insert_output;
  rz_key_t [N_PORTS-1:0]             lane_insert_key;
  logic    [N_PORTS-1:0][PORT_W-1:0] lane_rank_output;
  logic    [N_PORTS-1:0][PORT_W-1:0] lane_rank_from;
  logic    [N_PORTS-1:0][PORT_W-1:0] lane_rank_to;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_lane
    assign lane_insert_output[i] = u_dut.g_lane[i].u_lane.insert_output_q;
    assign lane_insert_key[i]    = u_dut.g_lane[i].u_lane.insert_key_q;
    assign lane_rank_output[i]   = u_dut.g_lane[i].u_lane.rank_output_q;
    assign lane_rank_from[i]     = u_dut.g_lane[i].u_lane.rank_from_q;
    assign lane_rank_to[i]       = u_dut.g_lane[i].u_lane.rank_to_q;
  end

  // ---------------------------------------------------------------------------
  // List decode of the probed input
  // ---------------------------------------------------------------------------
  logic    [N_PORTS-1:0][PORT_W-1:0] list_output;
  rz_key_t [N_PORTS-1:0]             list_key;
  logic    [N_PORTS-1:0][PORT_W-1:0] list_rank;
  logic    [N_PORTS-1:0][PORT_W-1:0] last_list_output;
  rz_key_t [N_PORTS-1:0]             live_key;
  logic    [N_PORTS-1:0]             dirty;
  logic                              insert_valid;
  logic    [ PORT_W-1:0]             insert_output;
  rz_key_t                           insert_key;
  rz_key_t [N_PORTS-1:0]             stored_key;

  assign list_output      = list_bus.entry_output[probe_i];
  assign list_key         = list_bus.entry_key[probe_i];
  assign list_rank        = list_bus.rank[probe_i];
  assign last_list_output = last_output_q[probe_i];
  assign live_key         = last_key_q[probe_i];
  assign dirty            = u_dut.dirty[probe_i];
  assign insert_valid     = u_dut.insert_valid[probe_i];
  assign insert_output    = lane_insert_output[probe_i];
  assign insert_key       = lane_insert_key[probe_i];

  logic names_each_once;
  logic sorted;
  logic rank_inverse;
  logic rank_trails;
  logic keys_live;
  logic keys_in_window;
  logic clean_keys_live;

  always_comb begin
    names_each_once = 1'b1;
    sorted          = 1'b1;
    rank_inverse    = 1'b1;
    rank_trails     = 1'b1;
    keys_live       = 1'b1;
    keys_in_window  = !insert_valid || in_window(insert_key, window_base_i);
    clean_keys_live = 1'b1;

    for (int r = 0; r < N_PORTS; r++) begin
      for (int s = r + 1; s < N_PORTS; s++) begin
        names_each_once &= list_output[r] != list_output[s];
        sorted &= listed_before(list_key[r], list_key[s], list_output[r] < list_output[s]);
      end
      rank_inverse &= list_rank[list_output[r]] == PORT_W'(r);
      rank_trails &= list_rank[last_list_output[r]] == PORT_W'(r);
      keys_live &= list_key[r] == live_key[list_output[r]];
      keys_in_window &= in_window(list_key[r], window_base_i);
    end

    // Key held for each output, in the insert stage or else in the list
    for (int j = 0; j < N_PORTS; j++) begin
      stored_key[j] = '0;
      for (int r = 0; r < N_PORTS; r++) begin
        if (list_output[r] == PORT_W'(j)) begin
          stored_key[j] = list_key[r];
        end
      end
      if (insert_valid && (insert_output == PORT_W'(j))) begin
        stored_key[j] = insert_key;
      end
      if (!dirty[j]) begin
        clean_keys_live &= stored_key[j] == live_key[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // An entry that is not dirty holds the key its VOQ showed in the cycle
  // before, and every held key lies in the stamp window. The rank stage holds
  // the move that the list made in the cycle before, and both stages are
  // empty while frozen.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_clean_keys_live : assert (clean_keys_live);
      a_keys_in_window : assert (keys_in_window);
      if (list_bus.frozen) begin
        a_frozen_stages_empty : assert (!u_dut.insert_valid && !u_dut.rank_valid);
      end
      if (u_dut.rank_valid[probe_i]) begin
        a_rank_stage_to : assert (list_output[lane_rank_to[probe_i]] == lane_rank_output[probe_i]);
        a_rank_stage_from :
        assert (last_list_output[lane_rank_from[probe_i]] == lane_rank_output[probe_i]);
      end
      if (!last_reset_q) begin
        a_rank_trails : assert (rank_trails);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_ORDER
  // Every list names each output once and is in key order in every cycle, so
  // the frozen list is too (section 7.2)
  always_comb begin
    if (rst_ni && !first_q) begin
      a_list_permutation : assert (names_each_once);
      a_list_sorted : assert (sorted);
      if (list_bus.frozen) begin
        a_frozen_rank_inverse : assert (rank_inverse);
      end
    end
  end

  // The first frozen list carries the keys of the cycle before, which the
  // snapshot hold keeps (section 7.1)
  always_comb begin
    if (rst_ni && !last_reset_q && list_bus.frozen && !last_frozen_q) begin
      a_frozen_keys_live : assert (keys_live);
    end
  end

  // The lists stay frozen and fixed until the release (section 7.1)
  always_comb begin
    if (rst_ni && !last_reset_q && last_frozen_q) begin
      a_frozen_output_fixed : assert (list_bus.entry_output == last_output_q);
      a_frozen_key_fixed : assert (list_bus.entry_key == last_entry_key_q);
      a_frozen_rank_fixed : assert (list_bus.rank == last_rank_q);
      if (!last_release_q) begin
        a_frozen_until_release : assert (list_bus.frozen);
      end
    end
  end
`endif

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni && !first_q) begin
      c_frozen_reordered :
      cover (list_bus.frozen && !last_frozen_q && (list_bus.entry_output[0][0] != '0) &&
             list_bus.entry_key[0][1].nonempty);
      c_frozen_by_stamp :
      cover (list_bus.frozen && !last_frozen_q && list_bus.entry_key[1][0].by_stamp &&
             list_bus.entry_key[1][1].by_stamp && !list_bus.entry_key[1][1].saturated);
      c_frozen_released : cover (last_frozen_q && !list_bus.frozen);
    end
  end
`endif

endmodule
