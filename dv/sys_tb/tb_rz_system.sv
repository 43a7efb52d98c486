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

  localparam int N_CLASSES = 2;
  localparam int N_SOURCES = 2;
  localparam int CELLS = 64;
  localparam int PORT_W = $clog2(N_PORTS);
  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int N_PGS = N_SOURCES * N_CLASSES;
  localparam int N_QUEUES = N_PORTS * N_CLASSES;
  localparam int SCHEDULER = N_PORTS;
  localparam int N_TARGETS = N_PORTS + 1;

  // Scheduler settings of both tests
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

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
    rz_lc_top #(
        .N_OUTPUTS(N_PORTS),
        .N_CLASSES(N_CLASSES),
        .N_SOURCES(N_SOURCES),
        .CELLS    (CELLS)
    ) u_manager (
        .clk_i             (clk),
        .rst_ni            (rst_n),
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
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tvalid_i     (rep_tvalid),
      .tready_i     (rep_tready),
      .tdata_i      (rep_tdata),
      .resync_i     (rep_resync),
      .grant_valid_i(grant_valid),
      .grant_port_i (grant_port)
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

  function automatic string block_name(int target);
    return (target == SCHEDULER) ? "scheduler" : $sformatf("manager %0d", target);
  endfunction

  task automatic wait_slots(int slots);
    for (int s = 0; s < slots; s++) begin
      do @(posedge clk); while (slot_start !== 1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The reservation check refuses any MIN or HEADROOM while SHARED_SIZE
  // still covers the whole buffer, so the pool is shrunk first and the
  // lossless class is marked last.
  task automatic configure_card(int card);
    expect_reg(card, LC_ID, LC_ID_VALUE, $sformatf("manager %0d ID", card));
    write_reg(card, LC_SHARED_SIZE, SHARED_SIZE);
    write_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_MIN), LOSSLESS_MIN);
    write_reg(card, lc_class_addr(LOSSY_CLASS, CLASS_MIN), LOSSY_MIN);
    write_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_HEADROOM), LOSSLESS_HEADROOM);
    write_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_XON_DELTA), LOSSLESS_XON_DELTA);
    write_reg(card, lc_class_addr(LOSSY_CLASS, CLASS_CTRL), {
              16'd0, 8'(LOSSY_WEIGHT), 4'(LOSSY_ALPHA), 4'b0000});
    write_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_CTRL), {
              16'd0, 8'(LOSSLESS_WEIGHT), 4'(LOSSLESS_ALPHA), 4'b0001});
    write_reg(card, LC_CTRL, 32'd1);
    expect_reg(card, LC_SHARED_SIZE, SHARED_SIZE, $sformatf("manager %0d SHARED_SIZE", card));
    expect_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_HEADROOM), LOSSLESS_HEADROOM, $sformatf(
               "manager %0d HEADROOM of class %0d", card, LOSSLESS_CLASS));
    expect_reg(card, lc_class_addr(LOSSLESS_CLASS, CLASS_CTRL), {
               16'd0, 8'(LOSSLESS_WEIGHT), 4'(LOSSLESS_ALPHA), 4'b0001}, $sformatf(
               "manager %0d CLASS_CTRL of class %0d", card, LOSSLESS_CLASS));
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
  task automatic run_traffic(rz_tb_pkg::rz_tb_rng rng);
    shared.window_open = 1;
    shared.sources_on = 1;

    // Uniform load below the line rate
    shared.traffic = '{load: 0.8, hotspot: -1, hotspot_percent: 0};
    wait_slots(UNIFORM_SLOTS);

    // Every source of every card sends to one output
    shared.traffic = '{load: 1.2, hotspot: rng.below(N_PORTS), hotspot_percent: 100};
    $display("tb_rz_system: incast to output %0d", shared.traffic.hotspot);
    wait_slots(INCAST_SLOTS);

    // Uniform load above the line rate with a partial hotspot
    shared.traffic = '{load: 1.1, hotspot: rng.below(N_PORTS), hotspot_percent: 30};
    wait_slots(MIXED_SLOTS);

    shared.sources_on  = 0;
    shared.window_open = 0;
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
                "  VOQ (%0d, %0d): scheduler counts %0d, line card queues %0d",
                i,
                j,
                shared.occupancy[i][j],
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
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic check_cards();
    logic   [31:0] data;
    longint        expected;
    for (int card = 0; card < N_PORTS; card++) begin
      expect_reg(card, LC_ERR_STATUS, 32'd0, $sformatf("manager %0d ERR_STATUS", card));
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
          LC_ENQUEUED: expected = shared.per_card_admitted[card];
          LC_DROPPED: expected = shared.per_card_dropped[card];
          LC_DEQUEUED: expected = shared.per_card_descriptors[card];
          LC_PAUSE_ASSERTIONS: begin
            $display("RESULT manager_%0d_pause_assertions=%0d", card, data);
            expected = -1;
          end
          default: expected = 0;
        endcase
        if (expected >= 0 && longint'(data) != expected)
          shared.fail(
              $sformatf(
              "manager %0d %s reads %0d, expected %0d", card, lc_counter_name(k), data, expected));
      end
    end
  endtask

  task automatic check_scheduler(output longint frames);
    logic [31:0] data;
    expect_reg(SCHEDULER, rz_tb_pkg::REG_ERR_STATUS, 32'd0, "scheduler ERR_STATUS");
    for (int k = 0; k < rz_tb_pkg::COUNTER_COUNT; k++) begin
      read_reg(SCHEDULER, rz_tb_pkg::counter_addr(k), data);
      if (k == rz_tb_pkg::CNT_FRAMES) frames = longint'(data);
      if (k == rz_tb_pkg::CNT_GRANTS && longint'(data) != shared.grants)
        shared.fail($sformatf("scheduler GRANTS reads %0d, %0d grants seen", data, shared.grants));
      if (k >= rz_tb_pkg::CNT_LATE_MATCHINGS && data != 0)
        shared.fail($sformatf("scheduler %s reads %0d", rz_tb_pkg::counter_name(k), data));
      if (k < rz_tb_pkg::CNT_LATE_MATCHINGS)
        $display("RESULT scheduler_%s=%0d", rz_tb_pkg::counter_name(k), data);
    end
  endtask

  task automatic check_delivery();
    if (shared.delivered_cells != shared.admitted)
      shared.fail($sformatf(
                  "%0d cells admitted, %0d delivered", shared.admitted, shared.delivered_cells));
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        for (int c = 0; c < N_CLASSES; c++) begin
          if (shared.next_delivery[i][j][c] != shared.admitted_per_queue[i][j][c])
            shared.fail($sformatf(
                        "queue (%0d, %0d, class %0d): %0d admitted, %0d delivered",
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
      "system_greedy": mode = rz_tb_pkg::MODE_GREEDY;
      "system_async":  mode = rz_tb_pkg::MODE_ASYNC;
      default:         $fatal(1, "unknown test %s", test_name);
    endcase
    shared.seed = hash_name(seed_name);
    fabric_env.seed = shared.seed;
    rng = new(rz_tb_pkg::stream_seed(shared.seed, 1));

    // Acknowledgments come in the slot of the command or the next one, which
    // is in time for a guard of three slots
    fabric_env.ack_delay_min = 0;
    fabric_env.ack_delay_max = GUARD_LEN - 2;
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

    run_traffic(rng);
    window_slots = real'(UNIFORM_SLOTS + INCAST_SLOTS + MIXED_SLOTS);
    drain();

    check_delivery();
    check_cards();
    check_scheduler(frames);
    pauses = 0;
    for (int card = 0; card < N_PORTS; card++) begin
      read_reg(card, lc_counter_addr(LC_PAUSE_ASSERTIONS), data);
      pauses += longint'(data);
    end

    // The incast phase must have paused the lossless class and dropped lossy
    // cells, or the test did not reach what it is for
    if (pauses == 0) shared.fail("no pause_o bit rose during the test");
    if (shared.dropped == 0) shared.fail("no lossy cell was dropped during the test");
    if (mode == rz_tb_pkg::MODE_GREEDY && frames == 0) shared.fail("no frame boundary counted");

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

    if (shared.errors != 0) $fatal(1, "test %s failed with %0d errors", test_name, shared.errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
