// =============================================================================
// rz_lc_top.sv : line-card VOQ manager top level
// =============================================================================

module rz_lc_top
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    parameter  int CELLS     = 8192,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int N_PGS     = N_SOURCES * N_CLASSES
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

    // Enqueue requests and responses
    input  logic                s_enq_tvalid_i,
    output logic                s_enq_tready_o,
    input  logic [OUTPUT_W-1:0] s_enq_output_i,
    input  logic [ CLASS_W-1:0] s_enq_class_i,
    input  logic [SOURCE_W-1:0] s_enq_source_i,
    output logic                m_enq_rsp_valid_o,
    output logic                m_enq_rsp_drop_o,
    output logic [REASON_W-1:0] m_enq_rsp_reason_o,
    output logic [  ADDR_W-1:0] m_enq_rsp_addr_o,
    output logic [   N_PGS-1:0] pause_o,

    // Scheduler grants and time base
    input logic                grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic                slot_start_i,
    input logic [ STAMP_W-1:0] slot_count_i,

    // Dequeue descriptors
    output logic                m_deq_valid_o,
    output logic [  ADDR_W-1:0] m_deq_addr_o,
    output logic [OUTPUT_W-1:0] m_deq_output_o,
    output logic [ CLASS_W-1:0] m_deq_class_o,
    output logic [SOURCE_W-1:0] m_deq_source_o,
    output logic [ STAMP_W-1:0] m_deq_stamp_o,
    output logic                m_deq_discard_o,

    // Releases
    input  logic              s_rel_tvalid_i,
    output logic              s_rel_tready_o,
    input  logic [ADDR_W-1:0] s_rel_addr_i,

    // Scheduler reports
    output logic               m_rep_tvalid_o,
    input  logic               m_rep_tready_i,
    output logic [TDATA_W-1:0] m_rep_tdata_o,
    input  logic               rep_resync_i,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  rz_lc_cfg_if #(
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) cfg_bus ();
  rz_lc_alloc_if #(.CELLS(CELLS)) alloc_bus ();
  rz_lc_enq_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) enq_bus ();
  rz_lc_deq_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) deq_bus ();
  rz_lc_depart_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) depart_bus ();
  rz_lc_qstat_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) qstat_bus ();
  rz_lc_grant_if #(.N_OUTPUTS(N_OUTPUTS)) grant_bus ();
  rz_lc_pg_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) pg_bus ();
  rz_lc_flush_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES)
  ) flush_bus ();
  rz_lc_event_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES)
  ) event_bus ();

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  rz_lc_admit #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_admit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_enq_tvalid_i    (s_enq_tvalid_i),
      .s_enq_tready_o    (s_enq_tready_o),
      .s_enq_output_i    (s_enq_output_i),
      .s_enq_class_i     (s_enq_class_i),
      .s_enq_source_i    (s_enq_source_i),
      .slot_count_i      (slot_count_i),
      .m_enq_rsp_valid_o (m_enq_rsp_valid_o),
      .m_enq_rsp_drop_o  (m_enq_rsp_drop_o),
      .m_enq_rsp_reason_o(m_enq_rsp_reason_o),
      .m_enq_rsp_addr_o  (m_enq_rsp_addr_o),
      .pause_o           (pause_o),
      .cfg               (cfg_bus.unit),
      .alloc             (alloc_bus.admit),
      .enq               (enq_bus.admit),
      .depart            (depart_bus.unit),
      .pg                (pg_bus.admit),
      .events            (event_bus.admit)
  );

  // ---------------------------------------------------------------------------
  // Free list and releases
  // ---------------------------------------------------------------------------
  rz_lc_buffer #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_rel_tvalid_i(s_rel_tvalid_i),
      .s_rel_tready_o(s_rel_tready_o),
      .s_rel_addr_i  (s_rel_addr_i),
      .cfg           (cfg_bus.unit),
      .alloc         (alloc_bus.buffer),
      .depart        (depart_bus.unit),
      .events        (event_bus.buffer)
  );

  // ---------------------------------------------------------------------------
  // Queue table and link RAM
  // ---------------------------------------------------------------------------
  rz_lc_queue #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_queue (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .enq   (enq_bus.store),
      .deq   (deq_bus.store),
      .qstat (qstat_bus.store)
  );

  // ---------------------------------------------------------------------------
  // Grants, class selection, flush and descriptors
  // ---------------------------------------------------------------------------
  rz_lc_dequeue #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_dequeue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_deq_valid_o  (m_deq_valid_o),
      .m_deq_addr_o   (m_deq_addr_o),
      .m_deq_output_o (m_deq_output_o),
      .m_deq_class_o  (m_deq_class_o),
      .m_deq_source_o (m_deq_source_o),
      .m_deq_stamp_o  (m_deq_stamp_o),
      .m_deq_discard_o(m_deq_discard_o),
      .cfg            (cfg_bus.unit),
      .grant          (grant_bus.dequeue),
      .deq            (deq_bus.dequeue),
      .depart         (depart_bus.dequeue),
      .flush          (flush_bus.dequeue),
      .events         (event_bus.dequeue)
  );

  // ---------------------------------------------------------------------------
  // Scheduler reports
  // ---------------------------------------------------------------------------
  rz_lc_report #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_valid_i (grant_valid_i),
      .grant_port_i  (grant_port_i),
      .slot_start_i  (slot_start_i),
      .m_rep_tvalid_o(m_rep_tvalid_o),
      .m_rep_tready_i(m_rep_tready_i),
      .m_rep_tdata_o (m_rep_tdata_o),
      .rep_resync_i  (rep_resync_i),
      .cfg           (cfg_bus.unit),
      .enq           (enq_bus.monitor),
      .grant         (grant_bus.report),
      .depart        (depart_bus.unit),
      .qstat         (qstat_bus.report),
      .events        (event_bus.report)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  rz_lc_regs #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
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
      .irq_o    (irq_o),
      .cfg      (cfg_bus.regs),
      .alloc    (alloc_bus.monitor),
      .pg       (pg_bus.regs),
      .qstat    (qstat_bus.regs),
      .flush    (flush_bus.regs),
      .events   (event_bus.regs)
  );

endmodule
