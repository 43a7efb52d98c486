// =============================================================================
// rz_lc_tb_datapath.sv : Enqueue sources, release model and scoreboard
// =============================================================================

module rz_lc_tb_datapath
  import rz_lc_pkg::*;
  import rz_lc_tb_pkg::*;
#(
    parameter  int N_OUTPUTS = 16,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 4,
    parameter  int CELLS     = 1024,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int N_PGS     = N_SOURCES * N_CLASSES,
    localparam int N_QUEUES  = N_OUTPUTS * N_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,

    // Enqueue
    output logic                s_enq_tvalid_o,
    input  logic                s_enq_tready_i,
    output logic [OUTPUT_W-1:0] s_enq_output_o,
    output logic [ CLASS_W-1:0] s_enq_class_o,
    output logic [SOURCE_W-1:0] s_enq_source_o,
    input  logic                rsp_valid_i,
    input  logic                rsp_drop_i,
    input  logic [REASON_W-1:0] rsp_reason_i,
    input  logic [  ADDR_W-1:0] rsp_addr_i,
    input  logic [   N_PGS-1:0] pause_i,
    input  logic [ STAMP_W-1:0] slot_count_i,

    // Dequeue
    input logic                deq_valid_i,
    input logic [  ADDR_W-1:0] deq_addr_i,
    input logic [OUTPUT_W-1:0] deq_output_i,
    input logic [ CLASS_W-1:0] deq_class_i,
    input logic [SOURCE_W-1:0] deq_source_i,
    input logic [ STAMP_W-1:0] deq_stamp_i,
    input logic                deq_discard_i,

    // Release
    output logic              s_rel_tvalid_o,
    input  logic              s_rel_tready_i,
    output logic [ADDR_W-1:0] s_rel_addr_o
);

  timeunit 1ns; timeprecision 100ps;

  localparam int HISTORY = 1024;

  typedef struct {
    int     output_index;
    int     class_index;
    int     source;
    int     stamp;
    longint cycle;
  } request_t;

  typedef struct {
    int     addr;
    int     source;
    int     stamp;
    longint admitted;
  } cell_t;

  typedef struct {
    longint due;
    int     addr;
  } release_t;

  typedef struct {
    int     addr;
    longint cycle;
  } entry_t;

  rz_lc_tb_env             shared;
  rz_lc_tb_rng             rng;

  // Sources
  logic        [N_PGS-1:0] pause_history  [  HISTORY];
  logic        [N_PGS-1:0] pause_last;
  bit                      has_request    [N_SOURCES];
  int                      request_output [N_SOURCES];
  int                      request_class  [N_SOURCES];
  int                      source_pointer;
  request_t                expected       [        $];

  // Scoreboard
  cell_t                   queues         [ N_QUEUES] [$];
  int                      cell_state     [    CELLS];
  bit                      owned          [    CELLS];

  // Releases
  release_t                pending        [        $];
  entry_t                  release_fifo   [        $];
  int                      duplicate_addr;
  bit                      in_run;

  // Outputs whose head changed in this cycle or the one before
  bit                      head_touched   [N_OUTPUTS];
  bit                      head_touched_last[N_OUTPUTS];

  initial begin
    shared = env();
    rng = new(64'h1);
    s_enq_tvalid_o = 1'b0;
    s_enq_output_o = '0;
    s_enq_class_o = '0;
    s_enq_source_o = '0;
    s_rel_tvalid_o = 1'b0;
    s_rel_addr_o = '0;
    in_run = 0;
    clear_state();
  end

  function automatic void seed(longint unsigned value);
    rng = new(stream_seed(value, 1));
  endfunction

  function automatic void clear_state();
    expected.delete();
    foreach (queues[q]) queues[q].delete();
    foreach (cell_state[a]) cell_state[a] = CELL_FREE;
    foreach (owned[a]) owned[a] = 0;
    foreach (has_request[s]) has_request[s] = 0;
    foreach (head_touched[j]) begin
      head_touched[j] = 0;
      head_touched_last[j] = 0;
    end
    pending.delete();
    release_fifo.delete();
    duplicate_addr = -1;
    source_pointer = 0;
    pause_last = '0;
    foreach (pause_history[i]) pause_history[i] = '0;
    if (shared != null) begin
      shared.queued = 0;
      shared.held = 0;
      shared.pending_releases = 0;
      foreach (shared.queue_length[q]) shared.queue_length[q] = 0;
      foreach (shared.output_cells[j]) shared.output_cells[j] = 0;
      foreach (shared.grant_cycles[j]) shared.grant_cycles[j].delete();
      foreach (shared.head_stamp[j]) shared.head_stamp[j] = NO_STAMP;
      shared.departures.delete();
      foreach (shared.pg_cells[p]) shared.pg_cells[p] = 0;
    end
  endfunction

  function automatic bit enqueue_phase(longint cycle);
    return ((cycle - shared.run_start) % 2) == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  function automatic void take_response(longint cycle);
    request_t request;
    cell_t    fresh;
    int       group;
    int       q;
    int       addr;
    if (expected.size() == 0) begin
      shared.fail("enqueue response with no accepted request");
      return;
    end
    request = expected.pop_front();
    shared.responses++;
    if (cycle - request.cycle != ENQ_RSP_LATENCY)
      shared.fail($sformatf("response %0d cycles after acceptance", cycle - request.cycle));
    if (rsp_drop_i) begin
      shared.dropped_by_reason[int'(rsp_reason_i)]++;
      shared.dropped_by_class[request.class_index]++;
      if (shared.lossless_class[request.class_index] &&
          (rsp_reason_i == REASON_HEADROOM_FULL || rsp_reason_i == REASON_NO_BUFFER))
        shared.lossless_drops++;
      if (rsp_reason_i == REASON_NONE) shared.fail("drop with reason NONE");
      return;
    end
    addr = int'(rsp_addr_i);
    if (cell_state[addr] != CELL_FREE)
      shared.fail($sformatf("address %0d allocated while in state %0d", addr, cell_state[addr]));
    cell_state[addr] = CELL_QUEUED;
    fresh.addr = addr;
    fresh.source = request.source;
    fresh.stamp = request.stamp;
    fresh.admitted = cycle;
    group = request.source * N_CLASSES + request.class_index;
    shared.pg_cells[group] = shared.pg_cells[group] + 1;
    q = request.output_index * N_CLASSES + request.class_index;
    queues[q].push_back(fresh);
    shared.admitted++;
    shared.queued++;
    shared.queue_length[q]++;
    shared.output_cells[request.output_index]++;
    head_touched[request.output_index] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  function automatic void take_descriptor(longint cycle);
    cell_t    head;
    release_t entry;
    int       q;
    int       addr;
    int       slot;
    int       group;
    longint   grant_cycle;
    q = int'(deq_output_i) * N_CLASSES + int'(deq_class_i);
    addr = int'(deq_addr_i);
    if (queues[q].size() == 0) begin
      shared.fail($sformatf("descriptor of empty queue %0d, address %0d", q, addr));
      return;
    end
    head = queues[q].pop_front();
    if (head.addr != addr || head.source != int'(deq_source_i) || head.stamp != int'(deq_stamp_i))
      shared.fail($sformatf(
                  "queue %0d: descriptor address %0d source %0d stamp %0d, head is %0d %0d %0d",
                  q,
                  addr,
                  deq_source_i,
                  deq_stamp_i,
                  head.addr,
                  head.source,
                  head.stamp
                  ));
    if (deq_discard_i && head.admitted > shared.flush_write_cycle)
      shared.fail($sformatf("address %0d admitted after the flush command was discarded", addr));
    group = head.source * N_CLASSES + int'(deq_class_i);
    shared.pg_cells[group] = shared.pg_cells[group] - 1;
    cell_state[head.addr] = CELL_HELD;
    owned[head.addr] = 1;
    shared.queued--;
    shared.held++;
    shared.queue_length[q]--;
    shared.output_cells[deq_output_i]--;
    head_touched[deq_output_i] = 1;
    shared.departures.push_back('{cycle, int'(deq_output_i), head.stamp});
    if (deq_discard_i) shared.flushed++;
    else begin
      shared.dequeued++;
      if (shared.measure_window) shared.deq_window_count++;
      if (shared.grant_cycles[deq_output_i].size() > 0) begin
        grant_cycle = shared.grant_cycles[deq_output_i].pop_front();
        if (cycle - grant_cycle > shared.deq_latency_max)
          shared.deq_latency_max = cycle - grant_cycle;
      end
    end
    entry.due = cycle + rng.range(shared.release_min_delay, shared.release_max_delay);
    entry.addr = head.addr;
    slot = pending.size();
    while (slot > 0 && pending[slot-1].due > entry.due) slot--;
    pending.insert(slot, entry);
    shared.pending_releases = pending.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Head stamps
  // ---------------------------------------------------------------------------
  // The oldest head stamp of an output at the start of a cycle. A descriptor
  // comes a cycle after its commit, so the queues already hold that state,
  // except for cells committed in the cycle itself.
  function automatic int oldest_head(int output_index, longint cycle);
    int best;
    int q;
    best = NO_STAMP;
    for (int c = 0; c < N_CLASSES; c++) begin
      q = output_index * N_CLASSES + c;
      if (queues[q].size() > 0 && queues[q][0].admitted < cycle)
        if (best == NO_STAMP || stamp_older(queues[q][0].stamp, best)) best = queues[q][0].stamp;
    end
    return best;
  endfunction

  function automatic void update_heads(longint cycle);
    for (int j = 0; j < N_OUTPUTS; j++) begin
      if (head_touched[j] || head_touched_last[j]) shared.head_stamp[j] = oldest_head(j, cycle);
      head_touched_last[j] = head_touched[j];
      head_touched[j] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Release check, one per dequeue-phase cycle
  // ---------------------------------------------------------------------------
  function automatic void check_release(longint cycle);
    entry_t entry;
    if (enqueue_phase(cycle) || release_fifo.size() == 0) return;
    if (release_fifo[0].cycle >= cycle) return;
    entry = release_fifo.pop_front();
    if (owned[entry.addr]) begin
      owned[entry.addr] = 0;
      cell_state[entry.addr] = CELL_FREE;
      shared.held--;
    end else begin
      shared.release_errors++;
    end
  endfunction

  function automatic int corrupt_address();
    int addr;
    for (int tries = 0; tries < 64; tries++) begin
      addr = rng.below(CELLS);
      if (!owned[addr] && cell_state[addr] == CELL_FREE) return addr;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Source choice for the next cycle
  // ---------------------------------------------------------------------------
  function automatic int pick_class();
    int choices[$];
    for (int c = 0; c < N_CLASSES; c++) if (shared.class_mask[c]) choices.push_back(c);
    if (choices.size() == 0) return 0;
    return choices[rng.below(choices.size())];
  endfunction

  function automatic logic [N_PGS-1:0] pause_view(longint next_cycle);
    longint seen;
    seen = next_cycle - longint'(shared.pause_delay);
    if (seen < shared.run_start || seen >= next_cycle) return '0;
    return pause_history[seen%HISTORY];
  endfunction

  function automatic void choose_request(longint cycle);
    logic [N_PGS-1:0] view;
    int               s;
    int               high;
    view = pause_view(cycle + 1);
    high = (shared.output_high < shared.output_low) ? shared.output_low : shared.output_high;
    for (int i = 0; i < N_SOURCES; i++) begin
      if (!shared.source_on) has_request[i] = 0;
      else if (!has_request[i] && shared.source_mask[i] && shared.send_budget != 0 && rng.percent(
              shared.source_percent
          )) begin
        has_request[i] = 1;
        request_class[i] = pick_class();
        request_output[i] = rng.range(shared.output_low, high);
        if (shared.send_budget > 0) shared.send_budget--;
      end
    end
    for (int i = 0; i < N_SOURCES; i++) begin
      s = (source_pointer + i) % N_SOURCES;
      if (has_request[s] && !(shared.obey_pause && view[s*N_CLASSES+request_class[s]])) begin
        has_request[s] = 0;
        source_pointer = (s + 1) % N_SOURCES;
        s_enq_tvalid_o <= 1'b1;
        s_enq_output_o <= OUTPUT_W'(request_output[s]);
        s_enq_class_o  <= CLASS_W'(request_class[s]);
        s_enq_source_o <= SOURCE_W'(s);
        return;
      end
    end
    s_enq_tvalid_o <= 1'b0;
  endfunction

  function automatic void choose_release(longint cycle);
    int addr;
    if (duplicate_addr >= 0) begin
      s_rel_tvalid_o <= 1'b1;
      s_rel_addr_o   <= ADDR_W'(duplicate_addr);
      duplicate_addr = -1;
      return;
    end
    if (shared.corrupt_requests > 0 && rng.percent(25)) begin
      addr = corrupt_address();
      if (addr >= 0) begin
        shared.corrupt_requests--;
        s_rel_tvalid_o <= 1'b1;
        s_rel_addr_o   <= ADDR_W'(addr);
        return;
      end
    end
    if (shared.release_on && pending.size() > 0 && pending[0].due <= cycle + 1) begin
      addr = pending[0].addr;
      pending.pop_front();
      shared.pending_releases = pending.size();
      s_rel_tvalid_o <= 1'b1;
      s_rel_addr_o   <= ADDR_W'(addr);
      if (shared.duplicate_requests > 0 && rng.percent(25)) begin
        shared.duplicate_requests--;
        duplicate_addr = addr;
      end
      return;
    end
    s_rel_tvalid_o <= 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint cycle;
    bit     enq_taken;
    bit     rel_taken;
    cycle = now() - 1;

    if (rst_ni !== 1'b1) begin
      in_run = 0;
      clear_state();
      s_enq_tvalid_o <= 1'b0;
      s_rel_tvalid_o <= 1'b0;

      // Transfers for the first cycle after reset. They are offered from
      // the edge at which the test asks for them, so the last reset cycles
      // see them too, and are not taken there.
      if (shared.first_cycle_traffic) begin
        s_enq_tvalid_o <= 1'b1;
        s_enq_output_o <= OUTPUT_W'(N_OUTPUTS - 1);
        s_enq_class_o  <= CLASS_W'(N_CLASSES - 1);
        s_enq_source_o <= SOURCE_W'(N_SOURCES - 1);
        s_rel_tvalid_o <= 1'b1;
        s_rel_addr_o   <= ADDR_W'(CELLS - 1);
      end
    end else begin
      if (!in_run) begin
        in_run = 1;
        shared.run_start = cycle;
        shared.first_cycle_traffic = 0;
      end

      // Pause view of the sources
      pause_history[cycle%HISTORY] = pause_i;
      for (int p = 0; p < N_PGS; p++) if (pause_i[p] && !pause_last[p]) shared.pause_rises++;
      for (int p = 0; p < N_PGS; p++)
      if (pause_i[p] && !shared.lossless_class[p%N_CLASSES])
        shared.fail($sformatf("pause_o bit %0d set for a lossy class", p));
      pause_last = pause_i;

      // Enqueue handshake and responses
      if (s_enq_tready_i === 1'b1 && !enqueue_phase(cycle))
        shared.fail("s_enq_tready_o high in a dequeue-phase cycle");
      enq_taken = s_enq_tvalid_o && s_enq_tready_i === 1'b1;
      if (enq_taken) begin
        expected.push_back('{int'(s_enq_output_o), int'(s_enq_class_o), int'(s_enq_source_o),
                           int'(slot_count_i), cycle});
        shared.accepted++;
        if (shared.measure_window) shared.enq_window_count++;
      end
      if (rsp_valid_i === 1'b1) take_response(cycle);
      if (deq_valid_i === 1'b1) take_descriptor(cycle);
      update_heads(cycle);

      // Releases
      check_release(cycle);
      rel_taken = s_rel_tvalid_o && s_rel_tready_i === 1'b1;
      if (rel_taken) begin
        release_fifo.push_back('{int'(s_rel_addr_o), cycle});
        shared.released++;
      end

      if (!s_enq_tvalid_o || enq_taken) choose_request(cycle);
      if (!s_rel_tvalid_o || rel_taken) choose_release(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function automatic bit idle();
    return expected.size() == 0 && pending.size() == 0 && release_fifo.size() == 0 &&
        duplicate_addr == -1 && !s_rel_tvalid_o && !s_enq_tvalid_o;
  endfunction

  function automatic void final_check();
    for (int q = 0; q < N_QUEUES; q++)
    if (queues[q].size() != 0)
      shared.fail($sformatf("queue %0d holds %0d cells at the end", q, queues[q].size()));
    for (int a = 0; a < CELLS; a++)
    if (cell_state[a] != CELL_FREE)
      shared.fail($sformatf("address %0d in state %0d at the end", a, cell_state[a]));
    if (!idle()) shared.fail("datapath model not idle at the end");
  endfunction

endmodule
