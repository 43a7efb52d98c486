// =============================================================================
// rz_voq_row.sv : VOQ records and update lanes of one input
// =============================================================================

module rz_voq_row
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Report channel
    input  logic               report_valid_i,
    output logic               report_ready_o,
    input  logic [TDATA_W-1:0] report_data_i,
    output logic               resync_o,

    // Shared control
    input logic                     hold_i,
    input logic                     backlog_full_i,
    input rz_weight_e               weight_i,
    input logic                     weight_changed_i,
    input logic                     resort_i,
    input logic       [  CFG_W-1:0] age_limit_i,
    input logic       [STAMP_W-1:0] slot_i,

    // Serve request and result
    input  logic              serve_req_i,
    input  logic [PORT_W-1:0] serve_output_i,
    output logic              granted_o,
    output logic [PORT_W-1:0] granted_output_o,
    output logic [ OCC_W-1:0] served_occupancy_o,

    // Keys
    output rz_key_t [N_PORTS-1:0]            key_o,
    output logic    [N_PORTS-1:0]            changed_o,
    output logic    [N_PORTS-1:0][OCC_W-1:0] occupancy_o,

    // Events
    output logic              underflow_o,
    output logic [PORT_W-1:0] underflow_output_o,
    output logic              overflow_o,
    output logic              bad_report_o,
    output logic              stale_grant_o
);

  // ---------------------------------------------------------------------------
  // Lane types
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LANE_NONE    = 2'd0,
    LANE_DISCARD = 2'd1,
    LANE_ARRIVAL = 2'd2,
    LANE_HEAD    = 2'd3
  } lane_kind_e;

  typedef struct packed {
    logic urgent;
    logic service_sat;
    logic head_sat;
  } voq_flags_t;

  // Record fields a lane reads
  typedef struct packed {
    logic [OCC_W-1:0]   occ;
    logic [STAMP_W-1:0] head_stamp;
    voq_flags_t         flags;
  } lane_old_t;

  typedef struct packed {
    lane_kind_e         kind;
    logic [OCC_W-1:0]   count;
    logic [OCC_W-1:0]   count_less_one;
    logic               excess_possible;
    logic [OCC_W-1:0]   excess_floor;
    logic [STAMP_W-1:0] stamp;
    logic               stamp_sat;
    logic               serve;
    voq_flags_t         sweep_set;
  } lane_event_t;

  typedef struct packed {
    logic [OCC_W-1:0]   occ;
    voq_flags_t         flags;
    logic               service_write;
    logic               head_write;
    logic [STAMP_W-1:0] head_stamp;
    logic               grant;
    logic               overflow;
    logic               underflow;
    logic               stale;
    logic               changed;
  } lane_new_t;

  // ---------------------------------------------------------------------------
  // Lane update
  // ---------------------------------------------------------------------------
  // Discard, serve and arrival or head are applied in that order. Every sum
  // the order can need is formed from the old occupancy in parallel, so the
  // record read is followed by one adder, a select and the flag logic.
  function automatic lane_new_t voq_lane(input lane_old_t old, input lane_event_t update,
                                         input logic [STAMP_W-1:0] slot, input logic age_weight);
    lane_new_t             result;
    logic                  was_nonempty;
    logic                  several;
    logic                  left_nonempty;
    logic                  nonempty_new;
    logic      [  OCC_W:0] remainder;
    logic      [  OCC_W:0] remainder_less;
    logic      [  OCC_W:0] total;
    logic      [  OCC_W:0] total_less;
    logic      [  OCC_W:0] arrived;
    logic      [OCC_W-1:0] decremented;

    was_nonempty      = |old.occ;
    several           = |old.occ[OCC_W-1:1];
    remainder         = {1'b0, old.occ} - {1'b0, update.count};
    remainder_less    = {1'b0, old.occ} + {1'b0, ~update.count};
    total             = {1'b0, old.occ} + {1'b0, update.count};
    total_less        = {1'b0, old.occ} + {1'b0, update.count_less_one};
    decremented       = old.occ - 1'b1;
    arrived           = '0;
    left_nonempty     = was_nonempty;

    result            = '0;
    result.head_stamp = slot;
    result.grant      = update.serve && was_nonempty;

    // Occupancy and stamps
    unique case (update.kind)
      LANE_DISCARD: begin
        // remainder_less[OCC_W] is set exactly when the occupancy exceeds the count
        if (update.serve) begin
          result.grant = remainder_less[OCC_W];
          result.occ   = remainder_less[OCC_W] ? remainder_less[OCC_W-1:0] : '0;
        end else begin
          result.occ = remainder[OCC_W] ? '0 : remainder[OCC_W-1:0];
        end
        result.underflow     = remainder[OCC_W] && update.excess_possible &&
                               (update.excess_floor > old.occ);
        result.stale = remainder[OCC_W] && !result.underflow;
        result.service_write = result.grant && (|result.occ);
      end
      LANE_ARRIVAL: begin
        arrived              = (update.serve && was_nonempty) ? total_less : total;
        result.overflow      = arrived[OCC_W];
        result.occ           = arrived[OCC_W] ? OCC_MAX : arrived[OCC_W-1:0];
        left_nonempty        = update.serve ? several : was_nonempty;
        result.service_write = update.serve || !left_nonempty;
        result.head_write    = !left_nonempty;
      end
      LANE_HEAD: begin
        left_nonempty        = update.serve ? several : was_nonempty;
        result.occ           = result.grant ? decremented : old.occ;
        result.service_write = result.grant && several;
        result.head_write    = left_nonempty;
        result.head_stamp    = update.stamp;
      end
      LANE_NONE: begin
        result.occ           = result.grant ? decremented : old.occ;
        result.service_write = result.grant && several;
      end
    endcase

    // Flags
    nonempty_new = |result.occ;
    result.flags.urgent = nonempty_new && !result.service_write &&
                          (old.flags.urgent || update.sweep_set.urgent);
    result.flags.service_sat = nonempty_new && !result.service_write &&
                               (old.flags.service_sat || update.sweep_set.service_sat);
    if (result.head_write) begin
      result.flags.head_sat = nonempty_new && (update.kind == LANE_HEAD) && update.stamp_sat;
    end else begin
      result.flags.head_sat = nonempty_new && (old.flags.head_sat || update.sweep_set.head_sat);
    end

    // Key change, field by field
    if (was_nonempty != nonempty_new) begin
      result.changed = 1'b1;
    end else if (!was_nonempty) begin
      result.changed = 1'b0;
    end else if (result.flags.urgent != old.flags.urgent) begin
      result.changed = 1'b1;
    end else if (result.flags.urgent) begin
      result.changed = result.flags.service_sat != old.flags.service_sat;
    end else if (age_weight) begin
      result.changed = (result.flags.head_sat != old.flags.head_sat) ||
                       (result.head_write && (result.head_stamp != old.head_stamp));
    end else begin
      result.changed = result.occ != old.occ;
    end

    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  logic       [N_PORTS-1:0][  OCC_W-1:0] occ_q;
  logic       [N_PORTS-1:0][STAMP_W-1:0] head_stamp_q;
  logic       [N_PORTS-1:0][STAMP_W-1:0] service_stamp_q;
  logic       [N_PORTS-1:0]              urgent_q;
  logic       [N_PORTS-1:0]              service_sat_q;
  logic       [N_PORTS-1:0]              head_sat_q;
  logic       [N_PORTS-1:0]              changed_q;
  logic       [N_PORTS-1:0]              nonempty;

  // ---------------------------------------------------------------------------
  // Report decode
  // ---------------------------------------------------------------------------
  // The reserved TDATA bits are ignored by definition
  // verilator lint_off UNUSEDSIGNAL
  rz_report_t                            report;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  accept;
  logic                                  resync_q;
  logic                                  kind_data;
  logic                                  kind_reserved;
  logic                                  port_ok;
  logic                                  apply;
  logic       [ PORT_W-1:0]              report_index;
  logic       [  OCC_W-1:0]              count;
  logic       [  OCC_W-1:0]              margin_q;
  logic       [    OCC_W:0]              excess_floor;

  assign report = rz_report_t'(report_data_i);

  assign report_ready_o = rst_ni && !hold_i && !backlog_full_i;
  assign accept = report_valid_i && report_ready_o;
  assign resync_o = resync_q || !rst_ni;

  assign kind_data     = (report.kind == REP_ARRIVAL) || (report.kind == REP_DISCARD) ||
                         (report.kind == REP_HEAD);
  assign kind_reserved = report.kind > REP_RESYNC;
  assign port_ok = report.port < PORT_FIELD_W'(unsigned'(N_PORTS));
  assign apply = accept && !resync_q && kind_data && port_ok;
  assign report_index = report.port[PORT_W-1:0];
  assign count = report.value[OCC_W-1:0];

  // Excess beyond the stale-grant margin needs count - margin > occupancy
  assign excess_floor = {1'b0, count} - {1'b0, margin_q};

  // ---------------------------------------------------------------------------
  // Sweep stage 2
  // ---------------------------------------------------------------------------
  logic                     pause;
  logic                     backlog_wait;
  logic       [ PORT_W-1:0] sweep_ptr_q;
  logic                     sweep_valid_q;
  logic       [ PORT_W-1:0] sweep_index_q;
  logic       [STAMP_W-1:0] service_age_q;
  logic       [STAMP_W-1:0] head_age_q;
  logic                     keep_service_q;
  logic                     keep_head_q;
  logic                     commit;
  voq_flags_t               sweep_set;

  assign sweep_set.urgent      = keep_service_q && (service_age_q >= {1'b0, age_limit_i});
  assign sweep_set.service_sat = keep_service_q && (service_age_q >= {1'b0, SAT_AGE});
  assign sweep_set.head_sat    = keep_head_q && (head_age_q >= {1'b0, SAT_AGE});

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic        same;
  lane_old_t   report_old;
  lane_old_t   serve_old;
  lane_old_t   sweep_old;
  lane_event_t report_event;
  lane_event_t serve_event;
  lane_event_t sweep_event;
  lane_new_t   report_lane;
  // The serve and sweep lanes leave the report-only results unused
  // verilator lint_off UNUSEDSIGNAL
  lane_new_t   serve_lane;
  lane_new_t   sweep_lane;
  // verilator lint_on UNUSEDSIGNAL
  logic        by_age;

  assign by_age = weight_i == WEIGHT_AGE;
  assign same   = apply && serve_req_i && (report_index == serve_output_i);

  // Report lane, which also takes the serve and the sweep when they meet its VOQ
  always_comb begin
    report_old.occ               = occ_q[report_index];
    report_old.head_stamp        = head_stamp_q[report_index];
    report_old.flags.urgent      = urgent_q[report_index];
    report_old.flags.service_sat = service_sat_q[report_index];
    report_old.flags.head_sat    = head_sat_q[report_index];

    report_event                 = '0;
    report_event.kind            = LANE_NONE;
    if (report.kind == REP_DISCARD && count != '0) begin
      report_event.kind = LANE_DISCARD;
    end else if (report.kind == REP_ARRIVAL && count != '0) begin
      report_event.kind = LANE_ARRIVAL;
    end else if (report.kind == REP_HEAD) begin
      report_event.kind = LANE_HEAD;
    end
    report_event.count           = count;
    report_event.count_less_one  = count - 1'b1;
    report_event.excess_possible = !excess_floor[OCC_W];
    report_event.excess_floor    = excess_floor[OCC_W-1:0];
    report_event.stamp           = report.value;
    report_event.stamp_sat       = (slot_i - report.value) >= {1'b0, SAT_AGE};
    report_event.serve           = same;
    report_event.sweep_set       = (commit && sweep_index_q == report_index) ? sweep_set : '0;

    report_lane                  = voq_lane(report_old, report_event, slot_i, by_age);
  end

  // Serve lane, used when no report meets the served VOQ
  always_comb begin
    serve_old                   = '0;
    serve_old.occ               = occ_q[serve_output_i];
    serve_old.flags.urgent      = urgent_q[serve_output_i];
    serve_old.flags.service_sat = service_sat_q[serve_output_i];
    serve_old.flags.head_sat    = head_sat_q[serve_output_i];

    serve_event                 = '0;
    serve_event.kind            = LANE_NONE;
    serve_event.serve           = 1'b1;
    serve_event.sweep_set       = (commit && sweep_index_q == serve_output_i) ? sweep_set : '0;

    serve_lane                  = voq_lane(serve_old, serve_event, slot_i, by_age);
  end

  // Sweep lane, flags only. Only emptiness matters to it, so the occupancy
  // read is the nonempty bit.
  always_comb begin
    sweep_old                   = '0;
    sweep_old.occ               = OCC_W'(nonempty[sweep_index_q]);
    sweep_old.flags.urgent      = urgent_q[sweep_index_q];
    sweep_old.flags.service_sat = service_sat_q[sweep_index_q];
    sweep_old.flags.head_sat    = head_sat_q[sweep_index_q];

    sweep_event                 = '0;
    sweep_event.kind            = LANE_NONE;
    sweep_event.sweep_set       = sweep_set;

    sweep_lane                  = voq_lane(sweep_old, sweep_event, slot_i, by_age);
  end

  // Only a visit that moves its key adds to the sorter backlog, so only such
  // a visit waits for it. During the reinsertion after a weight change the
  // backlog is not waited for, because the next greedy snapshot is skipped.
  assign backlog_wait = backlog_full_i && !resort_i && sweep_valid_q && sweep_lane.changed;
  assign pause        = hold_i || backlog_wait;
  assign commit       = sweep_valid_q && !pause;

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] write_report;
  logic [N_PORTS-1:0] write_serve;
  logic [N_PORTS-1:0] write_sweep;

  for (genvar j = 0; j < N_PORTS; j++) begin : g_voq
    localparam logic [PORT_W-1:0] INDEX = PORT_W'(unsigned'(j));

    assign write_report[j] = apply && (report_index == INDEX);
    assign write_serve[j] = serve_req_i && (serve_output_i == INDEX) && !write_report[j];
    assign write_sweep[j]  = commit && (sweep_index_q == INDEX) && !write_report[j] &&
                             !write_serve[j];
    assign nonempty[j] = |occ_q[j];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        occ_q[j]           <= '0;
        head_stamp_q[j]    <= '0;
        service_stamp_q[j] <= '0;
        urgent_q[j]        <= 1'b0;
        service_sat_q[j]   <= 1'b0;
        head_sat_q[j]      <= 1'b0;
      end else begin
        if (write_report[j]) begin
          occ_q[j]         <= report_lane.occ;
          urgent_q[j]      <= report_lane.flags.urgent;
          service_sat_q[j] <= report_lane.flags.service_sat;
          head_sat_q[j]    <= report_lane.flags.head_sat;
        end else if (write_serve[j]) begin
          occ_q[j]         <= serve_lane.occ;
          urgent_q[j]      <= serve_lane.flags.urgent;
          service_sat_q[j] <= serve_lane.flags.service_sat;
          head_sat_q[j]    <= serve_lane.flags.head_sat;
        end else if (write_sweep[j]) begin
          urgent_q[j]      <= sweep_lane.flags.urgent;
          service_sat_q[j] <= sweep_lane.flags.service_sat;
          head_sat_q[j]    <= sweep_lane.flags.head_sat;
        end
        if ((write_report[j] && report_lane.service_write) ||
            (write_serve[j] && serve_lane.service_write)) begin
          service_stamp_q[j] <= slot_i;
        end
        if (write_report[j] && report_lane.head_write) begin
          head_stamp_q[j] <= report_lane.head_stamp;
        end
      end
    end

    // The sorter is reset together with this row and starts from empty keys,
    // so a reset raises no change notice. A notice here would fill the sorter
    // backlog and hold tready low after a one-cycle reset.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        changed_q[j] <= 1'b0;
      end else begin
        changed_q[j] <= (write_report[j] && report_lane.changed) ||
                        (write_serve[j] && serve_lane.changed) ||
                        (write_sweep[j] && sweep_lane.changed);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------
  // A weight change moves the key of every nonurgent nonempty VOQ in the
  // cycle it is seen, on top of any record change registered in changed_q.
  for (genvar j = 0; j < N_PORTS; j++) begin : g_key
    logic               saturated;
    logic [STAMP_W-1:0] value;

    assign saturated = urgent_q[j] ? service_sat_q[j] : (by_age && head_sat_q[j]);
    assign value = urgent_q[j] ? service_stamp_q[j] : by_age ? head_stamp_q[j] : STAMP_W'(occ_q[j]);
    assign key_o[j]  = nonempty[j] ? {1'b1, urgent_q[j], saturated, urgent_q[j] || by_age, value}
                                   : '0;

    assign changed_o[j] = changed_q[j] || (weight_changed_i && nonempty[j] && !urgent_q[j]);
    assign occupancy_o[j] = occ_q[j];
  end

  // ---------------------------------------------------------------------------
  // Sweep stage 1
  // ---------------------------------------------------------------------------
  // A pass needs N + 1 cycles in which stage 2 does not wait. It waits over
  // a snapshot hold, and over a full backlog only with a visit that moves a
  // key, so visits that move none never cost a pause. The budget is
  //   D_FLAG = (N + 1) + (3N + 72) + 5 + (2N + 2) = 6N + 80
  // for the visits, one hold and freeze (G_BOUND + 8), a backlog of 5 at the
  // start, and one report change and one flag change per visiting cycle.
  // Every further greedy snapshot in the window adds its hold and freeze and
  // refills the backlog, which D_SNAP = (G_BOUND + 8) + 8 = 3N + 80 covers.
  // A weight change costs nothing, because the backlog is ignored in its
  // cycle and the 2N + 2 cycles after it.
  logic [PORT_W-1:0] track_index;
  logic              service_touch;
  logic              head_touch;

  // Stamp writes void the ages held for the tracked VOQ
  assign track_index = pause ? sweep_index_q : sweep_ptr_q;
  assign service_touch = (apply && report_index == track_index && report_lane.service_write) ||
                         (serve_req_i && !same && serve_output_i == track_index &&
                          serve_lane.service_write);
  assign head_touch = apply && report_index == track_index && report_lane.head_write;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_ptr_q    <= '0;
      sweep_valid_q  <= 1'b0;
      sweep_index_q  <= '0;
      service_age_q  <= '0;
      head_age_q     <= '0;
      keep_service_q <= 1'b0;
      keep_head_q    <= 1'b0;
    end else if (pause) begin
      keep_service_q <= keep_service_q && !service_touch;
      keep_head_q    <= keep_head_q && !head_touch;
    end else begin
      sweep_ptr_q    <= (sweep_ptr_q == PORT_W'(unsigned'(N_PORTS - 1))) ? '0 : sweep_ptr_q + 1'b1;
      sweep_valid_q  <= nonempty[sweep_ptr_q];
      sweep_index_q  <= sweep_ptr_q;
      service_age_q  <= slot_i - service_stamp_q[sweep_ptr_q];
      head_age_q     <= slot_i - head_stamp_q[sweep_ptr_q];
      keep_service_q <= !service_touch;
      keep_head_q    <= !head_touch;
    end
  end

  // ---------------------------------------------------------------------------
  // Resync, stale-grant margin and events
  // ---------------------------------------------------------------------------
  logic waiting_discard;
  logic margin_hit;

  assign waiting_discard = report_valid_i && !report_ready_o && report.kind == REP_DISCARD;
  assign margin_hit      = waiting_discard && serve_req_i && serve_output_i == report_index &&
                           serve_lane.grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resync_q           <= 1'b1;
      margin_q           <= '0;
      underflow_o        <= 1'b0;
      underflow_output_o <= '0;
      overflow_o         <= 1'b0;
      bad_report_o       <= 1'b0;
      stale_grant_o      <= 1'b0;
    end else begin
      if (accept && resync_q && report.kind == REP_RESYNC) begin
        resync_q <= 1'b0;
      end

      if (!report_valid_i || accept) begin
        margin_q <= '0;
      end else if (margin_hit && margin_q != OCC_MAX) begin
        margin_q <= margin_q + 1'b1;
      end

      underflow_o <= apply && report_event.kind == LANE_DISCARD && report_lane.underflow;
      underflow_output_o <= report_index;
      overflow_o <= apply && report_event.kind == LANE_ARRIVAL && report_lane.overflow;
      stale_grant_o <= apply && report_event.kind == LANE_DISCARD && report_lane.stale;
      bad_report_o       <= accept && !resync_q &&
                            (kind_reserved || report.kind == REP_RESYNC || !port_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Serve result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      granted_o          <= 1'b0;
      granted_output_o   <= '0;
      served_occupancy_o <= '0;
    end else begin
      granted_o          <= serve_req_i && (same ? report_lane.grant : serve_lane.grant);
      granted_output_o   <= serve_output_i;
      served_occupancy_o <= !serve_req_i ? '0 : same ? report_lane.occ : serve_lane.occ;
    end
  end

endmodule
