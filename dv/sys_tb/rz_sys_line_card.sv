// =============================================================================
// rz_sys_line_card.sv : Datapath model of one line card
// =============================================================================

module rz_sys_line_card
  import rz_sys_pkg::*;
#(
    parameter  int N_OUTPUTS = 4,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 4,
    parameter  int CELLS     = 1024,
    parameter  int INDEX     = 0,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int N_PGS     = N_SOURCES * N_CLASSES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic manager_rst_ni,

    // Register accesses to the manager, in their access cycle
    input logic        reg_access_i,
    input logic        reg_write_i,
    input logic [11:0] reg_addr_i,
    input logic [31:0] reg_wdata_i,
    input logic [31:0] reg_rdata_i,

    // Enqueue
    output logic                s_enq_tvalid_o,
    input  logic                s_enq_tready_i,
    output logic [OUTPUT_W-1:0] s_enq_output_o,
    output logic [ CLASS_W-1:0] s_enq_class_o,
    output logic [SOURCE_W-1:0] s_enq_source_o,
    input  logic                rsp_valid_i,
    input  logic                rsp_drop_i,
    input  logic [         2:0] rsp_reason_i,
    input  logic [  ADDR_W-1:0] rsp_addr_i,
    input  logic [   N_PGS-1:0] pause_i,

    // Scheduler grant and time base
    input logic                grant_valid_i,
    input logic [OUTPUT_W-1:0] grant_port_i,
    input logic                slot_start_i,
    input logic [        16:0] slot_count_i,

    // Dequeue
    input logic                deq_valid_i,
    input logic [  ADDR_W-1:0] deq_addr_i,
    input logic [OUTPUT_W-1:0] deq_output_i,
    input logic [ CLASS_W-1:0] deq_class_i,
    input logic [SOURCE_W-1:0] deq_source_i,
    input logic [        16:0] deq_stamp_i,
    input logic                deq_discard_i,

    // Release
    output logic              s_rel_tvalid_o,
    input  logic              s_rel_tready_i,
    output logic [ADDR_W-1:0] s_rel_addr_o,

    // Cell handed to the fabric
    output logic                send_valid_o,
    output logic [OUTPUT_W-1:0] send_port_o
);

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Types and state
  // ---------------------------------------------------------------------------
  typedef struct {
    int     output_port;
    int     class_index;
    int     source;
    int     stamp;
    longint cycle;
  } request_t;

  typedef struct {
    int     port;
    longint cycle;
    longint global_cycle;
    longint slot;
    longint due;
    bit     judged;
  } grant_t;

  typedef struct {
    cell_t  cell_entry;
    int     link;
    longint slot;
  } crossing_t;

  // An address dequeued before the latest manager reset is no longer held
  // by the manager, and its release is a release error
  typedef struct {
    longint due;
    int     addr;
    bit     before_reset;
  } release_t;

  typedef struct {
    longint cycle;
    bit     value;
  } bit_event_t;

  rz_sys_env                       shared;
  rz_tb_pkg::rz_tb_rng             rng;

  // Sources: one pending cell per priority group
  bit                              pg_pending        [      N_PGS];
  int                              pg_output         [      N_PGS];
  logic                [N_PGS-1:0] pause_line        [PAUSE_DELAY];
  int                              pointer;
  bit                              presenting;

  // Requests accepted and waiting for their response
  request_t                        accepted          [          $];

  // Buffer model: the cells of every queue, and each address in use
  bit                              allocated         [      CELLS];
  bit                              held_addr         [      CELLS];
  int                              held_count;
  int                              held_before_reset;

  // Allocation order: every address once in turn after a reset, then the
  // released addresses in the order of their release
  int                              next_fresh;
  int                              free_order        [          $];
  cell_t                           tag               [      CELLS];
  cell_t                           queue_cells       [  N_OUTPUTS] [N_CLASSES][$];
  longint                          cells_made;

  // Grants, crossings and releases
  grant_t                          grants            [          $];
  crossing_t                       crossings         [          $];
  release_t                        releases          [          $];
  release_t                        offered;
  bit                              releasing;
  longint                          slot;
  longint                          cycle;

  // Manager state seen from its ports and register writes
  bit                              manager_in_reset;
  longint                          phase_origin;
  bit                              enable_base;
  bit_event_t                      enable_writes     [          $];

  // Flush: the cells in the target queues at the start of W + 1
  bit                              flush_seen;
  longint                          flush_cycle;
  int                              flush_output;
  int                              flush_class;
  bit                              flush_all;
  bit                              flush_built;
  bit                              flush_set         [longint];
  int                              flush_left        [  N_CLASSES];
  longint                          flush_last_commit;
  bit_event_t                      status_reads      [          $];

  initial begin
    shared = sys_env();
    s_enq_tvalid_o = 1'b0;
    s_enq_output_o = '0;
    s_enq_class_o = '0;
    s_enq_source_o = '0;
    s_rel_tvalid_o = 1'b0;
    s_rel_addr_o = '0;
    send_valid_o = 1'b0;
    send_port_o = '0;
    reset_model();
  end

  function automatic void clear_manager_view();
    foreach (allocated[a]) begin
      allocated[a] = 0;
      held_addr[a] = 0;
    end
    held_count = 0;
    next_fresh = 0;
    free_order.delete();
    foreach (queue_cells[j, c]) queue_cells[j][c].delete();
    accepted.delete();
    grants.delete();
    enable_base = 0;
    enable_writes.delete();
    flush_seen  = 0;
    flush_built = 0;
    flush_set.delete();
    foreach (flush_left[c]) flush_left[c] = 0;
    status_reads.delete();
  endfunction

  function automatic void reset_model();
    foreach (pg_pending[p]) pg_pending[p] = 0;
    foreach (pause_line[k]) pause_line[k] = '0;
    clear_manager_view();
    crossings.delete();
    releases.delete();
    pointer = 0;
    presenting = 0;
    releasing = 0;
    held_before_reset = 0;
    cells_made = 0;
    slot = 0;
    cycle = 0;
    manager_in_reset = 0;
    phase_origin = 1;
  endfunction

  function automatic bit enqueue_phase(longint at);
    return ((at - phase_origin) % 2) == 0;
  endfunction

  // CTRL.ENABLE as the admission decision of a request accepted in cycle at
  // sees it: writes completed up to that cycle
  function automatic bit enabled_for(longint at);
    bit value;
    value = enable_base;
    foreach (enable_writes[k]) if (enable_writes[k].cycle <= at) value = enable_writes[k].value;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Manager reset
  // ---------------------------------------------------------------------------
  // The queued cells are lost, requests and grants are forgotten, and every
  // address is free again. Addresses the datapath holds still come back.
  function automatic void manager_reset();
    int lost;
    lost = 0;
    foreach (queue_cells[j, c]) begin
      foreach (queue_cells[j][c][k]) begin
        shared.remove(queue_cells[j][c][k]);
        lost++;
      end
    end
    shared.lost_cells += lost;
    foreach (releases[k]) releases[k].before_reset = 1;
    if (releasing) offered.before_reset = 1;
    held_before_reset = releases.size() + releasing;
    shared.held_at_reset = held_before_reset;
    clear_manager_view();
    for (int j = 0; j < N_OUTPUTS; j++) begin
      shared.queued[INDEX][j] = 0;
      shared.pending_grants[INDEX][j] = 0;
    end
    shared.unexpected_notes[INDEX].delete();
    shared.clear_card(INDEX);
    $display("tb_rz_system: manager %0d reset at cycle %0d, %0d queued cells lost", INDEX,
             rz_tb_pkg::now() - 1, lost);
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue response
  // ---------------------------------------------------------------------------
  function automatic void take_response();
    request_t request;
    cell_t    cell_entry;
    int       addr;
    int       expected_addr;
    bit       enabled;
    if (accepted.size() == 0) begin
      shared.fail($sformatf("card %0d: enqueue response with no request accepted", INDEX));
      return;
    end
    request = accepted.pop_front();
    if (cycle != request.cycle + ENQ_RSP_LATENCY)
      shared.fail($sformatf(
                  "card %0d: response %0d cycles after its acceptance", INDEX, cycle - request.cycle
                  ));
    enabled = enabled_for(request.cycle);
    if (rsp_drop_i) begin
      shared.dropped++;
      shared.per_card_dropped[INDEX]++;
      if (!enabled) begin
        if (int'(rsp_reason_i) != REASON_DISABLED)
          shared.fail($sformatf("card %0d: drop with reason %0d while disabled", INDEX, rsp_reason_i
                      ));
        return;
      end
      if (int'(rsp_reason_i) == REASON_DISABLED || int'(rsp_reason_i) == REASON_NONE ||
          int'(rsp_reason_i) > REASON_HEADROOM_FULL)
        shared.fail($sformatf("card %0d: drop with reason %0d while enabled", INDEX, rsp_reason_i));
      if (class_lossless(
              request.class_index
          ) && (int'(rsp_reason_i) == REASON_NO_BUFFER ||
                int'(rsp_reason_i) == REASON_HEADROOM_FULL)) begin
        shared.lossless_drops++;
        shared.fail($sformatf(
                    "card %0d: lossless cell of source %0d for output %0d dropped, reason %0d",
                    INDEX,
                    request.source,
                    request.output_port,
                    rsp_reason_i
                    ));
      end
      return;
    end

    // Admitted
    if (!enabled) shared.fail($sformatf("card %0d: cell admitted while disabled", INDEX));
    if (int'(rsp_reason_i) != REASON_NONE)
      shared.fail($sformatf("card %0d: admitted cell with reason %0d", INDEX, rsp_reason_i));
    addr = int'(rsp_addr_i);
    if (allocated[addr])
      shared.fail($sformatf("card %0d: address %0d handed out while still in use", INDEX, addr));
    if (next_fresh < CELLS) expected_addr = next_fresh++;
    else if (free_order.size() > 0) expected_addr = free_order.pop_front();
    else expected_addr = -1;
    if (addr != expected_addr)
      shared.fail($sformatf(
                  "card %0d: cell admitted at address %0d, expected %0d", INDEX, addr, expected_addr
                  ));
    cell_entry.serial = (longint'(INDEX) << 40) | cells_made;
    cell_entry.input_port = INDEX;
    cell_entry.output_port = request.output_port;
    cell_entry.class_index = request.class_index;
    cell_entry.source = request.source;
    cell_entry.sequence_number = shared.admitted_per_queue[INDEX][request.output_port][request.class_index]++;
    cell_entry.stamp = request.stamp;
    cell_entry.admitted_cycle = cycle;
    cells_made++;
    allocated[addr] = 1;
    tag[addr] = cell_entry;
    queue_cells[request.output_port][request.class_index].push_back(cell_entry);
    if (flush_target(request.output_port, request.class_index)) shared.flush_arrivals++;
    shared.queued[INDEX][request.output_port]++;
    shared.admitted++;
    shared.per_card_admitted[INDEX]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Grants without a descriptor
  // ---------------------------------------------------------------------------
  function automatic bit unexpected(grant_t grant);
    return shared.unexpected_notes[INDEX].size() > 0 &&
        shared.unexpected_notes[INDEX][0].cycle == grant.global_cycle;
  endfunction

  // Class selection runs two cycles before the descriptor would leave. It
  // sees the commits made at least two cycles before it and the departures
  // committed before it, all known one cycle before the descriptor, which is
  // also the cycle in which a stale grant leaves G(j). A grant that found
  // SH(j) = 0 was flagged by the occupancy model and never entered G(j).
  function automatic void judge_grant();
    grant_t grant;
    longint selection;
    grant = grants[0];
    if (unexpected(grant)) begin
      void'(shared.unexpected_notes[INDEX].pop_front());
      void'(grants.pop_front());
      shared.pending_grants[INDEX][grant.port]--;
      shared.per_card_unexpected[INDEX]++;
      shared.unexpected_grants++;
      return;
    end
    selection = grant.due - 2;
    for (int c = 0; c < N_CLASSES; c++) begin
      foreach (queue_cells[grant.port][c][k]) begin
        if (queue_cells[grant.port][c][k].admitted_cycle <= selection - 2) begin
          grants[0].judged = 1;
          return;
        end
      end
    end
    void'(grants.pop_front());
    shared.pending_grants[INDEX][grant.port]--;
    shared.per_card_stale[INDEX]++;
  endfunction

  function automatic void settle_grants();
    grant_t grant;
    if (grants.size() > 0 && !grants[0].judged && grants[0].due - 1 <= cycle) judge_grant();
    while (grants.size() > 0 && grants[0].due <= cycle) begin
      grant = grants.pop_front();
      shared.pending_grants[INDEX][grant.port]--;
      shared.fail($sformatf(
                  "card %0d: grant of cycle %0d for output %0d gave no descriptor while a cell was queued",
                  INDEX,
                  grant.cycle,
                  grant.port
                  ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  function automatic void start_flush(logic [31:0] data);
    if (flush_seen && (!flush_built || flush_set.size() > 0))
      shared.fail($sformatf("card %0d: FLUSH written while a flush runs", INDEX));
    flush_seen = 1;
    flush_built = 0;
    flush_cycle = cycle;
    flush_output = int'(data[7:0]);
    flush_class = int'(data[FLUSH_CLASS_LSB+:3]);
    flush_all = data[FLUSH_ALL_BIT];
    flush_set.delete();
    flush_last_commit = -1;
    foreach (flush_left[c]) flush_left[c] = 0;
  endfunction

  // The remaining counts load the lengths at the start of W + 1, which hold
  // the commits up to W and lack the departures with a descriptor up to W + 1
  function automatic void build_flush_set();
    for (int c = 0; c < N_CLASSES; c++) begin
      if (!flush_all && c != flush_class) continue;
      foreach (queue_cells[flush_output][c][k]) begin
        if (queue_cells[flush_output][c][k].admitted_cycle <= flush_cycle) begin
          flush_set[queue_cells[flush_output][c][k].serial] = 1;
          flush_left[c]++;
        end
      end
    end
    flush_built = 1;
    shared.flush_targets++;
    shared.flush_set_cells += flush_set.size();
    $display("tb_rz_system: card %0d flush of output %0d %0s written in cycle %0d, %0d cells",
             INDEX, flush_output, flush_all ? "all classes" : $sformatf("class %0d", flush_class),
             rz_tb_pkg::now() - 1 - (cycle - flush_cycle), flush_set.size());
  endfunction

  // FLUSH_BUSY reads 1 in W + 1, and from W + 1 through the commit of the
  // last departure from the set. The read of cycle r is judged once every
  // commit up to r has shown its descriptor, in r + 1.
  function automatic void judge_status_reads();
    bit_event_t read;
    bit         expected;
    while (status_reads.size() > 0 && status_reads[0].cycle + 1 <= cycle) begin
      read = status_reads.pop_front();
      if (!flush_seen || read.cycle <= flush_cycle) expected = 0;
      else if (read.cycle == flush_cycle + 1) expected = 1;
      else if (!flush_built || flush_set.size() > 0) expected = 1;
      else expected = read.cycle <= flush_last_commit;
      if (read.value != expected)
        shared.fail($sformatf(
                    "card %0d: STATUS.FLUSH_BUSY reads %0d in cycle %0d, expected %0d",
                    INDEX,
                    read.value,
                    rz_tb_pkg::now() - 1 - (cycle - read.cycle),
                    expected
                    ));
    end
  endfunction

  // A cell committed to a queue of a running flush stays queued
  function automatic bit flush_target(int output_port, int class_index);
    if (!flush_seen || (flush_built && flush_set.size() == 0)) return 0;
    return output_port == flush_output && (flush_all || class_index == flush_class);
  endfunction

  function automatic int lowest_flush_class();
    for (int c = 0; c < N_CLASSES; c++) if (flush_left[c] > 0) return c;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor: dequeue check, crossing and release plan
  // ---------------------------------------------------------------------------
  function automatic void take_descriptor();
    grant_t              grant;
    cell_t               cell_entry;
    crossing_t           crossing;
    release_t            release_entry;
    int                  addr;
    int                  j;
    int                  c;
    bit                  in_set;
    rz_tb_pkg::rz_tb_env fabric;
    fabric = rz_tb_pkg::env();
    addr = int'(deq_addr_i);
    j = int'(deq_output_i);
    c = int'(deq_class_i);

    if (!deq_discard_i) begin
      shared.descriptors++;
      shared.per_card_descriptors[INDEX]++;
      if (grants.size() == 0 || grants[0].due != cycle) begin
        shared.fail($sformatf("card %0d: descriptor for output %0d with no grant due", INDEX, j));
      end else begin
        grant = grants.pop_front();
        if (grant.port != j)
          shared.fail(
              $sformatf(
              "card %0d: grant for output %0d dequeues a cell for output %0d", INDEX, grant.port, j
              ));
        if (grant.slot != slot)
          shared.fail(
              $sformatf(
              "card %0d: descriptor in slot %0d for a grant of slot %0d", INDEX, slot, grant.slot));
        if (!grant.judged)
          shared.fail($sformatf(
                      "card %0d: descriptor for a grant of output %0d judged without one", INDEX, j
                      ));
        shared.pending_grants[INDEX][grant.port]--;
      end
    end
    if (!allocated[addr] || held_addr[addr]) begin
      shared.fail($sformatf(
                  "card %0d: descriptor for address %0d, which holds no queued cell", INDEX, addr));
      return;
    end
    cell_entry = tag[addr];
    if (cell_entry.output_port != j || cell_entry.class_index != c || cell_entry.source != int'(deq_source_i) ||
        cell_entry.stamp != int'(deq_stamp_i))
      shared.fail($sformatf(
                  "card %0d: descriptor %0d:%0d:%0d stamp %0d at address %0d holds cell %0d:%0d:%0d stamp %0d",
                  INDEX,
                  j,
                  c,
                  deq_source_i,
                  deq_stamp_i,
                  addr,
                  cell_entry.output_port,
                  cell_entry.class_index,
                  cell_entry.source,
                  cell_entry.stamp
                  ));
    j = cell_entry.output_port;
    c = cell_entry.class_index;
    if (queue_cells[j][c].size() == 0 || queue_cells[j][c][0].serial != cell_entry.serial)
      shared.fail(
          $sformatf(
          "card %0d: cell %0d leaves queue (%0d, %0d) out of order", INDEX, cell_entry.serial, j, c
          ));

    // Flush steps take the set only, lowest class first
    in_set = flush_set.exists(cell_entry.serial);
    if (deq_discard_i) begin
      if (!in_set)
        shared.fail($sformatf(
                    "card %0d: cell %0d of queue (%0d, %0d) committed after the flush write is flushed",
                    INDEX,
                    cell_entry.serial,
                    j,
                    c
                    ));
      else if (lowest_flush_class() != c)
        shared.fail($sformatf(
                    "card %0d: flush step takes class %0d while class %0d has cells left",
                    INDEX,
                    c,
                    lowest_flush_class()
                    ));
    end
    if (in_set) begin
      flush_set.delete(cell_entry.serial);
      flush_left[c]--;
      flush_last_commit = cycle - 1;
    end

    foreach (queue_cells[j][c][k]) begin
      if (queue_cells[j][c][k].serial == cell_entry.serial) begin
        queue_cells[j][c].delete(k);
        break;
      end
    end
    shared.queued[INDEX][j]--;
    held_addr[addr] = 1;
    held_count++;

    if (deq_discard_i) begin
      shared.remove(cell_entry);
      shared.flushed_cells++;
      shared.per_card_flushed[INDEX]++;
    end else if (!fabric.phys_valid[INDEX]) begin
      // The cell crosses in the next slot over the connection of this slot
      shared.fail(
          $sformatf(
          "card %0d: cell %0d granted while the input has no connection", INDEX, cell_entry.serial
          ));
    end else begin
      crossing.cell_entry = cell_entry;
      crossing.link = fabric.phys_output[INDEX];
      crossing.slot = slot;
      crossings.push_back(crossing);
      send_valid_o <= 1'b1;
      send_port_o  <= OUTPUT_W'(j);
    end

    release_entry.due = cycle + longint'(rng.range(1, RELEASE_DELAY_MAX));
    release_entry.addr = addr;
    release_entry.before_reset = 0;
    releases.push_back(release_entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  function automatic void take_register_access();
    bit_event_t entry;
    entry.cycle = cycle;
    if (reg_write_i && reg_addr_i == LC_CTRL) begin
      entry.value = reg_wdata_i[0];
      enable_writes.push_back(entry);
    end
    if (reg_write_i && reg_addr_i == LC_FLUSH) start_flush(reg_wdata_i);
    if (!reg_write_i && reg_addr_i == LC_STATUS) begin
      entry.value = reg_rdata_i[0];
      status_reads.push_back(entry);
    end

    // Writes older than any request still waiting for its response fold
    // into the base value
    while (enable_writes.size() > 0 && enable_writes[0].cycle + 4 < cycle) begin
      enable_base = enable_writes[0].value;
      void'(enable_writes.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  // A release of an address dequeued before the manager's reset is a release
  // error. It must come back before the manager dequeues the address again,
  // or it would free a cell the datapath still holds.
  function automatic void release_taken();
    int addr;
    addr = offered.addr;
    if (offered.before_reset) begin
      held_before_reset--;
      shared.per_card_release_errors[INDEX]++;
      if (held_addr[addr])
        shared.fail($sformatf(
                    "card %0d: address %0d of before the reset comes back after its dequeue since",
                    INDEX,
                    addr
                    ));
    end else begin
      allocated[addr] = 0;
      held_addr[addr] = 0;
      held_count--;
      free_order.push_back(addr);
    end
    releasing = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  function automatic int pick_output();
    if (shared.traffic.hotspot >= 0 && rng.percent(shared.traffic.hotspot_percent))
      return shared.traffic.hotspot;
    return rng.below(N_OUTPUTS);
  endfunction

  // At most one cell per cycle, for a random group, which is lost when that
  // group still holds one
  function automatic void generate_cells();
    int p;
    if (!shared.sources_on || !rng.chance(shared.traffic.load / real'(rz_tb_pkg::MIN_SLOT_LEN)))
      return;
    p = rng.below(N_PGS);
    if (pg_pending[p]) return;
    pg_pending[p] = 1;
    pg_output[p]  = pick_output();
  endfunction

  // A group is held back while pause_o, as seen PAUSE_DELAY cycles late, is set
  function automatic void present_next();
    int p;
    bit paused;
    for (int k = 0; k < N_PGS; k++) begin
      p = (pointer + k) % N_PGS;
      paused = class_lossless(p % N_CLASSES) && pause_line[PAUSE_DELAY-1][p];
      if (pg_pending[p] && !paused) begin
        pg_pending[p] = 0;
        presenting = 1;
        pointer = (p + 1) % N_PGS;
        s_enq_tvalid_o <= 1'b1;
        s_enq_output_o <= OUTPUT_W'(pg_output[p]);
        s_enq_class_o  <= CLASS_W'(p % N_CLASSES);
        s_enq_source_o <= SOURCE_W'(p / N_CLASSES);
        shared.requests++;
        return;
      end
    end
    s_enq_tvalid_o <= 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked behaviour, on the values of the cycle that ends at this edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    request_t request;
    grant_t   grant;
    int       held;
    if (rng == null) rng = new(rz_tb_pkg::stream_seed(shared.seed, 100 + INDEX));
    send_valid_o <= 1'b0;

    if (rst_ni !== 1'b1) begin
      reset_model();
      s_enq_tvalid_o <= 1'b0;
      s_rel_tvalid_o <= 1'b0;
    end else begin
      cycle++;
      if (slot_start_i) slot++;
      if (grant_valid_i) shared.grants++;

      // Cells of the previous slot cross in this one
      while (crossings.size() > 0 && crossings[0].slot < slot) begin
        shared.deliver(INDEX, crossings[0].link, crossings[0].cell_entry);
        void'(crossings.pop_front());
      end

      if (manager_rst_ni !== 1'b1) begin
        if (!manager_in_reset) manager_reset();
        manager_in_reset = 1;
      end else begin
        if (manager_in_reset) phase_origin = cycle;
        manager_in_reset = 0;

        // Enqueue transfer and response
        if (s_enq_tvalid_o && s_enq_tready_i) begin
          request.output_port = int'(s_enq_output_o);
          request.class_index = int'(s_enq_class_o);
          request.source = int'(s_enq_source_o);
          request.stamp = int'(slot_count_i);
          request.cycle = cycle;
          accepted.push_back(request);
          presenting = 0;
        end
        if (rsp_valid_i) take_response();
        if (reg_access_i) take_register_access();

        // Grant, the descriptor due now, then grants left without one
        if (grant_valid_i) begin
          grant.port = int'(grant_port_i);
          grant.cycle = cycle;
          grant.global_cycle = rz_tb_pkg::now() - 1;
          grant.slot = slot;
          grant.due = cycle + (enqueue_phase(cycle) ? DESCRIPTOR_LATENCY_E : DESCRIPTOR_LATENCY_D);
          grant.judged = 0;
          grants.push_back(grant);
          shared.pending_grants[INDEX][grant.port]++;
        end
        if (deq_valid_i) take_descriptor();
        settle_grants();

        if (flush_seen && !flush_built && cycle == flush_cycle + 1) build_flush_set();
        judge_status_reads();

        // Release channel
        if (s_rel_tvalid_o && s_rel_tready_i) release_taken();
      end

      if (!releasing && releases.size() > 0 && releases[0].due <= cycle) begin
        offered   = releases.pop_front();
        releasing = 1;
        s_rel_tvalid_o <= 1'b1;
        s_rel_addr_o   <= ADDR_W'(offered.addr);
      end else if (!releasing) begin
        s_rel_tvalid_o <= 1'b0;
      end

      // Sources, with pause_o seen PAUSE_DELAY cycles late
      for (int k = PAUSE_DELAY - 1; k > 0; k--) pause_line[k] = pause_line[k-1];
      pause_line[0] = pause_i;
      if (|pause_i) shared.paused_cycles++;
      generate_cells();
      if (!presenting) present_next();
    end

    // Published state
    held = held_count + held_before_reset;
    shared.held[INDEX] = held;
    shared.in_flight[INDEX] = crossings.size();
    shared.card_idle[INDEX] = accepted.size() == 0 && !presenting && grants.size() == 0 &&
        crossings.size() == 0 && releases.size() == 0 && !releasing && held == 0;
    foreach (pg_pending[p]) if (pg_pending[p]) shared.card_idle[INDEX] = 0;
    foreach (queue_cells[j, c]) if (queue_cells[j][c].size() > 0) shared.card_idle[INDEX] = 0;
    for (int j = 0; j < N_OUTPUTS; j++) begin
      for (int c = 0; c < N_CLASSES; c++)
      shared.queued_class[INDEX][j][c] = queue_cells[j][c].size();
    end
    shared.flush_running[INDEX] = flush_seen && (!flush_built || flush_set.size() > 0);
  end

endmodule
