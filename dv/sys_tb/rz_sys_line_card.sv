// =============================================================================
// rz_sys_line_card.sv : Datapath model of one line card
// =============================================================================

module rz_sys_line_card
  import rz_sys_pkg::*;
#(
    parameter  int N_OUTPUTS = 4,
    parameter  int N_CLASSES = 2,
    parameter  int N_SOURCES = 2,
    parameter  int CELLS     = 64,
    parameter  int INDEX     = 0,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CLASS_W   = $clog2(N_CLASSES),
    localparam int SOURCE_W  = $clog2(N_SOURCES),
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int N_PGS     = N_SOURCES * N_CLASSES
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
    longint slot;
  } grant_t;

  typedef struct {
    cell_t  cell_entry;
    int     link;
    longint slot;
  } crossing_t;

  typedef struct {
    longint due;
    int     addr;
  } release_t;

  rz_sys_env                       shared;
  rz_tb_pkg::rz_tb_rng             rng;

  // Sources: one pending cell_entry per priority group
  bit                              pg_pending   [      N_PGS];
  int                              pg_output    [      N_PGS];
  logic                [N_PGS-1:0] pause_line   [PAUSE_DELAY];
  int                              pointer;
  bit                              presenting;
  int                              presented_pg;

  // Requests accepted and waiting for their response
  request_t                        accepted     [          $];

  // Buffer model: owner of every address and the cells of every queue
  bit                              allocated    [      CELLS];
  bit                              held_addr    [      CELLS];
  cell_t                           tag          [      CELLS];
  longint                          queue_serial [  N_OUTPUTS] [N_CLASSES][$];
  longint                          cells_made;

  // Grants, crossings and releases
  grant_t                          grants       [          $];
  crossing_t                       crossings    [          $];
  release_t                        releases     [          $];
  bit                              releasing;
  longint                          slot;
  longint                          cycle;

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

  function automatic void reset_model();
    foreach (pg_pending[p]) pg_pending[p] = 0;
    foreach (pause_line[k]) pause_line[k] = '0;
    foreach (allocated[a]) begin
      allocated[a] = 0;
      held_addr[a] = 0;
    end
    foreach (queue_serial[j, c]) queue_serial[j][c].delete();
    accepted.delete();
    grants.delete();
    crossings.delete();
    releases.delete();
    pointer = 0;
    presenting = 0;
    releasing = 0;
    cells_made = 0;
    slot = 0;
    cycle = 0;
  endfunction

  function automatic int pg_of(int source, int class_index);
    return source * N_CLASSES + class_index;
  endfunction

  function automatic bit lossless(int class_index);
    return class_index == LOSSLESS_CLASS;
  endfunction

  // ---------------------------------------------------------------------------
  // Enqueue response
  // ---------------------------------------------------------------------------
  function automatic void take_response();
    request_t request;
    cell_t    cell_entry;
    int       addr;
    if (accepted.size() == 0) begin
      shared.fail($sformatf("card %0d: enqueue response with no request accepted", INDEX));
      return;
    end
    request = accepted.pop_front();
    if (cycle != request.cycle + ENQ_RSP_LATENCY)
      shared.fail($sformatf(
                  "card %0d: response %0d cycles after its acceptance", INDEX, cycle - request.cycle
                  ));
    if (rsp_drop_i) begin
      shared.dropped++;
      shared.per_card_dropped[INDEX]++;
      if (int'(rsp_reason_i) == REASON_DISABLED || int'(rsp_reason_i) == REASON_NONE ||
          int'(rsp_reason_i) > REASON_HEADROOM_FULL)
        shared.fail($sformatf("card %0d: drop with reason %0d while enabled", INDEX, rsp_reason_i));
      if (lossless(
              request.class_index
          ) && (int'(rsp_reason_i) == REASON_NO_BUFFER ||
                int'(rsp_reason_i) == REASON_HEADROOM_FULL)) begin
        shared.lossless_drops++;
        shared.fail($sformatf(
                    "card %0d: lossless cell_entry of source %0d for output %0d dropped, reason %0d",
                    INDEX,
                    request.source,
                    request.output_port,
                    rsp_reason_i
                    ));
      end
      return;
    end

    // Admitted
    if (int'(rsp_reason_i) != REASON_NONE)
      shared.fail($sformatf("card %0d: admitted cell_entry with reason %0d", INDEX, rsp_reason_i));
    addr = int'(rsp_addr_i);
    if (allocated[addr])
      shared.fail($sformatf("card %0d: address %0d handed out while still in use", INDEX, addr));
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
    queue_serial[request.output_port][request.class_index].push_back(cell_entry.serial);
    shared.queued[INDEX][request.output_port]++;
    shared.admitted++;
    shared.per_card_admitted[INDEX]++;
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
    rz_tb_pkg::rz_tb_env fabric;
    fabric = rz_tb_pkg::env();
    addr = int'(deq_addr_i);
    j = int'(deq_output_i);
    c = int'(deq_class_i);
    shared.descriptors++;
    shared.per_card_descriptors[INDEX]++;
    if (deq_discard_i) shared.fail($sformatf("card %0d: descriptor with discard set", INDEX));
    if (grants.size() == 0) begin
      shared.fail($sformatf("card %0d: descriptor for output %0d with no grant", INDEX, j));
    end else begin
      grant = grants.pop_front();
      if (grant.port != j)
        shared.fail($sformatf(
                    "card %0d: grant for output %0d dequeues a cell_entry for output %0d",
                    INDEX,
                    grant.port,
                    j
                    ));
      if (cycle - grant.cycle > DESCRIPTOR_LATENCY_MAX)
        shared.fail($sformatf(
                    "card %0d: descriptor %0d cycles after its grant", INDEX, cycle - grant.cycle));
      if (grant.slot != slot)
        shared.fail(
            $sformatf(
            "card %0d: descriptor in slot %0d for a grant of slot %0d", INDEX, slot, grant.slot));
      shared.pending_grants[INDEX][grant.port]--;
    end
    if (!allocated[addr] || held_addr[addr]) begin
      shared.fail(
          $sformatf(
          "card %0d: descriptor for address %0d, which holds no queued cell_entry", INDEX, addr));
      return;
    end
    cell_entry = tag[addr];
    if (cell_entry.output_port != j || cell_entry.class_index != c || cell_entry.source != int'(deq_source_i) ||
        cell_entry.stamp != int'(deq_stamp_i))
      shared.fail($sformatf(
                  "card %0d: descriptor %0d:%0d:%0d stamp %0d at address %0d holds cell_entry %0d:%0d:%0d stamp %0d",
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
    if (queue_serial[j][c].size() == 0 || queue_serial[j][c][0] != cell_entry.serial)
      shared.fail($sformatf(
                  "card %0d: cell_entry %0d leaves queue (%0d, %0d) out of order",
                  INDEX,
                  cell_entry.serial,
                  j,
                  c
                  ));
    foreach (queue_serial[j][c][k]) begin
      if (queue_serial[j][c][k] == cell_entry.serial) begin
        queue_serial[j][c].delete(k);
        break;
      end
    end
    shared.queued[INDEX][j]--;
    held_addr[addr] = 1;

    // The cell_entry crosses in the next slot over the connection of this slot
    if (!fabric.phys_valid[INDEX]) begin
      shared.fail($sformatf(
                  "card %0d: cell_entry %0d granted while the input has no connection",
                  INDEX,
                  cell_entry.serial
                  ));
    end else begin
      crossing.cell_entry = cell_entry;
      crossing.link = fabric.phys_output[INDEX];
      crossing.slot = slot;
      crossings.push_back(crossing);
    end
    send_valid_o <= 1'b1;
    send_port_o  <= OUTPUT_W'(j);

    release_entry.due  = cycle + longint'(rng.range(1, RELEASE_DELAY_MAX));
    release_entry.addr = addr;
    releases.push_back(release_entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  function automatic int pick_output();
    if (shared.traffic.hotspot >= 0 && rng.percent(shared.traffic.hotspot_percent))
      return shared.traffic.hotspot;
    return rng.below(N_OUTPUTS);
  endfunction

  function automatic void generate_cells();
    real chance;
    chance = shared.traffic.load / real'(rz_tb_pkg::MIN_SLOT_LEN * N_PGS);
    for (int p = 0; p < N_PGS; p++) begin
      if (!pg_pending[p] && shared.sources_on && rng.chance(chance)) begin
        pg_pending[p] = 1;
        pg_output[p]  = pick_output();
      end
    end
  endfunction

  // A group is held back while pause_o, as seen PAUSE_DELAY cycles late, is set
  function automatic void present_next();
    int p;
    bit paused;
    for (int k = 0; k < N_PGS; k++) begin
      p = (pointer + k) % N_PGS;
      paused = lossless(p % N_CLASSES) && pause_line[PAUSE_DELAY-1][p];
      if (pg_pending[p] && !paused) begin
        pg_pending[p] = 0;
        presenting = 1;
        presented_pg = p;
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
    release_t release_entry;
    request_t request;
    grant_t   grant;
    if (rng == null) rng = new(rz_tb_pkg::stream_seed(shared.seed, 100 + INDEX));
    send_valid_o <= 1'b0;

    if (rst_ni !== 1'b1) begin
      reset_model();
      s_enq_tvalid_o <= 1'b0;
      s_rel_tvalid_o <= 1'b0;
    end else begin
      cycle++;
      if (slot_start_i) slot++;

      // Cells of the previous slot cross in this one
      while (crossings.size() > 0 && crossings[0].slot < slot) begin
        shared.deliver(INDEX, crossings[0].link, crossings[0].cell_entry);
        void'(crossings.pop_front());
      end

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

      // Grant, then the descriptor of an earlier grant
      if (grant_valid_i) begin
        grant.port  = int'(grant_port_i);
        grant.cycle = cycle;
        grant.slot  = slot;
        grants.push_back(grant);
        shared.pending_grants[INDEX][grant.port]++;
        shared.grants++;
      end
      if (deq_valid_i) take_descriptor();

      // Release channel
      if (s_rel_tvalid_o && s_rel_tready_i) begin
        allocated[int'(s_rel_addr_o)] = 0;
        held_addr[int'(s_rel_addr_o)] = 0;
        releasing = 0;
      end
      if (!releasing && releases.size() > 0 && releases[0].due <= cycle) begin
        release_entry = releases.pop_front();
        releasing = 1;
        s_rel_tvalid_o <= 1'b1;
        s_rel_addr_o   <= ADDR_W'(release_entry.addr);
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
    shared.held[INDEX] = 0;
    foreach (held_addr[a]) shared.held[INDEX] += held_addr[a];
    shared.in_flight[INDEX] = crossings.size();
    shared.card_idle[INDEX] = accepted.size() == 0 && !presenting && grants.size() == 0 &&
        crossings.size() == 0 && releases.size() == 0 && !releasing && shared.held[INDEX] == 0;
    foreach (pg_pending[p]) if (pg_pending[p]) shared.card_idle[INDEX] = 0;
    foreach (queue_serial[j, c]) if (queue_serial[j][c].size() > 0) shared.card_idle[INDEX] = 0;
  end

endmodule
