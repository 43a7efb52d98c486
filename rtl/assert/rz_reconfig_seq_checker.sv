// =============================================================================
// rz_reconfig_seq_checker.sv : sequencer assertions, bound to rz_reconfig_seq
// =============================================================================

module rz_reconfig_seq_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS),
    localparam int COUNT_W = TAG_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Time base and grants
    input logic               slot_start_o,
    input logic               frame_start_o,
    input logic               snap_pulse,
    input logic [N_PORTS-1:0] grant_valid_o,
    input logic [N_PORTS-1:0] serve_req,
    input logic               serve_done,

    // Map and busy state
    input logic [N_PORTS-1:0]             conn_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output,
    input logic [N_PORTS-1:0]             in_busy,
    input logic [N_PORTS-1:0]             out_busy,

    // Change sets
    input logic                           load,
    input logic [N_PORTS-1:0]             load_valid,
    input logic [N_PORTS-1:0][PORT_W-1:0] load_output,
    input logic                           connect_take,

    // Fabric commands
    input logic [COUNT_W-1:0]             outstanding,
    input logic                           fab_cmd_valid_o,
    input logic                           fab_cmd_ready_i,
    input logic [N_PORTS-1:0]             fab_cmd_conn_valid_o,
    input logic [N_PORTS-1:0][PORT_W-1:0] fab_cmd_conn_output_o,
    input logic [N_PORTS-1:0]             fab_cmd_in_mask_o,
    input logic [N_PORTS-1:0]             fab_cmd_out_mask_o,
    input logic [  TAG_W-1:0]             fab_cmd_tag_o
);

  localparam logic [COUNT_W-1:0] TAG_SPACE = COUNT_W'(1 << TAG_W);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_ni |-> !fab_cmd_valid_o && !slot_start_o
                                                  && !frame_start_o && (grant_valid_o == '0));

  a_reset_cleared :
  assert property (disable iff (1'b0) !rst_ni |=> (serve_req == '0) && !snap_pulse
                                                  && (conn_valid == '0) && (in_busy == '1)
                                                  && (out_busy == '1) && (outstanding == '0));

  // ---------------------------------------------------------------------------
  // Command channel
  // ---------------------------------------------------------------------------
  localparam int FIELDS_W = N_PORTS * (PORT_W + 3) + TAG_W;

  logic                cmd_taken;
  logic                cmd_held_q;
  logic                tag_step_q;
  logic [FIELDS_W-1:0] cmd_fields;
  logic [FIELDS_W-1:0] cmd_fields_q;
  logic [   TAG_W-1:0] tag_next_q;

  assign cmd_taken = fab_cmd_valid_o && fab_cmd_ready_i;
  assign cmd_fields = {
    fab_cmd_conn_valid_o,
    fab_cmd_conn_output_o,
    fab_cmd_in_mask_o,
    fab_cmd_out_mask_o,
    fab_cmd_tag_o
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_held_q   <= 1'b0;
      tag_step_q   <= 1'b0;
      cmd_fields_q <= '0;
      tag_next_q   <= '0;
    end else begin
      cmd_held_q   <= fab_cmd_valid_o && !fab_cmd_ready_i;
      tag_step_q   <= cmd_taken;
      cmd_fields_q <= cmd_fields;
      tag_next_q   <= fab_cmd_tag_o + 1'b1;
    end
  end

  a_cmd_stable :
  assert property (cmd_held_q |-> fab_cmd_valid_o && (cmd_fields == cmd_fields_q));

  a_cmd_at_boundary :
  assert property (fab_cmd_valid_o && !cmd_held_q |-> slot_start_o);

  a_cmd_tag_step :
  assert property (tag_step_q |-> fab_cmd_tag_o == tag_next_q);

  a_cmd_not_empty :
  assert property (fab_cmd_valid_o |-> (fab_cmd_in_mask_o != '0) || (fab_cmd_out_mask_o != '0));

  a_cmd_ports_busy :
  assert property (fab_cmd_valid_o |-> ((fab_cmd_in_mask_o & ~in_busy) == '0)
                                    && ((fab_cmd_out_mask_o & ~out_busy) == '0));

  a_outstanding_max :
  assert property (outstanding <= TAG_SPACE);

  a_cmd_window :
  assert property (fab_cmd_valid_o |-> outstanding < TAG_SPACE);

  // ---------------------------------------------------------------------------
  // Serve and grants
  // ---------------------------------------------------------------------------
  a_req_legal :
  assert property ((serve_req & ~(conn_valid & ~in_busy)) == '0);

  a_req_cycle :
  assert property ((serve_req != '0) |-> $past(slot_start_o));

  a_done_cycle :
  assert property (serve_done |-> $past(slot_start_o, 2));

  a_grant_cycle :
  assert property ((grant_valid_o != '0) |-> $past(slot_start_o, 2));

  a_grant_requested :
  assert property ((grant_valid_o & ~$past(serve_req)) == '0);

  a_snap_cycle :
  assert property (snap_pulse |-> $past(slot_start_o));

  a_frame_on_slot :
  assert property (frame_start_o |-> slot_start_o);

  // ---------------------------------------------------------------------------
  // Map and change sets are partial permutations
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < N_PORTS; j++) begin : g_output
    localparam logic [PORT_W-1:0] OUTPUT_INDEX = PORT_W'(unsigned'(j));

    logic [N_PORTS-1:0] holder;
    logic [N_PORTS-1:0] claimer;

    for (genvar i = 0; i < N_PORTS; i++) begin : g_input
      assign holder[i]  = conn_valid[i] && (conn_output[i] == OUTPUT_INDEX);
      assign claimer[i] = load_valid[i] && (load_output[i] == OUTPUT_INDEX);
    end

    a_map_permutation :
    assert property ($onehot0(holder));

    a_load_permutation :
    assert property (load |-> $onehot0(claimer));
  end

  // Both ends of a connection change together, so they are busy together.
  for (genvar i = 0; i < N_PORTS; i++) begin : g_pair
    a_pair_busy :
    assert property (conn_valid[i] |-> in_busy[i] == out_busy[conn_output[i]]);
  end

  // ---------------------------------------------------------------------------
  // One connect set per slot
  // ---------------------------------------------------------------------------
  logic connect_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      connect_seen_q <= 1'b0;
    end else if (slot_start_o) begin
      connect_seen_q <= connect_take;
    end else if (connect_take) begin
      connect_seen_q <= 1'b1;
    end
  end

  a_connect_once :
  assert property (connect_take |-> slot_start_o || !connect_seen_q);

endmodule
