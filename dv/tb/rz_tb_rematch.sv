// =============================================================================
// rz_tb_rematch.sv : Asynchronous release to round decision monitor
// =============================================================================

module rz_tb_rematch
  import rz_tb_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_start_i,
    input cfg_t active_cfg_i,

    // Serve requests and results
    input logic [N_PORTS-1:0]             serve_request_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] serve_request_output_i,
    input logic                           serve_done_i,
    input logic [N_PORTS-1:0]             serve_granted_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] serve_granted_output_i,
    input logic [N_PORTS-1:0][ OCC_W-1:0] serve_occupancy_i,

    // Asynchronous engine link
    input logic                           async_active_i,
    input logic                           load_locks_i,
    input logic [N_PORTS-1:0]             conn_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [N_PORTS-1:0]             in_busy_i,
    input logic                           connect_valid_i,
    input logic [N_PORTS-1:0]             connect_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] connect_output_i,

    // Release events of the engine
    input logic [N_PORTS-1:0] release_lock_i
);

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Lock state rebuilt from the link
  // ---------------------------------------------------------------------------
  bit                                 locked              [N_PORTS];
  int                                 lock_output         [N_PORTS];
  int                                 grant_count         [N_PORTS];

  // ---------------------------------------------------------------------------
  // Current slot
  // ---------------------------------------------------------------------------
  bit                                 slot_open;
  longint                             boundary_cycle;
  longint                             serve_cycle;
  longint                             decision_cycle;
  bit                                 released            [N_PORTS];
  bit                                 reported            [N_PORTS];
  logic     [N_PORTS-1:0]             request_last;
  logic     [N_PORTS-1:0][PORT_W-1:0] request_output_last;

  // The totals are also kept here and printed at the end, because the
  // simulator removes a process whose only effect is on class members.
  longint                             timed_releases;
  longint                             latest_decision;

  rz_tb_env                           shared;

  initial begin
    shared = env();
    timed_releases = 0;
    latest_decision = -1;
    clear_all();
  end

  final begin
    if (timed_releases > 0)
      $display(
          "rz_tb_rematch: %0d releases timed, latest decision in cycle B + %0d",
          timed_releases,
          latest_decision
      );
  end

  function automatic void clear_slot();
    serve_cycle    = -1;
    decision_cycle = -1;
    for (int i = 0; i < N_PORTS; i++) begin
      released[i] = 0;
      reported[i] = 0;
    end
  endfunction

  function automatic void clear_locks();
    for (int i = 0; i < N_PORTS; i++) begin
      locked[i]      = 0;
      lock_output[i] = 0;
      grant_count[i] = 0;
    end
  endfunction

  function automatic void clear_all();
    slot_open      = 0;
    boundary_cycle = -1;
    clear_slot();
    clear_locks();
  endfunction

  // ---------------------------------------------------------------------------
  // Slot close
  // ---------------------------------------------------------------------------
  // Every release of the slot is timed against the round's decision, whether
  // the monitor inferred it, the engine reported it, or both.
  function automatic void close_slot();
    decision_t sample;
    for (int i = 0; i < N_PORTS; i++) begin
      if (!released[i] && !reported[i]) continue;
      if (released[i]) shared.releases_inferred++;
      if (reported[i]) shared.releases_reported++;
      if (released[i] && !reported[i]) shared.releases_not_reported++;
      if (reported[i] && !released[i]) shared.releases_not_inferred++;
      if (decision_cycle < 0) begin
        shared.releases_undecided++;
        continue;
      end
      sample.input_port     = i;
      sample.boundary_cycle = boundary_cycle;
      sample.release_cycle  = serve_cycle;
      sample.decision_cycle = decision_cycle;
      shared.decision_samples.push_back(sample);
      timed_releases++;
      if (decision_cycle - boundary_cycle > latest_decision)
        latest_decision = decision_cycle - boundary_cycle;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lock checks on the serve result
  // ---------------------------------------------------------------------------
  function automatic void check_locks();
    int cap;
    cap = int'(active_cfg_i.service_cap);
    for (int i = 0; i < N_PORTS; i++) begin
      if (!locked[i] || in_busy_i[i]) continue;

      // A locked, unbusy input is connected to its lock output and served
      // over it. Otherwise the rebuilt state is wrong and is dropped.
      if (!request_last[i] || int'(request_output_last[i]) != lock_output[i]) begin
        shared.locks_lost++;
        locked[i] = 0;
        continue;
      end

      if (serve_granted_i[i] && int'(serve_granted_output_i[i]) == lock_output[i]) grant_count[i]++;
      if (serve_occupancy_i[i] == '0 || grant_count[i] >= cap) begin
        locked[i]   = 0;
        released[i] = 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Round decision
  // ---------------------------------------------------------------------------
  // The connect strobe is the only sign of the round's decision on the link.
  // It comes once per round and carries the new connections of every input.
  function automatic void take_decision(longint cycle);
    if (serve_cycle >= 0 && decision_cycle < 0) decision_cycle = cycle;
    for (int i = 0; i < N_PORTS; i++) begin
      if (!connect_i[i]) continue;
      locked[i]      = 1;
      lock_output[i] = int'(connect_output_i[i]);
      grant_count[i] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint cycle;
    cycle = now() - 1;

    if (rst_ni !== 1'b1) begin
      clear_all();
    end else begin
      if (slot_start_i === 1'b1) begin
        if (slot_open) close_slot();
        clear_slot();
        slot_open      = 1;
        boundary_cycle = cycle;
      end

      // Entry and exit of the mode
      if (async_active_i !== 1'b1) clear_locks();
      if (load_locks_i === 1'b1) begin
        for (int i = 0; i < N_PORTS; i++) begin
          locked[i]      = conn_valid_i[i];
          lock_output[i] = int'(conn_output_i[i]);
          grant_count[i] = 0;
        end
      end

      for (int i = 0; i < N_PORTS; i++) if (release_lock_i[i] === 1'b1) reported[i] = 1;

      if (serve_done_i === 1'b1 && async_active_i === 1'b1 && slot_open) begin
        serve_cycle = cycle - 1;
        check_locks();
      end

      if (connect_valid_i === 1'b1 && async_active_i === 1'b1) take_decision(cycle);
    end

    request_last        = serve_request_i;
    request_output_last = serve_request_output_i;
  end

endmodule
