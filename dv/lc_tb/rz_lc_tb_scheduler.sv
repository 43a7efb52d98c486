// =============================================================================
// rz_lc_tb_scheduler.sv : Scheduler model for one line-card input
// =============================================================================

module rz_lc_tb_scheduler
  import rz_lc_pkg::*;
  import rz_lc_tb_pkg::*;
#(
    parameter  int N_OUTPUTS = 16,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants and time base
    output logic                grant_valid_o,
    output logic [OUTPUT_W-1:0] grant_port_o,
    output logic                slot_start_o,
    output logic [ STAMP_W-1:0] slot_count_o,

    // Reports
    input  logic               rep_tvalid_i,
    output logic               rep_tready_o,
    input  logic [TDATA_W-1:0] rep_tdata_i,
    output logic               rep_resync_o
);

  timeunit 1ns; timeprecision 100ps;

  localparam int HEAD_BOUND = 2 * N_OUTPUTS + 16;
  localparam int HISTORY = 256;
  localparam int LEFT_SPAN = 2 * HEAD_BOUND;

  typedef struct {
    longint owed;
    longint state;
    longint rise;
  } head_owed_t;

  rz_lc_tb_env                shared;
  rz_lc_tb_rng                rng;

  // Occupancy as the scheduler keeps it
  int                         occupancy        [N_OUTPUTS];
  int                         waited           [N_OUTPUTS];
  int                         serve_pointer;
  longint                     next_boundary;
  longint                     last_boundary;
  int                         slot_number;
  bit                         in_run;

  // Shadow of the manager's view, for the report bound
  int                         shadow           [N_OUTPUTS];
  int                         visible_last     [N_OUTPUTS];
  longint                     changes          [N_OUTPUTS] [$];
  longint                     rise_cycle;
  logic                       tvalid_last;
  logic                       taken_last;
  bit                         report_seen;
  logic        [ TDATA_W-1:0] report_seen_data;
  longint                     report_seen_rise;
  logic                       grant_seen;
  logic        [OUTPUT_W-1:0] grant_seen_port;

  // Head stamps held by the scheduler and the manager's heads, for the head bound
  int                         held_stamp       [N_OUTPUTS];
  int                         held_start       [N_OUTPUTS];
  int                         head_history     [N_OUTPUTS] [HISTORY];
  departure_t                 left_cells       [N_OUTPUTS] [$];
  head_owed_t                 head_owed        [N_OUTPUTS] [$];
  longint                     empty_last       [N_OUTPUTS];
  bit                         stale_flagged    [N_OUTPUTS];
  longint                     live_from;
  bit                         live_seen;

  initial begin
    shared = env();
    rng = new(64'h2);
    grant_valid_o = 1'b0;
    grant_port_o = '0;
    slot_start_o = 1'b0;
    slot_count_o = '0;
    rep_tready_o = 1'b0;
    rep_resync_o = 1'b1;
    in_run = 0;
    tvalid_last = 1'b0;
    taken_last = 1'b0;
    report_seen = 0;
    grant_seen = 1'b0;
    clear_state();
  end

  function automatic void seed(longint unsigned value);
    rng = new(stream_seed(value, 2));
  endfunction

  function automatic void clear_state();
    foreach (occupancy[j]) begin
      occupancy[j] = 0;
      waited[j] = 0;
      shadow[j] = 0;
      visible_last[j] = 0;
      changes[j].delete();
      held_stamp[j] = NO_STAMP;
      held_start[j] = NO_STAMP;
      for (int s = 0; s < HISTORY; s++) head_history[j][s] = NO_STAMP;
      left_cells[j].delete();
      head_owed[j].delete();
      empty_last[j] = -1;
      stale_flagged[j] = 0;
    end
    live_from = -1;
    serve_pointer = 0;
    if (shared != null) shared.occupancy_total = 0;
  endfunction

  function automatic void bad(string text);
    shared.bad_reports++;
    shared.fail({"scheduler: ", text});
  endfunction

  function automatic void sum_occupancy();
    shared.occupancy_total = 0;
    foreach (occupancy[j]) shared.occupancy_total += occupancy[j];
  endfunction

  // ---------------------------------------------------------------------------
  // Report rules of the scheduler
  // ---------------------------------------------------------------------------
  function automatic void apply_report(logic [TDATA_W-1:0] data, bit counts_only, bit discards);
    rz_lc_report_t report;
    int            port;
    int            count;
    report = data;
    port   = int'(report.port);
    count  = int'(report.value[REP_COUNT_W-1:0]);
    if (rep_resync_o) begin
      if (!counts_only) return;
      if (report.kind == REP_RESYNC) begin
        foreach (occupancy[j]) occupancy[j] = 0;
        foreach (held_stamp[j]) held_stamp[j] = NO_STAMP;
        shared.resyncs_accepted++;
      end
      return;
    end
    if (report.kind == REP_DISCARD && discards) begin
      shared.discard_sum += count;
      if (port >= N_OUTPUTS) bad($sformatf("discard for port %0d", port));
      else if (count > occupancy[port]) begin
        if (count - occupancy[port] > waited[port])
          bad($sformatf(
              "discard of %0d on output %0d with occupancy %0d and %0d waiting grants",
              count,
              port,
              occupancy[port],
              waited[port]
              ));
        occupancy[port] = 0;
      end else occupancy[port] -= count;
      if (occupancy[port] == 0) held_stamp[port] = NO_STAMP;
      return;
    end
    if (discards || !counts_only) return;
    case (report.kind)
      REP_ARRIVAL: begin
        shared.arrival_sum += count;
        if (port >= N_OUTPUTS) bad($sformatf("arrival for port %0d", port));
        else begin
          if (occupancy[port] == 0 && count > 0) held_stamp[port] = int'(slot_count_o);
          occupancy[port] += count;
          if (occupancy[port] > OCC_MAX) begin
            bad($sformatf("occupancy of output %0d beyond %0d", port, OCC_MAX));
            occupancy[port] = OCC_MAX;
          end
        end
      end
      REP_DISCARD: ;
      REP_HEAD: begin
        shared.head_reports++;
        if (port >= N_OUTPUTS) bad($sformatf("head report for port %0d", port));
        else if (occupancy[port] > 0) held_stamp[port] = int'(report.value);
      end
      REP_RESYNC: bad("resync report while rep_resync_i is low");
      default: bad($sformatf("reserved report kind %0d", report.kind));
    endcase
  endfunction

  // A grant is issued at its serve, a cycle before it shows on the port, and
  // counts toward the margin of a report that waits in that cycle.
  function automatic void note_waiting(int port, bit taken);
    rz_lc_report_t report;
    report = rep_tdata_i;
    if (rep_tvalid_i === 1'b1 && !taken && int'(report.port) == port) waited[port]++;
  endfunction

  function automatic int pick_output();
    int j;
    int high;
    high = (shared.grant_hi < 0) ? N_OUTPUTS - 1 : shared.grant_hi;
    for (int i = 0; i < N_OUTPUTS; i++) begin
      j = (serve_pointer + i) % N_OUTPUTS;
      if (j >= shared.grant_lo && j <= high && occupancy[j] > 0) begin
        serve_pointer = (j + 1) % N_OUTPUTS;
        return j;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint        cycle;
    bit            taken;
    bit            serve;
    int            port;
    rz_lc_report_t report;
    cycle = now() - 1;

    if (rst_ni !== 1'b1) begin
      in_run = 0;
      clear_state();
      grant_valid_o <= 1'b0;
      slot_start_o  <= 1'b0;
      slot_count_o  <= '0;
      rep_tready_o  <= 1'b0;
      rep_resync_o  <= 1'b1;
      shared.manual_grants.delete();
    end else begin
      if (!in_run) begin
        in_run = 1;
        next_boundary = cycle + 1;
        last_boundary = -10;
        slot_number = -1;
      end
      report = rep_tdata_i;
      taken  = rep_tvalid_i === 1'b1 && rep_tready_o;
      serve  = shared.grant_on && cycle == last_boundary + 1;
      held_start = held_stamp;

      // Discard, then serve, then arrival
      if (taken) apply_report(rep_tdata_i, 0, 1);
      grant_valid_o <= 1'b0;
      if (shared.manual_grants.size() > 0) begin
        port = shared.manual_grants.pop_front();
        if (occupancy[port] > 0) occupancy[port]--;
        if (occupancy[port] == 0) held_stamp[port] = NO_STAMP;
        note_waiting(port, taken);
        grant_valid_o <= 1'b1;
        grant_port_o  <= OUTPUT_W'(port);
        shared.manual_issued++;
        shared.manual_cycles.push_back(cycle + 1);
      end else if (serve) begin
        port = pick_output();
        if (port >= 0) begin
          occupancy[port]--;
          if (occupancy[port] == 0) held_stamp[port] = NO_STAMP;
          note_waiting(port, taken);
          grant_valid_o <= 1'b1;
          grant_port_o  <= OUTPUT_W'(port);
          shared.grants++;
          shared.grant_cycles[port].push_back(cycle + 1);
        end
      end
      if (taken) begin
        apply_report(rep_tdata_i, 1, 0);
        shared.reports_accepted++;
        foreach (waited[j]) waited[j] = 0;
      end
      sum_occupancy();

      // Resync: high until a resync report is taken, low the cycle after
      if (taken && rep_resync_o && report.kind == REP_RESYNC) rep_resync_o <= 1'b0;
      else if (shared.resync_request) rep_resync_o <= 1'b1;
      shared.resync_request = 0;

      // Time base for the next cycle
      slot_start_o <= 1'b0;
      if (cycle + 1 == next_boundary) begin
        slot_number++;
        slot_start_o <= 1'b1;
        slot_count_o <= STAMP_W'(slot_number);
        last_boundary = cycle + 1;
        next_boundary = cycle + 1 + longint'(shared.slot_len);
      end
      rep_tready_o <= rng.percent(shared.tready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Report bound, measured on the manager's own rules
  // ---------------------------------------------------------------------------
  // The shadow is updated at the clock edge and compared half a cycle later,
  // once the datapath model has booked the cycle's responses and descriptors.
  // A difference is timed from the first cycle at whose start it exists, and
  // a report covers every difference that existed at the start of its rising
  // cycle.
  always @(posedge clk_i) begin
    rz_lc_report_t report;
    longint        cycle;
    cycle = now() - 1;
    report_seen = 0;
    grant_seen = grant_valid_o;
    grant_seen_port = grant_port_o;
    if (rst_ni !== 1'b1) begin
      tvalid_last = 1'b0;
      taken_last  = 1'b0;
    end else begin
      if (rep_tvalid_i === 1'b1 && (tvalid_last !== 1'b1 || taken_last)) begin
        rise_cycle = cycle;
        report = rep_tdata_i;
        if (report.kind == REP_DISCARD && cycle == last_boundary + 2)
          shared.fail("discard report rises two cycles after a slot boundary");
      end
      taken_last  = rep_tvalid_i === 1'b1 && rep_tready_o;
      tvalid_last = rep_tvalid_i;
      live_seen   = rep_tready_o === 1'b1 && rep_resync_o === 1'b0;
      if (taken_last) begin
        report_seen = 1;
        report_seen_data = rep_tdata_i;
        report_seen_rise = rise_cycle;
      end
    end
  end

  always @(negedge clk_i) begin
    rz_lc_report_t report;
    longint        cycle;
    int            port;
    int            count;
    int            visible;
    cycle = now() - 1;
    if (rst_ni === 1'b1 && in_run) begin
      if (grant_seen && shadow[grant_seen_port] > 0) shadow[grant_seen_port]--;
      if (report_seen) begin
        report = report_seen_data;
        port   = int'(report.port);
        count  = int'(report.value[REP_COUNT_W-1:0]);
        if (report.kind == REP_RESYNC) foreach (shadow[j]) shadow[j] = 0;
        else if (port < N_OUTPUTS && report.kind == REP_ARRIVAL) shadow[port] += count;
        else if (port < N_OUTPUTS && report.kind == REP_DISCARD)
          shadow[port] = (count > shadow[port]) ? 0 : shadow[port] - count;
        if (port < N_OUTPUTS && (report.kind == REP_ARRIVAL || report.kind == REP_DISCARD))
          while (changes[port].size() > 0 && changes[port][0] <= report_seen_rise) begin
            note_latency(cycle - changes[port].pop_front());
          end
      end
      for (int j = 0; j < N_OUTPUTS; j++) begin
        visible = shared.output_cells[j] - shared.grant_cycles[j].size();
        if (visible < 0) visible = 0;
        if (visible != visible_last[j] && visible != shadow[j]) changes[j].push_back(cycle + 1);
        visible_last[j] = visible;
        if (visible == shadow[j]) changes[j].delete();
      end
      check_heads(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Head stamps, measured on the manager's own rules
  // ---------------------------------------------------------------------------
  // A dequeue that leaves its output nonempty owes a head report from the
  // cycle after its descriptor, and a resync owes one for every output that
  // is nonempty at the start of its acceptance cycle. The report sends it when its stamp is the output's head at the
  // start of a cycle from the descriptor's on, within its window. Separately,
  // the stamp the scheduler holds is timed from the commit of the last cell
  // it can name, for as long as the output stays nonempty.
  function automatic void check_heads(longint cycle);
    rz_lc_report_t report;
    departure_t    gone;
    int            port;
    int            value;
    longint        built;
    longint        since;
    longint        left;
    bit            found;

    if (live_seen) begin
      if (live_from < 0) live_from = cycle;
    end else live_from = -1;

    // Dequeues committed in the previous cycle
    while (shared.departures.size() > 0 && shared.departures[0].cycle <= cycle) begin
      gone = shared.departures.pop_front();
      port = gone.output_index;
      gone.cycle = gone.cycle - 1;
      left_cells[port].push_back(gone);
      if (shared.head_stamp[port] != NO_STAMP) head_owed[port].push_back('{cycle + 1, cycle, 0});
    end

    // Heads at the start of this cycle, and reports dropped at an empty output
    for (int j = 0; j < N_OUTPUTS; j++) begin
      head_history[j][cycle%HISTORY] = shared.head_stamp[j];
      if (shared.head_stamp[j] == NO_STAMP) begin
        empty_last[j] = cycle;
        head_owed[j].delete();
      end
      while (left_cells[j].size() > 0 && left_cells[j][0].cycle < cycle - LEFT_SPAN)
        void'(left_cells[j].pop_front());
    end

    // Report taken in this cycle
    if (report_seen) begin
      report = report_seen_data;
      port   = int'(report.port);
      value  = int'(report.value);
      if (report.kind == REP_RESYNC)
        for (int j = 0; j < N_OUTPUTS; j++)
        if (shared.head_stamp[j] != NO_STAMP) head_owed[j].push_back('{cycle + 1, -1, cycle + 1});
      if (report.kind == REP_HEAD && port < N_OUTPUTS) begin
        built = -1;
        if (report_seen_rise < cycle - HISTORY + 5)
          shared.fail($sformatf("head report for output %0d rose in %0d, before the kept heads",
                                port, report_seen_rise));
        else
          for (longint s = report_seen_rise - 4; s <= report_seen_rise; s++)
          if (s >= 0 && head_history[port][s%HISTORY] == value) built = s;
        shared.stamp_checks++;
        if (built < 0)
          shared.fail($sformatf(
                      "head report for output %0d carries stamp %0d, no head from cycle %0d to %0d",
                      port,
                      value,
                      report_seen_rise - 4,
                      report_seen_rise
                      ));
        for (int i = head_owed[port].size() - 1; i >= 0; i--) begin
          if (built >= 0 && head_owed[port][i].owed <= report_seen_rise &&
              head_owed[port][i].rise <= report_seen_rise && head_owed[port][i].state <= built) begin
            if (report_seen_rise - head_owed[port][i].owed > shared.head_latency_max)
              shared.head_latency_max = report_seen_rise - head_owed[port][i].owed;
            shared.head_sent++;
            head_owed[port].delete(i);
          end
        end
      end
    end

    for (int j = 0; j < N_OUTPUTS; j++) begin
      // Refreshed within the bound
      if (live_from >= 0 && head_owed[j].size() > 0) begin
        since = (head_owed[j][0].owed > live_from) ? head_owed[j][0].owed : live_from;
        if (cycle > since + HEAD_BOUND) begin
          shared.fail($sformatf(
                      "scheduler: head report for output %0d owed from cycle %0d not sent by %0d",
                      j,
                      head_owed[j][0].owed,
                      since + HEAD_BOUND
                      ));
          head_owed[j].delete();
        end
      end

      // Held stamp against the cells still queued
      if (held_start[j] == NO_STAMP || shared.head_stamp[j] == NO_STAMP ||
          !stamp_older(held_start[j], shared.head_stamp[j]))
        stale_flagged[j] = 0;
      if (held_start[j] == NO_STAMP || shared.head_stamp[j] == NO_STAMP) continue;
      shared.stamp_checks++;
      if (!stamp_older(held_start[j], shared.head_stamp[j])) continue;
      found = 0;
      left  = cycle - LEFT_SPAN - 1;
      foreach (left_cells[j][i])
      if (!stamp_older(held_start[j], left_cells[j][i].stamp) && left_cells[j][i].cycle > left) begin
        left  = left_cells[j][i].cycle;
        found = 1;
      end
      if (empty_last[j] > left) begin
        if (cycle - left > shared.stale_unowed_max) shared.stale_unowed_max = cycle - left;
        continue;
      end
      if (live_from < 0) continue;
      since = (left > live_from - 2) ? left : live_from - 2;
      if (cycle - since > shared.stale_age_max) shared.stale_age_max = cycle - since;
      if (cycle - since > HEAD_BOUND + 2 && !stale_flagged[j]) begin
        stale_flagged[j] = 1;
        shared.fail($sformatf(
                    "scheduler: output %0d holds stamp %0d, %0s cycle %0d",
                    j,
                    held_start[j],
                    found ? "of a cell that left in" : "older than every cell left since",
                    left
                    ));
      end
    end
  endfunction

  function automatic void note_latency(longint latency);
    shared.report_changes++;
    if (latency > shared.report_latency_max) shared.report_latency_max = latency;
  endfunction

  function automatic int pending_changes();
    int total;
    total = 0;
    foreach (changes[j]) total += changes[j].size();
    return total;
  endfunction

endmodule
