// =============================================================================
// tb_rz_lc_admit.sv : admission unit against a cycle model
// =============================================================================

module tb_rz_lc_admit
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 16,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 4,
    parameter  int CELLS     = 1024,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1,
    localparam int N_PGS     = N_SOURCES * N_CLASSES,
    localparam int PG_W      = $clog2(N_PGS),
    localparam int QUEUE_W   = $clog2(N_OUTPUTS * N_CLASSES)
);

  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 1500;

  // ---------------------------------------------------------------------------
  // Clock, reset and buses
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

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
  rz_lc_depart_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) depart_bus ();
  rz_lc_pg_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) pg_bus ();
  rz_lc_event_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES)
  ) event_bus ();

  logic                tvalid;
  logic                tready;
  logic [OUTPUT_W-1:0] req_output;
  logic [ CLASS_W-1:0] req_class;
  logic [SOURCE_W-1:0] req_source;
  logic [ STAMP_W-1:0] slot_count;
  logic                rsp_valid;
  logic                rsp_drop;
  logic [REASON_W-1:0] rsp_reason;
  logic [  ADDR_W-1:0] rsp_addr;
  logic [   N_PGS-1:0] pause;

  rz_lc_admit #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) u_admit (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_enq_tvalid_i    (tvalid),
      .s_enq_tready_o    (tready),
      .s_enq_output_i    (req_output),
      .s_enq_class_i     (req_class),
      .s_enq_source_i    (req_source),
      .slot_count_i      (slot_count),
      .m_enq_rsp_valid_o (rsp_valid),
      .m_enq_rsp_drop_o  (rsp_drop),
      .m_enq_rsp_reason_o(rsp_reason),
      .m_enq_rsp_addr_o  (rsp_addr),
      .pause_o           (pause),
      .cfg               (cfg_bus.unit),
      .alloc             (alloc_bus.admit),
      .enq               (enq_bus.admit),
      .depart            (depart_bus.unit),
      .pg                (pg_bus.admit),
      .events            (event_bus.admit)
  );

  // Fields the unit does not read
  assign depart_bus.discard         = 1'b0;
  assign depart_bus.out_index       = '0;
  assign depart_bus.addr            = '0;
  assign depart_bus.retire          = 1'b0;
  assign depart_bus.retire_output   = '0;
  assign depart_bus.stale           = 1'b0;
  assign event_bus.dequeued         = 1'b0;
  assign event_bus.flushed          = 1'b0;
  assign event_bus.stale_grant      = 1'b0;
  assign event_bus.grant_overflow   = 1'b0;
  assign event_bus.unexpected_grant = 1'b0;
  assign event_bus.release_error    = 1'b0;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int                        minc            [    N_PGS];
  int                        shc             [    N_PGS];
  int                        hrc             [    N_PGS];
  int                        shared_used;
  int                        free_cells;
  int                        held_cells;
  logic        [  N_PGS-1:0] model_pause;
  logic        [  N_PGS-1:0] pause_last;
  int                        settle_left;
  logic                      write_pending;
  int                        write_cycle;
  int unsigned               next_addr;

  // Configuration as driven
  logic                      enable;
  int                        shared_size;
  logic                      lossless        [N_CLASSES];
  int                        alpha           [N_CLASSES];
  int                        min_cells       [N_CLASSES];
  int                        headroom        [N_CLASSES];
  int                        xon_delta       [N_CLASSES];

  // Requests in flight
  logic                      stage1_valid;
  int                        stage1_pg;
  int                        stage1_class;
  int                        stage1_queue;
  int                        stage1_source;
  logic        [STAMP_W-1:0] stage1_stamp;
  logic                      stage2_valid;
  int                        stage2_pg;
  int                        stage2_class;
  int                        stage2_queue;
  int                        stage2_source;
  logic        [STAMP_W-1:0] stage2_stamp;
  logic                      stage2_drop;
  logic                      stage2_lossless;
  int                        stage2_reason;
  int                        stage2_region;

  int                        errors;
  int                        responses;
  int                        admitted;
  int                        reason_seen     [        5];
  int                        pause_rise_seen;
  int                        checks;

  // Buses take the model's configuration and free count after each edge
  task automatic drive_buses();
    cfg_bus.enable      <= enable;
    cfg_bus.shared_size <= CNT_W'(shared_size);
    for (int c = 0; c < N_CLASSES; c++) begin
      cfg_bus.class_ctrl[c] <= '{
          lossless: lossless[c],
          strict: 1'b0,
          alpha: ALPHA_W'(alpha[c]),
          weight: WEIGHT_W'(1)
      };
      cfg_bus.min_cells[c] <= CNT_W'(min_cells[c]);
      cfg_bus.headroom[c] <= CNT_W'(headroom[c]);
      cfg_bus.xon_delta[c] <= CNT_W'(xon_delta[c]);
    end
    alloc_bus.free_count <= CNT_W'(free_cells);
    alloc_bus.addr       <= ADDR_W'(next_addr);
  endtask

  function automatic int reserve();
    int total;
    total = 0;
    for (int p = 0; p < N_PGS; p++) begin
      int c;
      c = p % N_CLASSES;
      if (min_cells[c] > minc[p]) total += min_cells[c] - minc[p];
      if (lossless[c] && headroom[c] > hrc[p]) total += headroom[c] - hrc[p];
    end
    return total;
  endfunction

  // ALPHA(c) x room with ALPHA = 2^(code - 7), as a product and a quotient
  function automatic int threshold(int c);
    longint room;
    room = (shared_size > shared_used) ? shared_size - shared_used : 0;
    return int'((room * (longint'(1) << alpha[c])) / 128);
  endfunction

  function automatic int reservation_sum();
    int total;
    total = shared_size;
    for (int c = 0; c < N_CLASSES; c++) begin
      total += N_SOURCES * min_cells[c];
      if (lossless[c]) total += N_SOURCES * headroom[c];
    end
    return total;
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t %s", $time, text);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks, one pass per clock edge on the values of the cycle
  // ---------------------------------------------------------------------------
  int   cycle;
  int   depart_rate;
  int   release_rate;
  int   request_rate;
  logic depart_valid;
  int   depart_pg;
  logic release_now;

  assign depart_bus.valid       = depart_valid;
  assign depart_bus.source      = SOURCE_W'(depart_pg / N_CLASSES);
  assign depart_bus.class_index = CLASS_W'(depart_pg % N_CLASSES);

  task automatic reset_model();
    for (int p = 0; p < N_PGS; p++) begin
      minc[p] = 0;
      shc[p]  = 0;
      hrc[p]  = 0;
    end
    shared_used  = 0;
    free_cells   = CELLS;
    held_cells   = 0;
    model_pause  = '0;
    stage1_valid = 1'b0;
    stage2_valid = 1'b0;
  endtask

  task automatic random_config();
    for (int attempt = 0; attempt < 4; attempt++) begin
      int   c;
      int   kind;
      int   saved_min;
      int   saved_headroom;
      logic saved_lossless;
      int   saved_shared;
      c = $urandom_range(N_CLASSES - 1);
      kind = $urandom_range(5);
      saved_min = min_cells[c];
      saved_headroom = headroom[c];
      saved_lossless = lossless[c];
      saved_shared = shared_size;
      case (kind)
        0: min_cells[c] = $urandom_range(CELLS / (4 * N_PGS) + 1);
        1: headroom[c] = $urandom_range(CELLS / (4 * N_PGS) + 1);
        2: lossless[c] = !lossless[c];
        3: alpha[c] = $urandom_range(ALPHA_MAX_CODE);
        4: xon_delta[c] = $urandom_range(4);
        default: shared_size = $urandom_range(CELLS);
      endcase
      if (reservation_sum() <= CELLS) begin
        return;
      end
      min_cells[c] = saved_min;
      headroom[c]  = saved_headroom;
      lossless[c]  = saved_lossless;
      shared_size  = saved_shared;
    end
  endtask

  always @(posedge clk) begin
    int   reserve_now;
    int   expected_rises;
    logic accept;
    cycle++;
    if (!rst_n) begin
      reset_model();
      if (tready || rsp_valid || pause != '0) error("port active in reset");
      cfg_bus.enq_phase <= 1'b1;
      pause_last = '0;
    end else begin
      reserve_now = reserve();

      // Enqueue handshake
      if (tready != (cfg_bus.enq_phase && !cfg_bus.settle)) error("tready");
      accept = tvalid && tready;

      // Pause, one cycle after its state
      if (pause != model_pause) begin
        error($sformatf(
              "pause %h expected %h, %0d cycles after a write",
              pause,
              model_pause,
              cycle - write_cycle
              ));
      end
      expected_rises = $countones(pause & ~pause_last);
      if (int'(event_bus.pause_rises) != expected_rises) error("pause_rises");
      pause_rise_seen += expected_rises;
      pause_last = pause;
      // pause_o holds through the settle window
      for (int p = 0; p < N_PGS && !cfg_bus.settle; p++) begin
        int   c;
        logic min_full;
        logic xoff;
        logic xon;
        int   limit;
        c = p % N_CLASSES;
        limit = threshold(c);
        min_full = minc[p] >= min_cells[c];
        xoff = hrc[p] > 0 || (min_full && (shc[p] >= limit || shared_used >= shared_size ||
                                          free_cells <= reserve_now));
        xon = hrc[p] == 0 && (!min_full || (shc[p] + xon_delta[c] <= limit &&
                                            shared_used < shared_size && free_cells > reserve_now));
        if (!lossless[c]) model_pause[p] = 1'b0;
        else if (xoff) model_pause[p] = 1'b1;
        else if (xon) model_pause[p] = 1'b0;
      end

      // Registers
      if (int'(pg_bus.shared_used) != shared_used) error("shared_used");
      if (int'(pg_bus.pg_min) != minc[pg_bus.pg_index] ||
          int'(pg_bus.pg_shared) != shc[pg_bus.pg_index] ||
          int'(pg_bus.pg_headroom) != hrc[pg_bus.pg_index]) begin
        error($sformatf("pg %0d counts", pg_bus.pg_index));
      end
      checks++;

      // Response and commit (A + 2)
      if (rsp_valid != stage2_valid) error("response valid");
      if (stage2_valid && rsp_valid) begin
        responses++;
        if (rsp_drop != stage2_drop || int'(rsp_reason) != stage2_reason) begin
          error($sformatf(
                "pg %0d drop %0d reason %0d expected %0d %0d",
                stage2_pg,
                rsp_drop,
                rsp_reason,
                stage2_drop,
                stage2_reason
                ));
        end
        reason_seen[stage2_reason]++;
        if (event_bus.dropped != stage2_drop || event_bus.enqueued != !stage2_drop) error("events");
        if (event_bus.lossless_drop != (stage2_drop && stage2_lossless &&
                                       (stage2_reason == 2 || stage2_reason == 4))) begin
          error("lossless_drop");
        end
        if (stage2_drop && int'(event_bus.drop_class) != stage2_class) error("drop_class");
        if (alloc_bus.take != !stage2_drop || enq_bus.valid != !stage2_drop) error("take");
        if (!stage2_drop) begin
          admitted++;
          if (int'(enq_bus.queue_index) != stage2_queue || int'(enq_bus.source) != stage2_source ||
              enq_bus.stamp != stage2_stamp || enq_bus.addr != ADDR_W'(next_addr) ||
              rsp_addr != ADDR_W'(next_addr)) begin
            error("enqueue commit fields");
          end
          case (stage2_region)
            0: minc[stage2_pg]++;
            1: begin
              shc[stage2_pg]++;
              shared_used++;
            end
            default: hrc[stage2_pg]++;
          endcase
          free_cells--;
          next_addr++;
        end
      end else if (alloc_bus.take || enq_bus.valid || event_bus.enqueued || event_bus.dropped) begin
        error("commit without response");
      end

      // Decision (A + 1) on the state at the start of the cycle
      stage2_valid = stage1_valid;
      if (stage1_valid) begin
        int p;
        int c;
        p = stage1_pg;
        c = stage1_class;
        stage2_pg = p;
        stage2_class = c;
        stage2_queue = stage1_queue;
        stage2_source = stage1_source;
        stage2_stamp = stage1_stamp;
        stage2_drop = 1'b1;
        stage2_region = 0;
        stage2_lossless = lossless[c];
        if (!enable) stage2_reason = 1;
        else if (free_cells == 0) stage2_reason = 2;
        else if (minc[p] < min_cells[c]) begin
          stage2_drop   = 1'b0;
          stage2_reason = 0;
        end else if (shc[p] < threshold(
                c
            ) && shared_used < shared_size && free_cells > reserve_now) begin
          stage2_drop   = 1'b0;
          stage2_reason = 0;
          stage2_region = 1;
        end else if (lossless[c] && hrc[p] < headroom[c]) begin
          stage2_drop   = 1'b0;
          stage2_reason = 0;
          stage2_region = 2;
        end else if (lossless[c]) stage2_reason = 4;
        else stage2_reason = 3;
      end

      // Departure (D cycle)
      if (depart_valid) begin
        if (hrc[depart_pg] > 0) hrc[depart_pg]--;
        else if (shc[depart_pg] > 0) begin
          shc[depart_pg]--;
          shared_used--;
        end else minc[depart_pg]--;
        held_cells++;
      end

      // Release into the free list (D cycle)
      if (release_now) begin
        held_cells--;
        free_cells++;
      end

      // Acceptance (A)
      stage1_valid = accept;
      if (accept) begin
        stage1_class  = int'(req_class);
        stage1_source = int'(req_source);
        stage1_pg     = stage1_source * N_CLASSES + stage1_class;
        stage1_queue  = int'(req_output) * N_CLASSES + stage1_class;
        stage1_stamp  = slot_count;
      end

      cfg_bus.enq_phase <= !cfg_bus.enq_phase;
    end

    // Next cycle: traffic mix
    if (cycle % PHASE_CYCLES == 0) begin
      request_rate = $urandom_range(100, 40);
      depart_rate  = $urandom_range(90, 5);
      release_rate = ($urandom_range(3) == 0) ? 0 : $urandom_range(90, 5);
    end

    if (!tvalid || (tvalid && tready) || !rst_n) begin
      tvalid     <= ($urandom_range(99) < request_rate);
      req_output <= OUTPUT_W'($urandom);
      req_class  <= CLASS_W'($urandom);
      req_source <= SOURCE_W'($urandom);
    end
    slot_count      <= STAMP_W'($urandom);
    pg_bus.pg_index <= PG_W'($urandom);

    // The next cycle is a D cycle when this one is E
    depart_valid    <= 1'b0;
    release_now     <= 1'b0;
    if (rst_n && cfg_bus.enq_phase) begin
      if ($urandom_range(99) < depart_rate) begin
        int start;
        start = $urandom_range(N_PGS - 1);
        for (int k = 0; k < N_PGS; k++) begin
          int p;
          p = (start + k) % N_PGS;
          if (minc[p] + shc[p] + hrc[p] > 0) begin
            depart_valid <= 1'b1;
            depart_pg    <= p;
            break;
          end
        end
      end
      if (held_cells > 0 && $urandom_range(99) < release_rate) release_now <= 1'b1;
    end
    // Configuration write: settle from the access cycle W, values from W + 1
    if (settle_left > 0) settle_left--;
    if (write_pending) begin
      random_config();
      write_cycle   = cycle;
      settle_left   = CFG_SETTLE;
      write_pending = 1'b0;
    end else if (rst_n && $urandom_range(999) < 6) begin
      write_pending = 1'b1;
      if (settle_left == 0) settle_left = 1;
    end
    cfg_bus.settle <= settle_left > 0;
    if (rst_n && (enable ? ($urandom_range(4999) == 0) : ($urandom_range(99) == 0))) begin
      enable = !enable;
    end
    drive_buses();
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string  seed_name;
    longint hash;
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "admit_mix";
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int k = 0; k < seed_name.len(); k++) begin
      hash = (hash ^ longint'(seed_name[k])) * 64'h0000_0100_0000_01b3;
    end
    void'($urandom(hash[31:0]));
    cycle = 0;
    errors = 0;
    responses = 0;
    admitted = 0;
    checks = 0;
    pause_rise_seen = 0;
    settle_left = 0;
    write_pending = 1'b0;
    write_cycle = 0;
    next_addr = 0;
    for (int r = 0; r < 5; r++) reason_seen[r] = 0;
    request_rate = 80;
    depart_rate = 30;
    release_rate = 30;
    enable = 1'b1;
    shared_size = CELLS / 2;
    for (int c = 0; c < N_CLASSES; c++) begin
      lossless[c]  = (c % 2) == 1;
      alpha[c]     = ALPHA_ONE - 1 + (c % 3);
      min_cells[c] = 1;
      headroom[c]  = 2;
      xon_delta[c] = c % 3;
    end
    free_cells = CELLS;
    cfg_bus.enq_phase = 1'b1;
    cfg_bus.settle = 1'b0;
    tvalid = 1'b0;
    depart_valid = 1'b0;
    release_now = 1'b0;
    depart_pg = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("responses %0d admitted %0d reasons %0d %0d %0d %0d pause rises %0d", responses,
             admitted, reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4],
             pause_rise_seen);
    if (errors == 0 && responses > 1000 && reason_seen[2] > 0 && reason_seen[3] > 0 &&
        reason_seen[4] > 0 && pause_rise_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED errors %0d", errors);
    end
    $finish;
  end

endmodule
