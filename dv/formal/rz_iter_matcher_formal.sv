// =============================================================================
// rz_iter_matcher_formal.sv : iterative matcher proof harness
// =============================================================================

module rz_iter_matcher_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration, snapshot and keys, all unconstrained
    input rz_cfg_t                             cfg_i,
    input logic                                snap_i,
    input rz_mode_e                            mode_i,
    input logic     [N_PORTS-1:0]              in_busy_i,
    input logic     [N_PORTS-1:0]              out_busy_i,
    input rz_key_t  [N_PORTS-1:0][N_PORTS-1:0] key_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) match_bus ();

  assign cfg_bus.cfg          = cfg_i;
  assign cfg_bus.resend       = 1'b0;
  assign cfg_bus.slot_start   = 1'b0;
  assign cfg_bus.slot_count   = '0;
  assign cfg_bus.frame_start  = 1'b0;

  assign snap_bus.snap        = snap_i;
  assign snap_bus.mode        = mode_i;
  assign snap_bus.in_busy     = in_busy_i;
  assign snap_bus.out_busy    = out_busy_i;

  assign key_bus.key          = key_i;
  assign key_bus.changed      = '0;
  assign key_bus.hold         = 1'b0;
  assign key_bus.backlog_full = '0;
  assign key_bus.drained      = 1'b0;

  rz_iter_matcher #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .snap  (snap_bus.unit),
      .keys  (key_bus.reader),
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
  // Result decode
  // ---------------------------------------------------------------------------
  logic               shared_output;
  logic [N_PORTS-1:0] out_used;

  always_comb begin
    shared_output = 1'b0;
    out_used      = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (match_bus.match_valid[i]) begin
        shared_output |= out_used[match_bus.match_output[i]];
        out_used[match_bus.match_output[i]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // Pairs are distinct at all times, matched ports have left the free sets,
  // and the phase is one-hot or idle.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_phase_onehot : assert ((u_dut.phase_q & (u_dut.phase_q - 1'b1)) == '0);
      a_pairs_distinct : assert (!shared_output);
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_pair
    always_comb begin
      if (rst_ni && !first_q && u_dut.pair_valid_q[i]) begin
        a_input_taken : assert (!u_dut.in_free_q[i]);
        a_output_taken : assert (!u_dut.out_free_q[u_dut.pair_output_q[i]]);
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

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni && !first_q) begin
      c_full_matching : cover (match_bus.valid && (match_bus.match_valid == '1));
    end
  end
`endif

endmodule
