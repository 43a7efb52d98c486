// =============================================================================
// tb_rz_gate_reset.sv : Netlist reset from unknown flip-flop state
// =============================================================================

module tb_rz_gate_reset;

  timeunit 1ns; timeprecision 10ps;

  // ---------------------------------------------------------------------------
  // Build and datasheet values
  // ---------------------------------------------------------------------------
  localparam int N_PORTS = 4;
  localparam int PORT_W = 2;
  localparam int TAG_W = 6;
  localparam int SLOT_W = 17;
  localparam int REPORT_W = 32;
  localparam int ADDR_W = 12;

  localparam int SLOT_LEN_RESET = 16;
  localparam int ACK_TIMEOUT_RESET = 32;

  // The start command goes out at the boundary of slot ACK_TIMEOUT + 1
  localparam int START_CYCLE = 1 + SLOT_LEN_RESET * (ACK_TIMEOUT_RESET + 1);

  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [ADDR_W-1:0] REG_FRAME_LEN = 12'h014;
  localparam logic [ADDR_W-1:0] REG_GUARD_LEN = 12'h018;
  localparam logic [ADDR_W-1:0] REG_LOOKAHEAD = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_ERR_STATUS = 12'h080;
  localparam logic [ADDR_W-1:0] REG_COMMANDS = 12'h110;
  localparam logic [ADDR_W-1:0] REG_ACKS = 12'h114;
  localparam logic [ADDR_W-1:0] REG_UNMAPPED = 12'hFFC;

  localparam logic [31:0] ID_VALUE = 32'h525A_0100;
  localparam logic [31:0] PARAM_VALUE = 32'h0000_6204;
  localparam logic [2:0] KIND_ARRIVAL = 3'd0;
  localparam logic [2:0] KIND_RESYNC = 3'd3;

  // Greedy frames of 16 slots. The lookahead is written first because each
  // write is checked on its own while the scheduler is disabled, and the reset
  // lookahead of 17 is illegal with K = 16.
  localparam logic [31:0] CTRL_GREEDY_ENABLE = 32'h1;
  localparam logic [31:0] FRAME_LEN = 32'd16;
  localparam logic [31:0] GUARD_LEN = 32'd4;
  localparam logic [31:0] LOOKAHEAD = 32'd5;

  // ---------------------------------------------------------------------------
  // Run plan in cycles after reset
  // ---------------------------------------------------------------------------
  localparam int CLK_PERIOD = 10;
  localparam int CONFIG_CYCLE = 700;
  localparam int TRAFFIC_CYCLE = 720;
  localparam int RUN_CYCLES = 3000;
  localparam int REPORT_GAP = 16;
  localparam int REPORT_LIMIT = 8;
  localparam int ACK_DELAY = 2;
  localparam int ACCESS_COUNT = 11;
  localparam int ERROR_LIMIT = 20;

  // ---------------------------------------------------------------------------
  // Ports of the netlist
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  logic [ ADDR_W-1:0]               paddr;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic [       31:0]               pwdata;
  logic [        3:0]               pstrb;
  logic [        2:0]               pprot;
  wire  [       31:0]               prdata;
  wire                              pready;
  wire                              pslverr;

  logic [N_PORTS-1:0]               s_rep_tvalid;
  wire  [N_PORTS-1:0]               s_rep_tready;
  logic [N_PORTS-1:0][REPORT_W-1:0] s_rep_tdata;
  wire  [N_PORTS-1:0]               rep_resync;

  wire  [N_PORTS-1:0]               grant_valid;
  wire  [N_PORTS-1:0][  PORT_W-1:0] grant_port;
  wire                              slot_start;
  wire  [ SLOT_W-1:0]               slot_count;
  wire                              frame_start;

  wire                              fab_cmd_valid;
  logic                             fab_cmd_ready;
  wire  [N_PORTS-1:0]               fab_cmd_conn_valid;
  wire  [N_PORTS-1:0][  PORT_W-1:0] fab_cmd_conn_output;
  wire  [N_PORTS-1:0]               fab_cmd_in_mask;
  wire  [N_PORTS-1:0]               fab_cmd_out_mask;
  wire  [  TAG_W-1:0]               fab_cmd_tag;
  logic                             fab_ack_valid;
  logic [  TAG_W-1:0]               fab_ack_tag;
  wire                              irq;

  rz_top u_dut (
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
  // Run state
  // ---------------------------------------------------------------------------
  int                  reset_cycles;
  bit                  unknown_data;
  int                  errors = 0;
  int                  edges = 0;
  int                  release_edge = -1;
  int                  run_cycle;
  int                  checked_cycles = 0;
  int                  commands_accepted = 0;
  int                  ack_cycle = -1;
  logic [   TAG_W-1:0] ack_tag;
  int                  grants_seen = 0;
  int                  frames_seen = 0;
  logic [ N_PORTS-1:0] report_taken = '0;
  logic [ N_PORTS-1:0] resync_taken = '0;
  logic [REPORT_W-1:0] taken_report;

  // Register accesses: cycle of the setup phase, direction, address, and the
  // data written or the value expected
  int                  access_cycle          [ACCESS_COUNT];
  bit                  access_write          [ACCESS_COUNT];
  logic [  ADDR_W-1:0] access_addr           [ACCESS_COUNT];
  logic [        31:0] access_data           [ACCESS_COUNT];
  int                  access_now = -1;

  task automatic plan_access(int index, int cycle, bit write, logic [ADDR_W-1:0] addr,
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
    plan_access(3, CONFIG_CYCLE - 8, 1'b0, REG_COMMANDS, 32'h1);
    plan_access(4, CONFIG_CYCLE - 6, 1'b0, REG_ACKS, 32'h1);
    plan_access(5, CONFIG_CYCLE - 4, 1'b0, REG_ERR_STATUS, 32'h0);
    plan_access(6, CONFIG_CYCLE, 1'b1, REG_LOOKAHEAD, LOOKAHEAD);
    plan_access(7, CONFIG_CYCLE + 2, 1'b1, REG_GUARD_LEN, GUARD_LEN);
    plan_access(8, CONFIG_CYCLE + 4, 1'b1, REG_FRAME_LEN, FRAME_LEN);
    plan_access(9, CONFIG_CYCLE + 6, 1'b1, REG_CTRL, CTRL_GREEDY_ENABLE);
    plan_access(10, RUN_CYCLES - 4, 1'b0, REG_ERR_STATUS, 32'h0);
  endtask

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_LIMIT)
      $display("ERROR cycle %0d after reset (edge %0d): %s", run_cycle, edges, text);
  endfunction

  // Every bit of a control output must be 0 or 1
  function automatic void expect_known(string name, logic [31:0] value, int width);
    for (int b = 0; b < width; b++) begin
      if (value[b] !== 1'b0 && value[b] !== 1'b1)
        fail($sformatf("%s bit %0d is %b", name, b, value[b]));
    end
  endfunction

  function automatic void expect_value(string name, logic [31:0] value, logic [31:0] expected);
    if (value !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", name, value, expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Input drive
  // ---------------------------------------------------------------------------
  // With +UNKNOWN_DATA the data inputs are X while their qualifier is low, as
  // a line card, APB requester or fabric driver may leave them.
  function automatic logic [31:0] idle_data();
    return unknown_data ? 32'hxxxx_xxxx : 32'h0;
  endfunction

  function automatic logic [REPORT_W-1:0] report(logic [2:0] kind, int port, int value);
    return {kind, 4'h0, 8'(port), 17'(value)};
  endfunction

  task automatic drive_apb(int cycle);
    psel       = 1'b0;
    penable    = 1'b0;
    paddr      = ADDR_W'(idle_data());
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

  // A report is held until it is taken, and the next one goes out at the next
  // report gap
  task automatic drive_reports(int cycle);
    for (int i = 0; i < N_PORTS; i++) begin
      if (report_taken[i]) begin
        s_rep_tvalid[i] = 1'b0;
        s_rep_tdata[i]  = REPORT_W'(idle_data());
        report_taken[i] = 1'b0;
      end
      if (cycle == 0) begin
        s_rep_tvalid[i] = 1'b1;
        s_rep_tdata[i]  = report(KIND_RESYNC, 0, 0);
      end
      if (cycle >= TRAFFIC_CYCLE && (cycle - TRAFFIC_CYCLE) % REPORT_GAP == 0 && !s_rep_tvalid[i]) begin
        s_rep_tvalid[i] = 1'b1;
        s_rep_tdata[i]  = report(KIND_ARRIVAL, (i + cycle / REPORT_GAP) % N_PORTS, 1);
      end
    end
    if (cycle == REPORT_LIMIT && resync_taken != '1) begin
      fail($sformatf("resync reports not accepted within %0d cycles", REPORT_LIMIT));
      s_rep_tvalid = '0;
    end
  endtask

  task automatic drive_fabric(int cycle);
    fab_ack_valid = 1'b0;
    fab_ack_tag   = TAG_W'(idle_data());
    if (cycle == ack_cycle) begin
      fab_ack_valid = 1'b1;
      fab_ack_tag   = ack_tag;
    end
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
      expect_known("s_rep_tready_o", 32'(s_rep_tready), N_PORTS);
      expect_known("rep_resync_o", 32'(rep_resync), N_PORTS);
      expect_known("grant_valid_o", 32'(grant_valid), N_PORTS);
      expect_known("slot_start_o", 32'(slot_start), 1);
      expect_known("slot_count_o", 32'(slot_count), SLOT_W);
      expect_known("frame_start_o", 32'(frame_start), 1);
      expect_known("fab_cmd_valid_o", 32'(fab_cmd_valid), 1);
      expect_known("irq_o", 32'(irq), 1);
      expect_known("pready_o", 32'(pready), 1);
      expect_known("pslverr_o", 32'(pslverr), 1);

      // Data outputs under their qualifiers
      for (int i = 0; i < N_PORTS; i++) begin
        if (grant_valid[i] === 1'b1)
          expect_known($sformatf("grant_port_o[%0d]", i), 32'(grant_port[i]), PORT_W);
      end
      if (fab_cmd_valid === 1'b1) begin
        expect_known("fab_cmd_conn_valid_o", 32'(fab_cmd_conn_valid), N_PORTS);
        expect_known("fab_cmd_in_mask_o", 32'(fab_cmd_in_mask), N_PORTS);
        expect_known("fab_cmd_out_mask_o", 32'(fab_cmd_out_mask), N_PORTS);
        expect_known("fab_cmd_tag_o", 32'(fab_cmd_tag), TAG_W);
        for (int i = 0; i < N_PORTS; i++) begin
          if (fab_cmd_conn_valid[i] === 1'b1)
            expect_known($sformatf("fab_cmd_conn_output_o[%0d]", i), 32'(fab_cmd_conn_output[i]),
                         PORT_W);
        end
      end
      if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0)
        expect_known("prdata_o", prdata, 32);

      // Values while rst_ni is low
      if (rst_n === 1'b0) begin
        expect_value("s_rep_tready_o in reset", 32'(s_rep_tready), 32'h0);
        expect_value("grant_valid_o in reset", 32'(grant_valid), 32'h0);
        expect_value("slot_start_o in reset", 32'(slot_start), 32'h0);
        expect_value("frame_start_o in reset", 32'(frame_start), 32'h0);
        expect_value("fab_cmd_valid_o in reset", 32'(fab_cmd_valid), 32'h0);
        expect_value("irq_o in reset", 32'(irq), 32'h0);
        expect_value("pready_o in reset", 32'(pready), 32'h1);
        expect_value("prdata_o in reset", prdata, 32'h0);
      end
    end

    if (run_cycle >= 0) begin
      // Time base
      if (run_cycle >= 1 && (run_cycle - 1) % SLOT_LEN_RESET == 0) begin
        expect_value("slot_start_o at a boundary", 32'(slot_start), 32'h1);
        expect_value("slot_count_o at a boundary", 32'(slot_count),
                     32'((run_cycle - 1) / SLOT_LEN_RESET));
      end else begin
        expect_value("slot_start_o between boundaries", 32'(slot_start), 32'h0);
      end
      expect_value("irq_o with no interrupt enabled", 32'(irq), 32'h0);
      expect_value("pready_o", 32'(pready), 32'h1);
      if (run_cycle <= CONFIG_CYCLE + 8) begin
        expect_value("frame_start_o while disabled", 32'(frame_start), 32'h0);
        expect_value("grant_valid_o while disabled", 32'(grant_valid), 32'h0);
      end
      if (frame_start === 1'b1) frames_seen++;
      for (int i = 0; i < N_PORTS; i++) if (grant_valid[i] === 1'b1) grants_seen++;

      // Reports and resynchronization
      for (int i = 0; i < N_PORTS; i++) begin
        if (resync_taken[i])
          expect_value($sformatf("rep_resync_o[%0d] after its resync report", i),
                       32'(rep_resync[i]), 32'h0);
        else
          expect_value($sformatf("rep_resync_o[%0d] before its resync report", i),
                       32'(rep_resync[i]), 32'h1);
        if (s_rep_tvalid[i] === 1'b1 && s_rep_tready[i] === 1'b1) begin
          report_taken[i] = 1'b1;
          taken_report = s_rep_tdata[i];
          if (taken_report[31:29] == KIND_RESYNC) resync_taken[i] = 1'b1;
        end
      end

      // Fabric commands
      if (fab_cmd_valid === 1'b1) begin
        if (commands_accepted == 0) begin
          expect_value("start command cycle", 32'(run_cycle), 32'(START_CYCLE));
          expect_value("start command tag", 32'(fab_cmd_tag), 32'h0);
          expect_value("start command connections", 32'(fab_cmd_conn_valid), 32'h0);
          expect_value("start command input mask", 32'(fab_cmd_in_mask), 32'hF);
          expect_value("start command output mask", 32'(fab_cmd_out_mask), 32'hF);
        end else if (run_cycle <= CONFIG_CYCLE + 8) begin
          fail("a second fabric command with no change pending");
        end
        if (fab_cmd_ready === 1'b1) begin
          commands_accepted++;
          ack_cycle = run_cycle + ACK_DELAY;
          ack_tag   = fab_cmd_tag;
        end
      end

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
    $display("tb_rz_gate_reset: N = %0d, reset for %0d cycle(s), %s idle data", N_PORTS,
             reset_cycles, unknown_data ? "unknown" : "zero");
    plan_accesses();

    // Reset
    rst_n         = 1'b0;
    s_rep_tvalid  = '0;
    s_rep_tdata   = {N_PORTS{REPORT_W'(idle_data())}};
    fab_cmd_ready = 1'b1;
    fab_ack_valid = 1'b0;
    fab_ack_tag   = TAG_W'(idle_data());
    drive_apb(-1);
    repeat (reset_cycles) @(posedge clk);
    #1;
    rst_n        = 1'b1;
    release_edge = edges;

    // Start-up, then greedy frames under traffic
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      drive_apb(cycle);
      drive_reports(cycle);
      drive_fabric(cycle);
      @(posedge clk);
      #1;
    end

    $display("tb_rz_gate_reset: %0d cycles checked, %0d commands, %0d frames, %0d grants",
             checked_cycles, commands_accepted, frames_seen, grants_seen);
    if (commands_accepted < 2) fail("no fabric command after the start command");
    if (frames_seen == 0 || grants_seen == 0) fail("no frame or no grant after enabling");
    if (errors != 0) $fatal(1, "tb_rz_gate_reset: %0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
