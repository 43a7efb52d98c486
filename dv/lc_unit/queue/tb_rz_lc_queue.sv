// =============================================================================
// tb_rz_lc_queue.sv : self-checking unit testbench for rz_lc_queue
// =============================================================================

module tb_rz_lc_queue
  import rz_lc_pkg::*;
#(
    parameter int N_OUTPUTS = 16,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 4,
    parameter int CELLS     = 1024
);

  localparam int N_QUEUES = N_OUTPUTS * N_CLASSES;
  localparam int QUEUE_W = $clog2(N_QUEUES);
  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;
  localparam int RANDOM_CYCLES = 40_000;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and phase
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b0;
  logic enq_phase;

  // The first cycle out of reset is an enqueue-phase cycle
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
  rz_lc_qstat_if #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .CELLS    (CELLS)
  ) qstat_bus ();

  logic                enq_valid = 1'b0;
  logic [ QUEUE_W-1:0] enq_queue = '0;
  logic [SOURCE_W-1:0] enq_source = '0;
  logic [  ADDR_W-1:0] enq_addr = '0;
  logic [ STAMP_W-1:0] enq_stamp = '0;
  logic                sel_valid = 1'b0;
  logic [ QUEUE_W-1:0] sel_queue = '0;
  logic [OUTPUT_W-1:0] flush_output = '0;
  logic [OUTPUT_W-1:0] stamp_output = '0;
  logic [ QUEUE_W-1:0] length_queue = '0;

  assign cfg_bus.enq_phase      = enq_phase;
  assign cfg_bus.enable         = 1'b1;
  assign cfg_bus.shared_size    = CNT_W'(unsigned'(CELLS));
  assign cfg_bus.settle         = 1'b0;
  assign cfg_bus.class_ctrl     = {N_CLASSES{CLASS_CTRL_RESET}};
  assign cfg_bus.min_cells      = '0;
  assign cfg_bus.headroom       = '0;
  assign cfg_bus.xon_delta      = '0;

  assign enq_bus.valid          = enq_valid;
  assign enq_bus.queue_index    = enq_queue;
  assign enq_bus.source         = enq_source;
  assign enq_bus.addr           = enq_addr;
  assign enq_bus.stamp          = enq_stamp;
  assign deq_bus.sel_valid      = sel_valid;
  assign deq_bus.sel_queue      = sel_queue;
  assign deq_bus.flush_output   = flush_output;
  assign qstat_bus.stamp_output = stamp_output;
  assign qstat_bus.length_queue = length_queue;

  rz_lc_queue #(
      .N_OUTPUTS(N_OUTPUTS),
      .N_CLASSES(N_CLASSES),
      .N_SOURCES(N_SOURCES),
      .CELLS    (CELLS)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus.unit),
      .enq   (enq_bus.store),
      .deq   (deq_bus.store),
      .qstat (qstat_bus.store)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [STAMP_W-1:0]  stamp;
    logic [SOURCE_W-1:0] source;
  } cell_t;

  cell_t           model_queue    [ N_QUEUES] [$];
  int              model_count    [N_OUTPUTS];
  int              free_pool      [        $];
  bit              selectable     [ N_QUEUES];
  bit              event_expected;
  int              event_output;
  int              install_queue;
  longint unsigned rng_state;
  longint          cycle;
  longint          checks;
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

  function automatic void expect_equal(longint actual, longint expected, string what,
                                       int index = -1);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s %0d: got %0d, expected %0d", what, index, actual, expected));
    end
  endfunction

  function automatic int output_of(int queue);
    return queue / N_CLASSES;
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < N_QUEUES; q++) begin
      model_queue[q].delete();
      selectable[q] = 1'b0;
    end
    for (int j = 0; j < N_OUTPUTS; j++) begin
      model_count[j] = 0;
    end
    free_pool.delete();
    for (int a = 0; a < CELLS; a++) begin
      free_pool.push_back(a);
    end
    event_expected = 1'b0;
    install_queue  = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle steps
  // ---------------------------------------------------------------------------
  // Every cycle runs from one falling edge: state checks, stimulus, checks of
  // the combinational outputs, then the model commit. The rising edge follows.

  task automatic reset_dut();
    rst_n     = 1'b0;
    enq_valid = 1'b0;
    sel_valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    length_queue = '0;
    rst_n = 1'b1;
  endtask

  // State at the start of the cycle
  task automatic check_state();
    for (int q = 0; q < N_QUEUES; q++) begin
      expect_equal(longint'(deq_bus.nonempty[q]), longint'(model_queue[q].size() != 0),
                   "nonempty of queue", q);
    end
    for (int j = 0; j < N_OUTPUTS; j++) begin
      expect_equal(longint'(qstat_bus.count[j]), longint'(model_count[j]), "count of output", j);
    end
    expect_equal(longint'(qstat_bus.head_event), longint'(event_expected), "head_event");
    if (event_expected) begin
      expect_equal(longint'(qstat_bus.head_output), longint'(event_output), "head_output");
    end
  endtask

  // Indexed reads, with random indices
  task automatic check_reads();
    int queue;
    length_queue = QUEUE_W'(next_random(N_QUEUES));
    stamp_output = OUTPUT_W'(next_random(N_OUTPUTS));
    flush_output = OUTPUT_W'(next_random(N_OUTPUTS));
    #1;
    expect_equal(longint'(qstat_bus.length), longint'(model_queue[length_queue].size()),
                 "length of queue", int'(length_queue));
    for (int c = 0; c < N_CLASSES; c++) begin
      queue = int'(flush_output) * N_CLASSES + c;
      expect_equal(longint'(deq_bus.flush_length[c]), longint'(model_queue[queue].size()),
                   "flush length of queue", queue);
      queue = int'(stamp_output) * N_CLASSES + c;
      expect_equal(longint'(qstat_bus.stamp_nonempty[c]), longint'(model_queue[queue].size() != 0),
                   "stamp_nonempty of queue", queue);
      // The head of a queue dequeued in the last cycle is installed in this one
      if (model_queue[queue].size() != 0 && queue != install_queue) begin
        expect_equal(longint'(qstat_bus.stamp_class[c]), longint'(model_queue[queue][0].stamp),
                     "head stamp of queue", queue);
      end
    end
  endtask

  // One cycle with an optional enqueue (enqueue phase) or dequeue (dequeue
  // phase), entered and left at a falling edge
  task automatic step(bit do_enqueue, int enqueue_queue, bit do_dequeue, int dequeue_queue);
    cell_t entry;
    int    pick;
    bit    next_event;
    int    next_output;

    check_state();
    check_reads();

    // Class selection sees the queues nonempty at the start of this cycle
    if (enq_phase) begin
      for (int q = 0; q < N_QUEUES; q++) begin
        selectable[q] = model_queue[q].size() != 0;
      end
    end

    next_event    = 1'b0;
    next_output   = 0;
    install_queue = -1;

    if (do_enqueue) begin
      if (!enq_phase) fail("testbench: enqueue in a dequeue-phase cycle");
      if (free_pool.size() == 0) fail("testbench: enqueue with no free address");
      pick = int'(next_random(free_pool.size()));
      entry.addr = ADDR_W'(free_pool[pick]);
      free_pool.delete(pick);
      entry.stamp  = STAMP_W'(next_random(1 << STAMP_W));
      entry.source = SOURCE_W'(next_random(N_SOURCES));
      enq_valid   = 1'b1;
      enq_queue   = QUEUE_W'(enqueue_queue);
      enq_addr    = entry.addr;
      enq_stamp   = entry.stamp;
      enq_source  = entry.source;
      model_queue[enqueue_queue].push_back(entry);
      model_count[output_of(enqueue_queue)]++;
    end else begin
      enq_valid = 1'b0;
    end

    if (do_dequeue) begin
      if (enq_phase) fail("testbench: dequeue in an enqueue-phase cycle");
      if (model_queue[dequeue_queue].size() == 0) fail("testbench: dequeue of an empty queue");
      sel_valid = 1'b1;
      sel_queue = QUEUE_W'(dequeue_queue);
      #1;
      entry = model_queue[dequeue_queue].pop_front();
      expect_equal(longint'(deq_bus.head_addr), longint'(entry.addr), "head address of queue",
                   dequeue_queue);
      expect_equal(longint'(deq_bus.head_stamp), longint'(entry.stamp), "head stamp of queue",
                   dequeue_queue);
      expect_equal(longint'(deq_bus.head_source), longint'(entry.source), "head source of queue",
                   dequeue_queue);
      model_count[output_of(dequeue_queue)]--;
      free_pool.push_back(int'(entry.addr));
      if (model_count[output_of(dequeue_queue)] != 0) begin
        next_event  = 1'b1;
        next_output = output_of(dequeue_queue);
      end
    end else begin
      sel_valid = 1'b0;
    end

    @(negedge clk);
    event_expected = next_event;
    event_output   = next_output;
    install_queue  = do_dequeue ? dequeue_queue : -1;
  endtask

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------
  // Cases are written as a plan of operations, run by one loop that spends
  // one step per cycle. An enqueue or dequeue waits for its phase.
  typedef enum {
    OP_IDLE,
    OP_ENQUEUE,
    OP_DEQUEUE,
    OP_DRAIN,
    OP_RESET,
    OP_CHOOSE,
    OP_RANDOM
  } op_e;

  typedef struct {
    op_e kind;
    int  queue;
    int  cycles;
  } op_t;

  op_t plan                   [$];
  int  random_active          [$];
  int  random_enqueue_percent;

  function automatic void add(op_e kind, int queue = 0, int cycles = 1);
    op_t op;
    op.kind   = kind;
    op.queue  = queue;
    op.cycles = cycles;
    plan.push_back(op);
  endfunction

  function automatic void idle(int cycles);
    add(OP_IDLE, 0, cycles);
  endfunction

  function automatic void enqueue(int queue);
    add(OP_ENQUEUE, queue);
  endfunction

  function automatic void dequeue(int queue);
    add(OP_DEQUEUE, queue);
  endfunction

  function automatic void drain_all();
    add(OP_DRAIN);
    idle(4);
  endfunction

  function automatic int first_nonempty();
    for (int q = 0; q < N_QUEUES; q++) begin
      if (model_queue[q].size() != 0) return q;
    end
    return -1;
  endfunction

  // One random cycle. Dequeues pick among the queues nonempty at the start of
  // the enqueue-phase cycle before, as class selection does.
  function automatic void random_cycle(output bit do_enqueue, output bit do_dequeue,
                                       output int queue);
    int candidates[$];
    do_enqueue = 1'b0;
    do_dequeue = 1'b0;
    queue      = random_active[next_random(random_active.size())];
    if (enq_phase) begin
      do_enqueue = (free_pool.size() != 0) && (next_random(100) < random_enqueue_percent);
    end else begin
      foreach (random_active[k]) begin
        if (selectable[random_active[k]]) candidates.push_back(random_active[k]);
      end
      if (candidates.size() != 0 && next_random(100) < 100 - random_enqueue_percent / 2) begin
        do_dequeue = 1'b1;
        queue      = candidates[next_random(candidates.size())];
      end
    end
  endfunction

  task automatic run_plan();
    op_t op;
    bit  do_enqueue;
    bit  do_dequeue;
    int  queue;

    while (plan.size() != 0) begin
      op         = plan.pop_front();
      do_enqueue = 1'b0;
      do_dequeue = 1'b0;
      queue      = op.queue;
      if (op.kind == OP_RESET) begin
        reset_dut();
        continue;
      end
      if (op.kind == OP_CHOOSE) begin
        choose_queues(op.queue);
        continue;
      end
      case (op.kind)
        OP_IDLE: begin
          if (op.cycles > 1) begin
            op.cycles--;
            plan.push_front(op);
          end
        end
        OP_ENQUEUE: begin
          if (enq_phase) do_enqueue = 1'b1;
          else plan.push_front(op);
        end
        OP_DEQUEUE: begin
          if (!enq_phase) do_dequeue = 1'b1;
          else plan.push_front(op);
        end
        OP_DRAIN: begin
          queue = first_nonempty();
          if (queue >= 0) begin
            plan.push_front(op);
            do_dequeue = !enq_phase;
          end
        end
        OP_RANDOM: begin
          // Load steps through light, balanced and heavy phases
          if (op.cycles % 4000 == 0) random_enqueue_percent = 30 + int'(next_random(60));
          random_cycle(do_enqueue, do_dequeue, queue);
          if (op.cycles > 1) begin
            op.cycles--;
            plan.push_front(op);
          end
        end
        default: ;
      endcase
      if (queue < 0) queue = 0;
      step(do_enqueue, queue, do_dequeue, queue);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  function automatic void hazard_cases();
    int q;
    int other;

    q     = N_CLASSES + 1;
    other = N_CLASSES + 2;

    // Enqueue in the first cycle out of reset
    add(OP_RESET);
    enqueue(q);

    // Append to a queue whose only cell is being dequeued
    dequeue(q);
    enqueue(q);
    idle(1);
    dequeue(q);
    idle(3);

    // Back-to-back on one queue, one to four cells deep
    for (int depth = 1; depth <= 4; depth++) begin
      for (int k = 0; k < depth; k++) begin
        enqueue(q);
      end
      for (int k = 0; k < 12; k++) begin
        enqueue(q);
        dequeue(q);
      end
      drain_all();
    end

    // Empty queue filled and granted in consecutive phases, earlier than
    // class selection can pick it
    for (int k = 0; k < 8; k++) begin
      enqueue(q);
      dequeue(q);
    end
    idle(1);

    // Filled, then granted with the selection timing of the contract
    enqueue(q);
    idle(2);
    dequeue(q);
    idle(1);

    // Queue emptied while another class queue of the output fills
    enqueue(other);
    enqueue(q);
    dequeue(other);
    enqueue(other);
    dequeue(q);
    enqueue(q);
    dequeue(other);
    idle(1);
    drain_all();

    // Output emptied by a dequeue and refilled on another class next cycle
    enqueue(q);
    dequeue(q);
    enqueue(other);
    dequeue(other);
    idle(3);

    // Two outputs in neighbouring cycles
    enqueue(q);
    enqueue(q);
    dequeue(q);
    enqueue(2 * N_CLASSES);
    dequeue(q);
    enqueue(3 * N_CLASSES + 1);
    drain_all();

    // Reset with cells queued leaves every queue empty
    for (int k = 0; k < 6; k++) begin
      enqueue(k * 3 % N_QUEUES);
    end
    add(OP_RESET);
    idle(4);
    enqueue(0);
    dequeue(0);
    idle(3);
  endfunction

  function automatic void choose_queues(int queue_count);
    int queue;
    random_active.delete();
    while (random_active.size() < queue_count) begin
      queue = int'(next_random(N_QUEUES));
      if (!(queue inside {random_active})) random_active.push_back(queue);
    end
    random_enqueue_percent = 60;
  endfunction

  function automatic void random_traffic(int queue_count, int cycles);
    add(OP_RESET);
    add(OP_CHOOSE, queue_count);
    add(OP_RANDOM, 0, cycles);
    drain_all();
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned hash;

    cycle  = 0;
    checks = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "queue_all";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "first_light";
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int k = 0; k < seed_name.len(); k++) begin
      hash = (hash ^ longint'(seed_name[k])) * 64'h0000_0100_0000_01b3;
    end
    rng_state = hash | 64'h1;
    model_reset();

    case (test_name)
      "queue_hazards": hazard_cases();
      "queue_random_few": random_traffic(3, RANDOM_CYCLES);
      "queue_random_many": random_traffic(N_QUEUES, RANDOM_CYCLES);
      "queue_all": begin
        hazard_cases();
        random_traffic(3, RANDOM_CYCLES);
        random_traffic(N_QUEUES, RANDOM_CYCLES);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(2);
    run_plan();

    $display("checks: %0d, cycles: %0d", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
