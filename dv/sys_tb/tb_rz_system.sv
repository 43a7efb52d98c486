// =============================================================================
// tb_rz_system.sv : Scheduler with four line-card managers and a fabric
// =============================================================================

module tb_rz_system;

  import rz_sys_pkg::*;
  import rz_tb_pkg::CLK_PERIOD;
  import rz_tb_pkg::cfg_t;
  import rz_tb_pkg::cfg_reset_value;
  import rz_tb_pkg::cfg_write;
  import rz_tb_pkg::hash_name;

  timeunit 1ns; timeprecision 100ps;

  parameter int N_PORTS = 4;

  localparam int N_CLASSES = 8;
  localparam int N_SOURCES = 4;
  localparam int CELLS = 1024;
  localparam int PORT_W = $clog2(N_PORTS);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int N_PGS = N_SOURCES * N_CLASSES;
  localparam int N_QUEUES = N_PORTS * N_CLASSES;
  localparam int SCHEDULER = N_PORTS;
  localparam int N_TARGETS = N_PORTS + 1;

  // Scheduler settings of every test
  localparam int SLOT_LEN = 16;
  localparam int FRAME_LEN = 8;
  localparam int GUARD_LEN = 3;
  localparam int LOOKAHEAD = 5;
  localparam int SERVICE_CAP = 8;
  localparam int THRESHOLD = 2;
  localparam int AGE_LIMIT = 64;

  // Traffic phases in slots, and the drain limit
  localparam int UNIFORM_SLOTS = 8000;
  localparam int INCAST_SLOTS = 4000;
  localparam int MIXED_SLOTS = 8000;
  localparam int DRAIN_LIMIT_SLOTS = 3000;
  localparam int IDLE_CHECK_SLOTS = 4 * FRAME_LEN;
  localparam real UNIFORM_LOAD = 0.8;

  // Flush test: under incast, one queue and then the whole incast output on
  // cards in turn, and under uniform load the whole output that a card is
  // connected to, so that a grant can follow the flush before its discard
  // report. The wait for FLUSH_BUSY to fall is limited to two cycles per
  // buffer cell, as a flush takes one D cycle per cell.
  localparam int FLUSH_INCAST_ROUNDS = 2;
  localparam int FLUSH_UNIFORM_ROUNDS = 4;
  localparam int FLUSH_GAP_SLOTS = 120;
  localparam int FLUSH_BUSY_LIMIT_CYCLES = 2 * CELLS;

  // Manager reset test: reset length in cycles, the longest wait for a
  // moment with cells counted and addresses held, and the traffic before and
  // after the reset
  localparam int MANAGER_RESET_CYCLES = 5;
  localparam int RESET_WAIT_LIMIT_SLOTS = 500;
  localparam int RESET_TRAFFIC_SLOTS = 1000;

  // Acknowledgment stalls: bursts of late acknowledgments between stretches
  // in time. A late delay reaches past the guard and stays below the
  // acknowledgment timeout.
  localparam int STALL_BURSTS = 6;
  localparam int STALL_BURST_SLOTS = 120;
  localparam int STALL_CALM_SLOTS = 300;
  localparam int STALL_DELAY_MIN = GUARD_LEN - 1;
  localparam int STALL_DELAY_MAX = 3 * GUARD_LEN;
  localparam int STALL_CHAIN = 4;
  localparam int STALL_CHAIN_EXTRA = 2 * GUARD_LEN;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_PORTS-1:0] card_rst_n = '1;
  logic [N_PORTS-1:0] manager_rst_n;

  assign manager_rst_n = {N_PORTS{rst_n}} & card_rst_n;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // APB bus, one select per block, scheduler last
  logic                [         11:0]               paddr;
  logic                [N_TARGETS-1:0]               psel;
  logic                                              penable;
  logic                                              pwrite;
  logic                [         31:0]               pwdata;
  logic                [          3:0]               pstrb;
  logic                [          2:0]               pprot;
  logic                [N_TARGETS-1:0][        31:0] prdata;
  logic                [N_TARGETS-1:0]               pready;
  logic                [N_TARGETS-1:0]               pslverr;

  // Reports, grants and time base
  logic                [  N_PORTS-1:0]               rep_tvalid;
  logic                [  N_PORTS-1:0]               rep_tready;
  logic                [  N_PORTS-1:0][        31:0] rep_tdata;
  logic                [  N_PORTS-1:0]               rep_resync;
  logic                [  N_PORTS-1:0]               grant_valid;
  logic                [  N_PORTS-1:0][  PORT_W-1:0] grant_port;
  logic                                              slot_start;
  logic                [         16:0]               slot_count;
  logic                                              frame_start;
  logic                                              scheduler_irq;

  // Fabric
  logic                                              fab_cmd_valid;
  logic                                              fab_cmd_ready;
  logic                [  N_PORTS-1:0]               fab_cmd_conn_valid;
  logic                [  N_PORTS-1:0][  PORT_W-1:0] fab_cmd_conn_output;
  logic                [  N_PORTS-1:0]               fab_cmd_in_mask;
  logic                [  N_PORTS-1:0]               fab_cmd_out_mask;
  logic                [          5:0]               fab_cmd_tag;
  logic                                              fab_ack_valid;
  logic                [          5:0]               fab_ack_tag;
  logic                [  N_PORTS-1:0]               send_valid;
  logic                [  N_PORTS-1:0][  PORT_W-1:0] send_port;
  cfg_t                                              active_cfg;

  // Line-card datapath
  logic                [  N_PORTS-1:0]               enq_tvalid;
  logic                [  N_PORTS-1:0]               enq_tready;
  logic                [  N_PORTS-1:0][  PORT_W-1:0] enq_output;
  logic                [  N_PORTS-1:0][ CLASS_W-1:0] enq_class;
  logic                [  N_PORTS-1:0][SOURCE_W-1:0] enq_source;
  logic                [  N_PORTS-1:0]               rsp_valid;
  logic                [  N_PORTS-1:0]               rsp_drop;
  logic                [  N_PORTS-1:0][         2:0] rsp_reason;
  logic                [  N_PORTS-1:0][  ADDR_W-1:0] rsp_addr;
  logic                [  N_PORTS-1:0][   N_PGS-1:0] pause;
  logic                [  N_PORTS-1:0]               deq_valid;
  logic                [  N_PORTS-1:0][  ADDR_W-1:0] deq_addr;
  logic                [  N_PORTS-1:0][  PORT_W-1:0] deq_output;
  logic                [  N_PORTS-1:0][ CLASS_W-1:0] deq_class;
  logic                [  N_PORTS-1:0][SOURCE_W-1:0] deq_source;
  logic                [  N_PORTS-1:0][        16:0] deq_stamp;
  logic                [  N_PORTS-1:0]               deq_discard;
  logic                [  N_PORTS-1:0]               rel_tvalid;
  logic                [  N_PORTS-1:0]               rel_tready;
  logic                [  N_PORTS-1:0][  ADDR_W-1:0] rel_addr;
  logic                [  N_PORTS-1:0]               card_irq;
  logic                [  N_PORTS-1:0]               reg_access;

  rz_sys_env                                         shared;
  rz_tb_pkg::rz_tb_env                               fabric_env;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  rz_top #(
      .N_PORTS(N_PORTS)
  ) u_scheduler (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .paddr_i              (paddr),
      .psel_i               (psel[SCHEDULER]),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pprot_i              (pprot),
      .prdata_o             (prdata[SCHEDULER]),
      .pready_o             (pready[SCHEDULER]),
      .pslverr_o            (pslverr[SCHEDULER]),
      .s_rep_tvalid_i       (rep_tvalid),
      .s_rep_tready_o       (rep_tready),
      .s_rep_tdata_i        (rep_tdata),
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
      .irq_o                (scheduler_irq)
  );

  // ---------------------------------------------------------------------------
  // Line cards: manager and datapath model per input
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_card
    assign reg_access[i] = psel[i] && penable && pready[i];

    rz_lc_top #(
        .N_OUTPUTS(N_PORTS),
        .N_CLASSES(N_CLASSES),
        .N_SOURCES(N_SOURCES),
        .CELLS    (CELLS)
    ) u_manager (
        .clk_i             (clk),
        .rst_ni            (manager_rst_n[i]),
        .paddr_i           (paddr),
        .psel_i            (psel[i]),
        .penable_i         (penable),
        .pwrite_i          (pwrite),
        .pwdata_i          (pwdata),
        .pstrb_i           (pstrb),
        .pprot_i           (pprot),
        .prdata_o          (prdata[i]),
        .pready_o          (pready[i]),
        .pslverr_o         (pslverr[i]),
        .s_enq_tvalid_i    (enq_tvalid[i]),
        .s_enq_tready_o    (enq_tready[i]),
        .s_enq_output_i    (enq_output[i]),
        .s_enq_class_i     (enq_class[i]),
        .s_enq_source_i    (enq_source[i]),
        .m_enq_rsp_valid_o (rsp_valid[i]),
        .m_enq_rsp_drop_o  (rsp_drop[i]),
        .m_enq_rsp_reason_o(rsp_reason[i]),
        .m_enq_rsp_addr_o  (rsp_addr[i]),
        .pause_o           (pause[i]),
        .grant_valid_i     (grant_valid[i]),
        .grant_port_i      (grant_port[i]),
        .slot_start_i      (slot_start),
        .slot_count_i      (slot_count),
        .m_deq_valid_o     (deq_valid[i]),
        .m_deq_addr_o      (deq_addr[i]),
        .m_deq_output_o    (deq_output[i]),
        .m_deq_class_o     (deq_class[i]),
        .m_deq_source_o    (deq_source[i]),
        .m_deq_stamp_o     (deq_stamp[i]),
        .m_deq_discard_o   (deq_discard[i]),
        .s_rel_tvalid_i    (rel_tvalid[i]),
        .s_rel_tready_o    (rel_tready[i]),
        .s_rel_addr_i      (rel_addr[i]),
        .m_rep_tvalid_o    (rep_tvalid[i]),
        .m_rep_tready_i    (rep_tready[i]),
        .m_rep_tdata_o     (rep_tdata[i]),
        .rep_resync_i      (rep_resync[i]),
        .irq_o             (card_irq[i])
    );

    rz_sys_line_card #(
        .N_OUTPUTS(N_PORTS),
        .N_CLASSES(N_CLASSES),
        .N_SOURCES(N_SOURCES),
        .CELLS    (CELLS),
        .INDEX    (i)
    ) u_datapath (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .manager_rst_ni(manager_rst_n[i]),
        .reg_access_i  (reg_access[i]),
        .reg_write_i   (pwrite),
        .reg_addr_i    (paddr),
        .reg_wdata_i   (pwdata),
        .reg_rdata_i   (prdata[i]),
        .s_enq_tvalid_o(enq_tvalid[i]),
        .s_enq_tready_i(enq_tready[i]),
        .s_enq_output_o(enq_output[i]),
        .s_enq_class_o (enq_class[i]),
        .s_enq_source_o(enq_source[i]),
        .rsp_valid_i   (rsp_valid[i]),
        .rsp_drop_i    (rsp_drop[i]),
        .rsp_reason_i  (rsp_reason[i]),
        .rsp_addr_i    (rsp_addr[i]),
        .pause_i       (pause[i]),
        .grant_valid_i (grant_valid[i]),
        .grant_port_i  (grant_port[i]),
        .slot_start_i  (slot_start),
        .slot_count_i  (slot_count),
        .deq_valid_i   (deq_valid[i]),
        .deq_addr_i    (deq_addr[i]),
        .deq_output_i  (deq_output[i]),
        .deq_class_i   (deq_class[i]),
        .deq_source_i  (deq_source[i]),
        .deq_stamp_i   (deq_stamp[i]),
        .deq_discard_i (deq_discard[i]),
        .s_rel_tvalid_o(rel_tvalid[i]),
        .s_rel_tready_i(rel_tready[i]),
        .s_rel_addr_o  (rel_addr[i]),
        .send_valid_o  (send_valid[i]),
        .send_port_o   (send_port[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Fabric, APB requester and scheduler occupancy model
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

  rz_sys_apb #(
      .N_TARGETS(N_TARGETS)
  ) u_apb (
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

  rz_sys_occupancy #(
      .N_PORTS(N_PORTS)
  ) u_occupancy (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .manager_rst_ni(manager_rst_n),
      .tvalid_i      (rep_tvalid),
      .tready_i      (rep_tready),
      .tdata_i       (rep_tdata),
      .resync_i      (rep_resync),
      .grant_valid_i (grant_valid),
      .grant_port_i  (grant_port)
  );

  always @(posedge clk) shared.cycle++;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic write_reg(int target, logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    u_apb.access(target, 1'b1, addr, data, rdata, slverr);
    if (slverr) shared.fail($sformatf("block %0d: write of 0x%03h raised pslverr", target, addr));
    if (target == SCHEDULER) active_cfg = cfg_write(active_cfg, addr, data, 4'hF);
  endtask

  task automatic read_reg(int target, logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.access(target, 1'b0, addr, 32'd0, data, slverr);
    if (slverr) shared.fail($sformatf("block %0d: read of 0x%03h raised pslverr", target, addr));
  endtask

  task automatic expect_reg(int target, logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read_reg(target, addr, data);
    if (data !== expected)
      shared.fail($sformatf("%s reads 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  task automatic wait_slots(int slots);
    for (int s = 0; s < slots; s++) begin
      do @(posedge clk); while (slot_start !== 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] class_ctrl(int class_index);
    logic strict;
    strict = class_index == N_CLASSES - 1;
    if (class_lossless(class_index))
      return {16'd0, 8'(LOSSLESS_WEIGHT), 4'(LOSSLESS_ALPHA), 4'b0001};
    return {16'd0, 8'(LOSSY_WEIGHT), 4'(LOSSY_ALPHA), 2'b00, strict, 1'b0};
  endfunction

  // The reservation check refuses any MIN or HEADROOM while SHARED_SIZE
  // still covers the whole buffer, so the pool is shrunk first and the
  // lossless classes are marked last. After a reset of the manager alone
  // its error bits may already be set by grants of the old counts.
  task automatic configure_card(int card, bit check_errors = 1);
    expect_reg(card, LC_ID, LC_ID_VALUE, $sformatf("manager %0d ID", card));
    write_reg(card, LC_SHARED_SIZE, SHARED_SIZE);
    for (int c = 0; c < N_CLASSES; c++) begin
      write_reg(card, lc_class_addr(c, CLASS_MIN), class_lossless(c) ? LOSSLESS_MIN : LOSSY_MIN);
      if (class_lossless(c)) begin
        write_reg(card, lc_class_addr(c, CLASS_HEADROOM), LOSSLESS_HEADROOM);
        write_reg(card, lc_class_addr(c, CLASS_XON_DELTA), LOSSLESS_XON_DELTA);
      end
    end
    for (int c = N_CLASSES - 1; c >= 0; c--)
      write_reg(card, lc_class_addr(c, CLASS_CTRL), class_ctrl(c));
    write_reg(card, LC_CTRL, 32'd1);
    expect_reg(card, LC_SHARED_SIZE, SHARED_SIZE, $sformatf("manager %0d SHARED_SIZE", card));
    for (int c = 0; c < N_CLASSES; c++) begin
      expect_reg(card, lc_class_addr(c, CLASS_CTRL), class_ctrl(c), $sformatf(
                 "manager %0d CLASS_CTRL of class %0d", card, c));
      if (class_lossless(c))
        expect_reg(card, lc_class_addr(c, CLASS_HEADROOM), LOSSLESS_HEADROOM, $sformatf(
                   "manager %0d HEADROOM of class %0d", card, c));
    end
    if (check_errors)
      expect_reg(card, LC_ERR_STATUS, 32'd0, $sformatf("manager %0d ERR_STATUS after setup", card));
  endtask

  // Guard and lookahead go before the frame length, so that every shadow
  // set on the way is legal
  task automatic configure_scheduler(int mode);
    logic [31:0] ctrl;
    cfg_t        wanted;
    expect_reg(SCHEDULER, rz_tb_pkg::REG_ID, rz_tb_pkg::ID_VALUE, "scheduler ID");
    write_reg(SCHEDULER, rz_tb_pkg::REG_SLOT_LEN, SLOT_LEN);
    write_reg(SCHEDULER, rz_tb_pkg::REG_GUARD_LEN, GUARD_LEN);
    write_reg(SCHEDULER, rz_tb_pkg::REG_LOOKAHEAD, LOOKAHEAD);
    write_reg(SCHEDULER, rz_tb_pkg::REG_FRAME_LEN, FRAME_LEN);
    write_reg(SCHEDULER, rz_tb_pkg::REG_SERVICE_CAP, SERVICE_CAP);
    write_reg(SCHEDULER, rz_tb_pkg::REG_THRESHOLD, THRESHOLD);
    write_reg(SCHEDULER, rz_tb_pkg::REG_AGE_LIMIT, AGE_LIMIT);
    ctrl = {28'd0, 1'b0, 2'(mode), 1'b1};
    write_reg(SCHEDULER, rz_tb_pkg::REG_CTRL, ctrl);
    wanted = active_cfg;
    if (!rz_tb_pkg::cfg_legal(wanted, N_PORTS)) shared.fail("scheduler settings are not legal");
    repeat (4) @(posedge clk);
    expect_reg(SCHEDULER, rz_tb_pkg::REG_CTRL + rz_tb_pkg::ACT_OFFSET, ctrl, "scheduler ACT_CTRL");
    expect_reg(SCHEDULER, rz_tb_pkg::REG_FRAME_LEN + rz_tb_pkg::ACT_OFFSET, FRAME_LEN,
               "scheduler ACT_FRAME_LEN");
    expect_reg(SCHEDULER, rz_tb_pkg::REG_ERR_STATUS, 32'd0, "scheduler ERR_STATUS after setup");
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  function automatic void set_traffic(real load, int hotspot, int hotspot_percent);
    shared.traffic = '{load: load, hotspot: hotspot, hotspot_percent: hotspot_percent};
    shared.sources_on = 1;
    shared.window_open = 1;
  endfunction

  function automatic void stop_traffic();
    shared.sources_on  = 0;
    shared.window_open = 0;
  endfunction

  task automatic run_traffic(rz_tb_pkg::rz_tb_rng rng);
    // Uniform load below the line rate
    set_traffic(UNIFORM_LOAD, -1, 0);
    wait_slots(UNIFORM_SLOTS);

    // Every source of every card sends to one output
    set_traffic(1.2, rng.below(N_PORTS), 100);
    $display("tb_rz_system: incast to output %0d", shared.traffic.hotspot);
    wait_slots(INCAST_SLOTS);

    // Uniform load above the line rate with a partial hotspot
    set_traffic(1.1, rng.below(N_PORTS), 30);
    wait_slots(MIXED_SLOTS);
    stop_traffic();
  endtask

  task automatic drain();
    int slots;
    slots = 0;
    while (!shared.system_idle() && slots < DRAIN_LIMIT_SLOTS) begin
      wait_slots(1);
      slots++;
    end
    if (!shared.system_idle()) begin
      shared.fail($sformatf("system not idle %0d slots after the sources stopped", slots));
      for (int i = 0; i < N_PORTS; i++) begin
        for (int j = 0; j < N_PORTS; j++) begin
          if (shared.occupancy[i][j] != 0 || shared.queued[i][j] != 0)
            $display(
                "  VOQ (%0d, %0d): scheduler counts %0d, %0d of them stale, line card queues %0d",
                i,
                j,
                shared.occupancy[i][j],
                shared.stale[i][j],
                shared.queued[i][j]
            );
        end
      end
    end
    $display("tb_rz_system: drained in %0d slots", slots);

    // No grant may follow once every count is zero
    wait_slots(IDLE_CHECK_SLOTS);
    if (!shared.system_idle()) shared.fail("activity after the system went idle");
  endtask

  // ---------------------------------------------------------------------------
  // Flush under traffic
  // ---------------------------------------------------------------------------
  // The class of the output that holds the most cells on the card
  function automatic int fullest_class(int card, int output_port);
    int best;
    best = 0;
    for (int c = 1; c < N_CLASSES; c++) begin
      if (shared.queued_class[card][output_port][c] > shared.queued_class[card][output_port][best])
        best = c;
    end
    return best;
  endfunction

  // The datapath model judges every STATUS read against the flush it saw
  task automatic flush(int card, int output_port, int class_index, bit all);
    logic   [31:0] status;
    longint        started;
    write_reg(card, LC_FLUSH, {19'd0, all, 1'b0, 3'(class_index), 8'(output_port)});
    started = shared.cycle;
    do begin
      read_reg(card, LC_STATUS, status);
      if (shared.cycle - started > FLUSH_BUSY_LIMIT_CYCLES) begin
        shared.fail($sformatf(
                    "manager %0d: FLUSH_BUSY still set %0d cycles after the flush write",
                    card,
                    shared.cycle - started
                    ));
        break;
      end
    end while (status[0]);
    repeat (4) @(posedge clk);
    if (shared.flush_running[card])
      shared.fail($sformatf("manager %0d: FLUSH_BUSY fell with cells of the flush left", card));
  endtask

  task automatic run_flushes(rz_tb_pkg::rz_tb_rng rng);
    int hotspot;
    int card;
    set_traffic(UNIFORM_LOAD, -1, 0);
    wait_slots(FLUSH_GAP_SLOTS);

    // Incast fills the queues of one output, which are then flushed while
    // their cells keep arriving
    hotspot = rng.below(N_PORTS);
    set_traffic(1.2, hotspot, 100);
    $display("tb_rz_system: incast to output %0d", hotspot);
    for (int round = 0; round < FLUSH_INCAST_ROUNDS; round++) begin
      wait_slots(FLUSH_GAP_SLOTS);
      card = (2 * round) % N_PORTS;
      flush(card, hotspot, fullest_class(card, hotspot), 1'b0);
      wait_slots(FLUSH_GAP_SLOTS);
      card = (2 * round + 1) % N_PORTS;
      flush(card, hotspot, 0, 1'b1);
    end

    set_traffic(UNIFORM_LOAD, -1, 0);
    for (int round = 0; round < FLUSH_UNIFORM_ROUNDS; round++) begin
      wait_slots(FLUSH_GAP_SLOTS);
      card = round % N_PORTS;
      flush(card, fabric_env.phys_valid[card] ? fabric_env.phys_output[card] : rng.below(N_PORTS),
            0, 1'b1);
    end
    wait_slots(FLUSH_GAP_SLOTS);
    stop_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // Reset of one manager under traffic
  // ---------------------------------------------------------------------------
  function automatic int counted_for(int card);
    int total;
    total = 0;
    for (int j = 0; j < N_PORTS; j++) total += shared.occupancy[card][j];
    return total;
  endfunction

  // The reset starts in the cycle after one in which no report of the card
  // waits for tready, so that no report is withdrawn, with cells counted at
  // the scheduler and addresses held by the datapath. The values of a cycle
  // are taken at its falling edge.
  task automatic reset_manager(int card);
    int waited;
    waited = 0;
    forever begin
      @(negedge clk);
      if (slot_start === 1'b1) waited++;
      if (counted_for(
              card
          ) > 0 && shared.held[card] > 0 && !(rep_tvalid[card] && !rep_tready[card]))
        break;
      if (waited >= RESET_WAIT_LIMIT_SLOTS) begin
        shared.fail($sformatf("manager %0d: no moment with cells counted and addresses held", card
                    ));
        break;
      end
    end
    @(posedge clk);
    card_rst_n[card] <= 1'b0;
    repeat (MANAGER_RESET_CYCLES) @(posedge clk);
    card_rst_n[card] <= 1'b1;
    @(posedge clk);
    configure_card(card, 1'b0);
  endtask

  task automatic run_manager_reset(rz_tb_pkg::rz_tb_rng rng);
    set_traffic(UNIFORM_LOAD, -1, 0);
    wait_slots(RESET_TRAFFIC_SLOTS);
    shared.reset_card = rng.below(N_PORTS);
    reset_manager(shared.reset_card);
    wait_slots(RESET_TRAFFIC_SLOTS);
    stop_traffic();
  endtask

  // rep_resync_o rises only at the scheduler's own reset
  always @(posedge clk) begin
    if (rst_n === 1'b1 && shared.synced && rep_resync !== '0)
      shared.fail($sformatf("rep_resync_o reads %b after every input resynchronized", rep_resync));
    if (rst_n === 1'b1 && rep_resync === '0) shared.synced = 1;
  end

  // ---------------------------------------------------------------------------
  // Acknowledgment stalls
  // ---------------------------------------------------------------------------
  // Acknowledgments in time come in the slot of the command or the next one,
  // which is in time for a guard of three slots
  function automatic void acks_in_time();
    fabric_env.ack_delay_min = 0;
    fabric_env.ack_delay_max = GUARD_LEN - 2;
  endfunction

  task automatic run_ack_stalls();
    set_traffic(UNIFORM_LOAD, -1, 0);
    wait_slots(STALL_CALM_SLOTS);
    for (int burst = 0; burst < STALL_BURSTS; burst++) begin
      // Every acknowledgment late by a random number of slots, or a chain of
      // commands late by the same amount past the guard
      if (burst % 2 == 0) begin
        fabric_env.ack_delay_min = STALL_DELAY_MIN;
        fabric_env.ack_delay_max = STALL_DELAY_MAX;
      end else begin
        fabric_env.late_count = STALL_CHAIN;
        fabric_env.late_extra = STALL_CHAIN_EXTRA;
      end
      wait_slots(STALL_BURST_SLOTS);
      acks_in_time();
      fabric_env.late_count = 0;
      wait_slots(STALL_CALM_SLOTS);
    end
    stop_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic check_cards();
    logic   [31:0] data;
    logic   [31:0] status;
    longint        expected;
    for (int card = 0; card < N_PORTS; card++) begin
      status = '0;
      status[LC_ERR_UNEXPECTED_GRANT] = shared.per_card_unexpected[card] > 0;
      status[LC_ERR_RELEASE] = shared.per_card_release_errors[card] > 0;
      expect_reg(card, LC_ERR_STATUS, status, $sformatf("manager %0d ERR_STATUS", card));
      expect_reg(card, LC_FREE_CELLS, CELLS, $sformatf("manager %0d FREE_CELLS", card));
      expect_reg(card, LC_SHARED_USED, 32'd0, $sformatf("manager %0d SHARED_USED", card));
      expect_reg(card, LC_STATUS, 32'd0, $sformatf("manager %0d STATUS", card));
      for (int q = 0; q < N_QUEUES; q++) begin
        write_reg(card, LC_QUEUE_INDEX, q);
        expect_reg(card, LC_QUEUE_LENGTH, 32'd0, $sformatf("manager %0d QUEUE_LENGTH %0d", card, q
                   ));
      end
      for (int k = 0; k < LC_COUNTER_COUNT; k++) begin
        read_reg(card, lc_counter_addr(k), data);
        case (k)
          LC_ENQUEUED:          expected = shared.per_card_admitted[card];
          LC_DROPPED:           expected = shared.per_card_dropped[card];
          LC_DEQUEUED:          expected = shared.per_card_descriptors[card];
          LC_FLUSHED:           expected = shared.per_card_flushed[card];
          LC_STALE_GRANTS:      expected = shared.per_card_stale[card];
          LC_UNEXPECTED_GRANTS: expected = shared.per_card_unexpected[card];
          LC_RELEASE_ERRORS:    expected = shared.per_card_release_errors[card];
          LC_PAUSE_ASSERTIONS: begin
            $display("RESULT manager_%0d_pause_assertions=%0d", card, data);
            expected = -1;
          end
          default:              expected = 0;
        endcase
        if (expected >= 0 && longint'(data) != expected)
          shared.fail(
              $sformatf(
              "manager %0d %s reads %0d, expected %0d", card, lc_counter_name(k), data, expected));
      end
    end
  endtask

  // Error counts expected at the scheduler: late, skipped, bad and timed-out
  // acknowledgments from the fabric model, and stale-grant events from the
  // occupancy model. Every other error is zero.
  function automatic longint scheduler_errors_expected(int bit_index);
    if (bit_index == rz_tb_pkg::ERR_STALE_GRANT) return shared.stale_grant_events;
    return fabric_env.expected_errors[bit_index];
  endfunction

  task automatic check_scheduler(output longint frames);
    logic   [31:0] data;
    logic   [31:0] status;
    longint        expected;
    status = '0;
    for (int e = 0; e < rz_tb_pkg::ERR_COUNT; e++) status[e] = scheduler_errors_expected(e) > 0;
    expect_reg(SCHEDULER, rz_tb_pkg::REG_ERR_STATUS, status, "scheduler ERR_STATUS");
    for (int k = 0; k < rz_tb_pkg::COUNTER_COUNT; k++) begin
      read_reg(SCHEDULER, rz_tb_pkg::counter_addr(k), data);
      if (k == rz_tb_pkg::CNT_FRAMES) frames = longint'(data);
      if (k == rz_tb_pkg::CNT_GRANTS && longint'(data) != shared.grants)
        shared.fail($sformatf("scheduler GRANTS reads %0d, %0d grants seen", data, shared.grants));
      if (k < rz_tb_pkg::CNT_LATE_MATCHINGS) begin
        $display("RESULT scheduler_%s=%0d", rz_tb_pkg::counter_name(k), data);
        continue;
      end
      expected = 0;
      for (int e = 0; e < rz_tb_pkg::ERR_COUNT; e++)
      if (rz_tb_pkg::ERROR_COUNTER[e] == k) expected = scheduler_errors_expected(e);
      if (longint'(data) != expected)
        shared.fail(
            $sformatf(
            "scheduler %s reads %0d, expected %0d", rz_tb_pkg::counter_name(k), data, expected));
    end
  endtask

  // Every admitted cell crossed once, was flushed, or was lost in a reset of
  // its manager
  task automatic check_delivery();
    longint accounted;
    accounted = shared.delivered_cells + shared.flushed_cells + shared.lost_cells;
    if (accounted != shared.admitted)
      shared.fail($sformatf(
                  "%0d cells admitted, %0d delivered, %0d flushed, %0d lost",
                  shared.admitted,
                  shared.delivered_cells,
                  shared.flushed_cells,
                  shared.lost_cells
                  ));
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        for (int c = 0; c < N_CLASSES; c++) begin
          if (shared.next_to_cross(i, j, c) != shared.admitted_per_queue[i][j][c])
            shared.fail($sformatf(
                        "queue (%0d, %0d, class %0d): %0d admitted, all up to %0d delivered or removed",
                        i,
                        j,
                        c,
                        shared.admitted_per_queue[i][j][c],
                        shared.next_delivery[i][j][c]
                        ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    string                      test_name;
    string                      seed_name;
    longint                     watchdog_cycles;
    longint                     frames;
    longint                     pauses;
    longint                     min_delivered;
    logic                [31:0] data;
    int                         mode;
    real                        window_slots;
    rz_tb_pkg::rz_tb_rng        rng;

    shared = sys_env();
    shared.size(N_PORTS, N_CLASSES);
    fabric_env = rz_tb_pkg::env();
    active_cfg = cfg_reset_value();
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "+TEST=<name> is required");
    if (!$value$plusargs("SEED=%s", seed_name)) $fatal(1, "+SEED=<name> is required");
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 500_000;
    case (test_name)
      "system_greedy", "system_flush", "system_ack_stall": mode = rz_tb_pkg::MODE_GREEDY;
      "system_async", "system_manager_reset", "system_ack_stall_async":
      mode = rz_tb_pkg::MODE_ASYNC;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    shared.seed = hash_name(seed_name);
    fabric_env.seed = shared.seed;
    rng = new(rz_tb_pkg::stream_seed(shared.seed, 1));
    acks_in_time();
    $display("tb_rz_system: test %s, seed %s (0x%016h), N = %0d", test_name, seed_name,
             shared.seed, N_PORTS);

    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
      end
    join_none

    // Both blocks are reset together
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int card = 0; card < N_PORTS; card++) configure_card(card);
    configure_scheduler(mode);

    // The traffic of the test, and the least delivery that shows it flowed:
    // half of what the sources offer in the uniform stretches
    case (test_name)
      "system_flush": begin
        run_flushes(rng);
        window_slots = real'((2 + 2 * FLUSH_INCAST_ROUNDS + FLUSH_UNIFORM_ROUNDS) * FLUSH_GAP_SLOTS);
        min_delivered = longint'(0.5 * UNIFORM_LOAD * (2 + FLUSH_UNIFORM_ROUNDS) *
                                 FLUSH_GAP_SLOTS * N_PORTS);
      end
      "system_manager_reset": begin
        run_manager_reset(rng);
        window_slots  = real'(2 * RESET_TRAFFIC_SLOTS);
        min_delivered = longint'(0.5 * UNIFORM_LOAD * 2 * RESET_TRAFFIC_SLOTS * N_PORTS);
      end
      "system_ack_stall", "system_ack_stall_async": begin
        run_ack_stalls();
        window_slots = real'(STALL_CALM_SLOTS + STALL_BURSTS * (STALL_BURST_SLOTS + STALL_CALM_SLOTS));
        min_delivered = longint'(0.5 * UNIFORM_LOAD * (STALL_BURSTS + 1) * STALL_CALM_SLOTS * N_PORTS);
      end
      default: begin
        run_traffic(rng);
        window_slots  = real'(UNIFORM_SLOTS + INCAST_SLOTS + MIXED_SLOTS);
        min_delivered = longint'(0.5 * UNIFORM_LOAD * UNIFORM_SLOTS * N_PORTS);
      end
    endcase
    drain();

    check_delivery();
    check_cards();
    check_scheduler(frames);
    pauses = 0;
    for (int card = 0; card < N_PORTS; card++) begin
      read_reg(card, lc_counter_addr(LC_PAUSE_ASSERTIONS), data);
      pauses += longint'(data);
    end

    // Each test must have reached what it is for
    if (shared.delivered_cells < min_delivered)
      shared.fail($sformatf(
                  "%0d cells delivered, fewer than %0d", shared.delivered_cells, min_delivered));
    if (mode == rz_tb_pkg::MODE_GREEDY && frames == 0) shared.fail("no frame boundary counted");
    case (test_name)
      "system_greedy", "system_async": begin
        // The incast phase must have paused the lossless classes and dropped
        // lossy cells
        if (pauses == 0) shared.fail("no pause_o bit rose during the test");
        if (shared.dropped == 0) shared.fail("no lossy cell was dropped during the test");
      end
      "system_flush": begin
        if (shared.flush_targets != 2 * FLUSH_INCAST_ROUNDS + FLUSH_UNIFORM_ROUNDS)
          shared.fail($sformatf(
                      "%0d flushes seen, %0d written",
                      shared.flush_targets,
                      2 * FLUSH_INCAST_ROUNDS + FLUSH_UNIFORM_ROUNDS
                      ));
        if (shared.flushed_cells == 0) shared.fail("no cell was flushed");
        if (shared.flush_arrivals == 0)
          shared.fail("no cell reached a flushed queue while its flush ran");
        if (shared.discard_reports == 0) shared.fail("no discard report reached the scheduler");
      end
      "system_manager_reset": begin
        if (shared.stale_at_reset == 0) shared.fail("the reset left no count at the scheduler");
        if (shared.unexpected_grants != shared.stale_at_reset)
          shared.fail($sformatf(
                      "%0d unexpected grants for %0d cells counted at the reset",
                      shared.unexpected_grants,
                      shared.stale_at_reset
                      ));
        if (shared.held_at_reset == 0) shared.fail("the datapath held no address at the reset");
        if (shared.per_card_release_errors[shared.reset_card] != shared.held_at_reset)
          shared.fail($sformatf(
                      "%0d release errors for %0d addresses held at the reset",
                      shared.per_card_release_errors[shared.reset_card],
                      shared.held_at_reset
                      ));
      end
      default: begin
        // A late acknowledgment raises LATE_ACK and nothing else
        if (fabric_env.expected_errors[rz_tb_pkg::ERR_LATE_ACK] == 0)
          shared.fail("no acknowledgment came late");
        for (int e = 0; e < rz_tb_pkg::ERR_COUNT; e++) begin
          if (e != rz_tb_pkg::ERR_LATE_ACK && scheduler_errors_expected(e) != 0)
            shared.fail($sformatf("the stalls call for error bit %0d", e));
        end
      end
    endcase

    $display("RESULT requests=%0d", shared.requests);
    $display("RESULT admitted=%0d", shared.admitted);
    $display("RESULT dropped=%0d", shared.dropped);
    $display("RESULT arrival_reports=%0d", shared.arrival_reports);
    $display("RESULT discard_reports=%0d", shared.discard_reports);
    $display("RESULT head_reports=%0d", shared.head_reports);
    $display("FIGURE %s_cells_delivered=%0d", test_name, shared.delivered_cells);
    $display("FIGURE %s_throughput=%0.3f", test_name,
             real'(shared.window_delivered) / (window_slots * real'(N_PORTS)));
    $display("FIGURE %s_pause_assertions=%0d", test_name, pauses);
    case (test_name)
      "system_flush": begin
        $display("FIGURE %s_cells_flushed=%0d", test_name, shared.flushed_cells);
        $display("FIGURE %s_flush_targets=%0d", test_name, shared.flush_set_cells);
        $display("FIGURE %s_arrivals_during_flush=%0d", test_name, shared.flush_arrivals);
        $display("FIGURE %s_manager_stale_grants=%0d", test_name, stale_grants_total());
        $display("FIGURE %s_scheduler_stale_grant_events=%0d", test_name,
                 shared.stale_grant_events);
      end
      "system_manager_reset": begin
        $display("FIGURE %s_cells_lost=%0d", test_name, shared.lost_cells);
        $display("FIGURE %s_stale_counts=%0d", test_name, shared.stale_at_reset);
        $display("FIGURE %s_unexpected_grants=%0d", test_name, shared.unexpected_grants);
        $display("FIGURE %s_release_errors=%0d", test_name,
                 shared.per_card_release_errors[shared.reset_card]);
      end
      "system_ack_stall", "system_ack_stall_async": begin
        $display("FIGURE %s_late_acks=%0d", test_name,
                 fabric_env.expected_errors[rz_tb_pkg::ERR_LATE_ACK]);
        $display("FIGURE %s_commands=%0d", test_name, fabric_env.commands_accepted);
      end
      default: ;
    endcase

    if (shared.errors != 0) $fatal(1, "test %s failed with %0d errors", test_name, shared.errors);
    $display("TEST PASSED");
    $finish;
  end

  function automatic longint stale_grants_total();
    longint total;
    total = 0;
    for (int card = 0; card < N_PORTS; card++) total += shared.per_card_stale[card];
    return total;
  endfunction

endmodule
