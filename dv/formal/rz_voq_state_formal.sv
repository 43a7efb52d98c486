// =============================================================================
// rz_voq_state_formal.sv : VOQ state proof harness
// =============================================================================

module rz_voq_state_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reports, configuration, time base and sorter, unconstrained
    input logic     [N_PORTS-1:0]              s_rep_tvalid_i,
    input logic     [N_PORTS-1:0][TDATA_W-1:0] s_rep_tdata_i,
    input rz_cfg_t                             cfg_i,
    input logic                                slot_start_i,
    input logic     [STAMP_W-1:0]              slot_count_i,
    input logic                                snap_i,
    input rz_mode_e                            mode_i,
    input logic     [N_PORTS-1:0]              backlog_full_i,
    input logic                                drained_i,

    // Serve requests, unconstrained
    input logic [N_PORTS-1:0]             req_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] req_output_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  logic [N_PORTS-1:0] s_rep_tready;
  logic [N_PORTS-1:0] rep_resync;

  assign cfg_bus.cfg          = cfg_i;
  assign cfg_bus.resend       = 1'b0;
  assign cfg_bus.slot_start   = slot_start_i;
  assign cfg_bus.slot_count   = slot_count_i;
  assign cfg_bus.frame_start  = 1'b0;

  assign serve_bus.req        = req_i;
  assign serve_bus.req_output = req_output_i;

  assign snap_bus.snap        = snap_i;
  assign snap_bus.mode        = mode_i;
  assign snap_bus.in_busy     = '0;
  assign snap_bus.out_busy    = '0;

  assign key_bus.backlog_full = backlog_full_i;
  assign key_bus.drained      = drained_i;

  rz_voq_state #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_rep_tvalid_i(s_rep_tvalid_i),
      .s_rep_tready_o(s_rep_tready),
      .s_rep_tdata_i (s_rep_tdata_i),
      .rep_resync_o  (rep_resync),
      .cfg           (cfg_bus.unit),
      .serve         (serve_bus.voq),
      .snap          (snap_bus.unit),
      .keys          (key_bus.voq),
      .events        (event_bus.voq)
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
  // Occupancy model
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification. Discard, then serve, then arrival on each VOQ in a cycle (section 4.4).
  // Discards clamp at 0 and arrivals saturate (section 4.5). Reports are
  // dropped while resync is pending, and reports of a reserved kind or an
  // output index of N or more are dropped (sections 4.3 and 4.5).
  rz_report_t [N_PORTS-1:0]                         report;
  logic       [N_PORTS-1:0]                         resync_q;
  logic       [N_PORTS-1:0]                         apply;
  logic       [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] occ_q;
  logic       [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] after_discard;
  logic       [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] after_serve;
  logic       [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] after_arrival;
  logic       [N_PORTS-1:0]                         grant;
  logic       [N_PORTS-1:0]                         grant_q;
  logic       [N_PORTS-1:0][ PORT_W-1:0]            grant_output_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      report[i] = rz_report_t'(s_rep_tdata_i[i]);
      apply[i]  = s_rep_tvalid_i[i] && s_rep_tready[i] && !resync_q[i] &&
                  (report[i].port < PORT_FIELD_W'(N_PORTS)) &&
                  ((report[i].kind == REP_ARRIVAL) || (report[i].kind == REP_DISCARD) ||
                   (report[i].kind == REP_HEAD));
      grant[i] = 1'b0;
      for (int j = 0; j < N_PORTS; j++) begin
        logic             hit;
        logic [OCC_W-1:0] count;
        logic [  OCC_W:0] total;

        hit = apply[i] && (report[i].port == PORT_FIELD_W'(j));
        count = report[i].value[OCC_W-1:0];

        after_discard[i][j] = occ_q[i][j];
        if (hit && (report[i].kind == REP_DISCARD)) begin
          after_discard[i][j] = (occ_q[i][j] > count) ? occ_q[i][j] - count : '0;
        end

        after_serve[i][j] = after_discard[i][j];
        if (req_i[i] && (req_output_i[i] == PORT_W'(j)) && (after_discard[i][j] != '0)) begin
          after_serve[i][j] = after_discard[i][j] - 1'b1;
          grant[i]          = 1'b1;
        end

        total               = {1'b0, after_serve[i][j]} + {1'b0, count};
        after_arrival[i][j] = after_serve[i][j];
        if (hit && (report[i].kind == REP_ARRIVAL)) begin
          after_arrival[i][j] = total[OCC_W] ? OCC_MAX : total[OCC_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resync_q       <= '1;
      occ_q          <= '0;
      grant_q        <= '0;
      grant_output_q <= '0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (s_rep_tvalid_i[i] && s_rep_tready[i] && (report[i].kind == REP_RESYNC)) begin
          resync_q[i] <= 1'b0;
        end
      end
      occ_q          <= after_arrival;
      grant_q        <= grant;
      grant_output_q <= req_output_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni && !first_q) begin
      a_resync_matches : assert (rep_resync == resync_q);
      a_occupancy_matches : assert (u_dut.occupancy == occ_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_GRANT
  // A grant in S + 1 needs a cell left after the discards of S, and such a
  // cell is always granted (section 6).
  for (genvar i = 0; i < N_PORTS; i++) begin : g_grant
    always_comb begin
      if (rst_ni && !first_q) begin
        a_no_grant_from_empty : assert (!serve_bus.granted[i] || grant_q[i]);
        a_grant_when_nonempty : assert (!grant_q[i] || serve_bus.granted[i]);
        if (serve_bus.granted[i]) begin
          a_granted_output : assert (serve_bus.granted_output[i] == grant_output_q[i]);
        end
      end
    end
  end
`endif

`ifdef CHECK_REACH
  // A discard and a serve meet on one VOQ, with cells left for the grant
  logic [N_PORTS-1:0] discard_met;
  logic [N_PORTS-1:0] discard_met_q;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      discard_met[i] = grant[i] && apply[i] && (report[i].kind == REP_DISCARD) &&
                       (report[i].port == PORT_FIELD_W'(req_output_i[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    discard_met_q <= rst_ni ? discard_met : '0;
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      c_grant : cover (serve_bus.granted != '0);
      c_grant_discard : cover ((serve_bus.granted & discard_met_q) != '0);
    end
  end
`endif

endmodule
