// =============================================================================
// rz_top.sv : Ritzville-OCS scheduler top level
// =============================================================================

module rz_top
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // VOQ reports, one AXI4-Stream channel per input
    input  logic [N_PORTS-1:0]              s_rep_tvalid_i,
    output logic [N_PORTS-1:0]              s_rep_tready_o,
    input  logic [N_PORTS-1:0][TDATA_W-1:0] s_rep_tdata_i,
    output logic [N_PORTS-1:0]              rep_resync_o,

    // Grants and time base
    output logic [N_PORTS-1:0]             grant_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] grant_port_o,
    output logic                           slot_start_o,
    output logic [STAMP_W-1:0]             slot_count_o,
    output logic                           frame_start_o,

    // Fabric driver
    output logic                           fab_cmd_valid_o,
    input  logic                           fab_cmd_ready_i,
    output logic [N_PORTS-1:0]             fab_cmd_conn_valid_o,
    output logic [N_PORTS-1:0][PORT_W-1:0] fab_cmd_conn_output_o,
    output logic [N_PORTS-1:0]             fab_cmd_in_mask_o,
    output logic [N_PORTS-1:0]             fab_cmd_out_mask_o,
    output logic [  TAG_W-1:0]             fab_cmd_tag_o,
    input  logic                           fab_ack_valid_i,
    input  logic [  TAG_W-1:0]             fab_ack_tag_i,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_list_if #(.N_PORTS(N_PORTS)) list_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) greedy_bus ();
  rz_match_if #(.N_PORTS(N_PORTS)) iter_bus ();
  rz_async_if #(.N_PORTS(N_PORTS)) async_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  // ---------------------------------------------------------------------------
  // VOQ state
  // ---------------------------------------------------------------------------
  rz_voq_state #(
      .N_PORTS(N_PORTS)
  ) u_voq_state (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_rep_tvalid_i(s_rep_tvalid_i),
      .s_rep_tready_o(s_rep_tready_o),
      .s_rep_tdata_i (s_rep_tdata_i),
      .rep_resync_o  (rep_resync_o),
      .cfg           (cfg_bus.unit),
      .serve         (serve_bus.voq),
      .snap          (snap_bus.unit),
      .keys          (key_bus.voq),
      .events        (event_bus.voq)
  );

  // ---------------------------------------------------------------------------
  // Matchers
  // ---------------------------------------------------------------------------
  rz_weight_sorter #(
      .N_PORTS(N_PORTS)
  ) u_weight_sorter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .keys  (key_bus.sorter),
      .lists (list_bus.sorter)
  );

  rz_greedy_matcher #(
      .N_PORTS(N_PORTS)
  ) u_greedy_matcher (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .snap  (snap_bus.unit),
      .lists (list_bus.matcher),
      .result(greedy_bus.matcher)
  );

  rz_iter_matcher #(
      .N_PORTS(N_PORTS)
  ) u_iter_matcher (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .snap  (snap_bus.unit),
      .keys  (key_bus.reader),
      .result(iter_bus.matcher)
  );

  rz_async_engine #(
      .N_PORTS(N_PORTS)
  ) u_async_engine (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .keys  (key_bus.reader),
      .serve (serve_bus.monitor),
      .link  (async_bus.engine),
      .events(event_bus.engine)
  );

  // ---------------------------------------------------------------------------
  // Reconfiguration sequencer
  // ---------------------------------------------------------------------------
  rz_reconfig_seq #(
      .N_PORTS(N_PORTS)
  ) u_reconfig_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg                  (cfg_bus.seq),
      .serve                (serve_bus.seq),
      .snap                 (snap_bus.seq),
      .greedy_result        (greedy_bus.seq),
      .iter_result          (iter_bus.seq),
      .link                 (async_bus.seq),
      .events               (event_bus.seq),
      .grant_valid_o        (grant_valid_o),
      .grant_port_o         (grant_port_o),
      .slot_start_o         (slot_start_o),
      .slot_count_o         (slot_count_o),
      .frame_start_o        (frame_start_o),
      .fab_cmd_valid_o      (fab_cmd_valid_o),
      .fab_cmd_ready_i      (fab_cmd_ready_i),
      .fab_cmd_conn_valid_o (fab_cmd_conn_valid_o),
      .fab_cmd_conn_output_o(fab_cmd_conn_output_o),
      .fab_cmd_in_mask_o    (fab_cmd_in_mask_o),
      .fab_cmd_out_mask_o   (fab_cmd_out_mask_o),
      .fab_cmd_tag_o        (fab_cmd_tag_o),
      .fab_ack_valid_i      (fab_ack_valid_i),
      .fab_ack_tag_i        (fab_ack_tag_i)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  rz_regs #(
      .N_PORTS(N_PORTS)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .paddr_i  (paddr_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .cfg      (cfg_bus.regs),
      .serve    (serve_bus.monitor),
      .events   (event_bus.regs),
      .irq_o    (irq_o)
  );

endmodule
