// =============================================================================
// tb_rz_lc_regs.sv : self-checking unit testbench for rz_lc_regs
// =============================================================================

module tb_rz_lc_regs
  import rz_lc_pkg::*;
#(
    parameter int N_OUTPUTS = 16,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 4,
    parameter int CELLS     = 1024
);

  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;
  localparam int PG_W = $clog2(N_SOURCES * N_CLASSES);
  localparam int QUEUE_W = $clog2(N_OUTPUTS * N_CLASSES);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam longint WATCHDOG_CYCLES = 200_000;

  // Values from the register map of the specification
  localparam logic [31:0] ID_EXPECTED = 32'h4C43_0100;
  localparam logic [31:0] CLASS_CTRL_EXPECTED = 32'h0000_0170;
  localparam logic [31:0] PARAM_EXPECTED = {
    8'(ADDR_W), 8'(N_SOURCES), 8'(N_CLASSES), 8'(N_OUTPUTS)
  };
  localparam int ERR_CFG_BIT = 4;
  localparam int ERR_RELEASE_BIT = 3;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  rz_lc_cfg_if #(
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) cfg_bus ();
  rz_lc_alloc_if #(.CELLS(CELLS)) alloc_bus ();
  rz_lc_pg_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) pg_bus ();
  rz_lc_qstat_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) qstat_bus ();
  rz_lc_flush_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES)
  ) flush_bus ();
  rz_lc_event_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES)
  ) event_bus ();

  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // Unit-side values seen by the indexed and status reads
  logic [     CNT_W-1:0] free_count;
  logic                  flush_busy;

  always_comb begin
    alloc_bus.free_count     = free_count;
    alloc_bus.addr           = '0;
    alloc_bus.take           = 1'b0;
    pg_bus.pg_min            = CNT_W'(pg_bus.pg_index) + CNT_W'(1);
    pg_bus.pg_shared         = CNT_W'(pg_bus.pg_index) + CNT_W'(2);
    pg_bus.pg_headroom       = CNT_W'(pg_bus.pg_index) + CNT_W'(3);
    pg_bus.shared_used       = CNT_W'(CELLS / 2);
    qstat_bus.length         = CNT_W'(qstat_bus.length_queue) ^ CNT_W'(5);
    qstat_bus.count          = '0;
    qstat_bus.head_event     = 1'b0;
    qstat_bus.head_output    = '0;
    qstat_bus.stamp_class    = '0;
    qstat_bus.stamp_nonempty = '0;
    flush_bus.busy           = flush_busy;
  end

  rz_lc_regs #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (3'b010),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .irq_o    (irq),
      .cfg      (cfg_bus.regs),
      .alloc    (alloc_bus.monitor),
      .pg       (pg_bus.regs),
      .qstat    (qstat_bus.regs),
      .flush    (flush_bus.regs),
      .events   (event_bus.regs)
  );

  // ---------------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------------
  longint cycle;
  longint checks;
  string  test_name;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog: cycle limit reached (test %s)", test_name);
      $fatal(1);
    end
  end

  function automatic void fail(string what);
    $display("TEST FAILED: %s at cycle %0d (test %s)", what, cycle, test_name);
    $fatal(1);
  endfunction

  function automatic void expect_equal(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  task automatic clear_events();
    event_bus.enqueued         = 1'b0;
    event_bus.dropped          = 1'b0;
    event_bus.drop_class       = '0;
    event_bus.lossless_drop    = 1'b0;
    event_bus.pause_rises      = '0;
    event_bus.dequeued         = 1'b0;
    event_bus.flushed          = 1'b0;
    event_bus.stale_grant      = 1'b0;
    event_bus.grant_overflow   = 1'b0;
    event_bus.unexpected_grant = 1'b0;
    event_bus.release_error    = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // APB4 master: setup at a falling edge, access at the next; the access
  // cycle W ends at the rising edge after it
  // ---------------------------------------------------------------------------
  logic [31:0] read_value;
  logic        read_error;

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [31:0] data, input logic [3:0] strobe);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    checks++;
    if (!pready) fail("pready_o low");
    read_value = prdata;
    read_error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                           logic [3:0] strobe = 4'hF, logic error = 1'b0);
    apb_access(1'b1, address, data, strobe);
    expect_equal(read_error, error, $sformatf("pslverr of write 0x%03h", address));
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] address, logic [31:0] expected,
                          logic error = 1'b0);
    apb_access(1'b0, address, '0, 4'h0);
    expect_equal(read_error, error, $sformatf("pslverr of read 0x%03h", address));
    expect_equal(read_value, expected, $sformatf("read 0x%03h", address));
  endtask

  function automatic logic [APB_ADDR_W-1:0] class_reg(int c, int offset);
    return LC_REG_CLASS_BASE + APB_ADDR_W'(16 * c + offset);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_reg(int k);
    return LC_REG_COUNTER_BASE + APB_ADDR_W'(4 * k);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic reset_values();
    read_reg(LC_REG_ID, ID_EXPECTED);
    read_reg(LC_REG_PARAM, PARAM_EXPECTED);
    read_reg(LC_REG_CTRL, 0);
    read_reg(LC_REG_COMMAND, 0);
    read_reg(LC_REG_SHARED_SIZE, CELLS);
    read_reg(LC_REG_FLUSH, 0);
    read_reg(LC_REG_STATUS, 0);
    read_reg(LC_REG_FREE_CELLS, CELLS);
    read_reg(LC_REG_SHARED_USED, CELLS / 2);
    read_reg(LC_REG_PG_INDEX, 0);
    read_reg(LC_REG_PG_MIN, 1);
    read_reg(LC_REG_PG_SHARED, 2);
    read_reg(LC_REG_PG_HEADROOM, 3);
    read_reg(LC_REG_QUEUE_INDEX, 0);
    read_reg(LC_REG_QUEUE_LENGTH, 5);
    read_reg(LC_REG_ERR_STATUS, 0);
    read_reg(LC_REG_ERR_IRQ_EN, 0);
    for (int c = 0; c < N_CLASSES; c++) begin
      read_reg(class_reg(c, 0), CLASS_CTRL_EXPECTED);
      read_reg(class_reg(c, 4), 0);
      read_reg(class_reg(c, 8), 0);
      read_reg(class_reg(c, 12), 0);
      read_reg(LC_REG_CLASS_DROP_BASE + APB_ADDR_W'(4 * c), 0);
    end
    for (int k = 0; k < 11; k++) begin
      read_reg(counter_reg(k), 0);
    end
    expect_equal(irq, 0, "irq_o after reset");
    expect_equal(cfg_bus.enable, 0, "cfg.enable after reset");
    expect_equal(cfg_bus.shared_size, CELLS, "cfg.shared_size after reset");
  endtask

  task automatic unmapped();
    logic [APB_ADDR_W-1:0] holes[$];
    holes = '{12'h03C, 12'h07C, 12'h088, 12'h0FC, 12'h22C, 12'h27C, 12'h300, 12'hFFC};
    if (N_CLASSES < 16) begin
      holes.push_back(class_reg(N_CLASSES, 0));
      holes.push_back(class_reg(N_CLASSES, 12));
    end
    if (N_CLASSES < 32) holes.push_back(LC_REG_CLASS_DROP_BASE + APB_ADDR_W'(4 * N_CLASSES));
    foreach (holes[i]) begin
      read_reg(holes[i], 0, 1'b1);
      write_reg(holes[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    // Read-only registers refuse writes and keep their value
    write_reg(LC_REG_ID, 0, 4'hF, 1'b1);
    write_reg(LC_REG_PARAM, 0, 4'hF, 1'b1);
    write_reg(LC_REG_STATUS, 1, 4'hF, 1'b1);
    write_reg(LC_REG_FREE_CELLS, 0, 4'hF, 1'b1);
    write_reg(counter_reg(0), 7, 4'hF, 1'b1);
    write_reg(LC_REG_CLASS_DROP_BASE, 7, 4'hF, 1'b1);
    read_reg(LC_REG_ID, ID_EXPECTED);
    read_reg(counter_reg(CNT_CFG_ERRORS), 0);
  endtask

  task automatic write_read_all();
    // CTRL and the index registers, upper bits dropped
    write_reg(LC_REG_CTRL, 32'hFFFF_FFFF);
    read_reg(LC_REG_CTRL, 1);
    expect_equal(cfg_bus.enable, 1, "cfg.enable");
    write_reg(LC_REG_CTRL, 32'h0, 4'h0);
    read_reg(LC_REG_CTRL, 1);
    write_reg(LC_REG_CTRL, 32'h0);
    read_reg(LC_REG_CTRL, 0);
    write_reg(LC_REG_PG_INDEX, 32'hFFFF_FFFF);
    read_reg(LC_REG_PG_INDEX, (1 << PG_W) - 1);
    read_reg(LC_REG_PG_MIN, ((1 << PG_W) - 1) + 1);
    write_reg(LC_REG_PG_INDEX, 2);
    read_reg(LC_REG_PG_HEADROOM, 5);
    write_reg(LC_REG_QUEUE_INDEX, 32'hFFFF_FFFF);
    read_reg(LC_REG_QUEUE_INDEX, (1 << QUEUE_W) - 1);
    write_reg(LC_REG_QUEUE_INDEX, 3);
    read_reg(LC_REG_QUEUE_LENGTH, 3 ^ 5);
    write_reg(LC_REG_ERR_IRQ_EN, 32'hFFFF_FFFF);
    read_reg(LC_REG_ERR_IRQ_EN, 32'h1F);
    write_reg(LC_REG_ERR_IRQ_EN, 32'h0, 4'hE);
    read_reg(LC_REG_ERR_IRQ_EN, 32'h1F);
    write_reg(LC_REG_ERR_IRQ_EN, 32'h0);
    read_reg(LC_REG_ERR_IRQ_EN, 0);

    // SHARED_SIZE first, to make room for the class table
    write_reg(LC_REG_SHARED_SIZE, CELLS / 2);
    read_reg(LC_REG_SHARED_SIZE, CELLS / 2);
    expect_equal(cfg_bus.shared_size, CELLS / 2, "cfg.shared_size");

    // Every class word, with a strobe pattern on the last class
    for (int c = 0; c < N_CLASSES; c++) begin
      logic [31:0] ctrl;
      ctrl = {16'd0, 8'(c + 1), 4'(c % 11), 2'd0, 1'(c % 2), 1'b0};
      write_reg(class_reg(c, 0), ctrl | 32'hFFFF_0000);
      read_reg(class_reg(c, 0), ctrl);
      expect_equal(cfg_bus.class_ctrl[c].weight, c + 1, "cfg.class_ctrl.weight");
      write_reg(class_reg(c, 4), 1);
      read_reg(class_reg(c, 4), 1);
      expect_equal(cfg_bus.min_cells[c], 1, "cfg.min_cells");
      write_reg(class_reg(c, 8), 32'hFFFF_0000 | 2);
      read_reg(class_reg(c, 8), 2);
      write_reg(class_reg(c, 12), (1 << CNT_W) - 1);
      read_reg(class_reg(c, 12), (1 << CNT_W) - 1);
      expect_equal(cfg_bus.xon_delta[c], (1 << CNT_W) - 1, "cfg.xon_delta");
    end
    write_reg(class_reg(N_CLASSES - 1, 0), 32'h0000_0500, 4'h2);
    read_reg(class_reg(N_CLASSES - 1, 0), {
             16'd0, 8'd5, 4'((N_CLASSES - 1) % 11), 2'd0, 1'((N_CLASSES - 1) % 2), 1'b0});
    read_reg(counter_reg(CNT_CFG_ERRORS), 0);
  endtask

  // Returns the class table and SHARED_SIZE to reset values
  task automatic restore_defaults();
    for (int c = 0; c < N_CLASSES; c++) begin
      write_reg(class_reg(c, 0), CLASS_CTRL_EXPECTED);
      write_reg(class_reg(c, 4), 0);
      write_reg(class_reg(c, 8), 0);
      write_reg(class_reg(c, 12), 0);
    end
    write_reg(LC_REG_SHARED_SIZE, CELLS);
  endtask

  task automatic refusals();
    int refused;
    int per_class;
    logic [31:0] status;
    refused = 0;
    restore_defaults();
    write_reg(LC_REG_ERR_STATUS, 32'h1F);

    // Every cell is shared at reset, so any minimum breaks the sum
    write_reg(class_reg(0, 4), 1);
    refused++;
    read_reg(class_reg(0, 4), 0);
    read_reg(counter_reg(CNT_CFG_ERRORS), refused);
    read_reg(LC_REG_ERR_STATUS, 32'h1 << ERR_CFG_BIT);

    // Make room, then fill it exactly; one cell more is refused
    per_class = CELLS / (2 * N_SOURCES * N_CLASSES);
    write_reg(LC_REG_SHARED_SIZE, CELLS / 2);
    for (int c = 0; c < N_CLASSES; c++) begin
      write_reg(class_reg(c, 4), per_class);
      read_reg(class_reg(c, 4), per_class);
    end
    write_reg(LC_REG_SHARED_SIZE, CELLS / 2 + 1);
    refused++;
    read_reg(LC_REG_SHARED_SIZE, CELLS / 2);
    write_reg(class_reg(0, 4), per_class + 1);
    refused++;
    read_reg(class_reg(0, 4), per_class);

    // Headroom counts only for lossless classes: storing it on a lossy class
    // passes, turning the class lossless then breaks the sum
    write_reg(LC_REG_SHARED_SIZE, CELLS / 2 - N_SOURCES);
    write_reg(class_reg(1, 8), 2);
    read_reg(class_reg(1, 8), 2);
    write_reg(class_reg(1, 0), CLASS_CTRL_EXPECTED | 1);
    refused++;
    read_reg(class_reg(1, 0), CLASS_CTRL_EXPECTED);
    write_reg(class_reg(1, 8), 1);
    write_reg(class_reg(1, 0), CLASS_CTRL_EXPECTED | 1);
    read_reg(class_reg(1, 0), CLASS_CTRL_EXPECTED | 1);
    write_reg(class_reg(1, 8), 2);
    refused++;
    read_reg(class_reg(1, 8), 1);

    // A byte lane with its strobe low keeps its byte in the checked value
    write_reg(LC_REG_SHARED_SIZE, 32'h0000_0000, 4'h2);
    read_reg(LC_REG_SHARED_SIZE, (CELLS / 2 - N_SOURCES) & 32'hFF);

    // ALPHA above 10 and WEIGHT 0
    write_reg(class_reg(0, 0), 32'h0000_01B0);
    refused++;
    write_reg(class_reg(0, 0), 32'h0000_0070);
    refused++;
    write_reg(class_reg(0, 0), 32'h0000_FFA3);
    read_reg(class_reg(0, 0), 32'h0000_FFA3);
    read_reg(counter_reg(CNT_CFG_ERRORS), refused);

    // Flush while busy and out of range
    flush_busy = 1'b1;
    write_reg(LC_REG_FLUSH, 32'h0000_0000);
    refused++;
    flush_busy = 1'b0;
    write_reg(LC_REG_FLUSH, N_OUTPUTS);
    refused++;
    if (N_CLASSES < 8) begin
      write_reg(LC_REG_FLUSH, 32'h0000_0700);
      refused++;
    end
    write_reg(LC_REG_FLUSH, 32'h0000_1700 | (N_OUTPUTS - 1));
    read_reg(counter_reg(CNT_CFG_ERRORS), refused);

    status = 32'h1 << ERR_CFG_BIT;
    read_reg(LC_REG_ERR_STATUS, status);
    write_reg(LC_REG_ERR_STATUS, status);
    read_reg(LC_REG_ERR_STATUS, 0);
    restore_defaults();
  endtask

  // Settle window of one write, sampled from its setup cycle W - 1 to W + 9
  task automatic settle_profile(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                                input logic [3:0] strobe, output logic [10:0] seen);
    fork
      write_reg(address, data, strobe);
      begin
        for (int k = 0; k <= 10; k++) begin
          @(negedge clk);
          #2;
          seen[k] = cfg_bus.settle;
        end
      end
    join
  endtask

  // Every class-table or SHARED_SIZE write, applied or refused, holds the
  // window in W to W + 8; CTRL does not
  task automatic settle_window();
    logic [10:0] seen;
    localparam logic [10:0] WINDOW = 11'b011_1111_1110;
    repeat (12) @(negedge clk);
    settle_profile(class_reg(0, 12), 3, 4'h0, seen);
    expect_equal(seen, WINDOW, "settle window of an applied write");
    settle_profile(class_reg(0, 0), 0, 4'hF, seen);
    expect_equal(seen, WINDOW, "settle window of a refused write");
    settle_profile(LC_REG_SHARED_SIZE, CELLS, 4'hF, seen);
    expect_equal(seen, WINDOW, "settle window of a SHARED_SIZE write");
    settle_profile(LC_REG_CTRL, 1, 4'hF, seen);
    expect_equal(seen, 0, "settle window of a CTRL write");
    write_reg(LC_REG_CTRL, 0);
    repeat (12) @(negedge clk);
  endtask

  // Phase bit: E in the first cycle after reset, then alternating
  logic phase_expected;
  bit   phase_checking;
  always @(negedge clk) begin
    if (phase_checking) begin
      expect_equal(cfg_bus.enq_phase, phase_expected, "cfg.enq_phase");
    end
  end
  always @(posedge clk) begin
    phase_expected <= rst_n ? !phase_expected : 1'b1;
  end

  task automatic pulse(input int which, input int amount = 1);
    clear_events();
    case (which)
      CNT_ENQUEUED:          event_bus.enqueued = 1'b1;
      CNT_DROPPED: begin
        event_bus.dropped    = 1'b1;
        event_bus.drop_class = CLASS_W'(amount);
      end
      CNT_LOSSLESS_DROPS:    event_bus.lossless_drop = 1'b1;
      CNT_DEQUEUED:          event_bus.dequeued = 1'b1;
      CNT_FLUSHED:           event_bus.flushed = 1'b1;
      CNT_STALE_GRANTS:      event_bus.stale_grant = 1'b1;
      CNT_UNEXPECTED_GRANTS: event_bus.unexpected_grant = 1'b1;
      CNT_GRANT_OVERFLOWS:   event_bus.grant_overflow = 1'b1;
      CNT_RELEASE_ERRORS:    event_bus.release_error = 1'b1;
      CNT_PAUSE_ASSERTIONS:  event_bus.pause_rises = (PG_W + 1)'(amount);
      default:               ;
    endcase
  endtask

  task automatic counters();
    write_reg(LC_REG_COMMAND, 1);
    // Each unit counter counts its events, PAUSE_ASSERTIONS by the number
    for (int k = 0; k < CNT_CFG_ERRORS; k++) begin
      @(negedge clk);
      pulse(k, 3);
      @(negedge clk);
      clear_events();
    end
    for (int k = 0; k < CNT_CFG_ERRORS; k++) begin
      read_reg(counter_reg(k), (k == CNT_PAUSE_ASSERTIONS) ? 3 : 1);
    end
    read_reg(LC_REG_CLASS_DROP_BASE + APB_ADDR_W'(4 * (3 % N_CLASSES)), 1);

    // Clear boundary: an event of the write cycle is dropped, the next counts
    apb_access(1'b1, LC_REG_COMMAND, 1, 4'h1);
    // The access cycle has ended; repeat it with events around it
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = LC_REG_COMMAND;
    pwdata = 1;
    pstrb  = 4'h1;
    pulse(CNT_ENQUEUED);
    @(negedge clk);
    penable = 1'b1;
    pulse(CNT_DEQUEUED);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pulse(CNT_FLUSHED);
    @(negedge clk);
    clear_events();
    read_reg(counter_reg(CNT_ENQUEUED), 0);
    read_reg(counter_reg(CNT_DEQUEUED), 0);
    read_reg(counter_reg(CNT_FLUSHED), 1);

    // A write with strobe 0 clears nothing
    write_reg(LC_REG_COMMAND, 1, 4'h0);
    read_reg(counter_reg(CNT_FLUSHED), 1);
  endtask

  task automatic errors_irq();
    write_reg(LC_REG_ERR_STATUS, 32'h1F);
    write_reg(LC_REG_ERR_IRQ_EN, 32'h1 << ERR_RELEASE_BIT);
    // Event in t, bit from t + 1, irq_o from t + 2
    @(negedge clk);
    pulse(CNT_RELEASE_ERRORS);
    expect_equal(irq, 0, "irq_o in t");
    @(negedge clk);
    clear_events();
    expect_equal(irq, 0, "irq_o in t + 1");
    @(negedge clk);
    expect_equal(irq, 1, "irq_o in t + 2");
    read_reg(LC_REG_ERR_STATUS, 32'h1 << ERR_RELEASE_BIT);
    // A masked error leaves irq_o as it is
    @(negedge clk);
    pulse(CNT_GRANT_OVERFLOWS);
    @(negedge clk);
    clear_events();
    read_reg(LC_REG_ERR_STATUS, (32'h1 << ERR_RELEASE_BIT) | 32'h4);
    // irq_o follows the bits as read in the clearing cycle, so it falls one
    // cycle later
    write_reg(LC_REG_ERR_STATUS, 32'h1 << ERR_RELEASE_BIT);
    @(negedge clk);
    expect_equal(irq, 1, "irq_o in the cycle after the clear");
    @(negedge clk);
    expect_equal(irq, 0, "irq_o two cycles after the clear");
    read_reg(LC_REG_ERR_STATUS, 32'h4);
    write_reg(LC_REG_ERR_STATUS, 32'h1F);
    write_reg(LC_REG_ERR_IRQ_EN, 0);
  endtask

  task automatic flush_command();
    logic seen;
    flush_busy = 1'b0;
    write_reg(LC_REG_FLUSH, 32'h0000_0000 | ((N_CLASSES - 1) << 8) | (N_OUTPUTS - 1));
    @(negedge clk);
    expect_equal(flush_bus.start, 1, "flush.start in W + 1");
    expect_equal(flush_bus.out_index, N_OUTPUTS - 1, "flush.out_index");
    expect_equal(flush_bus.class_index, N_CLASSES - 1, "flush.class_index");
    expect_equal(flush_bus.all, 0, "flush.all");
    @(negedge clk);
    expect_equal(flush_bus.start, 0, "flush.start in W + 2");
    flush_busy = 1'b1;
    read_reg(LC_REG_STATUS, 1);
    seen = 1'b0;
    fork
      begin
        write_reg(LC_REG_FLUSH, 32'h0000_1000);
      end
      begin
        repeat (4) begin
          @(negedge clk);
          seen |= flush_bus.start;
        end
      end
    join
    expect_equal(seen, 0, "flush.start of a refused write");
    expect_equal(flush_bus.out_index, N_OUTPUTS - 1, "flush.out_index kept by a refused write");
    flush_busy = 1'b0;
    read_reg(LC_REG_STATUS, 0);
  endtask

  // Random accesses over the map; the bound checker holds the reference
  // configuration, refusal and response rules, and this task cross-checks
  // CFG_ERRORS against the refusals it counts from cfg_error
  longint unsigned rng_state;
  int              refusals_seen;

  always @(posedge clk) begin
    if (rst_n && dut.cfg_error) refusals_seen++;
  end

  function automatic int unsigned next_random(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state >> 33) % range;
  endfunction

  task automatic random_accesses(int count);
    logic [APB_ADDR_W-1:0] address;
    logic [          31:0] data;
    int                    refusals_start;
    rng_state = 64'h9e37_79b9_7f4a_7c15;
    write_reg(LC_REG_COMMAND, 1);
    refusals_start = refusals_seen;
    read_reg(counter_reg(CNT_CFG_ERRORS), 0);
    for (int i = 0; i < count; i++) begin
      unique case (next_random(
          4
      ))
        0: address = class_reg(int'(next_random(N_CLASSES)), 4 * int'(next_random(4)));
        1: address = LC_REG_SHARED_SIZE;
        2: address = APB_ADDR_W'(4 * next_random(1024));
        default: address = class_reg(int'(next_random(N_CLASSES)), 0);
      endcase
      data = (next_random(2) == 0) ?
          32'(next_random(CELLS / N_SOURCES + 2)) : {next_random(65536), 16'(next_random(65536))};
      if (address == LC_REG_COMMAND || address == LC_REG_ERR_STATUS) data = 0;
      flush_busy = next_random(2) == 0;
      apb_access(next_random(3) != 0, address, data, 4'(next_random(16)));
    end
    // Let the error of a refused last write reach refusals_seen
    flush_busy = 1'b0;
    repeat (2) @(negedge clk);
    read_reg(counter_reg(CNT_CFG_ERRORS), refusals_seen - refusals_start);
    if (refusals_seen == refusals_start) fail("no refused write in the random accesses");
    $display("random accesses: %0d, refused: %0d", count, refusals_seen - refusals_start);
  endtask

  initial begin
    cycle          = 0;
    checks         = 0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    free_count     = CNT_W'(CELLS);
    flush_busy     = 1'b0;
    phase_checking = 1'b0;
    refusals_seen  = 0;
    clear_events();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs_all";

    repeat (3) @(negedge clk);
    expect_equal(irq, 0, "irq_o in reset");
    rst_n = 1'b1;
    #1;
    expect_equal(cfg_bus.enq_phase, 1, "cfg.enq_phase in the first cycle after reset");
    phase_checking = 1'b1;

    case (test_name)
      "regs_reset": reset_values();
      "regs_write_read": write_read_all();
      "regs_refusal": refusals();
      "regs_random": random_accesses(4000);
      "regs_all": begin
        reset_values();
        unmapped();
        write_read_all();
        refusals();
        settle_window();
        counters();
        errors_irq();
        flush_command();
        random_accesses(4000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("checks: %0d, cycles: %0d", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
