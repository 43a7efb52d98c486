// =============================================================================
// tb_rz_lc_top.sv : Top-level testbench of the line-card manager
// =============================================================================

module tb_rz_lc_top;

  import rz_lc_pkg::*;
  import rz_lc_tb_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  parameter int N_OUTPUTS = 16;
  parameter int N_CLASSES = 8;
  parameter int N_SOURCES = 4;
  parameter int CELLS = 1024;

  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;
  localparam int N_PGS = N_SOURCES * N_CLASSES;
  localparam int N_QUEUES = N_OUTPUTS * N_CLASSES;
  localparam int REPORT_BOUND = 2 * N_OUTPUTS + 8;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Ports of the block
  // ---------------------------------------------------------------------------
  logic        [APB_ADDR_W-1:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [          31:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic        [          31:0] prdata;
  logic                         pready;
  logic                         pslverr;

  logic                         s_enq_tvalid;
  logic                         s_enq_tready;
  logic        [  OUTPUT_W-1:0] s_enq_output;
  logic        [   CLASS_W-1:0] s_enq_class;
  logic        [  SOURCE_W-1:0] s_enq_source;
  logic                         m_enq_rsp_valid;
  logic                         m_enq_rsp_drop;
  logic        [  REASON_W-1:0] m_enq_rsp_reason;
  logic        [    ADDR_W-1:0] m_enq_rsp_addr;
  logic        [     N_PGS-1:0] pause;

  logic                         grant_valid;
  logic        [  OUTPUT_W-1:0] grant_port;
  logic                         slot_start;
  logic        [   STAMP_W-1:0] slot_count;

  logic                         m_deq_valid;
  logic        [    ADDR_W-1:0] m_deq_addr;
  logic        [  OUTPUT_W-1:0] m_deq_output;
  logic        [   CLASS_W-1:0] m_deq_class;
  logic        [  SOURCE_W-1:0] m_deq_source;
  logic        [   STAMP_W-1:0] m_deq_stamp;
  logic                         m_deq_discard;

  logic                         s_rel_tvalid;
  logic                         s_rel_tready;
  logic        [    ADDR_W-1:0] s_rel_addr;

  logic                         m_rep_tvalid;
  logic                         m_rep_tready;
  logic        [   TDATA_W-1:0] m_rep_tdata;
  logic                         rep_resync;
  logic                         irq;

  rz_lc_tb_env                  shared;
  rz_lc_tb_rng                  rng;
  string                        test_name;
  string                        seed_name;

  initial begin
    rst_n   = 1'b0;
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  rz_lc_top #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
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
  // Datapath, scheduler and trace
  // ---------------------------------------------------------------------------
  rz_lc_tb_datapath #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_path (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_enq_tvalid_o(s_enq_tvalid),
      .s_enq_tready_i(s_enq_tready),
      .s_enq_output_o(s_enq_output),
      .s_enq_class_o (s_enq_class),
      .s_enq_source_o(s_enq_source),
      .rsp_valid_i   (m_enq_rsp_valid),
      .rsp_drop_i    (m_enq_rsp_drop),
      .rsp_reason_i  (m_enq_rsp_reason),
      .rsp_addr_i    (m_enq_rsp_addr),
      .pause_i       (pause),
      .slot_count_i  (slot_count),
      .deq_valid_i   (m_deq_valid),
      .deq_addr_i    (m_deq_addr),
      .deq_output_i  (m_deq_output),
      .deq_class_i   (m_deq_class),
      .deq_source_i  (m_deq_source),
      .deq_stamp_i   (m_deq_stamp),
      .deq_discard_i (m_deq_discard),
      .s_rel_tvalid_o(s_rel_tvalid),
      .s_rel_tready_i(s_rel_tready),
      .s_rel_addr_o  (s_rel_addr)
  );

  rz_lc_tb_scheduler #(
      .N_OUTPUTS(N_OUTPUTS)
  ) u_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .grant_valid_o(grant_valid),
      .grant_port_o (grant_port),
      .slot_start_o (slot_start),
      .slot_count_o (slot_count),
      .rep_tvalid_i (m_rep_tvalid),
      .rep_tready_o (m_rep_tready),
      .rep_tdata_i  (m_rep_tdata),
      .rep_resync_o (rep_resync)
  );

  rz_lc_tb_trace #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_trace (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .prdata_i      (prdata),
      .pready_i      (pready),
      .pslverr_i     (pslverr),
      .s_enq_tvalid_i(s_enq_tvalid),
      .s_enq_tready_i(s_enq_tready),
      .s_enq_output_i(s_enq_output),
      .s_enq_class_i (s_enq_class),
      .s_enq_source_i(s_enq_source),
      .rsp_valid_i   (m_enq_rsp_valid),
      .rsp_drop_i    (m_enq_rsp_drop),
      .rsp_reason_i  (m_enq_rsp_reason),
      .rsp_addr_i    (m_enq_rsp_addr),
      .pause_i       (pause),
      .grant_valid_i (grant_valid),
      .grant_port_i  (grant_port),
      .slot_start_i  (slot_start),
      .slot_count_i  (slot_count),
      .rep_tvalid_i  (m_rep_tvalid),
      .rep_tready_i  (m_rep_tready),
      .rep_tdata_i   (m_rep_tdata),
      .rep_resync_i  (rep_resync),
      .deq_valid_i   (m_deq_valid),
      .deq_addr_i    (m_deq_addr),
      .deq_output_i  (m_deq_output),
      .deq_class_i   (m_deq_class),
      .deq_source_i  (m_deq_source),
      .deq_stamp_i   (m_deq_stamp),
      .deq_discard_i (m_deq_discard),
      .rel_tvalid_i  (s_rel_tvalid),
      .rel_tready_i  (s_rel_tready),
      .rel_addr_i    (s_rel_addr),
      .irq_i         (irq)
  );

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  // Every port is idle in every reset cycle. Cycle 0 is left out, because
  // the registers hold their random initial values until its closing edge.
  always @(posedge clk) begin
    if (rst_n !== 1'b1 && now() > 1) begin
      if (s_enq_tready !== 1'b0 || m_enq_rsp_valid !== 1'b0 || m_deq_valid !== 1'b0 ||
          s_rel_tready !== 1'b0 || m_rep_tvalid !== 1'b0 || pause !== '0 || irq !== 1'b0)
        shared.fail("a port of the block is not idle in reset");
    end
  end

  // A report stays valid with frozen data until it is taken
  logic               report_held;
  logic [TDATA_W-1:0] report_data;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) report_held <= 1'b0;
    else begin
      if (report_held && (m_rep_tvalid !== 1'b1 || m_rep_tdata !== report_data))
        shared.fail("report dropped or changed before it was taken");
      report_held <= m_rep_tvalid === 1'b1 && m_rep_tready !== 1'b1;
      report_data <= m_rep_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  longint apb_cycle;

  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] data, input logic [3:0] strb,
                              output logic [31:0] rdata, output logic slverr);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    paddr   <= addr;
    pwrite  <= write;
    pwdata  <= write ? data : 32'd0;
    pstrb   <= write ? strb : 4'd0;
    pprot   <= 3'(rng.below(8));
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    rdata = prdata;
    slverr = pslverr;
    apb_cycle = now() - 1;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    apb_transfer(1, addr, data, 4'hF, rdata, slverr);
    if (slverr !== 1'b0) shared.fail($sformatf("write of 0x%03h: pslverr", addr));
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb_transfer(0, addr, 32'd0, 4'h0, data, slverr);
    if (slverr !== 1'b0) shared.fail($sformatf("read of 0x%03h: pslverr", addr));
  endtask

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, longint value, string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== 32'(value))
      shared.fail($sformatf(
                  "%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, 32'(value)));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration, with a copy for the reservation check
  // ---------------------------------------------------------------------------
  bit class_lossless[N_CLASSES];
  int class_min     [N_CLASSES];
  int class_headroom[N_CLASSES];
  int shared_size;

  function automatic longint reserved(int min_override, int class_index, int headroom_override,
                                      int shared_override);
    longint total;
    total = (shared_override >= 0) ? shared_override : shared_size;
    for (int c = 0; c < N_CLASSES; c++) begin
      total += N_SOURCES * ((c == class_index && min_override >= 0) ? min_override : class_min[c]);
      if (class_lossless[c])
        total += N_SOURCES * ((c == class_index && headroom_override >= 0) ?
            headroom_override : class_headroom[c]);
    end
    return total;
  endfunction

  task automatic set_class(int c, bit lossless, bit strict, int alpha, int weight);
    if (lossless) shared.lossless_class[c] = 1;
    write_reg(class_addr(c, CLASS_CTRL_OFFSET), class_ctrl_word(lossless, strict, alpha, weight));
    class_lossless[c] = lossless;
    if (!lossless) begin
      wait_cycles(3);
      shared.lossless_class[c] = 0;
    end
  endtask

  task automatic set_min(int c, int value);
    write_reg(class_addr(c, CLASS_MIN_OFFSET), 32'(value));
    class_min[c] = value;
  endtask

  task automatic set_headroom(int c, int value);
    write_reg(class_addr(c, CLASS_HEADROOM_OFFSET), 32'(value));
    class_headroom[c] = value;
  endtask

  task automatic set_xon(int c, int value);
    write_reg(class_addr(c, CLASS_XON_OFFSET), 32'(value));
  endtask

  task automatic set_shared(int value);
    write_reg(LC_REG_SHARED_SIZE, 32'(value));
    shared_size = value;
  endtask

  task automatic set_enable(bit value);
    write_reg(LC_REG_CTRL, 32'(value));
  endtask

  // ---------------------------------------------------------------------------
  // Reset and run control
  // ---------------------------------------------------------------------------
  // Counts and configuration copy as the block holds them after reset
  function automatic void reset_books();
    shared.clear_counts();
    for (int c = 0; c < N_CLASSES; c++) begin
      class_lossless[c] = 0;
      class_min[c] = 0;
      class_headroom[c] = 0;
      shared.lossless_class[c] = 0;
    end
    shared_size = CELLS;
  endfunction

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    reset_books();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_resync();
    int limit;
    limit = 0;
    while (rep_resync !== 1'b0 && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    if (rep_resync !== 1'b0) shared.fail("no resync report was taken");
  endtask

  // Let the sources stop and every queue, hold and count drain
  task automatic drain(int limit = 200000);
    int waited;
    shared.source_on = 0;
    shared.grant_on = 1;
    shared.release_on = 1;
    shared.grant_lo = 0;
    shared.grant_hi = -1;
    shared.tready_percent = 100;
    waited = 0;
    while (waited < limit && !(shared.queued == 0 && shared.held == 0 && u_path.idle() &&
                               shared.occupancy_total == 0 && shared.manual_grants.size() == 0)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(40);
    if (!(shared.queued == 0 && shared.held == 0 && shared.occupancy_total == 0))
      shared.fail($sformatf(
                  "no drain after %0d cycles: %0d queued, %0d held, scheduler occupancy %0d",
                  waited,
                  shared.queued,
                  shared.held,
                  shared.occupancy_total
                  ));
  endtask

  task automatic wait_occupancy(int output_index, int value, int limit = 20000);
    int waited;
    waited = 0;
    while (u_sched.occupancy[output_index] != value && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (u_sched.occupancy[output_index] != value)
      shared.fail($sformatf(
                  "scheduler occupancy of output %0d is %0d, expected %0d",
                  output_index,
                  u_sched.occupancy[output_index],
                  value
                  ));
  endtask

  task automatic send_cells(int count, int output_index, int class_mask, int source_mask,
                            int limit = 100000);
    int waited;
    longint target;
    target = shared.accepted + count;
    shared.output_low = output_index;
    shared.output_high = output_index;
    shared.class_mask = class_mask;
    shared.source_mask = source_mask;
    shared.send_budget = count;
    shared.source_on = 1;
    waited = 0;
    while (shared.accepted < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    shared.source_on   = 0;
    shared.send_budget = -1;
    wait_cycles(4);
    if (shared.accepted < target) shared.fail("sources did not send every cell");
  endtask

  task automatic wait_flush_done(int limit = 50000);
    logic [31:0] status;
    for (int i = 0; i < limit / 4; i++) begin
      read_reg(LC_REG_STATUS, status);
      if (!status[STATUS_FLUSH_BUSY_BIT]) return;
    end
    shared.fail("flush still busy");
  endtask

  task automatic flush(int output_index, int class_index, bit all);
    logic [31:0] word;
    word = '0;
    word[FLUSH_OUTPUT_LSB+:8] = 8'(output_index);
    word[FLUSH_CLASS_LSB+:3] = 3'(class_index);
    word[FLUSH_ALL_BIT] = all;
    write_reg(LC_REG_FLUSH, word);
    shared.flush_write_cycle = apb_cycle;
  endtask

  function automatic int queue_of(int output_index, int class_index);
    return output_index * N_CLASSES + class_index;
  endfunction

  // ---------------------------------------------------------------------------
  // End of test: books, counters and free cells
  // ---------------------------------------------------------------------------
  // Counters that the books follow, and the empty buffer
  task automatic check_counter_books(string when);
    longint drops;
    drops = 0;
    foreach (shared.dropped_by_reason[r]) drops += shared.dropped_by_reason[r];
    expect_reg(counter_addr(CNT_ENQUEUED), shared.admitted, {"ENQUEUED", when});
    expect_reg(counter_addr(CNT_DROPPED), drops, {"DROPPED", when});
    expect_reg(counter_addr(CNT_DEQUEUED), shared.dequeued, {"DEQUEUED", when});
    expect_reg(counter_addr(CNT_FLUSHED), shared.flushed, {"FLUSHED", when});
    expect_reg(counter_addr(CNT_RELEASE_ERRORS), shared.release_errors, {"RELEASE_ERRORS", when});
    expect_reg(counter_addr(CNT_PAUSE_ASSERTIONS), shared.pause_rises, {"PAUSE_ASSERTIONS", when});
    expect_reg(counter_addr(CNT_LOSSLESS_DROPS), shared.lossless_drops, {"LOSSLESS_DROPS", when});
    for (int c = 0; c < N_CLASSES; c++)
      expect_reg(class_drop_addr(c), shared.dropped_by_class[c], $sformatf(
                 "class %0d drops%s", c, when));
    expect_reg(LC_REG_FREE_CELLS, CELLS, {"FREE_CELLS", when});
    expect_reg(LC_REG_SHARED_USED, 0, {"SHARED_USED", when});
  endtask

  task automatic check_counters();
    logic [31:0] data;
    check_counter_books("");
    for (int q = 0; q < N_QUEUES; q += 7) begin
      write_reg(LC_REG_QUEUE_INDEX, 32'(q));
      expect_reg(LC_REG_QUEUE_LENGTH, 0, $sformatf("QUEUE_LENGTH of queue %0d", q));
    end
    for (int p = 0; p < N_PGS; p += 3) begin
      write_reg(LC_REG_PG_INDEX, 32'(p));
      expect_reg(LC_REG_PG_MIN, 0, $sformatf("PG_MIN of group %0d", p));
      expect_reg(LC_REG_PG_SHARED, 0, $sformatf("PG_SHARED of group %0d", p));
      expect_reg(LC_REG_PG_HEADROOM, 0, $sformatf("PG_HEADROOM of group %0d", p));
    end
    read_reg(LC_REG_STATUS, data);
    if (data[STATUS_FLUSH_BUSY_BIT]) shared.fail("flush busy at the end");
  endtask

  task automatic finish_test(bit expect_no_lossless_drop = 1);
    drain();
    u_path.final_check();
    check_counters();
    if (expect_no_lossless_drop && shared.lossless_drops != 0)
      shared.fail($sformatf("%0d lossless drops", shared.lossless_drops));
    if (u_sched.pending_changes() != 0)
      shared.fail($sformatf("%0d count changes never reported", u_sched.pending_changes()));
  endtask

  function automatic void figure(string key, string value);
    $display("FIGURE %s=%s", key, value);
  endfunction

  `include "rz_lc_tb_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    string           trace_path;
    longint          watchdog_cycles;
    longint unsigned seed_value;
    shared = env();
    shared.size(N_OUTPUTS, N_CLASSES);
    shared.clear_counts();
    rng = new(64'h3);
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("SEED=%s", seed_name)) $fatal(1, "+SEED=<name> is required");
    if (!$value$plusargs("TRACE=%s", trace_path)) trace_path = "trace.log";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    if (!$value$plusargs("PAUSE_DELAY=%d", shared.pause_delay)) shared.pause_delay = 4;
    seed_value = hash_name(seed_name);
    shared.seed = seed_value;
    rng = new(stream_seed(seed_value, 0));
    u_path.seed(seed_value);
    u_sched.seed(seed_value);
    u_trace.open_trace(trace_path);
    $display(
        "tb_rz_lc_top: test %s, seed %s (0x%016h), %0d outputs, %0d classes, %0d sources, %0d cells",
        test_name, seed_name, seed_value, N_OUTPUTS, N_CLASSES, N_SOURCES, CELLS);

    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        u_trace.close_trace();
        $display("TEST FAILED");
        $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
      end
    join_none

    apply_reset(RESET_CYCLES);
    run_test(test_name);

    wait_cycles(4);
    u_trace.close_trace();
    if (shared.errors != 0) begin
      $display("TEST FAILED: %0d errors", shared.errors);
      $fatal(1, "test %s failed", test_name);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
