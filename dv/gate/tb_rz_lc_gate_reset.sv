// =============================================================================
// tb_rz_lc_gate_reset.sv : Manager netlist reset from unknown state
// =============================================================================

module tb_rz_lc_gate_reset #(
    parameter int N_OUTPUTS = 16,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 4,
    parameter int CELLS     = 1024
);

  timeunit 1ns; timeprecision 10ps;

  // ---------------------------------------------------------------------------
  // Build and datasheet values
  // ---------------------------------------------------------------------------
  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int N_PGS = N_SOURCES * N_CLASSES;
  localparam int STAMP_W = 17;
  localparam int APB_ADDR_W = 12;
  localparam int CHECK_W = (N_PGS > 32) ? N_PGS : 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_CELLS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_UNMAPPED = 12'hFFC;

  localparam logic [31:0] ID_VALUE = 32'h4C43_0100;
  // PARAM fields from bit 31: log2(CELLS), N_SOURCES, N_CLASSES, N_OUTPUTS
  localparam logic [31:0] PARAM_VALUE = {8'(ADDR_W), 8'(N_SOURCES), 8'(N_CLASSES), 8'(N_OUTPUTS)};
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [2:0] KIND_RESYNC = 3'd3;

  // ---------------------------------------------------------------------------
  // Run plan in cycles after reset
  // ---------------------------------------------------------------------------
  // Cells go to outputs 0 to 3 of class 0 from source 0 and are granted two
  // per output once their arrival reports have been taken.
  localparam int CLK_PERIOD = 10;
  localparam int ENABLE_CYCLE = 10;
  localparam int ENQUEUE_CYCLE = 20;
  localparam int CELL_COUNT = 8;
  localparam int GRANT_OUTPUTS = 4;
  localparam int GRANT_CYCLE = 120;
  localparam int GRANT_GAP = 4;
  localparam int RUN_CYCLES = 400;
  localparam int RESYNC_LIMIT = 8;
  localparam int ACCESS_COUNT = 7;
  localparam int ERROR_LIMIT = 20;

  // ---------------------------------------------------------------------------
  // Ports of the netlist
  // ---------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;

  logic                  s_enq_tvalid;
  wire                   s_enq_tready;
  logic [  OUTPUT_W-1:0] s_enq_output;
  logic [   CLASS_W-1:0] s_enq_class;
  logic [  SOURCE_W-1:0] s_enq_source;
  wire                   m_enq_rsp_valid;
  wire                   m_enq_rsp_drop;
  wire  [           2:0] m_enq_rsp_reason;
  wire  [    ADDR_W-1:0] m_enq_rsp_addr;
  wire  [     N_PGS-1:0] pause;

  logic                  grant_valid;
  logic [  OUTPUT_W-1:0] grant_port;
  logic                  slot_start;
  logic [   STAMP_W-1:0] slot_count;

  wire                   m_deq_valid;
  wire  [    ADDR_W-1:0] m_deq_addr;
  wire  [  OUTPUT_W-1:0] m_deq_output;
  wire  [   CLASS_W-1:0] m_deq_class;
  wire  [  SOURCE_W-1:0] m_deq_source;
  wire  [   STAMP_W-1:0] m_deq_stamp;
  wire                   m_deq_discard;

  logic                  s_rel_tvalid;
  wire                   s_rel_tready;
  logic [    ADDR_W-1:0] s_rel_addr;

  wire                   m_rep_tvalid;
  logic                  m_rep_tready;
  wire  [          31:0] m_rep_tdata;
  logic                  rep_resync;
  wire                   irq;

  // A netlist has the build folded in and no parameter left to set
  rz_lc_top #(
