// =============================================================================
// rz_lc_tb_tests.svh : Test sequences of the line-card top testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Traffic helpers
// -----------------------------------------------------------------------------
task automatic traffic(int percent, int low, int high, int class_mask, int source_mask);
  shared.source_percent = percent;
  shared.output_low = low;
  shared.output_high = high;
  shared.class_mask = class_mask;
  shared.source_mask = source_mask;
  shared.send_budget = -1;
  shared.source_on = 1;
endtask

task automatic send_mix(int count);
  longint target;
  int     waited;
  target = shared.accepted + count;
  traffic(100, 0, N_OUTPUTS - 1, '1, '1);
  shared.send_budget = count;
  waited = 0;
  while (shared.accepted < target && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  shared.source_on   = 0;
  shared.send_budget = -1;
  wait_cycles(4);
  if (shared.accepted < target) shared.fail("sources did not send every cell");
endtask

task automatic wait_reports_settled(int limit = 20000);
  int waited;
  bit equal;
  waited = 0;
  do begin
    equal = 1;
    for (int j = 0; j < N_OUTPUTS; j++)
    if (u_sched.occupancy[j] != shared.output_cells[j]) equal = 0;
    if (!equal) @(posedge clk);
    waited++;
  end while (!equal && waited < limit);
  if (!equal) shared.fail("scheduler occupancy never matched the queued cells");
endtask

task automatic expect_counter(int index, longint value, string what);
  expect_reg(counter_addr(index), value, what);
endtask

task automatic expect_error_bit(int bit_index, bit value);
  logic [31:0] data;
  read_reg(LC_REG_ERR_STATUS, data);
  if (data[bit_index] !== value)
    shared.fail($sformatf(
                "ERR_STATUS bit %0d is %0d, expected %0d", bit_index, data[bit_index], value));
endtask

task automatic expect_irq(bit value, int cycles);
  for (int i = 0; i < cycles; i++) begin
    if (irq === value) return;
    @(posedge clk);
  end
  if (irq !== value) shared.fail($sformatf("irq_o is %0d, expected %0d", irq, value));
endtask

// Every queue of the output flushed with the write must hold only cells
// admitted after it. The last descriptor leaves in the cycle in which
// FLUSH_BUSY first reads 0, so the check waits for it.
task automatic check_flush_left(int output_index, int class_index, bit all);
  wait_cycles(4);
  for (int c = 0; c < N_CLASSES; c++) begin
    if (!all && c != class_index) continue;
    if (u_path.queues[queue_of(
            output_index, c
        )].size() > 0 && u_path.queues[queue_of(
            output_index, c
        )][0].admitted <= shared.flush_write_cycle)
      shared.fail($sformatf(
                  "queue %0d keeps a cell admitted before its flush", queue_of(output_index, c)));
  end
endtask

// -----------------------------------------------------------------------------
// Enqueue and dequeue basics
// -----------------------------------------------------------------------------
task automatic test_enq_basic();
  set_enable(1);
  shared.grant_on = 0;
  send_mix(60);
  wait_cycles(20);
  if (shared.admitted != 60) shared.fail($sformatf("%0d of 60 cells admitted", shared.admitted));
  expect_reg(LC_REG_FREE_CELLS, CELLS - 60, "FREE_CELLS");
  for (int q = 0; q < N_QUEUES; q++) begin
    if (shared.queue_length[q] == 0 && q % 11 != 0) continue;
    write_reg(LC_REG_QUEUE_INDEX, 32'(q));
    expect_reg(LC_REG_QUEUE_LENGTH, shared.queue_length[q], $sformatf("QUEUE_LENGTH %0d", q));
  end
  wait_reports_settled();
  if (shared.arrival_sum != 60)
    shared.fail($sformatf("arrival reports carry %0d cells", shared.arrival_sum));
  finish_test();
endtask

task automatic test_deq_basic();
  set_enable(1);
  shared.grant_on = 0;
  send_cells(20, 3, 32'h1, 32'h1);
  wait_occupancy(3, 20);
  shared.grant_on = 1;
  for (int c = 0; c < N_CLASSES; c++) set_class(c, 0, c == N_CLASSES - 1, ALPHA_ONE, c + 1);
  send_cells(40, 5, '1, '1);
  drain();
  if (shared.dequeued != 60) shared.fail($sformatf("%0d of 60 cells dequeued", shared.dequeued));
  finish_test();
endtask

task automatic test_same_queue_append_dequeue();
  set_enable(1);
  shared.grant_on = 0;
  send_cells(1, 2, 32'h1, 32'h1);
  for (int k = 0; k < 16; k++) begin
    wait_occupancy(2, 1);
    wait_cycles(rng.below(2));
    shared.manual_grants.push_back(2);
    wait_cycles(k % 8);
    send_cells(1, 2, 32'h1, 32'h1);
    wait_cycles(20);
  end
  finish_test();
endtask

task automatic test_back_to_back_one_queue();
  set_enable(1);
  set_class(2, 0, 0, ALPHA_MAX_CODE, 1);
  shared.slot_len = 2;
  shared.grant_on = 0;
  send_cells(200, 1, 32'h4, 32'h2);
  wait_occupancy(1, 200);
  shared.grant_on = 1;
  send_cells(600, 1, 32'h4, 32'h2);
  finish_test();
endtask

task automatic test_fill_and_grant_consecutive();
  set_enable(1);
  set_class(N_CLASSES - 1, 0, 1, ALPHA_ONE, 1);
  shared.grant_on = 0;
  send_cells(4, 4, 32'h1, 32'h1);
  for (int k = 0; k < 24; k++) begin
    wait_reports_settled();
    if (u_sched.occupancy[4] < 2) begin
      send_cells(3, 4, 32'h1, 32'h1);
      wait_reports_settled();
    end
    shared.manual_grants.push_back(4);
    wait_cycles(k % 8);
    send_cells(1, 4, 1 << (N_CLASSES - 1), 32'h2);
    wait_cycles(16);
  end
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Flush
// -----------------------------------------------------------------------------
task automatic test_flush_race();
  set_enable(1);
  shared.grant_on = 0;
  for (int k = 0; k < 16; k++) begin
    send_cells(3, 6, 32'h2, 32'h1);
    wait_occupancy(6, shared.output_cells[6]);
    fork
      flush(6, 1, 0);
      begin
        wait_cycles(k % 6);
        shared.manual_grants.push_back(6);
      end
      begin
        wait_cycles(k % 5);
        send_cells(1, 6, 32'h2, 32'h1);
      end
    join
    wait_flush_done();
    check_flush_left(6, 1, 0);
    drain();
    shared.grant_on = 0;
  end
  finish_test();
endtask

task automatic test_flush_output();
  logic   [31:0] status;
  longint        first_write;
  set_enable(1);
  shared.grant_on = 0;
  send_cells(48, 9, '1, '1);
  send_cells(10, 10, '1, '1);
  wait_reports_settled();
  flush(9, 0, 1);
  first_write = shared.flush_write_cycle;
  read_reg(LC_REG_STATUS, status);
  if (!status[STATUS_FLUSH_BUSY_BIT]) shared.fail("FLUSH_BUSY low during a flush");
  flush(10, 0, 1);
  shared.flush_write_cycle = first_write;
  expect_counter(CNT_CFG_ERRORS, 1, "CFG_ERRORS after a flush while one runs");
  expect_error_bit(ERR_CFG, 1);
  traffic(30, 9, 9, '1, '1);
  wait_flush_done();
  shared.source_on = 0;
  wait_cycles(8);
  check_flush_left(9, 0, 1);
  if (shared.flushed != 48) shared.fail($sformatf("%0d of 48 cells flushed", shared.flushed));
  if (shared.output_cells[10] != 10) shared.fail("refused flush changed output 10");
  wait_reports_settled();
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Reports
// -----------------------------------------------------------------------------
task automatic test_report_pending_grant();
  longint start;
  set_enable(1);
  shared.slot_len = 32;
  for (int k = 0; k < 40; k++) begin
    start = shared.dequeued;
    send_cells(1, k % N_OUTPUTS, 32'h1 << (k % N_CLASSES), 32'h1 << (k % N_SOURCES));
    for (int i = 0; i < 400 && shared.dequeued == start; i++) @(posedge clk);
    wait_cycles(rng.range(1, 40));
  end
  finish_test();
  if (shared.arrival_sum != shared.admitted)
    shared.fail(
        $sformatf(
        "arrival reports carry %0d cells for %0d admitted", shared.arrival_sum, shared.admitted));
  if (shared.discard_sum != 0)
    shared.fail($sformatf("discard reports carry %0d cells with no discard", shared.discard_sum));
  expect_counter(CNT_STALE_GRANTS, 0, "STALE_GRANTS");
endtask

task automatic test_report_discard_timing();
  int j;
  set_enable(1);
  shared.slot_len = MIN_SLOT_LEN;
  for (int k = 0; k < 48; k++) begin
    j = k % N_OUTPUTS;
    shared.grant_on = 0;
    send_cells(1 + k % 2, j, 32'h1, 32'h1);
    wait_occupancy(j, 1 + k % 2);
    shared.grant_lo = j;
    shared.grant_hi = j;
    shared.grant_on = 1;
    while (slot_start !== 1'b1) @(posedge clk);
    wait_cycles(k % MIN_SLOT_LEN);
    flush(j, 0, 0);
    wait_flush_done();
    drain();
  end
  finish_test();
endtask

task automatic test_report_bound();
  set_enable(1);
  for (int c = 0; c < N_CLASSES; c++) set_class(c, 0, 0, ALPHA_MAX_CODE, 1);
  shared.slot_len = MIN_SLOT_LEN;
  shared.tready_percent = 100;
  shared.report_latency_max = 0;
  shared.report_changes = 0;
  traffic(30, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(12000);
  traffic(100, 0, N_OUTPUTS / 2, '1, '1);
  wait_cycles(3000);
  finish_test();
  figure("report_latency_max", $sformatf("%0d", shared.report_latency_max));
  figure("report_bound", $sformatf("%0d", REPORT_BOUND));
  figure("report_changes", $sformatf("%0d", shared.report_changes));
  if (shared.report_latency_max > REPORT_BOUND)
    shared.fail(
        $sformatf(
        "count change reported %0d cycles late, bound %0d", shared.report_latency_max, REPORT_BOUND
        ));
  if (shared.report_changes == 0) shared.fail("no count change measured");
endtask

// Head reports under back-to-back dequeues of one output
task automatic clear_head_figures();
  shared.report_latency_max = 0;
  shared.report_changes = 0;
  shared.head_latency_max = 0;
  shared.head_sent = 0;
  shared.stamp_checks = 0;
  shared.stale_age_max = 0;
  shared.stale_unowed_max = 0;
endtask

task automatic head_figures(string name);
  figure({name, "_report_latency_max"}, $sformatf("%0d", shared.report_latency_max));
  figure({name, "_head_latency_max"}, $sformatf("%0d", shared.head_latency_max));
  figure({name, "_head_reports_owed_sent"}, $sformatf("%0d", shared.head_sent));
  figure({name, "_stamp_age_max"}, $sformatf("%0d", shared.stale_age_max));
  figure({name, "_stamp_age_unowed_max"}, $sformatf("%0d", shared.stale_unowed_max));
  figure({name, "_stamps_checked"}, $sformatf("%0d", shared.stamp_checks));
  if (shared.head_sent == 0) shared.fail("no owed head report was sent");
  if (shared.stamp_checks == 0) shared.fail("no held stamp was checked");
  if (shared.report_latency_max > REPORT_BOUND)
    shared.fail($sformatf(
                "count change reported %0d cycles late, bound %0d",
                shared.report_latency_max,
                REPORT_BOUND
                ));
endtask

// A deep output flushed while grants and cells keep the other outputs busy.
// One class holds the deep queue, so every flush step moves its head stamp.
task automatic test_head_flush_deep();
  localparam int DEEP = 400;
  localparam int DEEP_OUTPUT = 3;
  int queued;
  set_enable(1);
  shared.slot_len = 2;
  shared.grant_on = 0;
  send_cells(DEEP, DEEP_OUTPUT, 32'h4, '1);
  wait_reports_settled();
  queued = shared.output_cells[DEEP_OUTPUT];
  if (queued != DEEP) shared.fail($sformatf("%0d of %0d cells queued", queued, DEEP));

  clear_head_figures();
  shared.slot_len = 4;
  shared.grant_lo = DEEP_OUTPUT + 1;
  shared.grant_hi = N_OUTPUTS - 1;
  shared.grant_on = 1;
  traffic(6, DEEP_OUTPUT + 1, N_OUTPUTS - 1, '1, '1);
  wait_cycles(200);
  flush(DEEP_OUTPUT, 0, 1);
  wait_flush_done();
  check_flush_left(DEEP_OUTPUT, 0, 1);
  wait_occupancy(DEEP_OUTPUT, 0);
  shared.source_on = 0;
  finish_test();
  if (shared.flushed != queued)
    shared.fail($sformatf("%0d of %0d cells flushed", shared.flushed, queued));
  head_figures("head_flush_deep");
endtask

// Grants on one output in every second cycle, with cells arriving as fast
task automatic test_head_grant_fastest();
  localparam int BACKLOG = 300;
  localparam int RUN_CYCLES = 6000;
  localparam int FAST_OUTPUT = 5;
  longint start;
  set_enable(1);
  shared.slot_len = 2;
  shared.grant_on = 0;
  send_cells(BACKLOG, FAST_OUTPUT, 32'h1, '1);
  wait_occupancy(FAST_OUTPUT, BACKLOG);

  clear_head_figures();
  start = shared.dequeued;
  shared.grant_lo = FAST_OUTPUT;
  shared.grant_hi = FAST_OUTPUT;
  shared.grant_on = 1;
  traffic(100, FAST_OUTPUT, FAST_OUTPUT, 32'h1, '1);
  wait_cycles(RUN_CYCLES);
  shared.source_on = 0;
  figure("head_grant_fastest_dequeued", $sformatf("%0d", shared.dequeued - start));
  if (shared.dequeued - start < RUN_CYCLES / 2 - 8)
    shared.fail($sformatf(
                "%0d cells dequeued in %0d cycles", shared.dequeued - start, RUN_CYCLES));
  finish_test();
  head_figures("head_grant_fastest");
endtask

// -----------------------------------------------------------------------------
// Admission
// -----------------------------------------------------------------------------
task automatic test_reservation_lowered();
  int min_cells;
  int headroom;
  min_cells = 8;
  headroom  = 32;
  set_shared(CELLS - N_SOURCES * N_CLASSES * min_cells - N_SOURCES * headroom);
  for (int c = 0; c < N_CLASSES; c++) set_min(c, min_cells);
  set_headroom(3, headroom);
  set_class(3, 1, 0, ALPHA_ONE, 1);
  set_enable(1);
  shared.slot_len = 24;
  shared.release_min_delay = 20;
  shared.release_max_delay = 300;
  traffic(100, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(4000);
  for (int c = 0; c < N_CLASSES; c++) set_min(c, 0);
  set_shared(CELLS - N_SOURCES * headroom);
  wait_cycles(8000);
  shared.release_min_delay = 1;
  shared.release_max_delay = 20;
  finish_test();
  figure("reservation_lowered_lossless_drops", $sformatf("%0d", shared.lossless_drops));
endtask

// A lossless group with no cell and room in its minimum is never paused
bit watch_stop;

task automatic watch_empty_pause();
  int streak[N_PGS];
  foreach (streak[p]) streak[p] = 0;
  while (!watch_stop) begin
    @(posedge clk);
    for (int p = 0; p < N_PGS; p++) begin
      if (pause[p] === 1'b1 && shared.pg_cells[p] == 0 && class_min[p%N_CLASSES] > 0) streak[p]++;
      else streak[p] = 0;
      if (streak[p] == 3) shared.fail($sformatf("pause_o bit %0d set for an empty group", p));
    end
  end
endtask

task automatic test_pause_empty_pg();
  watch_stop = 0;
  fork
    watch_empty_pause();
  join_none

  // SHARED_SIZE 0
  set_shared(0);
  set_min(3, 64);
  set_headroom(3, 64);
  set_class(3, 1, 0, ALPHA_ONE, 1);
  set_enable(1);
  shared.grant_on = 0;
  wait_cycles(300);
  if (pause !== '0) shared.fail("pause_o set with no cell held");
  send_cells(40, 0, 32'h8, 32'h1);
  wait_cycles(10);
  if (pause[3] !== 1'b0) shared.fail("pause_o set before the minimum region is full");
  send_cells(24, 0, 32'h8, 32'h1);
  wait_cycles(10);
  if (pause[3] !== 1'b1) shared.fail("pause_o low with the minimum region full and no shared room");
  drain();

  // ALPHA 1/128 with lossy classes holding the shared pool
  apply_reset(RESET_CYCLES);
  wait_resync();
  set_shared(CELLS - N_SOURCES * 4 - N_SOURCES * 16);
  set_min(3, 4);
  set_headroom(3, 16);
  set_class(3, 1, 0, 0, 1);
  set_class(0, 0, 0, ALPHA_MAX_CODE, 1);
  set_class(1, 0, 0, ALPHA_MAX_CODE, 1);
  set_enable(1);
  shared.grant_on = 0;
  traffic(100, 0, N_OUTPUTS - 1, 32'h3, 32'hE);
  wait_cycles(3000);
  shared.source_on = 0;
  wait_cycles(20);
  figure("pause_empty_free_cells", $sformatf("%0d", CELLS - shared.queued));
  if (pause[3] !== 1'b0) shared.fail("pause_o set for an empty group at ALPHA 1/128");
  send_cells(3, 1, 32'h8, 32'h1);
  wait_cycles(10);
  if (pause[3] !== 1'b0) shared.fail("pause_o set with room in the minimum region");
  watch_stop = 1;
  finish_test();
endtask

task automatic test_min_headroom_lowered();
  set_shared(CELLS - N_SOURCES * (16 + 7 * 4) - N_SOURCES * 32);
  for (int c = 0; c < N_CLASSES; c++) set_min(c, (c == 2) ? 16 : 4);
  set_headroom(2, 32);
  set_class(2, 1, 0, 6, 1);
  set_xon(2, 4);
  set_enable(1);
  shared.slot_len = 20;
  shared.release_max_delay = 100;
  traffic(100, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(3000);
  set_min(2, 2);
  set_headroom(2, 8);
  for (int c = 0; c < N_CLASSES; c++) if (c != 2) set_min(c, 1);
  wait_cycles(5000);
  finish_test();
endtask

task automatic test_lossless_no_drop();
  int headroom;
  int delay;
  delay = shared.pause_delay;
  headroom = (delay + 13) / 2 + 2;
  set_shared(CELLS - N_SOURCES * 2 * 4 - N_SOURCES * 2 * headroom);
  set_min(0, 4);
  set_min(1, 4);
  set_headroom(0, headroom);
  set_headroom(1, headroom);
  set_class(0, 1, 0, ALPHA_ONE, 1);
  set_class(1, 1, 0, ALPHA_ONE, 1);
  set_enable(1);
  shared.slot_len = MIN_SLOT_LEN;
  // The buffer takes longer to fill in a larger build, so the congested run
  // grows with CELLS
  traffic(100, 0, 0, 32'h23, '1);
  wait_cycles(12000 * CELLS / 1024);
  finish_test(0);
  figure($sformatf("lossless_drops_delay_%0d", delay), $sformatf("%0d", shared.lossless_drops));
  figure($sformatf("lossless_headroom_delay_%0d", delay), $sformatf("%0d", headroom));
  if (shared.lossless_drops != 0)
    shared.fail($sformatf("%0d lossless drops at response delay %0d", shared.lossless_drops, delay
                ));
  if (shared.pause_rises == 0) shared.fail("no pause_o raised under congestion");
endtask

task automatic test_lossy_settle();
  int          codes    [4] = '{4, 7, 8, 10};
  int          pool;
  real         alpha;
  real         expected;
  logic [31:0] value;
  pool = 1000;
  set_shared(pool);
  set_enable(1);
  shared.grant_on = 0;
  foreach (codes[i]) begin
    set_class(0, 0, 0, codes[i], 1);
    alpha = 2.0 ** (codes[i] - ALPHA_ONE);
    expected = alpha / (1.0 + alpha) * pool;
    send_cells(int'(expected) + 64, 0, 32'h1, 32'h1);
    wait_cycles(10);
    write_reg(LC_REG_PG_INDEX, 0);
    read_reg(LC_REG_PG_SHARED, value);
    figure($sformatf("lossy_settle_alpha_code_%0d", codes[i]), $sformatf("%0d", value));
    figure($sformatf("lossy_settle_alpha_code_%0d_target", codes[i]), $sformatf("%0.1f", expected));
    if (real'(value) > expected + 1.0 || real'(value) < expected - 1.0)
      shared.fail($sformatf("alpha code %0d settles at %0d, target %0.1f", codes[i], value, expected
                  ));
    if (shared.dropped_by_reason[REASON_SHARED_LIMIT] == 0) shared.fail("no shared-limit drop");
    wait_reports_settled();
    flush(0, 0, 0);
    wait_flush_done();
    wait_occupancy(0, 0);
    wait_cycles(40);
  end
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Throughput
// -----------------------------------------------------------------------------
task automatic measure(int window, output real enq_rate, output real deq_rate);
  shared.enq_window_count = 0;
  shared.deq_window_count = 0;
  shared.measure_window   = 1;
  wait_cycles(window);
  shared.measure_window = 0;
  enq_rate = real'(shared.enq_window_count) / real'(window / 2);
  deq_rate = real'(shared.deq_window_count) / real'(window / 2);
endtask

task automatic test_throughput();
  localparam int WINDOW = 4000;
  real enq_one;
  real deq_one;
  real enq_mix;
  real deq_mix;
  longint drops;
  set_enable(1);
  for (int c = 0; c < N_CLASSES; c++) set_class(c, 0, 0, ALPHA_MAX_CODE, 1);
  shared.slot_len = 2;
  shared.grant_on = 0;

  // One queue, with a backlog so that grants never wait for cells
  send_cells(100, 0, 32'h1, 32'h1);
  wait_occupancy(0, 100);
  shared.deq_latency_max = 0;
  foreach (shared.grant_cycles[j]) shared.grant_cycles[j].delete();
  shared.grant_on = 1;
  traffic(100, 0, 0, 32'h1, 32'h1);
  wait_cycles(200);
  measure(WINDOW, enq_one, deq_one);
  drain();

  // Random mix
  traffic(100, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(400);
  measure(WINDOW, enq_mix, deq_mix);
  finish_test();
  drops = 0;
  foreach (shared.dropped_by_reason[r]) drops += shared.dropped_by_reason[r];

  figure("enq_rate_one_queue", $sformatf("%0.4f", enq_one));
  figure("enq_rate_mix", $sformatf("%0.4f", enq_mix));
  figure("deq_rate_one_queue", $sformatf("%0.4f", deq_one));
  figure("deq_rate_mix", $sformatf("%0.4f", deq_mix));
  figure("deq_latency_max", $sformatf("%0d", shared.deq_latency_max));
  if (drops != 0) shared.fail($sformatf("%0d drops during the throughput runs", drops));
  if (enq_one < 0.999) shared.fail("enqueue rate on one queue below one per two cycles");
  if (enq_mix < 0.999) shared.fail("enqueue rate on the mix below one per two cycles");
  if (deq_one < 0.999) shared.fail("dequeue rate below one per two cycles");
  if (shared.deq_latency_max > DEQ_LATENCY_TARGET)
    shared.fail($sformatf("descriptor %0d cycles after its grant", shared.deq_latency_max));
endtask

// -----------------------------------------------------------------------------
// Errors
// -----------------------------------------------------------------------------
task automatic test_release_errors();
  set_enable(1);
  write_reg(LC_REG_ERR_IRQ_EN, 32'(1 << ERR_RELEASE));
  shared.slot_len = MIN_SLOT_LEN;
  traffic(20, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(500);
  shared.corrupt_requests   = 6;
  shared.duplicate_requests = 6;
  for (int i = 0; i < 20000 && (shared.corrupt_requests + shared.duplicate_requests) > 0; i++)
    @(posedge clk);
  wait_cycles(500);
  expect_irq(1, 4);
  finish_test();
  if (shared.release_errors != 12)
    shared.fail($sformatf("%0d release errors for 12 bad releases", shared.release_errors));
  expect_error_bit(ERR_RELEASE, 1);
endtask

task automatic test_unexpected_grant();
  set_enable(1);
  write_reg(LC_REG_ERR_IRQ_EN, 32'(1 << ERR_UNEXPECTED_GRANT));
  shared.grant_on = 0;
  shared.manual_grants.push_back(3);
  wait_cycles(12);
  expect_counter(CNT_UNEXPECTED_GRANTS, 1, "UNEXPECTED_GRANTS");
  expect_error_bit(ERR_UNEXPECTED_GRANT, 1);
  expect_irq(1, 2);
  write_reg(LC_REG_ERR_STATUS, 32'(1 << ERR_UNEXPECTED_GRANT));
  expect_error_bit(ERR_UNEXPECTED_GRANT, 0);
  expect_irq(0, 3);

  // Cells queued but not yet reported
  shared.tready_percent = 0;
  send_cells(5, 4, 32'h1, 32'h1);
  wait_cycles(20);
  shared.manual_grants.push_back(4);
  wait_cycles(12);
  expect_counter(CNT_UNEXPECTED_GRANTS, 2, "UNEXPECTED_GRANTS");
  if (shared.dequeued != 0) shared.fail("an unexpected grant dequeued a cell");
  shared.tready_percent = 100;
  shared.grant_on = 1;
  finish_test();
  expect_counter(CNT_UNEXPECTED_GRANTS, 2, "UNEXPECTED_GRANTS");
endtask

// Grant FIFO of the specification, run over the grants that were issued
function automatic int expected_overflows();
  int     count;
  int     start;
  int     overflows;
  int     next;
  bit     pop;
  longint first;
  longint last;
  if (shared.manual_cycles.size() == 0) return 0;
  first = shared.manual_cycles[0];
  last = shared.manual_cycles[$];
  count = 0;
  overflows = 0;
  next = 0;
  for (longint t = first; t <= last; t++) begin
    start = count;
    pop   = ((t - shared.run_start) % 2 == 1) && start > 0;
    if (next < shared.manual_cycles.size() && shared.manual_cycles[next] == t) begin
      next++;
      if (start >= GRANT_FIFO_DEPTH) overflows++;
      else count++;
    end
    if (pop) count--;
  end
  return overflows;
endfunction

task automatic test_grant_overflow();
  int overflows;
  set_enable(1);
  shared.grant_on = 0;
  send_cells(30, 5, 32'h1, 32'h1);
  wait_occupancy(5, 30);
  shared.manual_cycles.delete();
  for (int i = 0; i < 12; i++) shared.manual_grants.push_back(5);
  wait_cycles(40);
  overflows = expected_overflows();
  figure("grant_overflow_expected", $sformatf("%0d", overflows));
  expect_counter(CNT_GRANT_OVERFLOWS, overflows, "GRANT_OVERFLOWS");
  expect_error_bit(ERR_GRANT_OVERFLOW, overflows > 0);
  if (shared.dequeued != 12 - overflows)
    shared.fail($sformatf("%0d dequeued for %0d grants taken", shared.dequeued, 12 - overflows));
  if (overflows == 0) shared.fail("grant burst did not overflow the grant FIFO");
  finish_test();
endtask

task automatic test_disabled_drop();
  shared.grant_on = 0;
  send_mix(20);
  wait_cycles(6);
  if (shared.dropped_by_reason[REASON_DISABLED] != 20)
    shared.fail($sformatf(
                "%0d of 20 cells dropped as disabled", shared.dropped_by_reason[REASON_DISABLED]));
  set_enable(1);
  wait_cycles(4);
  send_mix(20);
  wait_cycles(6);
  if (shared.admitted != 20) shared.fail($sformatf("%0d of 20 cells admitted", shared.admitted));
  set_enable(0);
  wait_cycles(4);
  send_mix(20);
  wait_cycles(6);
  if (shared.dropped_by_reason[REASON_DISABLED] != 40)
    shared.fail($sformatf(
                "%0d of 40 cells dropped as disabled", shared.dropped_by_reason[REASON_DISABLED]));
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
task automatic expect_slverr(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                             bit expect_error, string what);
  logic [31:0] rdata;
  logic        slverr;
  apb_transfer(write, addr, data, 4'hF, rdata, slverr);
  if (slverr !== expect_error)
    shared.fail($sformatf("%s (0x%03h): pslverr %0d", what, addr, slverr));
  if (!write && expect_error && rdata !== 32'd0)
    shared.fail($sformatf("%s (0x%03h): unmapped read returns 0x%08h", what, addr, rdata));
endtask

task automatic test_regs_access();
  logic [31:0] data;
  logic slverr;
  logic [31:0] param;
  longint cfg_errors;
  logic [APB_ADDR_W-1:0] read_only[] = '{
      LC_REG_ID,
      LC_REG_PARAM,
      LC_REG_STATUS,
      LC_REG_FREE_CELLS,
      LC_REG_SHARED_USED,
      LC_REG_PG_MIN,
      LC_REG_PG_SHARED,
      LC_REG_PG_HEADROOM,
      LC_REG_QUEUE_LENGTH
  };

  // Reset values
  param = '0;
  param[PARAM_OUTPUTS_LSB+:8] = 8'(N_OUTPUTS);
  param[PARAM_CLASSES_LSB+:8] = 8'(N_CLASSES);
  param[PARAM_SOURCES_LSB+:8] = 8'(N_SOURCES);
  param[PARAM_CELLS_LSB+:8] = 8'(ADDR_W);
  expect_reg(LC_REG_ID, LC_ID_VALUE, "ID");
  expect_reg(LC_REG_PARAM, param, "PARAM");
  expect_reg(LC_REG_CTRL, 0, "CTRL");
  expect_reg(LC_REG_COMMAND, 0, "COMMAND");
  expect_reg(LC_REG_FLUSH, 0, "FLUSH");
  expect_reg(LC_REG_SHARED_SIZE, CELLS, "SHARED_SIZE");
  expect_reg(LC_REG_STATUS, 0, "STATUS");
  expect_reg(LC_REG_FREE_CELLS, CELLS, "FREE_CELLS");
  expect_reg(LC_REG_SHARED_USED, 0, "SHARED_USED");
  expect_reg(LC_REG_PG_INDEX, 0, "PG_INDEX");
  expect_reg(LC_REG_PG_MIN, 0, "PG_MIN");
  expect_reg(LC_REG_PG_SHARED, 0, "PG_SHARED");
  expect_reg(LC_REG_PG_HEADROOM, 0, "PG_HEADROOM");
  expect_reg(LC_REG_QUEUE_INDEX, 0, "QUEUE_INDEX");
  expect_reg(LC_REG_QUEUE_LENGTH, 0, "QUEUE_LENGTH");
  expect_reg(LC_REG_ERR_STATUS, 0, "ERR_STATUS");
  expect_reg(LC_REG_ERR_IRQ_EN, 0, "ERR_IRQ_EN");
  for (int c = 0; c < N_CLASSES; c++) begin
    expect_reg(class_addr(c, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_ONE, 1), $sformatf(
               "CLASS_CTRL %0d", c));
    expect_reg(class_addr(c, CLASS_MIN_OFFSET), 0, $sformatf("MIN %0d", c));
    expect_reg(class_addr(c, CLASS_HEADROOM_OFFSET), 0, $sformatf("HEADROOM %0d", c));
    expect_reg(class_addr(c, CLASS_XON_OFFSET), 0, $sformatf("XON_DELTA %0d", c));
    expect_reg(class_drop_addr(c), 0, $sformatf("class %0d drops", c));
  end
  for (int i = 0; i < COUNTER_COUNT; i++) expect_counter(i, 0, $sformatf("counter %0d", i));

  // Unmapped and read-only addresses
  expect_slverr(0, 12'h03C, 0, 1, "unmapped read");
  expect_slverr(0, 12'hFFC, 0, 1, "unmapped read");
  expect_slverr(0, counter_addr(COUNTER_COUNT), 0, 1, "read past the counters");
  expect_slverr(0, class_addr(N_CLASSES, 0), 0, 1, "read past the class table");
  expect_slverr(1, 12'h03C, 32'hFFFF_FFFF, 1, "unmapped write");
  foreach (read_only[i]) expect_slverr(1, read_only[i], 32'h5A5A_5A5A, 1, "read-only write");
  expect_slverr(1, counter_addr(CNT_ENQUEUED), 32'h5A5A_5A5A, 1, "counter write");
  expect_reg(LC_REG_ID, LC_ID_VALUE, "ID after a write");
  expect_reg(LC_REG_FREE_CELLS, CELLS, "FREE_CELLS after a write");
  expect_reg(counter_addr(CNT_ENQUEUED), 0, "ENQUEUED after a write");

  // Byte lanes and field widths
  apb_transfer(1, class_addr(1, CLASS_XON_OFFSET), 32'hFFFF_FFFF, 4'b0001, data, slverr);
  expect_reg(class_addr(1, CLASS_XON_OFFSET), 32'hFF, "XON_DELTA low lane");
  apb_transfer(1, class_addr(1, CLASS_XON_OFFSET), 32'h1234_5678, 4'b0010, data, slverr);
  expect_reg(class_addr(1, CLASS_XON_OFFSET), 32'h56FF & ((1 << CNT_W) - 1), "XON_DELTA lane 1");
  apb_transfer(1, class_addr(1, CLASS_XON_OFFSET), 32'hFFFF_FFFF, 4'b1100, data, slverr);
  expect_reg(class_addr(1, CLASS_XON_OFFSET), 32'h56FF & ((1 << CNT_W) - 1),
             "XON_DELTA upper lanes");
  write_reg(class_addr(1, CLASS_XON_OFFSET), 32'hFFFF_FFFF);
  expect_reg(class_addr(1, CLASS_XON_OFFSET), (1 << CNT_W) - 1, "XON_DELTA width");
  write_reg(class_addr(1, CLASS_XON_OFFSET), 0);
  apb_transfer(1, LC_REG_SHARED_SIZE, 32'h0000_0100, 4'b0010, data, slverr);
  expect_reg(LC_REG_SHARED_SIZE, (CELLS & ~32'hFF00) | 32'h100, "SHARED_SIZE lane 1");
  write_reg(LC_REG_SHARED_SIZE, CELLS);
  write_reg(class_addr(2, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, 3, 9));
  apb_transfer(1, class_addr(2, CLASS_CTRL_OFFSET), 32'h0000_0023, 4'b0001, data, slverr);
  expect_reg(class_addr(2, CLASS_CTRL_OFFSET), class_ctrl_word(1, 1, 2, 9), "CLASS_CTRL lane 0");
  write_reg(class_addr(2, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_ONE, 1));
  write_reg(LC_REG_PG_INDEX, 5);
  expect_reg(LC_REG_PG_INDEX, 5, "PG_INDEX");
  write_reg(LC_REG_QUEUE_INDEX, 9);
  expect_reg(LC_REG_QUEUE_INDEX, 9, "QUEUE_INDEX");
  write_reg(LC_REG_CTRL, 32'hFFFF_FFFF);
  read_reg(LC_REG_CTRL, data);
  if (data[CTRL_ENABLE_BIT] !== 1'b1) shared.fail("CTRL.ENABLE not set");
  write_reg(LC_REG_CTRL, 0);

  // Reservation check
  cfg_errors = 0;
  apb_transfer(1, class_addr(0, CLASS_MIN_OFFSET), 1, 4'hF, data, slverr);
  cfg_errors++;
  expect_reg(class_addr(0, CLASS_MIN_OFFSET), 0, "MIN after a refused write");
  expect_counter(CNT_CFG_ERRORS, cfg_errors, "CFG_ERRORS");
  expect_error_bit(ERR_CFG, 1);
  set_shared(CELLS - N_SOURCES * 8);
  set_min(0, 8);
  expect_reg(class_addr(0, CLASS_MIN_OFFSET), 8, "MIN");
  apb_transfer(1, class_addr(1, CLASS_MIN_OFFSET), 1, 4'hF, data, slverr);
  cfg_errors++;
  expect_reg(class_addr(1, CLASS_MIN_OFFSET), 0, "MIN after a refused write");
  apb_transfer(1, class_addr(1, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_MAX_CODE + 1, 1),
               4'hF, data, slverr);
  cfg_errors++;
  apb_transfer(1, class_addr(1, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_ONE, 0), 4'hF, data,
               slverr);
  cfg_errors++;
  expect_reg(class_addr(1, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_ONE, 1),
             "CLASS_CTRL after refused writes");
  set_headroom(2, 100);
  expect_reg(class_addr(2, CLASS_HEADROOM_OFFSET), 100, "HEADROOM of a lossy class");
  apb_transfer(1, class_addr(2, CLASS_CTRL_OFFSET), class_ctrl_word(1, 0, ALPHA_ONE, 1), 4'hF, data,
               slverr);
  cfg_errors++;
  expect_reg(class_addr(2, CLASS_CTRL_OFFSET), class_ctrl_word(0, 0, ALPHA_ONE, 1),
             "CLASS_CTRL after a refused lossless write");
  apb_transfer(1, LC_REG_SHARED_SIZE, CELLS, 4'hF, data, slverr);
  cfg_errors++;
  expect_reg(LC_REG_SHARED_SIZE, CELLS - N_SOURCES * 8, "SHARED_SIZE after a refused write");
  expect_counter(CNT_CFG_ERRORS, cfg_errors, "CFG_ERRORS");

  // Error status and interrupt
  write_reg(LC_REG_ERR_STATUS, 0);
  expect_error_bit(ERR_CFG, 1);
  write_reg(LC_REG_ERR_IRQ_EN, 32'(1 << ERR_CFG));
  expect_irq(1, 2);
  write_reg(LC_REG_ERR_STATUS, 32'(1 << ERR_CFG));
  expect_error_bit(ERR_CFG, 0);
  expect_irq(0, 2);
  apb_transfer(1, class_addr(1, CLASS_MIN_OFFSET), 1, 4'hF, data, slverr);
  cfg_errors++;
  expect_irq(1, 3);
  write_reg(LC_REG_ERR_IRQ_EN, 0);
  expect_irq(0, 3);
  write_reg(LC_REG_ERR_STATUS, 32'hFFFF_FFFF);
  expect_reg(LC_REG_ERR_STATUS, 0, "ERR_STATUS after clearing every bit");

  // Counter clear
  set_enable(1);
  send_mix(16);
  wait_cycles(8);
  expect_counter(CNT_ENQUEUED, 16, "ENQUEUED");
  drain();
  write_reg(LC_REG_COMMAND, 32'(1 << COMMAND_CLEAR_COUNTERS_BIT));
  shared.clear_counts();
  for (int i = 0; i < COUNTER_COUNT; i++)
    expect_counter(i, 0, $sformatf("counter %0d after CLEAR_COUNTERS", i));
  for (int c = 0; c < N_CLASSES; c++) expect_reg(class_drop_addr(c), 0, "class drops after clear");
  expect_reg(LC_REG_COMMAND, 0, "COMMAND");
  send_mix(10);
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
task automatic test_reset_mid_traffic();
  set_enable(1);
  shared.slot_len = 20;
  shared.tready_percent = 90;
  traffic(60, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(3000 + rng.below(64));
  apply_reset(RESET_CYCLES);
  if (shared.queued != 0) shared.fail("cells left in the model after reset");
  wait_cycles(rng.below(8));
  set_enable(1);
  wait_resync();
  wait_cycles(3000);
  shared.resync_request = 1;
  wait_cycles(10);
  wait_resync();
  wait_cycles(1000);
  finish_test();
  if (shared.resyncs_accepted < 2)
    shared.fail($sformatf("%0d resync reports taken, expected 2", shared.resyncs_accepted));
endtask

task automatic test_reset_first_access();
  logic [31:0] data;
  logic        slverr;
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(RESET_CYCLES);
  shared.clear_counts();
  shared.first_cycle_traffic = 1;
  @(posedge clk);
  rst_n   <= 1'b1;
  psel    <= 1'b1;
  penable <= 1'b0;
  paddr   <= LC_REG_CTRL;
  pwrite  <= 1'b1;
  pwdata  <= 32'h1;
  pstrb   <= 4'hF;
  @(posedge clk);
  if (s_enq_tready !== 1'b1) shared.fail("s_enq_tready_o low in the first cycle after reset");
  if (s_rel_tready !== 1'b1) shared.fail("s_rel_tready_o low in the first cycle after reset");
  penable <= 1'b1;
  @(posedge clk);
  if (pready !== 1'b1 || pslverr !== 1'b0) shared.fail("first APB access not completed");
  psel    <= 1'b0;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  wait_cycles(10);
  if (shared.accepted != 1 || shared.responses != 1)
    shared.fail("enqueue of the first cycle not served");
  if (shared.release_errors != 1) shared.fail("release of the first cycle not checked");
  expect_reg(LC_REG_CTRL, 1, "CTRL written in the first cycles");
  traffic(40, 0, N_OUTPUTS - 1, '1, '1);
  wait_cycles(1000);
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Reset around a pause_o rise
// -----------------------------------------------------------------------------
localparam int PAUSE_RISE_LIMIT = 4000;
localparam int PAUSE_RESET_OFFSETS = 5;
localparam int PAUSE_RESET_ROUNDS = 4 * PAUSE_RESET_OFFSETS;

// One lossless group fills half of a 64-cell pool alone
task automatic pause_config_single();
  set_shared(64);
  set_min(0, 4);
  set_headroom(0, (shared.pause_delay + 13) / 2 + 2);
  set_class(0, 1, 0, ALPHA_ONE, 1);
  set_enable(1);
  traffic(100, 0, 0, 32'h1, 32'h1);
endtask

// With MIN 0 and ALPHA 8 the busy groups stay below their threshold until
// the 16-cell pool is used up, and then every lossless group pauses at once,
// the idle groups of class 1 included.
task automatic pause_config_group();
  set_shared(16);
  for (int c = 0; c < 2; c++) begin
    set_headroom(c, (shared.pause_delay + 13) / 2 + 2);
    set_class(c, 1, 0, ALPHA_MAX_CODE, 1);
  end
  set_enable(1);
  traffic(100, 0, 0, 32'h1, '1);
endtask

// Bits of pause_o that rise, sampled at the falling edge of their cycle.
// The task returns at that falling edge, so that a reset driven at once is
// sampled by the edge that closes the cycle of the rise.
task automatic wait_pause_rise(output logic [N_PGS-1:0] rising, output longint rise_cycle);
  logic [N_PGS-1:0] previous;
  int               waited;
  @(negedge clk);
  previous = pause;
  rising   = '0;
  waited   = 0;
  while (rising === '0 && waited < PAUSE_RISE_LIMIT) begin
    @(negedge clk);
    rising   = pause & ~previous;
    previous = pause;
    waited++;
  end
  rise_cycle = now();
  if ($isunknown(rising)) shared.fail($sformatf("pause_o reads 0x%h", pause));
  else if (rising === '0) shared.fail($sformatf("no pause_o rise in %0d cycles", waited));
endtask

// APB read whose setup phase is driven from the current edge, so that after
// the edge that ends reset it is the first access the block can take
task automatic read_first_access(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  psel    <= 1'b1;
  penable <= 1'b0;
  paddr   <= addr;
  pwrite  <= 1'b0;
  pwdata  <= 32'd0;
  pstrb   <= 4'd0;
  pprot   <= 3'(rng.below(8));
  @(posedge clk);
  if (pause !== '0) shared.fail($sformatf("pause_o 0x%h in the first cycle after reset", pause));
  penable <= 1'b1;
  @(posedge clk);
  if (pready !== 1'b1 || pslverr !== 1'b0)
    shared.fail($sformatf("first access after reset: pready %b pslverr %b", pready, pslverr));
  data = prdata;
  psel    <= 1'b0;
  penable <= 1'b0;
endtask

// The counters that no book follows are 0 after reset as well
task automatic expect_counters_after_reset();
  check_counter_books(" after reset");
  expect_counter(CNT_STALE_GRANTS, 0, "STALE_GRANTS after reset");
  expect_counter(CNT_UNEXPECTED_GRANTS, 0, "UNEXPECTED_GRANTS after reset");
  expect_counter(CNT_GRANT_OVERFLOWS, 0, "GRANT_OVERFLOWS after reset");
  expect_counter(CNT_CFG_ERRORS, 0, "CFG_ERRORS after reset");
  expect_reg(LC_REG_ERR_STATUS, 0, "ERR_STATUS after reset");
endtask

// The rise shows in cycle t and is seen at its falling edge. The reset is
// first sampled low at the edge that closes t + offset and stays low for hold
// edges. With offset 0 it is driven at that falling edge, so the cycle that
// shows the rise, and counts it, is a reset cycle.
task automatic pause_reset_round(int round, bit group, int offset, int hold, output int bits);
  logic   [N_PGS-1:0] rising;
  longint             rise_cycle;
  longint             reset_cycle;
  logic   [     31:0] data;

  // Congestion
  if (group) pause_config_group();
  else pause_config_single();
  wait_pause_rise(rising, rise_cycle);
  bits = $countones(rising);

  // Reset
  repeat (offset) @(posedge clk);
  rst_n <= 1'b0;
  shared.source_on = 0;
  reset_cycle = now();
  repeat (hold) @(posedge clk);
  if (shared.lossless_drops != 0)
    shared.fail($sformatf("round %0d: %0d lossless drops", round, shared.lossless_drops));
  reset_books();
  rst_n <= 1'b1;
  $display("round %0d: pause_o bits 0x%h rose in cycle %0d, reset in cycles %0d to %0d", round,
           rising, rise_cycle, reset_cycle, reset_cycle + hold - 1);

  // No rise can show before classes are lossless again, so the counter
  // reads 0 in every access from the first on
  read_first_access(counter_addr(CNT_PAUSE_ASSERTIONS), data);
  if (data !== 32'd0)
    shared.fail($sformatf("round %0d: PAUSE_ASSERTIONS reads %0d after reset", round, data));
  expect_counters_after_reset();
  wait_resync();
endtask

task automatic test_reset_at_pause_rise();
  logic   [N_PGS-1:0] rising;
  longint             rise_cycle;
  int                 offset;
  int                 bits;
  int                 several;

  // Each configuration meets each offset once with a one-cycle reset and
  // once with a longer one
  several = 0;
  for (int round = 0; round < PAUSE_RESET_ROUNDS; round++) begin
    offset = (round / 2) % PAUSE_RESET_OFFSETS;
    pause_reset_round(round, round % 2, offset, (round < PAUSE_RESET_ROUNDS / 2) ? 1 : 2 + offset,
                      bits);
    if (bits > 1) several++;
  end
  figure("reset_at_pause_rise_several_bits", $sformatf("%0d", several));
  if (several == 0) shared.fail("no round reset after several pause_o bits rose together");

  // Congestion after the last reset, judged by the end-of-test books
  pause_config_group();
  wait_pause_rise(rising, rise_cycle);
  wait_cycles(2000);
  finish_test();
  figure("reset_at_pause_rise_final_rises", $sformatf("%0d", shared.pause_rises));
endtask

// -----------------------------------------------------------------------------
// Random traffic
// -----------------------------------------------------------------------------
task automatic random_config();
  int headroom;
  int total;
  headroom = (shared.pause_delay + 13) / 2 + 4;
  set_shared(0);
  for (int c = 0; c < N_CLASSES; c++) begin
    set_class(c, rng.percent(30), rng.percent(15), rng.range(3, ALPHA_MAX_CODE), rng.range(1, 8));
    set_min(c, rng.range(0, 4));
    if (class_lossless[c]) set_headroom(c, headroom);
    set_xon(c, rng.range(0, 4));
  end
  total = int'(reserved(-1, 0, -1, 0));
  set_shared(CELLS - total - rng.below(64));
endtask

task automatic test_random_traffic();
  int action;
  int j;
  logic [31:0] status;
  random_config();
  set_enable(1);
  shared.slot_len = rng.percent(30) ? 2 : rng.range(MIN_SLOT_LEN, 32);
  shared.tready_percent = rng.range(60, 100);
  shared.release_max_delay = rng.range(4, 200);
  for (int phase = 0; phase < 8; phase++) begin
    // Phases grow with CELLS, so that the large build fills its buffer and
    // reuses released addresses as the small build does
    traffic(rng.range(20, 100), 0, N_OUTPUTS - 1, '1, '1);
    wait_cycles(rng.range(500, 2000) * CELLS / 1024);
    action = rng.below(6);
    j = rng.below(N_OUTPUTS);
    case (action)
      0: begin
        read_reg(LC_REG_STATUS, status);
        if (!status[STATUS_FLUSH_BUSY_BIT]) flush(j, rng.below(N_CLASSES), rng.percent(50));
      end
      1: shared.resync_request = 1;
      2: begin
        set_enable(0);
        wait_cycles(rng.range(2, 40));
        set_enable(1);
      end
      3: shared.slot_len = rng.percent(30) ? 2 : rng.range(MIN_SLOT_LEN, 32);
      4: shared.tready_percent = rng.range(30, 100);
      default: begin
        j = rng.below(N_CLASSES);
        set_class(j, class_lossless[j], rng.percent(15), rng.range(2, ALPHA_MAX_CODE), rng.range(
                  1, 8));
      end
    endcase
  end
  wait_cycles(200);
  wait_flush_done();
  finish_test();
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
task automatic run_test(string name);
  wait_resync();
  case (name)
    "enq_basic":                  test_enq_basic();
    "deq_basic":                  test_deq_basic();
    "same_queue_append_dequeue":  test_same_queue_append_dequeue();
    "back_to_back_one_queue":     test_back_to_back_one_queue();
    "fill_and_grant_consecutive": test_fill_and_grant_consecutive();
    "flush_race":                 test_flush_race();
    "flush_output":               test_flush_output();
    "report_pending_grant":       test_report_pending_grant();
    "report_discard_timing":      test_report_discard_timing();
    "reservation_lowered":        test_reservation_lowered();
    "pause_empty_pg":             test_pause_empty_pg();
    "min_headroom_lowered":       test_min_headroom_lowered();
    "lossless_no_drop":           test_lossless_no_drop();
    "lossy_settle":               test_lossy_settle();
    "throughput":                 test_throughput();
    "report_bound":               test_report_bound();
    "head_flush_deep":            test_head_flush_deep();
    "head_grant_fastest":         test_head_grant_fastest();
    "release_errors":             test_release_errors();
    "unexpected_grant":           test_unexpected_grant();
    "grant_overflow":             test_grant_overflow();
    "disabled_drop":              test_disabled_drop();
    "regs_access":                test_regs_access();
    "reset_mid_traffic":          test_reset_mid_traffic();
    "reset_first_access":         test_reset_first_access();
    "reset_at_pause_rise":        test_reset_at_pause_rise();
    "random_traffic":             test_random_traffic();
    default:                      shared.fail({"unknown test ", name});
  endcase
endtask
