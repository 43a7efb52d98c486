// =============================================================================
// tb_rz_lc_buffer.sv : self-checking unit testbench for rz_lc_buffer
// =============================================================================

module tb_rz_lc_buffer
  import rz_lc_pkg::*;
#(
    parameter int N_OUTPUTS = 16,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 4,
    parameter int CELLS     = 1024
);

  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;
  localparam int RANDOM_CYCLES = 60_000;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and phase
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic enq_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_phase <= 1'b1;
    end else begin
      enq_phase <= !enq_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  rz_lc_cfg_if #(
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) cfg_bus ();
  rz_lc_alloc_if #(.CELLS(CELLS)) alloc_bus ();
  rz_lc_depart_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) depart_bus ();
  rz_lc_event_if #(
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES)
  ) event_bus ();

  logic              rel_valid;
  logic              rel_ready;
  logic [ADDR_W-1:0] rel_addr;
  logic              take;
  logic              depart_valid;
  logic [ADDR_W-1:0] depart_addr;

  always_comb begin
    cfg_bus.enq_phase        = enq_phase;
    cfg_bus.enable           = 1'b0;
    cfg_bus.settle           = 1'b0;
    cfg_bus.class_ctrl       = '0;
    cfg_bus.min_cells        = '0;
    cfg_bus.headroom         = '0;
    cfg_bus.xon_delta        = '0;
    cfg_bus.shared_size      = '0;
    alloc_bus.take           = take;
    depart_bus.valid         = depart_valid;
    depart_bus.addr          = depart_addr;
    depart_bus.discard       = 1'b0;
    depart_bus.out_index     = '0;
    depart_bus.class_index   = '0;
    depart_bus.source        = '0;
    depart_bus.retire        = 1'b0;
    depart_bus.retire_output = '0;
    depart_bus.stale         = 1'b0;
  end

  rz_lc_buffer #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_rel_tvalid_i(rel_valid),
      .s_rel_tready_o(rel_ready),
      .s_rel_addr_i  (rel_addr),
      .cfg           (cfg_bus.unit),
      .alloc         (alloc_bus.buffer),
      .depart        (depart_bus.unit),
      .events        (event_bus.buffer)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the free list, release FIFO and ownership
  // ---------------------------------------------------------------------------
  int              bump_model;
  int              free_model;
  int              free_order       [    $];
  int              release_fifo     [    $];
  bit              owned_model      [CELLS];
  longint          depart_cycle     [CELLS];
  int              join_count       [CELLS];
  int              queued           [    $];
  int              held             [    $];
  longint unsigned rng_state;
  longint          cycle;
  longint          checks;
  longint          allocations;
  longint          joins;
  longint          release_errors;
  longint          tready_low;
  longint          rel_transfers;
  longint          forward_checks;
  longint          neighbour_checks;
  string           test_name;
  string           seed_name;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog: cycle limit reached (test %s, seed %s)", test_name,
               seed_name);
      $fatal(1);
    end
  end

  function automatic int unsigned next_random(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state >> 33) % range;
  endfunction

  function automatic void fail(string what);
    $display("TEST FAILED: %s at cycle %0d (test %s, seed %s)", what, cycle, test_name, seed_name);
    $fatal(1);
  endfunction

  function automatic void expect_equal(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s: got %0d, expected %0d", what, actual, expected));
    end
  endfunction

  function automatic void model_reset();
    bump_model = 0;
    free_model = CELLS;
    free_order.delete();
    release_fifo.delete();
    queued.delete();
    held.delete();
    for (int a = 0; a < CELLS; a++) begin
      owned_model[a]  = 1'b0;
      depart_cycle[a] = -8;
    end
  endfunction

  function automatic int next_alloc();
    return (bump_model < CELLS) ? bump_model : free_order[0];
  endfunction

  // Checks at the end of each cycle, then the model steps in the order the
  // specification gives: release check, allocation, ownership set, release push
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rel_ready) fail("s_rel_tready_o high in reset");
    end else begin
      expect_equal(alloc_bus.free_count, free_model, "free_count");
      if (free_model > 0) begin
        expect_equal(alloc_bus.addr, next_alloc(), "alloc.addr");
      end
      expect_equal(rel_ready, release_fifo.size() < RELEASE_FIFO_DEPTH, "s_rel_tready_o");
      if (!rel_ready) tready_low++;

      if (!enq_phase && release_fifo.size() > 0) begin
        int head;
        int neighbour;
        head      = release_fifo.pop_front();
        neighbour = head ^ 1;
        expect_equal(event_bus.release_error, !owned_model[head], "release_error");
        if (depart_cycle[head] == cycle - 2) forward_checks++;
        if (depart_cycle[neighbour] == cycle - 2 || (depart_valid && depart_addr == neighbour)) begin
          neighbour_checks++;
        end
        if (owned_model[head]) begin
          owned_model[head] = 1'b0;
          free_order.push_back(head);
          free_model++;
          joins++;
          join_count[head]++;
        end else begin
          release_errors++;
        end
      end else begin
        expect_equal(event_bus.release_error, 0, "release_error outside a check");
      end

      if (take) begin
        if (!enq_phase || free_model == 0) fail("testbench took outside its rules");
        if (bump_model < CELLS) begin
          queued.push_back(bump_model);
          bump_model++;
        end else begin
          queued.push_back(free_order.pop_front());
        end
        free_model--;
        allocations++;
      end

      if (depart_valid) begin
        owned_model[depart_addr]  = 1'b1;
        depart_cycle[depart_addr] = cycle;
      end

      if (rel_valid && rel_ready) begin
        release_fifo.push_back(int'(rel_addr));
        rel_accepted = 1'b1;
        rel_transfers++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven at the falling edge for the cycle in progress
  // ---------------------------------------------------------------------------
  int unsigned take_percent;
  int unsigned depart_percent;
  int unsigned release_percent;
  int unsigned bogus_percent;
  int unsigned recent_percent;
  bit          rel_pending;
  bit          rel_accepted;

  task automatic drive_cycle();
    @(negedge clk);
    take         = 1'b0;
    depart_valid = 1'b0;
    depart_addr  = '0;
    if (rel_accepted) begin
      rel_pending  = 1'b0;
      rel_accepted = 1'b0;
    end

    if (enq_phase && free_model > 0 && next_random(100) < take_percent) begin
      take = 1'b1;
    end
    if (!enq_phase && queued.size() > 0 && next_random(100) < depart_percent) begin
      int pick;
      pick         = int'(next_random(queued.size()));
      depart_valid = 1'b1;
      depart_addr  = ADDR_W'(queued[pick]);
      held.push_back(queued[pick]);
      queued.delete(pick);
    end

    // tvalid and the address stay put until the transfer
    if (!rel_pending && next_random(100) < release_percent) begin
      if (next_random(100) < bogus_percent) begin
        rel_addr    = ADDR_W'(next_random(CELLS));
        rel_pending = 1'b1;
      end else if (held.size() > 0) begin
        int pick;
        pick = int'(next_random(held.size()));
        if (recent_percent > 0 && next_random(100) < recent_percent) begin
          pick = held.size() - 1;
        end
        rel_addr    = ADDR_W'(held[pick]);
        rel_pending = 1'b1;
        held.delete(pick);
      end
    end
    rel_valid = rel_pending;
  endtask

  task automatic idle(int cycles);
    take_percent    = 0;
    depart_percent  = 0;
    release_percent = 0;
    repeat (cycles) drive_cycle();
  endtask

  task automatic traffic(int cycles, int unsigned take_p, int unsigned depart_p,
                         int unsigned release_p, int unsigned bogus_p);
    take_percent    = take_p;
    depart_percent  = depart_p;
    release_percent = release_p;
    bogus_percent   = bogus_p;
    recent_percent  = 0;
    repeat (cycles) drive_cycle();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n        = 1'b0;
    take         = 1'b0;
    depart_valid = 1'b0;
    rel_valid    = 1'b0;
    rel_pending  = 1'b0;
    rel_accepted = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Every address once in bump order, every one returned, then the whole
  // buffer again in join order
  task automatic order_and_drain();
    traffic(2 * CELLS + 8, 100, 0, 0, 0);
    expect_equal(free_model, 0, "free count after every address is taken");
    traffic(4 * CELLS, 0, 100, 100, 0);
    traffic(16 * CELLS, 0, 100, 100, 0);
    idle(16);
    expect_equal(free_model, CELLS, "free count after every release");
    traffic(2 * CELLS + 8, 100, 0, 0, 0);
    expect_equal(free_model, 0, "free count after the second pass");
    traffic(16 * CELLS, 0, 100, 100, 0);
    idle(16);
  endtask

  // An empty free list refilled one address at a time while takes wait for it
  task automatic starved();
    traffic(2 * CELLS + 8, 100, 50, 30, 0);
    traffic(20 * CELLS, 100, 60, 40, 0);
    idle(16);
  endtask

  // Called at a falling edge; returns at the falling edge after the transfer
  task automatic send_release(int address);
    rel_valid = 1'b1;
    rel_addr  = ADDR_W'(address);
    while (!rel_ready) @(negedge clk);
    @(negedge clk);
    rel_valid    = 1'b0;
    rel_accepted = 1'b0;
  endtask

  // A release whose check meets the dequeue of its own address, then a
  // double release
  task automatic meeting_cases();
    int address;
    traffic(8, 100, 0, 0, 0);
    @(negedge clk);
    take = 1'b0;
    address = queued[0];
    while (!enq_phase) @(negedge clk);
    send_release(address);
    depart_valid = 1'b1;
    depart_addr  = ADDR_W'(address);
    queued.delete(0);
    @(negedge clk);
    depart_valid = 1'b0;
    expect_equal(owned_model[address], 1, "ownership set by the meeting dequeue");
    expect_equal(release_errors > 0, 1, "release error of the meeting check");
    send_release(address);
    send_release(address);
    idle(8);
    expect_equal(owned_model[address], 0, "ownership after the double release");
  endtask

  task automatic random_mix();
    traffic(RANDOM_CYCLES, 70, 60, 70, 3);
    traffic(RANDOM_CYCLES / 4, 100, 20, 100, 10);
    traffic(RANDOM_CYCLES / 4, 20, 100, 100, 0);
    idle(16);
  endtask

  task automatic reset_restart();
    traffic(CELLS, 80, 60, 60, 5);
    apply_reset();
    traffic(64, 100, 0, 0, 0);
    idle(8);
  endtask


  // ---------------------------------------------------------------------------
  // Ownership hazards
  // ---------------------------------------------------------------------------
  // Called at a falling edge; returns at the falling edge of the next cycle
  // of the given phase
  task automatic wait_phase(bit enq);
    @(negedge clk);
    while (enq_phase != enq) @(negedge clk);
  endtask

  // Called at a falling edge in a D cycle; returns at the next falling edge
  task automatic dequeue(int address);
    int index[$];
    if (enq_phase) fail("testbench dequeue outside a D cycle");
    index = queued.find_first_index(x) with (x == address);
    if (index.size() == 0) fail($sformatf("testbench dequeue of %0d, not queued", address));
    queued.delete(index[0]);
    depart_valid = 1'b1;
    depart_addr  = ADDR_W'(address);
    @(negedge clk);
    depart_valid = 1'b0;
  endtask

  // Called at a falling edge; holds tvalid for the given number of transfers
  // and returns at the falling edge after the last
  task automatic send_releases(int address, int count);
    longint target;
    target    = rel_transfers + count;
    rel_valid = 1'b1;
    rel_addr  = ADDR_W'(address);
    @(negedge clk);
    while (rel_transfers < target) @(negedge clk);
    rel_valid    = 1'b0;
    rel_accepted = 1'b0;
  endtask

  // Expected error counts come from the cases as constructed: a check finds
  // the bit set only after a dequeue of the address since reset and before
  // its release.
  task automatic hazard_cases();
    longint errors_before;
    longint joins_before;
    longint forward_before;
    longint neighbour_before;

    // Releases of addresses never allocated
    apply_reset();
    errors_before = release_errors;
    send_releases(CELLS - 1, 1);
    send_releases(3, 1);
    idle(4);
    expect_equal(release_errors - errors_before, 2, "errors of addresses never allocated");

    traffic(16, 100, 0, 0, 0);
    idle(2);
    forward_before   = forward_checks;
    neighbour_before = neighbour_checks;

    // First set of a word, with a check of its neighbour in the next cycle
    errors_before    = release_errors;
    wait_phase(1'b0);
    dequeue(0);
    send_releases(1, 1);
    idle(4);
    expect_equal(release_errors - errors_before, 1, "error of the neighbour never dequeued");

    // Release of the address dequeued in the cycle before
    wait_phase(1'b0);
    dequeue(2);
    send_releases(2, 1);
    idle(4);
    expect_equal(owned_model[2], 0, "address 2 freed by its release");

    // A set and a check on one word in consecutive cycles
    wait_phase(1'b0);
    dequeue(4);
    idle(3);
    wait_phase(1'b0);
    dequeue(5);
    send_releases(4, 1);
    idle(4);
    expect_equal(owned_model[4], 0, "address 4 freed while its neighbour is set");
    expect_equal(owned_model[5], 1, "address 5 set beside the check");

    // Duplicate releases back to back, one of them after a delay and one
    // forwarded
    errors_before = release_errors;
    wait_phase(1'b0);
    dequeue(6);
    idle(3);
    send_releases(6, 2);
    idle(4);
    wait_phase(1'b0);
    dequeue(7);
    send_releases(7, 2);
    idle(4);
    send_releases(5, 1);
    idle(4);
    expect_equal(release_errors - errors_before, 2, "errors of the duplicate releases");
    expect_equal(forward_checks - forward_before >= 2, 1, "forwarded checks");
    expect_equal(neighbour_checks - neighbour_before >= 2, 1, "checks beside a set");

    // Releases after a reset of addresses held before it, with the first set
    // of their word in between
    for (int a = 0; a < 8; a++) begin
      int index[$];
      index = queued.find_first_index(x) with (x == a);
      if (index.size() > 0) begin
        wait_phase(1'b0);
        dequeue(a);
      end
    end
    idle(4);
    apply_reset();
    traffic(4, 100, 0, 0, 0);
    take = 1'b0;
    wait_phase(1'b0);
    dequeue(0);
    errors_before = release_errors;
    joins_before  = joins;
    for (int a = 1; a < 8; a++) begin
      send_releases(a, 1);
    end
    send_releases(0, 1);
    idle(16);
    expect_equal(release_errors - errors_before, 7, "errors of addresses held before reset");
    expect_equal(joins - joins_before, 1, "join of the address dequeued after reset");
  endtask

  // Random traffic that mostly releases the address dequeued last
  task automatic hazard_random();
    apply_reset();
    take_percent    = 80;
    depart_percent  = 80;
    release_percent = 90;
    bogus_percent   = 5;
    recent_percent  = 70;
    repeat (RANDOM_CYCLES / 2) drive_cycle();
    recent_percent = 0;
    idle(16);
  endtask

  // Every address set, checked and freed twice, first as a release of the
  // address dequeued in the cycle before, then in reverse order from a full
  // buffer. Then every address is held across a reset and released.
  task automatic every_word();
    apply_reset();
    traffic(2 * CELLS + 8, 100, 0, 0, 0);
    for (int a = 0; a < CELLS; a++) begin
      wait_phase(1'b0);
      dequeue(a);
      rel_valid = 1'b1;
      rel_addr  = ADDR_W'(a);
      @(negedge clk);
      rel_valid    = 1'b0;
      rel_accepted = 1'b0;
    end
    idle(8);
    expect_equal(free_model, CELLS, "free count after the forwarded releases");

    traffic(2 * CELLS + 8, 100, 0, 0, 0);
    for (int a = 0; a < CELLS; a++) begin
      wait_phase(1'b0);
      dequeue(a);
    end
    for (int a = CELLS - 1; a >= 0; a--) begin
      send_releases(a, 1);
    end
    idle(8);
    for (int a = 0; a < CELLS; a++) begin
      expect_equal(join_count[a], 2, $sformatf("joins of address %0d", a));
    end

    traffic(2 * CELLS + 8, 100, 0, 0, 0);
    for (int a = 0; a < CELLS; a++) begin
      wait_phase(1'b0);
      dequeue(a);
    end
    apply_reset();
    for (int a = 0; a < CELLS; a++) begin
      send_releases(a, 1);
    end
    idle(8);
    expect_equal(free_model, CELLS, "free count after the releases across reset");
    expect_equal(joins, 2 * CELLS, "joins of the whole test");
  endtask

  initial begin
    longint unsigned hash;

    cycle            = 0;
    checks           = 0;
    allocations      = 0;
    joins            = 0;
    release_errors   = 0;
    tready_low       = 0;
    rel_transfers    = 0;
    forward_checks   = 0;
    neighbour_checks = 0;
    recent_percent   = 0;
    for (int a = 0; a < CELLS; a++) begin
      join_count[a] = 0;
    end
    take         = 1'b0;
    depart_valid = 1'b0;
    depart_addr  = '0;
    rel_valid    = 1'b0;
    rel_addr     = '0;
    rel_pending  = 1'b0;
    rel_accepted = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "buffer_all";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "first_light";
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int k = 0; k < seed_name.len(); k++) begin
      hash = (hash ^ longint'(seed_name[k])) * 64'h0000_0100_0000_01b3;
    end
    rng_state = hash | 64'h1;
    model_reset();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "buffer_order": order_and_drain();
      "buffer_meeting": meeting_cases();
      "buffer_starved": starved();
      "buffer_random": random_mix();
      "buffer_reset": reset_restart();
      "buffer_hazards": begin
        hazard_cases();
        hazard_random();
      end
      "buffer_words": every_word();
      "buffer_all": begin
        order_and_drain();
        meeting_cases();
        starved();
        random_mix();
        hazard_cases();
        reset_restart();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (allocations == 0 || (test_name != "buffer_reset" && joins == 0)) begin
      fail("no allocation or no join took place");
    end
    $display("checks: %0d, cycles: %0d, allocations: %0d, joins: %0d, release errors: %0d", checks,
             cycle, allocations, joins, release_errors);
    $display("cycles with s_rel_tready_o low: %0d", tready_low);
    $display("forwarded checks: %0d, checks beside a set: %0d", forward_checks, neighbour_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
