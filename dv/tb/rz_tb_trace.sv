// =============================================================================
// rz_tb_trace.sv : Port trace writer for the reference model
// =============================================================================

module rz_tb_trace
  import rz_tb_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic [REG_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [          31:0] prdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i,

    // Reports
    input logic [N_PORTS-1:0]               tvalid_i,
    input logic [N_PORTS-1:0]               tready_i,
    input logic [N_PORTS-1:0][REPORT_W-1:0] tdata_i,
    input logic [N_PORTS-1:0]               resync_i,

    // Grants and time base
    input logic [N_PORTS-1:0]             grant_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] grant_port_i,
    input logic                           slot_start_i,
    input logic [ SLOT_W-1:0]             slot_count_i,
    input logic                           frame_start_i,

    // Fabric
    input logic                             cmd_valid_i,
    input logic                             cmd_ready_i,
    input logic [  N_PORTS-1:0]             conn_valid_i,
    input logic [  N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [  N_PORTS-1:0]             in_mask_i,
    input logic [  N_PORTS-1:0]             out_mask_i,
    input logic [CMD_TAG_W-1:0]             cmd_tag_i,
    input logic                             ack_valid_i,
    input logic [CMD_TAG_W-1:0]             ack_tag_i,
    input logic                             irq_i
);

  timeunit 1ns; timeprecision 100ps;

  int                   fd = 0;
  logic                 rst_last;
  logic                 ready_last;
  logic                 irq_last;
  logic   [N_PORTS-1:0] resync_last;
  logic   [N_PORTS-1:0] tvalid_last;
  logic   [N_PORTS-1:0] taken_last;
  longint               first_cycle       [N_PORTS];
  logic                 cmd_valid_last;
  logic                 cmd_taken_last;
  longint               sampled_cycle = 0;

  function automatic void open_trace(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open trace file %s", path);
    $fdisplay(fd, "N %0d", N_PORTS);
    rst_last = 1'b1;
    ready_last = 1'b0;
    irq_last = 1'b0;
    resync_last = '0;
    tvalid_last = '0;
    taken_last = '0;
    cmd_valid_last = 1'b0;
    cmd_taken_last = 1'b0;
  endfunction

  // The caller may run at the same edge as the sampling below, before or
  // after it, so the trace ends at the latest cycle already written out.
  function automatic void close_trace();
    if (fd == 0) return;
    $fdisplay(fd, "END %0d", sampled_cycle);
    $fclose(fd);
    fd = 0;
  endfunction

  function automatic string conn_list();
    string text;
    text = "";
    for (int i = 0; i < N_PORTS; i++) begin
      if (conn_valid_i[i] === 1'b1) begin
        if (text.len() > 0) text = {text, ","};
        text = {text, $sformatf("%0d:%0d", i, conn_output_i[i])};
      end
    end
    return (text.len() > 0) ? text : "-";
  endfunction

  always @(posedge clk_i) begin
    longint cycle;
    logic   taken;
    cycle = now() - 1;

    // Block outputs are undefined before the first clock edge
    if (fd != 0 && cycle == 0) begin
      if (rst_ni !== 1'b1) $fdisplay(fd, "RESET %0d", cycle);
      rst_last = rst_ni;
    end
    if (fd != 0 && cycle > 0) begin
      // Reset edges
      if (rst_ni !== 1'b1 && rst_last === 1'b1) $fdisplay(fd, "RESET %0d", cycle);
      if (rst_ni === 1'b1 && rst_last !== 1'b1) begin
        $fdisplay(fd, "RUN %0d", cycle);
        $fdisplay(fd, "READY %0d %0d", cycle, cmd_ready_i);
      end else if (rst_ni === 1'b1 && cmd_ready_i !== ready_last) begin
        $fdisplay(fd, "READY %0d %0d", cycle, cmd_ready_i);
      end

      // Register accesses
      if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
        if (pwrite_i)
          $fdisplay(fd, "W %0d 0x%03h 0x%08h 0x%01h", cycle, paddr_i, pwdata_i, pstrb_i);
        else $fdisplay(fd, "RD %0d 0x%03h 0x%08h %0d", cycle, paddr_i, prdata_i, pslverr_i);
      end

      if (slot_start_i === 1'b1)
        $fdisplay(fd, "SLOT %0d %0d %0d", cycle, slot_count_i, frame_start_i === 1'b1);

      // Reports
      for (int i = 0; i < N_PORTS; i++) begin
        if (tvalid_i[i] === 1'b1 && (tvalid_last[i] !== 1'b1 || taken_last[i]))
          first_cycle[i] = cycle;
        taken = tvalid_i[i] === 1'b1 && tready_i[i] === 1'b1;
        if (taken) $fdisplay(fd, "REP %0d %0d 0x%08h %0d", cycle, i, tdata_i[i], first_cycle[i]);
        taken_last[i] = taken;
      end
      tvalid_last = tvalid_i;

      // Fabric
      if (cmd_valid_i === 1'b1 && (cmd_valid_last !== 1'b1 || cmd_taken_last))
        $fdisplay(fd, "CMDV %0d %0d", cycle, cmd_tag_i);
      cmd_taken_last = cmd_valid_i === 1'b1 && cmd_ready_i === 1'b1;
      if (cmd_taken_last)
        $fdisplay(
            fd, "CMD %0d %0d 0x%0h 0x%0h %s", cycle, cmd_tag_i, in_mask_i, out_mask_i, conn_list()
        );
      cmd_valid_last = cmd_valid_i;
      if (ack_valid_i === 1'b1) $fdisplay(fd, "ACK %0d %0d", cycle, ack_tag_i);

      // Grants, resync and interrupt
      for (int i = 0; i < N_PORTS; i++) begin
        if (grant_valid_i[i] === 1'b1)
          $fdisplay(fd, "GRANT %0d %0d %0d", cycle, i, grant_port_i[i]);
      end
      for (int i = 0; i < N_PORTS; i++) begin
        if (resync_i[i] !== resync_last[i] && (resync_i[i] === 1'b0 || resync_i[i] === 1'b1))
          $fdisplay(fd, "RESYNC %0d %0d %0d", cycle, i, resync_i[i]);
      end
      resync_last = resync_i;
      if (irq_i !== irq_last && (irq_i === 1'b0 || irq_i === 1'b1))
        $fdisplay(fd, "IRQ %0d %0d", cycle, irq_i);
      irq_last   = irq_i;
      ready_last = cmd_ready_i;
      rst_last   = rst_ni;
    end
    sampled_cycle = cycle;
  end

endmodule
