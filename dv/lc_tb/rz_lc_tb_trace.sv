// =============================================================================
// rz_lc_tb_trace.sv : Port trace writer for the line-card reference model
// =============================================================================

module rz_lc_tb_trace
  import rz_lc_pkg::*;
  import rz_lc_tb_pkg::*;
#(
    parameter  int N_OUTPUTS = 16,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 4,
    parameter  int CELLS     = 1024,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int N_PGS     = N_SOURCES * N_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [          31:0] prdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i,

    // Enqueue
    input logic                s_enq_tvalid_i,
    input logic                s_enq_tready_i,
    input logic [OUTPUT_W-1:0] s_enq_output_i,
    input logic [ CLASS_W-1:0] s_enq_class_i,
    input logic [SOURCE_W-1:0] s_enq_source_i,
    input logic                rsp_valid_i,
    input logic                rsp_drop_i,
    input logic [REASON_W-1:0] rsp_reason_i,
    input logic [  ADDR_W-1:0] rsp_addr_i,
    input logic [   N_PGS-1:0] pause_i,

    // Scheduler side
    input logic                grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic                slot_start_i,
    input logic [ STAMP_W-1:0] slot_count_i,
    input logic                rep_tvalid_i,
    input logic                rep_tready_i,
    input logic [ TDATA_W-1:0] rep_tdata_i,
    input logic                rep_resync_i,

    // Dequeue and release
    input logic                deq_valid_i,
    input logic [  ADDR_W-1:0] deq_addr_i,
    input logic [OUTPUT_W-1:0] deq_output_i,
    input logic [ CLASS_W-1:0] deq_class_i,
    input logic [SOURCE_W-1:0] deq_source_i,
    input logic [ STAMP_W-1:0] deq_stamp_i,
    input logic                deq_discard_i,
    input logic                rel_tvalid_i,
    input logic                rel_tready_i,
    input logic [  ADDR_W-1:0] rel_addr_i,

    input logic irq_i
);

  timeunit 1ns; timeprecision 100ps;

  int                 fd = 0;
  logic               rst_last;
  bit                 rst_written;
  logic               rtready_last;
  logic               resync_last;
  logic               irq_last;
  logic               etready_last;
  logic   [N_PGS-1:0] pause_last;
  logic               tvalid_last;
  logic               taken_last;
  longint             traced = 0;

  function automatic void open_trace(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot open trace file %s", path);
    $fdisplay(fd, "PARAM %0d %0d %0d %0d", N_OUTPUTS, N_CLASSES, N_SOURCES, CELLS);
    rst_last = 1'b0;
    rst_written = 1'b0;
    rtready_last = 1'b0;
    resync_last = 1'b0;
    irq_last = 1'b0;
    etready_last = 1'b0;
    pause_last = '0;
    tvalid_last = 1'b0;
    taken_last = 1'b0;
  endfunction

  function automatic void close_trace();
    if (fd == 0) return;
    // The last cycle whose edge this module has written
    $fdisplay(fd, "END %0d", traced);
    $fclose(fd);
    fd = 0;
  endfunction

  // Levels that the testbench drives are traced from cycle 0, the block's
  // outputs from cycle 1, once the synchronous reset has taken effect.
  always @(posedge clk_i) begin
    longint cycle;
    cycle = now() - 1;
    if (fd != 0) begin
      if (!rst_written || rst_ni !== rst_last)
        $fdisplay(fd, "RST %0d %0d", cycle, rst_ni === 1'b1);
      if (rep_tready_i !== rtready_last) $fdisplay(fd, "RTREADY %0d %0d", cycle, rep_tready_i);
      if (rep_resync_i !== resync_last) $fdisplay(fd, "RESYNC %0d %0d", cycle, rep_resync_i);
      if (slot_start_i === 1'b1) $fdisplay(fd, "SLOT %0d %0d", cycle, slot_count_i);
      if (grant_valid_i === 1'b1) $fdisplay(fd, "GRANT %0d %0d", cycle, grant_port_i);

      if (cycle > 0) begin
        if (s_enq_tready_i !== etready_last)
          $fdisplay(fd, "ETREADY %0d %0d", cycle, s_enq_tready_i);
        if (pause_i !== pause_last) $fdisplay(fd, "PAUSE %0d %0h", cycle, pause_i);
        if (irq_i !== irq_last) $fdisplay(fd, "IRQ %0d %0d", cycle, irq_i);
        etready_last = s_enq_tready_i;
        pause_last = pause_i;
        irq_last = irq_i;

        if (s_enq_tvalid_i === 1'b1 && s_enq_tready_i === 1'b1)
          $fdisplay(
              fd, "ENQ %0d %0d %0d %0d", cycle, s_enq_output_i, s_enq_class_i, s_enq_source_i
          );
        if (rsp_valid_i === 1'b1)
          $fdisplay(fd, "RSP %0d %0d %0d %0d", cycle, rsp_drop_i, rsp_reason_i, rsp_addr_i);
        if (deq_valid_i === 1'b1)
          $fdisplay(
              fd,
              "DEQ %0d %0d %0d %0d %0d %0d %0d",
              cycle,
              deq_addr_i,
              deq_output_i,
              deq_class_i,
              deq_source_i,
              deq_stamp_i,
              deq_discard_i
          );
        if (rel_tvalid_i === 1'b1 && rel_tready_i === 1'b1)
          $fdisplay(fd, "REL %0d %0d", cycle, rel_addr_i);

        // Reports: first cycle of each, then its acceptance
        if (rep_tvalid_i === 1'b1 && (tvalid_last !== 1'b1 || taken_last))
          $fdisplay(fd, "RVALID %0d %08h", cycle, rep_tdata_i);
        taken_last  = rep_tvalid_i === 1'b1 && rep_tready_i === 1'b1;
        tvalid_last = rep_tvalid_i;
        if (taken_last) $fdisplay(fd, "REP %0d %08h", cycle, rep_tdata_i);

        if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
          if (pwrite_i === 1'b1)
            $fdisplay(
                fd, "APBW %0d %03h %08h %01h %0d", cycle, paddr_i, pwdata_i, pstrb_i, pslverr_i
            );
          else $fdisplay(fd, "APBR %0d %03h %08h %0d", cycle, paddr_i, prdata_i, pslverr_i);
        end
      end
      traced = cycle;

      // Flushed every cycle so that a run stopped by an assertion leaves a
      // trace up to the failing cycle
      $fflush(fd);
      rst_last = rst_ni;
      rst_written = 1'b1;
      rtready_last = rep_tready_i;
      resync_last = rep_resync_i;
    end
  end

endmodule
