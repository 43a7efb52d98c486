// =============================================================================
// tb_rz_top.sv : Top-level testbench of the scheduler
// =============================================================================

module tb_rz_top;

  import rz_tb_pkg::*;
  import rz_tb_test_pkg::*;
  import rz_tb_flag_test_pkg::*;
  import rz_tb_seq_test_pkg::*;
  import rz_tb_err_test_pkg::*;
  import rz_tb_guard_test_pkg::*;
  import rz_tb_cap_test_pkg::*;
  import rz_tb_enable_test_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  parameter int N_PORTS = 16;
  localparam int PORT_W = $clog2(N_PORTS);

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Sequence interface
  // ---------------------------------------------------------------------------
  rz_tb_if tb_if (.clk_i(clk));

  initial tb_if.rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Ports of the block
  // ---------------------------------------------------------------------------
  logic [REG_ADDR_W-1:0]               paddr;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [          31:0]               pwdata;
  logic [           3:0]               pstrb;
  logic [           2:0]               pprot;
  logic [          31:0]               prdata;
  logic                                pready;
  logic                                pslverr;

  logic [   N_PORTS-1:0]               s_rep_tvalid;
  logic [   N_PORTS-1:0]               s_rep_tready;
  logic [   N_PORTS-1:0][REPORT_W-1:0] s_rep_tdata;
  logic [   N_PORTS-1:0]               rep_resync;

  logic [   N_PORTS-1:0]               grant_valid;
  logic [   N_PORTS-1:0][  PORT_W-1:0] grant_port;
  logic                                slot_start;
  logic [    SLOT_W-1:0]               slot_count;
  logic                                frame_start;

  logic                                fab_cmd_valid;
  logic                                fab_cmd_ready;
  logic [   N_PORTS-1:0]               fab_cmd_conn_valid;
  logic [   N_PORTS-1:0][  PORT_W-1:0] fab_cmd_conn_output;
  logic [   N_PORTS-1:0]               fab_cmd_in_mask;
  logic [   N_PORTS-1:0]               fab_cmd_out_mask;
  logic [ CMD_TAG_W-1:0]               fab_cmd_tag;
  logic                                fab_ack_valid;
  logic [ CMD_TAG_W-1:0]               fab_ack_tag;
  logic                                irq;

  // Testbench connections
  logic [   N_PORTS-1:0]               send_valid;
  logic [   N_PORTS-1:0][  PORT_W-1:0] send_port;
  int                                  visible             [N_PORTS][N_PORTS];
  int                                  held                [N_PORTS][N_PORTS];
  int                                  explainable         [N_PORTS][N_PORTS];
  cfg_t                                active_cfg;

  // Views for the test sequences
  assign rst_n = tb_if.rst_n;
  assign tb_if.slot_start = slot_start;
  assign tb_if.frame_start = frame_start;
  assign tb_if.irq = irq;
  assign tb_if.any_tvalid = |s_rep_tvalid;
  assign tb_if.cmd_valid = fab_cmd_valid;
  assign tb_if.ack_valid = fab_ack_valid;
  assign tb_if.tvalid = MAX_PORTS'(s_rep_tvalid);
  assign tb_if.tready = MAX_PORTS'(s_rep_tready);
  assign tb_if.any_grant = |grant_valid;

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  rz_top #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .paddr_i              (paddr),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .prdata_o             (prdata),
      .pready_o             (pready),
      .pslverr_o            (pslverr),
      .s_rep_tvalid_i       (s_rep_tvalid),
      .s_rep_tready_o       (s_rep_tready),
      .s_rep_tdata_i        (s_rep_tdata),
      .rep_resync_o         (rep_resync),
      .grant_valid_o        (grant_valid),
      .grant_port_o         (grant_port),
      .slot_start_o         (slot_start),
      .slot_count_o         (slot_count),
      .frame_start_o        (frame_start),
      .fab_cmd_valid_o      (fab_cmd_valid),
      .fab_cmd_ready_i      (fab_cmd_ready),
      .fab_cmd_conn_valid_o (fab_cmd_conn_valid),
      .fab_cmd_conn_output_o(fab_cmd_conn_output),
      .fab_cmd_in_mask_o    (fab_cmd_in_mask),
      .fab_cmd_out_mask_o   (fab_cmd_out_mask),
      .fab_cmd_tag_o        (fab_cmd_tag),
      .fab_ack_valid_i      (fab_ack_valid),
      .fab_ack_tag_i        (fab_ack_tag),
      .irq_o                (irq)
  );

  // ---------------------------------------------------------------------------
  // Line cards, one per input, not connected to the reset
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_line_card
    rz_tb_line_card #(
        .N_PORTS(N_PORTS)
    ) u_line_card (
        .clk_i        (clk),
        .index_i      (i),
        .tvalid_o     (s_rep_tvalid[i]),
        .tready_i     (s_rep_tready[i]),
        .tdata_o      (s_rep_tdata[i]),
        .resync_i     (rep_resync[i]),
        .grant_valid_i(grant_valid[i]),
        .grant_port_i (grant_port[i]),
        .slot_start_i (slot_start),
        .slot_count_i (slot_count),
        .send_valid_o (send_valid[i]),
        .send_port_o  (send_port[i]),
        .visible_o    (visible[i]),
        .held_o       (held[i]),
        .explainable_o(explainable[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Fabric driver, APB requester, checks, monitors and trace
  // ---------------------------------------------------------------------------
  rz_tb_fabric #(
      .N_PORTS(N_PORTS)
  ) u_fabric (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_start_i (slot_start),
      .active_cfg_i (active_cfg),
      .cmd_valid_i  (fab_cmd_valid),
      .cmd_ready_o  (fab_cmd_ready),
      .conn_valid_i (fab_cmd_conn_valid),
      .conn_output_i(fab_cmd_conn_output),
      .in_mask_i    (fab_cmd_in_mask),
      .out_mask_i   (fab_cmd_out_mask),
      .tag_i        (fab_cmd_tag),
      .ack_valid_o  (fab_ack_valid),
      .ack_tag_o    (fab_ack_tag),
      .send_valid_i (send_valid),
      .send_port_i  (send_port)
  );

  rz_tb_apb u_apb (
      .clk_i    (clk),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  rz_tb_checks #(
      .N_PORTS(N_PORTS)
  ) u_checks (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr),
      .tvalid_i     (s_rep_tvalid),
      .tready_i     (s_rep_tready),
      .tdata_i      (s_rep_tdata),
      .resync_i     (rep_resync),
      .grant_valid_i(grant_valid),
      .grant_port_i (grant_port),
      .slot_start_i (slot_start),
      .slot_count_i (slot_count),
      .frame_start_i(frame_start),
      .cmd_valid_i  (fab_cmd_valid),
      .cmd_ready_i  (fab_cmd_ready),
      .conn_valid_i (fab_cmd_conn_valid),
      .conn_output_i(fab_cmd_conn_output),
      .in_mask_i    (fab_cmd_in_mask),
      .out_mask_i   (fab_cmd_out_mask),
      .cmd_tag_i    (fab_cmd_tag),
      .irq_i        (irq),
      .visible_i    (visible),
      .held_i       (held),
      .explainable_i(explainable),
      .active_cfg_o (active_cfg)
  );

  // The monitor reads the serve bus, keys and engine link inside the block.
  // A netlist has none of them, so the gate-level build leaves it out.
`ifndef GATE_LEVEL
  rz_tb_rematch #(
      .N_PORTS(N_PORTS)
  ) u_rematch (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .slot_start_i          (slot_start),
      .active_cfg_i          (active_cfg),
      .serve_request_i       (u_dut.serve_bus.req),
      .serve_request_output_i(u_dut.serve_bus.req_output),
      .serve_done_i          (u_dut.serve_bus.done),
      .serve_granted_i       (u_dut.serve_bus.granted),
      .serve_granted_output_i(u_dut.serve_bus.granted_output),
      .serve_occupancy_i     (u_dut.serve_bus.occupancy),
      .key_i                 (u_dut.key_bus.key),
      .async_active_i        (u_dut.async_bus.active),
      .load_locks_i          (u_dut.async_bus.load_locks),
      .conn_valid_i          (u_dut.async_bus.conn_valid),
      .conn_output_i         (u_dut.async_bus.conn_output),
      .in_busy_i             (u_dut.async_bus.in_busy),
      .out_busy_i            (u_dut.async_bus.out_busy),
      .connect_valid_i       (u_dut.async_bus.connect_valid),
      .connect_i             (u_dut.async_bus.connect),
      .connect_output_i      (u_dut.async_bus.connect_output),
      .release_lock_i        (u_dut.event_bus.release_lock)
  );
`endif

  rz_tb_trace #(
      .N_PORTS(N_PORTS)
  ) u_trace (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr),
      .tvalid_i     (s_rep_tvalid),
      .tready_i     (s_rep_tready),
      .tdata_i      (s_rep_tdata),
      .resync_i     (rep_resync),
      .grant_valid_i(grant_valid),
      .grant_port_i (grant_port),
      .slot_start_i (slot_start),
      .slot_count_i (slot_count),
      .frame_start_i(frame_start),
      .cmd_valid_i  (fab_cmd_valid),
      .cmd_ready_i  (fab_cmd_ready),
      .conn_valid_i (fab_cmd_conn_valid),
      .conn_output_i(fab_cmd_conn_output),
      .in_mask_i    (fab_cmd_in_mask),
      .out_mask_i   (fab_cmd_out_mask),
      .cmd_tag_i    (fab_cmd_tag),
      .ack_valid_i  (fab_ack_valid),
      .ack_tag_i    (fab_ack_tag),
      .irq_i        (irq)
  );

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    string            test_name;
    string            seed_name;
    string            trace_path;
    string            cell_path;
    string            result_path;
    longint           watchdog_cycles;
    longint unsigned  seed_value;
    rz_tb_env         shared;
    rz_tb_enable_test test;
    shared = env();
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("SEED=%s", seed_name)) $fatal(1, "+SEED=<name> is required");
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "trace.log";
    if (!$value$plusargs("CELLS=%s", cell_path)) cell_path = "cells.log";
    if (!$value$plusargs("RESULTS=%s", result_path)) result_path = "results.log";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    seed_value  = hash_name(seed_name);
    shared.seed = seed_value;
    u_trace.open_trace(trace_path);
    u_checks.open_cell_file(cell_path);
    $display("tb_rz_top: test %s, seed %s (0x%016h), N = %0d", test_name, seed_name, seed_value,
             N_PORTS);

    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
      end
    join_none

    test = new(tb_if, N_PORTS, test_name, seed_name, result_path);
    test.run();

    // Cells still held go to the cell file
    shared.flush_cells = 1;
    repeat (3) @(posedge clk);
    test.result("cells_written", $sformatf("%0d", shared.cells_written));
    u_trace.close_trace();
    u_checks.close_cell_file();
    test.write_results();
    $display("TEST PASSED");
    $finish;
  end

endmodule