`ifndef GATE_LEVEL
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
`endif
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .paddr_i           (paddr),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .s_enq_tvalid_i    (s_enq_tvalid),
      .s_enq_tready_o    (s_enq_tready),
      .s_enq_output_i    (s_enq_output),
      .s_enq_class_i     (s_enq_class),
      .s_enq_source_i    (s_enq_source),
      .m_enq_rsp_valid_o (m_enq_rsp_valid),
      .m_enq_rsp_drop_o  (m_enq_rsp_drop),
      .m_enq_rsp_reason_o(m_enq_rsp_reason),
      .m_enq_rsp_addr_o  (m_enq_rsp_addr),
      .pause_o           (pause),
      .grant_valid_i     (grant_valid),
      .grant_port_i      (grant_port),
      .slot_start_i      (slot_start),
      .slot_count_i      (slot_count),
      .m_deq_valid_o     (m_deq_valid),
      .m_deq_addr_o      (m_deq_addr),
      .m_deq_output_o    (m_deq_output),
      .m_deq_class_o     (m_deq_class),
      .m_deq_source_o    (m_deq_source),
      .m_deq_stamp_o     (m_deq_stamp),
      .m_deq_discard_o   (m_deq_discard),
      .s_rel_tvalid_i    (s_rel_tvalid),
      .s_rel_tready_o    (s_rel_tready),
      .s_rel_addr_i      (s_rel_addr),
      .m_rep_tvalid_o    (m_rep_tvalid),
      .m_rep_tready_i    (m_rep_tready),
      .m_rep_tdata_o     (m_rep_tdata),
      .rep_resync_i      (rep_resync),
      .irq_o             (irq)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  int                    reset_cycles;
  bit                    unknown_data;
  int                    errors = 0;
  int                    edges = 0;
  int                    release_edge = -1;
  int                    run_cycle;
  int                    checked_cycles = 0;

  int                    requests_sent = 0;
  bit                    request_taken = 1'b0;
  int                    responses_seen = 0;
  int                    descriptors_seen = 0;
  int                    releases_taken = 0;
  int                    reports_seen = 0;
  bit                    resync_seen = 1'b0;
  bit                    release_taken = 1'b0;

  // Addresses handed out per output, in order, and the releases owed
  logic [    ADDR_W-1:0] cell_addr            [GRANT_OUTPUTS] [CELL_COUNT];
  int                    cells_of             [GRANT_OUTPUTS];
  int                    served_of            [GRANT_OUTPUTS];
  logic [    ADDR_W-1:0] release_queue        [   CELL_COUNT];
  int                    release_written = 0;

  // Register accesses: cycle of the setup phase, direction, address, and the
  // data written or the value expected
  int                    access_cycle         [ ACCESS_COUNT];
  bit                    access_write         [ ACCESS_COUNT];
  logic [APB_ADDR_W-1:0] access_addr          [ ACCESS_COUNT];
  logic [          31:0] access_data          [ ACCESS_COUNT];
  int                    access_now = -1;

  task automatic plan_access(int index, int cycle, bit write, logic [APB_ADDR_W-1:0] addr,
                             logic [31:0] data);
    access_cycle[index] = cycle;
    access_write[index] = write;
    access_addr[index]  = addr;
    access_data[index]  = data;
  endtask

  task automatic plan_accesses();
    plan_access(0, 0, 1'b0, REG_ID, ID_VALUE);
    plan_access(1, 2, 1'b0, REG_PARAM, PARAM_VALUE);
    plan_access(2, 4, 1'b0, REG_UNMAPPED, 32'h0);
    plan_access(3, 6, 1'b0, REG_FREE_CELLS, 32'(CELLS));
    plan_access(4, ENABLE_CYCLE, 1'b1, REG_CTRL, CTRL_ENABLE);
    plan_access(5, RUN_CYCLES - 8, 1'b0, REG_ERR_STATUS, 32'h0);
    plan_access(6, RUN_CYCLES - 6, 1'b0, REG_FREE_CELLS, 32'(CELLS));
  endtask

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_LIMIT)
      $display("ERROR cycle %0d after reset (edge %0d): %s", run_cycle, edges, text);
  endfunction

  // Every bit of a control output must be 0 or 1
  function automatic void expect_known(string name, logic [CHECK_W-1:0] value, int width);
    for (int b = 0; b < width; b++) begin
      if (value[b] !== 1'b0 && value[b] !== 1'b1)
        fail($sformatf("%s bit %0d is %b", name, b, value[b]));
    end
  endfunction

  function automatic void expect_value(string name, logic [CHECK_W-1:0] value,
                                       logic [CHECK_W-1:0] expected);
    if (value !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", name, value, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Input drive
  // ---------------------------------------------------------------------------
  // With +UNKNOWN_DATA the data inputs are X while their qualifier is low, as
  // a datapath, scheduler or APB requester may leave them.
  function automatic logic [31:0] idle_data();
    return unknown_data ? 32'hxxxx_xxxx : 32'h0;
  endfunction

  task automatic drive_apb(int cycle);
    psel       = 1'b0;
    penable    = 1'b0;
    paddr      = APB_ADDR_W'(idle_data());
    pwrite     = 1'(idle_data());
    pwdata     = idle_data();
    pstrb      = 4'(idle_data());
    pprot      = 3'(idle_data());
    access_now = -1;
    for (int k = 0; k < ACCESS_COUNT; k++) begin
      if (cycle == access_cycle[k] || cycle == access_cycle[k] + 1) begin
        psel    = 1'b1;
        penable = (cycle == access_cycle[k] + 1);
        paddr   = access_addr[k];
        pwrite  = access_write[k];
        pwdata  = access_write[k] ? access_data[k] : 32'h0;
        pstrb   = access_write[k] ? 4'hF : 4'h0;
        pprot   = 3'h0;
        if (penable) access_now = k;
      end
    end
  endtask

  // A request is held until it is taken
  task automatic drive_requests(int cycle);
    if (request_taken) begin
      request_taken = 1'b0;
      s_enq_tvalid  = 1'b0;
      requests_sent++;
    end
    if (!s_enq_tvalid) begin
      s_enq_output = OUTPUT_W'(idle_data());
      s_enq_class  = CLASS_W'(idle_data());
      s_enq_source = SOURCE_W'(idle_data());
      if (cycle >= ENQUEUE_CYCLE && requests_sent < CELL_COUNT) begin
        s_enq_tvalid = 1'b1;
        s_enq_output = OUTPUT_W'(requests_sent % GRANT_OUTPUTS);
        s_enq_class  = '0;
        s_enq_source = '0;
      end
    end
  endtask

  task automatic drive_grants(int cycle);
    int index;
    grant_valid = 1'b0;
    grant_port  = OUTPUT_W'(idle_data());
    slot_start  = ((cycle % 16) == 0);
    slot_count  = STAMP_W'(cycle / 16);
    index       = (cycle - GRANT_CYCLE) / GRANT_GAP;
    if (cycle >= GRANT_CYCLE && (cycle - GRANT_CYCLE) % GRANT_GAP == 0 && index < CELL_COUNT) begin
      grant_valid = 1'b1;
      grant_port  = OUTPUT_W'(index % GRANT_OUTPUTS);
    end
  endtask

  // Every descriptor's address is released, one at a time, each held until
  // it is taken
  task automatic drive_releases();
    if (release_taken) begin
      release_taken = 1'b0;
      s_rel_tvalid  = 1'b0;
      releases_taken++;
    end
    if (!s_rel_tvalid) begin
      s_rel_addr = ADDR_W'(idle_data());
      if (releases_taken < release_written) begin
        s_rel_tvalid = 1'b1;
        s_rel_addr   = release_queue[releases_taken];
      end
    end
  endtask

  task automatic drive_resync();
    rep_resync = !resync_seen;
  endtask

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) edges++;

  // ---------------------------------------------------------------------------
  // Checks, in the middle of every cycle after the first edge
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after an edge, so they are stable here and a transfer
  // seen here completes at the closing edge.
  always @(negedge clk) begin
    run_cycle = (rst_n === 1'b1 && release_edge >= 0) ? edges - release_edge : -1;
    if (edges >= 1) begin
      checked_cycles++;

      // Control outputs
      expect_known("s_enq_tready_o", 32'(s_enq_tready), 1);
      expect_known("m_enq_rsp_valid_o", 32'(m_enq_rsp_valid), 1);
      expect_known("pause_o", CHECK_W'(pause), N_PGS);
      expect_known("m_deq_valid_o", 32'(m_deq_valid), 1);
      expect_known("s_rel_tready_o", 32'(s_rel_tready), 1);
      expect_known("m_rep_tvalid_o", 32'(m_rep_tvalid), 1);
      expect_known("irq_o", 32'(irq), 1);
      expect_known("pready_o", 32'(pready), 1);
      expect_known("pslverr_o", 32'(pslverr), 1);

      // Data outputs under their qualifiers
      if (m_enq_rsp_valid === 1'b1) begin
        expect_known("m_enq_rsp_drop_o", 32'(m_enq_rsp_drop), 1);
        expect_known("m_enq_rsp_reason_o", 32'(m_enq_rsp_reason), 3);
        if (m_enq_rsp_drop === 1'b0) expect_known("m_enq_rsp_addr_o", 32'(m_enq_rsp_addr), ADDR_W);
      end
      if (m_deq_valid === 1'b1) begin
        expect_known("m_deq_addr_o", 32'(m_deq_addr), ADDR_W);
        expect_known("m_deq_output_o", 32'(m_deq_output), OUTPUT_W);
        expect_known("m_deq_class_o", 32'(m_deq_class), CLASS_W);
        expect_known("m_deq_source_o", 32'(m_deq_source), SOURCE_W);
        expect_known("m_deq_stamp_o", 32'(m_deq_stamp), STAMP_W);
        expect_known("m_deq_discard_o", 32'(m_deq_discard), 1);
      end
      if (m_rep_tvalid === 1'b1) expect_known("m_rep_tdata_o", m_rep_tdata, 32);
      if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0)
        expect_known("prdata_o", prdata, 32);

      // Values while rst_ni is low
      if (rst_n === 1'b0) begin
        expect_value("s_enq_tready_o in reset", 32'(s_enq_tready), 32'h0);
        expect_value("s_rel_tready_o in reset", 32'(s_rel_tready), 32'h0);
        expect_value("m_enq_rsp_valid_o in reset", 32'(m_enq_rsp_valid), 32'h0);
        expect_value("m_deq_valid_o in reset", 32'(m_deq_valid), 32'h0);
        expect_value("m_rep_tvalid_o in reset", 32'(m_rep_tvalid), 32'h0);
        expect_value("pause_o in reset", CHECK_W'(pause), '0);
        expect_value("irq_o in reset", 32'(irq), 32'h0);
        expect_value("pready_o in reset", 32'(pready), 32'h1);
        expect_value("prdata_o in reset", prdata, 32'h0);
        expect_value("pslverr_o in reset", 32'(pslverr), 32'h0);
      end
    end

    if (run_cycle >= 0) begin
      // Phases: E cycles are the even ones, and no class-table write is made
      expect_value("s_enq_tready_o", 32'(s_enq_tready), 32'(run_cycle % 2 == 0));
      expect_value("irq_o with no interrupt enabled", 32'(irq), 32'h0);
      expect_value("pready_o", 32'(pready), 32'h1);
      expect_value("pause_o with no lossless class", CHECK_W'(pause), '0);

      // Requests and responses, every cell admitted in allocation order
      if (s_enq_tvalid === 1'b1 && s_enq_tready === 1'b1) request_taken = 1'b1;
      if (m_enq_rsp_valid === 1'b1) begin
        expect_value("m_enq_rsp_drop_o", 32'(m_enq_rsp_drop), 32'h0);
        expect_value("m_enq_rsp_reason_o", 32'(m_enq_rsp_reason), 32'h0);
        expect_value("m_enq_rsp_addr_o", 32'(m_enq_rsp_addr), 32'(responses_seen));
        if (responses_seen < CELL_COUNT) begin
          cell_addr[responses_seen % GRANT_OUTPUTS][cells_of[responses_seen % GRANT_OUTPUTS]] =
              m_enq_rsp_addr;
          cells_of[responses_seen%GRANT_OUTPUTS]++;
        end
        responses_seen++;
      end

      // Reports, the resync report first
      if (m_rep_tvalid === 1'b1 && m_rep_tready === 1'b1) begin
        if (!resync_seen) begin
          expect_value("first report", m_rep_tdata, {KIND_RESYNC, 29'h0});
          resync_seen = 1'b1;
        end
        expect_value("report reserved bits", 32'(m_rep_tdata[28:25]), 32'h0);
        reports_seen++;
      end
      if (run_cycle == RESYNC_LIMIT && !resync_seen) fail("no resync report taken");

      // Descriptors in FIFO order per output
      if (m_deq_valid === 1'b1) begin
        if (m_deq_output < GRANT_OUTPUTS && served_of[m_deq_output] < cells_of[m_deq_output]) begin
          expect_value("m_deq_addr_o", 32'(m_deq_addr),
                       32'(cell_addr[m_deq_output][served_of[m_deq_output]]));
          served_of[m_deq_output]++;
        end else begin
          fail($sformatf("descriptor for output %0d with no cell owed", m_deq_output));
        end
        expect_value("m_deq_class_o", 32'(m_deq_class), 32'h0);
        expect_value("m_deq_source_o", 32'(m_deq_source), 32'h0);
        expect_value("m_deq_discard_o", 32'(m_deq_discard), 32'h0);
        if (release_written < CELL_COUNT) begin
          release_queue[release_written] = m_deq_addr;
          release_written++;
        end
        descriptors_seen++;
      end
      if (s_rel_tvalid === 1'b1 && s_rel_tready === 1'b1) release_taken = 1'b1;

      // Register accesses
      if (access_now >= 0) begin
        if (!access_write[access_now])
          expect_value($sformatf("read of 0x%03h", access_addr[access_now]), prdata,
                       access_data[access_now]);
        expect_value($sformatf("pslverr_o of 0x%03h", access_addr[access_now]), 32'(pslverr),
                     (access_addr[access_now] == REG_UNMAPPED) ? 32'h1 : 32'h0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
    unknown_data = $test$plusargs("UNKNOWN_DATA");
    if (reset_cycles < 1) $fatal(1, "+RESET_CYCLES must be at least 1");
    if (N_OUTPUTS < GRANT_OUTPUTS)
      $fatal(1, "the run plan needs %0d outputs, the build has %0d", GRANT_OUTPUTS, N_OUTPUTS);
    if (unknown_data)
      $display("tb_rz_lc_gate_reset: reset for %0d cycle(s), unknown idle data", reset_cycles);
    else $display("tb_rz_lc_gate_reset: reset for %0d cycle(s), zero idle data", reset_cycles);
    plan_accesses();
    for (int j = 0; j < GRANT_OUTPUTS; j++) begin
      cells_of[j]  = 0;
      served_of[j] = 0;
    end

    // Reset
    rst_n        = 1'b0;
    s_enq_tvalid = 1'b0;
    s_rel_tvalid = 1'b0;
    m_rep_tready = 1'b1;
    rep_resync   = 1'b1;
    drive_apb(-1);
    drive_requests(-1);
    drive_grants(-1);
    drive_releases();
    repeat (reset_cycles) @(posedge clk);
    #1;
    rst_n        = 1'b1;
    release_edge = edges;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      drive_apb(cycle);
      drive_requests(cycle);
      drive_grants(cycle);
      drive_releases();
      drive_resync();
      @(posedge clk);
      #1;
    end

    $display("tb_rz_lc_gate_reset: %0d cycles checked, %0d responses, %0d reports, ",
             checked_cycles, responses_seen, reports_seen, "%0d descriptors, %0d releases",
             descriptors_seen, releases_taken);
    if (responses_seen != CELL_COUNT) fail($sformatf("%0d responses", responses_seen));
    if (descriptors_seen != CELL_COUNT) fail($sformatf("%0d descriptors", descriptors_seen));
    if (releases_taken != CELL_COUNT) fail($sformatf("%0d releases taken", releases_taken));
    if (errors != 0) $fatal(1, "tb_rz_lc_gate_reset: %0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
