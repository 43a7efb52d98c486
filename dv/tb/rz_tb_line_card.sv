// =============================================================================
// rz_tb_line_card.sv : Behavioural line card of one input
// =============================================================================

module rz_tb_line_card
  import rz_tb_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input int   index_i,

    // Report channel
    output logic        tvalid_o,
    input  logic        tready_i,
    output logic [31:0] tdata_o,
    input  logic        resync_i,

    // Grants and time base
    input logic              grant_valid_i,
    input logic [PORT_W-1:0] grant_port_i,
    input logic              slot_start_i,
    input logic [SLOT_W-1:0] slot_count_i,

    // Cell sent to the fabric, one cycle after its grant
    output logic              send_valid_o,
    output logic [PORT_W-1:0] send_port_o,

    // View of each VOQ for the grant checks
    output int visible_o    [N_PORTS],
    output int held_o       [N_PORTS],
    output int explainable_o[N_PORTS]
);

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    longint            arrival_cycle;
    int                arrival_slot;
    longint            arrival_abs;
    int                queue_position;
    logic [SLOT_W-1:0] stamp;
  } cell_t;

  typedef enum int {
    SYNC_DONE,
    SYNC_FLUSH
  } sync_e;

  typedef struct {
    logic [2:0]  kind;
    int          port;
    int          count;
    bit          raw;
    logic [31:0] tdata;
    longint      not_before;
  } report_t;

  // ---------------------------------------------------------------------------
  // Line-card model
  // ---------------------------------------------------------------------------
  // The behaviour lives in a class so that it is compiled once for every
  // input; always-block code would be repeated per instance.
  class line_card_model;

    // State
    cell_t           voq             [N_PORTS] [$];
    int              reported        [N_PORTS];
    int              block_occupancy [N_PORTS];
    int              discard_pending [N_PORTS];
    int              stale_absorbed  [N_PORTS];
    report_t         report_queue    [      $];
    report_t         current;
    bit              presenting;
    int              current_margin;
    bit              waited_at_serve;

    sync_e           sync_state;
    int              slot_number;
    longint          abs_slot;
    longint          last_boundary;
    int              stall_left;
    bit              send_next;
    int              send_port_next;

    bit              empty_valid;
    int              empty_port;
    longint          empty_slot;

    int              arrival_port;
    int              arrival_before;

    // Pin values for the next cycle
    bit              tvalid;
    logic     [31:0] tdata;
    bit              send_valid;
    int              send_port;
    int              visible         [N_PORTS];
    int              held            [N_PORTS];
    int              explainable     [N_PORTS];

    int              index;
    rz_tb_rng        rng;
    rz_tb_env        shared;

    function new(int index);
      this.index = index;
      shared = env();
      rng = new(stream_seed(shared.seed, index));
      presenting = 0;
      sync_state = SYNC_DONE;
      slot_number = 0;
      abs_slot = 0;
      last_boundary = -100;
      stall_left = 0;
      send_next = 0;
      empty_valid = 0;
      current_margin = 0;
      waited_at_serve = 0;
      arrival_port = -1;
      tvalid = 0;
      tdata = '0;
      send_valid = 0;
      send_port = 0;
      for (int j = 0; j < N_PORTS; j++) begin
        reported[j] = 0;
        block_occupancy[j] = 0;
        discard_pending[j] = 0;
        stale_absorbed[j] = 0;
        visible[j] = 0;
        held[j] = 0;
        explainable[j] = 0;
      end
    endfunction

    function void queue_report(logic [2:0] kind, int port, int count);
      report_t report;
      int      last;
      last = report_queue.size() - 1;
      // Merge arrivals to one VOQ that are still waiting
      if (kind == KIND_ARRIVAL && last >= 0 && report_queue[last].kind == KIND_ARRIVAL &&
          !report_queue[last].raw && report_queue[last].port == port &&
          report_queue[last].count + count <= OCC_MAX && report_queue[last].not_before == 0) begin
        report_queue[last].count += count;
        return;
      end
      report.kind = kind;
      report.port = port;
      report.count = count;
      report.raw = 0;
      report.tdata = '0;
      report.not_before = 0;
      report_queue.push_back(report);
    endfunction

    function void add_cells(int port, int count, longint not_before);
      cell_t   entry;
      report_t report;
      entry.arrival_cycle = -1;
      entry.arrival_slot = -1;
      entry.arrival_abs = -1;
      entry.queue_position = -1;
      entry.stamp = '0;
      for (int c = 0; c < count; c++) voq[port].push_back(entry);
      if (sync_state != SYNC_DONE) return;
      if (not_before == 0) begin
        queue_report(KIND_ARRIVAL, port, count);
      end else begin
        report.kind = KIND_ARRIVAL;
        report.port = port;
        report.count = count;
        report.raw = 0;
        report.tdata = '0;
        report.not_before = not_before;
        report_queue.push_back(report);
      end
    endfunction

    function int pick_output();
      traffic_t traffic;
      traffic = shared.traffic[index];
      case (traffic.pattern)
        PATTERN_DIAGONAL: begin
          if (rng.chance(2.0 / 3.0)) return index;
          return (index + 1) % N_PORTS;
        end
        PATTERN_HOTSPOT: begin
          if (rng.chance(traffic.target_share)) return traffic.target % N_PORTS;
          return rng.below(N_PORTS);
        end
        default: return rng.below(N_PORTS);
      endcase
    endfunction

    function void record_cell(int port, cell_t entry, longint grant_cycle, int grant_slot,
                              longint grant_abs);
      cell_record_t record;
      record.input_port = index;
      record.output_port = port;
      record.arrival_cycle = entry.arrival_cycle;
      record.arrival_slot = entry.arrival_slot;
      record.arrival_abs = entry.arrival_abs;
      record.queue_position = entry.queue_position;
      record.grant_cycle = grant_cycle;
      record.grant_slot = grant_slot;
      record.grant_abs = grant_abs;
      shared.finished_cells.push_back(record);
    endfunction

    // Reset seen through rep_resync_o: the block has lost every count
    function void start_resync();
      sync_state = SYNC_FLUSH;
      report_queue.delete();
      for (int j = 0; j < N_PORTS; j++) begin
        reported[j] = 0;
        block_occupancy[j] = 0;
        discard_pending[j] = 0;
        stale_absorbed[j] = 0;
      end
      empty_valid = 0;
    endfunction

    function void resend_contents();
      for (int j = 0; j < N_PORTS; j++) begin
        if (voq[j].size() > 0) queue_report(KIND_ARRIVAL, j, voq[j].size());
      end
      for (int j = 0; j < N_PORTS; j++) begin
        if (voq[j].size() > 0) queue_report(KIND_HEAD, j, 0);
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Accepted report
    // ---------------------------------------------------------------------------
    function void apply_report(report_t report, longint cycle, bit resync_high);
      logic [2:0] kind;
      int         port;
      int         count;
      int         excess;
      kind  = report.raw ? report.tdata[31:29] : report.kind;
      port  = report.raw ? int'(report.tdata[24:17]) : report.port;
      count = report.raw ? int'(report.tdata[15:0]) : report.count;

      // Only a resync counts while the request is up
      if (resync_high) begin
        if (kind == KIND_RESYNC && sync_state == SYNC_FLUSH) begin
          sync_state = SYNC_DONE;
          resend_contents();
        end
        return;
      end

      if (kind > KIND_RESYNC || port >= N_PORTS) begin
        shared.expect_error(ERR_BAD_REPORT);
        return;
      end

      case (kind)
        KIND_ARRIVAL: begin
          arrival_port   = port;
          arrival_before = block_occupancy[port];
          if (block_occupancy[port] + count > OCC_MAX) begin
            shared.expect_error(ERR_OVERFLOW);
            block_occupancy[port] = OCC_MAX;
          end else begin
            block_occupancy[port] += count;
          end
          if (!report.raw) begin
            for (int c = 0; c < count; c++) begin
              voq[port][reported[port]+c].arrival_cycle = cycle;
              voq[port][reported[port]+c].arrival_slot = slot_number;
              voq[port][reported[port]+c].arrival_abs = abs_slot;
              voq[port][reported[port]+c].queue_position = reported[port] + c;
              voq[port][reported[port]+c].stamp = SLOT_W'(slot_number);
            end
            reported[port] += count;
          end
        end
        KIND_DISCARD: begin
          excess = count - block_occupancy[port];
          if (excess > 0) begin
            if (excess <= current_margin) begin
              shared.expect_error(ERR_STALE_GRANT);
            end else begin
              shared.expect_error(ERR_UNDERFLOW);
              // Of several underflows in one cycle the lowest input is kept
              if (cycle != shared.underflow_cycle || index < int'(shared.underflow_capture[7:0]))
              begin
                shared.underflow_capture = longint'(index) | (longint'(port) << 8);
                shared.underflow_cycle   = cycle;
              end
            end
            block_occupancy[port] = 0;
          end else begin
            block_occupancy[port] -= count;
          end
          if (!report.raw) begin
            discard_pending[port] -= count;
            stale_absorbed[port] = (excess > 0) ? stale_absorbed[port] - excess : stale_absorbed[port];
            if (stale_absorbed[port] < 0) stale_absorbed[port] = 0;
          end
        end
        KIND_RESYNC: shared.expect_error(ERR_BAD_REPORT);
        default: ;
      endcase
    endfunction

    // ---------------------------------------------------------------------------
    // Grant
    // ---------------------------------------------------------------------------
    function void take_grant(int port, longint cycle);
      cell_t entry;
      if (reported[port] > 0) begin
        entry = voq[port].pop_front();
        reported[port]--;
        record_cell(port, entry, cycle, slot_number, abs_slot);
        send_next = 1;
        send_port_next = port;
        if (reported[port] > 0) queue_report(KIND_HEAD, port, 0);
      end else begin
        // The cells of this grant were discarded while the discard waited
        stale_absorbed[port]++;
        shared.stale_grants_seen++;
      end
      if (block_occupancy[port] > 0) block_occupancy[port]--;

      if (presenting && waited_at_serve && current.port == port &&
          (current.raw ? current.tdata[31:29] : current.kind) == KIND_DISCARD) begin
        current_margin++;
      end

      // Release-to-lock distance for the asynchronous figure
      if (empty_valid && port != empty_port) begin
        rematch_t sample;
        sample.input_port = index;
        sample.slots = abs_slot - empty_slot;
        shared.rematch_samples.push_back(sample);
        empty_valid = 0;
      end
      if (block_occupancy[port] == 0) begin
        empty_valid = 1;
        empty_port  = port;
        empty_slot  = abs_slot;
      end else if (empty_valid && port == empty_port) begin
        empty_valid = 0;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Requests from the test
    // ---------------------------------------------------------------------------
    function void serve_requests(longint cycle);
      request_t request;
      report_t  report;
      cell_t    entry;
      int       count;
      while (shared.requests[index].size() > 0) begin
        request = shared.requests[index][0];
        case (request.kind)
          REQUEST_PRELOAD: begin
            add_cells(request.port, request.count, request.not_before);
          end
          REQUEST_DISCARD: begin
            // Discard from the head only when no arrival or discard of the VOQ is in flight
            if (sync_state != SYNC_DONE) return;
            if (reported[request.port] != voq[request.port].size()) return;
            if (discard_pending[request.port] != 0) return;
            count = (request.count < reported[request.port]) ? request.count : reported[request.port];
            if (count > 0) begin
              for (int c = 0; c < count; c++) void'(voq[request.port].pop_front());
              reported[request.port] -= count;
              discard_pending[request.port] += count;
              report.kind = KIND_DISCARD;
              report.port = request.port;
              report.count = count;
              report.raw = 0;
              report.tdata = '0;
              report.not_before = request.not_before;
              report_queue.push_back(report);
              if (reported[request.port] > 0) queue_report(KIND_HEAD, request.port, 0);
            end
          end
          default: begin
            report.kind = request.tdata[31:29];
            report.port = int'(request.tdata[24:17]);
            report.count = int'(request.tdata[15:0]);
            report.raw = 1;
            report.tdata = request.tdata;
            report.not_before = request.not_before;
            report_queue.push_back(report);
          end
        endcase
        void'(shared.requests[index].pop_front());
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Next report to present
    // ---------------------------------------------------------------------------
    function bit next_report(longint next_cycle, output report_t report);
      traffic_t traffic;
      traffic = shared.traffic[index];
      if (sync_state == SYNC_FLUSH) begin
        report.kind = KIND_RESYNC;
        report.port = 0;
        report.count = 0;
        report.raw = 0;
        report.tdata = '0;
        report.not_before = 0;
        return 1;
      end
      while (report_queue.size() > 0) begin
        if (report_queue[0].not_before > next_cycle) return 0;
        if (stall_left > 0) begin
          stall_left--;
          return 0;
        end
        if (traffic.stall_percent > 0 && rng.percent(traffic.stall_percent)) begin
          stall_left = traffic.stall_cycles;
          return 0;
        end
        if (traffic.gap_percent > 0 && rng.percent(traffic.gap_percent)) return 0;
        report = report_queue.pop_front();
        // A head report carries the head stamp known when it is presented
        if (!report.raw && report.kind == KIND_HEAD) begin
          if (reported[report.port] == 0) continue;
          report.count = int'(voq[report.port][0].stamp);
        end
        return 1;
      end
      return 0;
    endfunction

    function logic [31:0] encode(report_t report);
      if (report.raw) return report.tdata;
      return report_word(report.kind, report.port, report.count);
    endfunction

    // -------------------------------------------------------------------------
    // One clock edge, with the values of the cycle that just ended
    // -------------------------------------------------------------------------
    function void step(longint cycle, bit slot_seen, int slot_count, bit resync_seen,
                       bit grant_seen, int grant_port, bit tready_seen);
      bit      accepted;
      bit      serve_cycle;
      report_t report;
      cell_t   entry;
      int      target;
      arrival_port = -1;

      // Time base
      if (slot_seen) begin
        slot_number = slot_count;
        abs_slot++;
        last_boundary = cycle;
      end
      serve_cycle = (cycle == last_boundary + 1);

      // Reset seen through the resync request
      if (resync_seen && sync_state == SYNC_DONE) start_resync();

      // Grant of this cycle comes from the serve of the previous cycle
      send_valid = send_next;
      send_port  = send_port_next;
      send_next  = 0;
      if (grant_seen) take_grant(grant_port, cycle);

      // Report transfer
      accepted = presenting && tvalid && tready_seen;
      if (accepted) begin
        apply_report(current, cycle, resync_seen);
        presenting = 0;
        current_margin = 0;
      end
      waited_at_serve = presenting && serve_cycle && !tready_seen;

      // New cells of this slot
      if (slot_seen && shared.traffic[index].enable) begin
        if (rng.chance(shared.traffic[index].load)) begin
          target = pick_output();
          add_cells(target, 1, 0);
        end
      end
      serve_requests(cycle);

      // Cells still held at the end of the test
      if (shared.flush_cells) begin
        for (int j = 0; j < N_PORTS; j++) begin
          while (voq[j].size() > 0) begin
            entry = voq[j].pop_front();
            if (entry.arrival_abs >= 0) record_cell(j, entry, -1, -1, -1);
          end
          reported[j] = 0;
        end
      end

      if (!presenting) begin
        if (next_report(cycle + 1, report)) begin
          current = report;
          presenting = 1;
          current_margin = 0;
          tvalid = 1;
          tdata = encode(report);
        end else begin
          tvalid = 0;
        end
      end

      // Published state
      shared.cells_held[index] = 0;
      shared.reports_waiting[index] = report_queue.size() + (presenting ? 1 : 0);
      shared.synced[index] = (sync_state == SYNC_DONE) && !resync_seen;

      // Views for the grant checks of the next cycle. An arrival is hidden
      // from the serve of its own cycle only.
      for (int j = 0; j < N_PORTS; j++) begin
        visible[j] = (j == arrival_port) ? arrival_before : block_occupancy[j];
        held[j] = reported[j];
        explainable[j] = discard_pending[j] - stale_absorbed[j];
        shared.held_per_output[index][j] = voq[j].size();
        shared.cells_held[index] += voq[j].size();
      end
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  line_card_model model;

  initial begin
    tvalid_o = 1'b0;
    tdata_o = '0;
    send_valid_o = 1'b0;
    send_port_o = '0;
    for (int j = 0; j < N_PORTS; j++) begin
      visible_o[j] = 0;
      held_o[j] = 0;
      explainable_o[j] = 0;
    end
  end

  // Block outputs are undefined before the first clock edge
  always @(posedge clk_i) begin
    longint cycle;
    cycle = now() - 1;
    if (model == null) model = new(index_i);
    model.step(cycle, cycle > 0 && slot_start_i === 1'b1, int'(slot_count_i),
               cycle > 0 && resync_i === 1'b1, cycle > 0 && grant_valid_i === 1'b1,
               int'(grant_port_i), cycle > 0 && tready_i === 1'b1);
    tvalid_o <= model.tvalid;
    tdata_o <= model.tdata;
    send_valid_o <= model.send_valid;
    send_port_o <= PORT_W'(model.send_port);
    visible_o <= model.visible;
    held_o <= model.held;
    explainable_o <= model.explainable;
  end

endmodule
