// =============================================================================
// rz_voq_state.sv : VOQ counters, report ingest, serves and keys
// =============================================================================

module rz_voq_state
  import rz_pkg::*;
#(
    parameter int N_PORTS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Reports, one AXI4-Stream channel per input
    input  logic [N_PORTS-1:0]              s_rep_tvalid_i,
    output logic [N_PORTS-1:0]              s_rep_tready_o,
    input  logic [N_PORTS-1:0][TDATA_W-1:0] s_rep_tdata_i,
    output logic [N_PORTS-1:0]              rep_resync_o,

    // Units
    rz_cfg_if.unit  cfg,
    rz_serve_if.voq serve,
    rz_snap_if.unit snap,
    rz_key_if.voq   keys,
    rz_event_if.voq events
);

  // ---------------------------------------------------------------------------
  // Snapshot hold
  // ---------------------------------------------------------------------------
  logic hold_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (hold_q) begin
      hold_q <= !keys.drained;
    end else begin
      hold_q <= snap.snap && (snap.mode == MODE_GREEDY);
    end
  end

  assign keys.hold = hold_q;

  // ---------------------------------------------------------------------------
  // Serve cycle and weight tracking
  // ---------------------------------------------------------------------------
  // The serve cycle follows every enabled slot boundary. done is raised for it
  // even when no input is connected, because the async round keys on it.
  logic       serve_cycle_q;
  logic       done_q;
  rz_weight_e weight_q;
  logic       weight_changed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      serve_cycle_q <= 1'b0;
      done_q        <= 1'b0;
      weight_q      <= WEIGHT_LENGTH;
    end else begin
      serve_cycle_q <= cfg.slot_start && cfg.cfg.enable;
      done_q        <= serve_cycle_q || (|serve.req);
      weight_q      <= cfg.cfg.weight;
    end
  end

  assign weight_changed = cfg.cfg.weight != weight_q;
  assign serve.done     = done_q;

  // ---------------------------------------------------------------------------
  // Weight-change reinsertion
  // ---------------------------------------------------------------------------
  // The sweep ignores the backlog in the cycle of a weight change and the
  // 2N + 2 cycles after it. The skipped snapshot leaves at least a frame for
  // the extra entries to drain.
  localparam int RESORT_CYCLES = 2 * N_PORTS + 2;
  localparam int RESORT_W = $clog2(RESORT_CYCLES + 1);

  logic [RESORT_W-1:0] resort_left_q;
  logic                resort;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resort_left_q <= '0;
    end else if (weight_changed) begin
      resort_left_q <= RESORT_W'(unsigned'(RESORT_CYCLES));
    end else if (resort_left_q != '0) begin
      resort_left_q <= resort_left_q - 1'b1;
    end
  end

  assign resort = weight_changed || (resort_left_q != '0);

  // ---------------------------------------------------------------------------
  // Input rows
  // ---------------------------------------------------------------------------
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [N_PORTS-1:0][N_PORTS-1:0][OCC_W-1:0] occupancy;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar i = 0; i < N_PORTS; i++) begin : g_row
    rz_voq_row #(
        .N_PORTS(N_PORTS)
    ) u_row (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .report_valid_i    (s_rep_tvalid_i[i]),
        .report_ready_o    (s_rep_tready_o[i]),
        .report_data_i     (s_rep_tdata_i[i]),
        .resync_o          (rep_resync_o[i]),
        .hold_i            (hold_q),
        .backlog_full_i    (keys.backlog_full[i]),
        .weight_i          (cfg.cfg.weight),
        .weight_changed_i  (weight_changed),
        .resort_i          (resort),
        .age_limit_i       (cfg.cfg.age_limit),
        .slot_i            (cfg.slot_count),
        .serve_req_i       (serve.req[i]),
        .serve_output_i    (serve.req_output[i]),
        .granted_o         (serve.granted[i]),
        .granted_output_o  (serve.granted_output[i]),
        .served_occupancy_o(serve.occupancy[i]),
        .key_o             (keys.key[i]),
        .changed_o         (keys.changed[i]),
        .occupancy_o       (occupancy[i]),
        .underflow_o       (events.underflow[i]),
        .underflow_output_o(events.underflow_output[i]),
        .overflow_o        (events.overflow[i]),
        .bad_report_o      (events.bad_report[i]),
        .stale_grant_o     (events.stale_grant[i])
    );
  end

endmodule
