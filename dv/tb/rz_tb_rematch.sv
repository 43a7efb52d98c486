// =============================================================================
// rz_tb_rematch.sv : Asynchronous round scoreboard and release timing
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

    // VOQ keys, input major
    input rz_pkg::rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,

    // Asynchronous engine link
    input logic                           async_active_i,
    input logic                           load_locks_i,
    input logic [N_PORTS-1:0]             conn_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [N_PORTS-1:0]             in_busy_i,
    input logic [N_PORTS-1:0]             out_busy_i,
    input logic                           connect_valid_i,
    input logic [N_PORTS-1:0]             connect_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] connect_output_i,

    // Release events of the engine
    input logic [N_PORTS-1:0] release_lock_i
);

  timeunit 1ns; timeprecision 100ps;

  localparam int OUT_FREE = 0;
  localparam int OUT_HELD = 1;
  localparam int OUT_RESERVED = 2;

  localparam int NO_PORT = -1;
  localparam int MISMATCHES_SHOWN = 10;

  // ---------------------------------------------------------------------------
  // Arbitration state of section 9.1, rebuilt from the specification
  // ---------------------------------------------------------------------------
  bit                                 locked              [N_PORTS];
  int                                 lock_output         [N_PORTS];
  int                                 grant_count         [N_PORTS];
  int                                 reserve_output      [N_PORTS];
  int                                 countdown           [N_PORTS];
  int                                 input_pointer       [N_PORTS];
  int                                 output_state        [N_PORTS];
  int                                 output_pointer      [N_PORTS];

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

  // Round prediction, compared with the connect strobe
  bit                                 round_open;
  int                                 expected_connect    [N_PORTS];
  bit                                 expected_relock     [N_PORTS];
  int                                 round_connection    [N_PORTS];

  // The totals are also kept here and printed at the end, because the
  // simulator removes a process whose only effect is on class members.
  longint                             timed_releases;
  longint                             latest_decision;
  longint                             rounds_checked;
  longint                             mismatches;

  rz_tb_env                           shared;

  initial begin
    shared = env();
    timed_releases = 0;
    latest_decision = -1;
    rounds_checked = 0;
    mismatches = 0;
    clear_all();
  end

  final begin
    if (timed_releases > 0)
      $display(
          "rz_tb_rematch: %0d releases timed, latest decision in cycle B + %0d",
          timed_releases,
          latest_decision
      );
    if (rounds_checked > 0)
      $display(
          "rz_tb_rematch: %0d rounds checked against the arbitration rules, %0d mismatches",
          rounds_checked,
          mismatches
      );
  end

  // ---------------------------------------------------------------------------
  // Clearing
  // ---------------------------------------------------------------------------
  function automatic void clear_slot();
    serve_cycle    = -1;
    decision_cycle = -1;
    for (int i = 0; i < N_PORTS; i++) begin
      released[i] = 0;
      reported[i] = 0;
    end
  endfunction

  function automatic void clear_round();
    round_open = 0;
    for (int i = 0; i < N_PORTS; i++) begin
      expected_connect[i] = NO_PORT;
      expected_relock[i]  = 0;
      round_connection[i] = NO_PORT;
    end
  endfunction

  // Mode exit drops locks and reservations and keeps the pointers
  function automatic void clear_locks();
    for (int i = 0; i < N_PORTS; i++) begin
      locked[i]         = 0;
      lock_output[i]    = NO_PORT;
      grant_count[i]    = 0;
      reserve_output[i] = NO_PORT;
      countdown[i]      = 0;
      output_state[i]   = OUT_FREE;
    end
  endfunction

  function automatic void clear_all();
    slot_open      = 0;
    boundary_cycle = -1;
    clear_slot();
    clear_round();
    clear_locks();
    for (int i = 0; i < N_PORTS; i++) begin
      input_pointer[i]  = 0;
      output_pointer[i] = 0;
    end
  endfunction

  function automatic void load_locks();
    clear_locks();
    for (int i = 0; i < N_PORTS; i++) begin
      if (!conn_valid_i[i]) continue;
      locked[i]                            = 1;
      lock_output[i]                       = int'(conn_output_i[i]);
      output_state[int'(conn_output_i[i])] = OUT_HELD;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Mismatch reporting
  // ---------------------------------------------------------------------------
  function automatic void mismatch(longint cycle, string text);
    mismatches++;
    shared.round_mismatches++;
    if (mismatches <= MISMATCHES_SHOWN)
      $display(
          "rz_tb_rematch: MISMATCH cycle %0d (slot from cycle %0d): %s", cycle, boundary_cycle, text
      );
  endfunction

  // ---------------------------------------------------------------------------
  // Slot close
  // ---------------------------------------------------------------------------
  // Every release of the slot is timed against the round's decision, whether
  // the scoreboard predicted it, the engine reported it, or both.
  function automatic void close_slot(longint cycle);
    decision_t sample;
    if (round_open) begin
      shared.rounds_undecided++;
      mismatch(cycle, "round without a connect strobe in its slot");
      clear_round();
    end
    for (int i = 0; i < N_PORTS; i++) begin
      if (!released[i] && !reported[i]) continue;
      if (released[i]) shared.releases_inferred++;
      if (reported[i]) shared.releases_reported++;
      if (released[i] && !reported[i]) begin
        shared.releases_not_reported++;
        mismatch(cycle, $sformatf("input %0d released by the rules, no release event", i));
      end
      if (reported[i] && !released[i]) begin
        shared.releases_not_inferred++;
        mismatch(cycle, $sformatf("release event of input %0d, which the rules keep", i));
      end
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
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int first_at_or_after(logic [N_PORTS-1:0] mask, int start);
    for (int k = 0; k < N_PORTS; k++) begin
      int index;
      index = (start + k) % N_PORTS;
      if (mask[index]) return index;
    end
    return NO_PORT;
  endfunction

  function automatic int connection_of(int i);
    return conn_valid_i[i] ? int'(conn_output_i[i]) : NO_PORT;
  endfunction

  // Occupancy after the serve of the VOQ an input was served over, or -1
  function automatic int served_occupancy(int i, int j);
    if (!request_last[i] || int'(request_output_last[i]) != j) return -1;
    return int'(serve_occupancy_i[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Lock checks of section 9.2
  // ---------------------------------------------------------------------------
  function automatic void switch_input(int i, ref bit switched[N_PORTS]);
    int target;
    int old;
    target = reserve_output[i];
    old = lock_output[i];
    switched[i] = 1;
    lock_output[i] = target;
    grant_count[i] = 0;
    reserve_output[i] = NO_PORT;
    countdown[i] = 0;
    input_pointer[i] = target;
    output_pointer[target] = i;
    output_pointer[old] = (i + 1) % N_PORTS;
    output_state[old] = OUT_FREE;
    output_state[target] = OUT_HELD;
    expected_connect[i] = target;
  endfunction

  function automatic void lock_checks(longint cycle, ref bit switched[N_PORTS]);
    int cap;
    cap = int'(active_cfg_i.service_cap);
    for (int i = 0; i < N_PORTS; i++) begin
      int j;
      int occupancy;
      bit granted;
      bit expired;
      if (!locked[i] || in_busy_i[i]) continue;
      j = lock_output[i];
      if (out_busy_i[j]) continue;

      // A locked input with both ports unbusy is served over its lock output
      occupancy = served_occupancy(i, j);
      if (occupancy < 0) begin
        shared.locks_lost++;
        mismatch(cycle, $sformatf("input %0d locked to output %0d is not served over it", i, j));
        occupancy = key_i[i][j].nonempty ? 1 : 0;
      end

      granted = serve_granted_i[i] && int'(serve_granted_output_i[i]) == j;
      if (granted) grant_count[i]++;
      expired = occupancy != 0 && grant_count[i] >= cap;
      if (occupancy == 0 || expired) begin
        released[i] = 1;
        if (expired) shared.cap_expiries_inferred++;
        if (reserve_output[i] != NO_PORT) begin
          switch_input(i, switched);
        end else begin
          locked[i]         = 0;
          lock_output[i]    = NO_PORT;
          grant_count[i]    = 0;
          input_pointer[i]  = (j + 1) % N_PORTS;
          output_pointer[j] = (i + 1) % N_PORTS;
          output_state[j]   = OUT_FREE;
        end
      end else if (reserve_output[i] != NO_PORT && granted) begin
        countdown[i]--;
        if (countdown[i] == 0) switch_input(i, switched);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request-grant round of section 9.2
  // ---------------------------------------------------------------------------
  function automatic void request_round(longint cycle, bit switched[N_PORTS]);
    int                 request      [N_PORTS];
    bit                 urgent       [N_PORTS];
    int                 winner       [N_PORTS];
    int                 threshold;
    logic [N_PORTS-1:0] busy_outputs;
    threshold = int'(active_cfg_i.threshold);
    busy_outputs = out_busy_i;

    // Requests
    for (int i = 0; i < N_PORTS; i++) begin
      int                 start;
      logic [N_PORTS-1:0] excluded;
      logic [N_PORTS-1:0] nonempty;
      logic [N_PORTS-1:0] urgent_mask;
      request[i] = NO_PORT;
      urgent[i]  = 0;
      if (in_busy_i[i]) continue;
      if (!locked[i]) begin
        start    = input_pointer[i];
        excluded = busy_outputs;
      end else if (reserve_output[i] == NO_PORT && !switched[i] && served_occupancy(
              i, lock_output[i]
          ) < 0) begin
        if (threshold > 0) shared.early_search_unknown++;
        continue;
      end else if (reserve_output[i] == NO_PORT && !switched[i] && served_occupancy(
              i, lock_output[i]
          ) < threshold) begin
        start    = (lock_output[i] + 1) % N_PORTS;
        excluded = busy_outputs;
        excluded[lock_output[i]] = 1'b1;
      end else begin
        continue;
      end
      for (int j = 0; j < N_PORTS; j++) begin
        nonempty[j]    = key_i[i][j].nonempty && !excluded[j];
        urgent_mask[j] = key_i[i][j].nonempty && key_i[i][j].urgent && !excluded[j];
      end
      if (urgent_mask != '0) begin
        request[i] = first_at_or_after(urgent_mask, start);
        urgent[i]  = 1;
      end else begin
        request[i] = first_at_or_after(nonempty, start);
      end
    end

    // Grants by free, unbusy outputs
    for (int i = 0; i < N_PORTS; i++) winner[i] = NO_PORT;
    for (int j = 0; j < N_PORTS; j++) begin
      logic [N_PORTS-1:0] asking;
      logic [N_PORTS-1:0] asking_urgent;
      int                 chosen;
      if (output_state[j] != OUT_FREE || busy_outputs[j]) continue;
      for (int i = 0; i < N_PORTS; i++) begin
        asking[i]        = request[i] == j;
        asking_urgent[i] = request[i] == j && urgent[i];
      end
      if (asking == '0) continue;
      chosen = first_at_or_after((asking_urgent != '0) ? asking_urgent : asking, output_pointer[j]);
      winner[chosen] = j;
    end

    // Outcomes
    for (int i = 0; i < N_PORTS; i++) begin
      int j;
      bit won;
      j = request[i];
      if (j == NO_PORT) begin
        if (released[i] && !switched[i]) shared.released_no_request++;
        continue;
      end
      won = winner[i] == j;
      if (!locked[i]) begin
        if (won) begin
          locked[i]         = 1;
          lock_output[i]    = j;
          grant_count[i]    = 0;
          reserve_output[i] = NO_PORT;
          input_pointer[i]  = j;
          output_pointer[j] = i;
          output_state[j]   = OUT_HELD;
          if (connection_of(i) != j) begin
            expected_connect[i] = j;
            if (released[i]) shared.released_moved++;
          end else begin
            expected_relock[i] = 1;
            shared.relocks_predicted++;
            if (released[i]) shared.released_relocked++;
          end
        end else begin
          input_pointer[i] = urgent[i] ? j : (j + 1) % N_PORTS;
          if (released[i]) shared.released_refused++;
        end
      end else if (won) begin
        reserve_output[i] = j;
        output_state[j]   = OUT_RESERVED;
        countdown[i]      = served_occupancy(i, lock_output[i]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Serve result: lock checks, then the round
  // ---------------------------------------------------------------------------
  function automatic void run_round(longint cycle);
    bit switched[N_PORTS];

    // The keys must show the serve of cycle S as the serve result does
    for (int i = 0; i < N_PORTS; i++) begin
      if (!request_last[i]) continue;
      if (key_i[i][int'(request_output_last[i])].nonempty != (serve_occupancy_i[i] != '0)) begin
        shared.key_disagreements++;
        mismatch(cycle, $sformatf(
                 "key of VOQ (%0d, %0d) disagrees with its occupancy %0d after the serve",
                 i,
                 request_output_last[i],
                 serve_occupancy_i[i]
                 ));
      end
    end

    if (round_open) begin
      shared.rounds_undecided++;
      mismatch(cycle, "round before the previous one was decided");
    end
    clear_round();
    for (int i = 0; i < N_PORTS; i++) begin
      switched[i]         = 0;
      round_connection[i] = connection_of(i);
    end
    lock_checks(cycle, switched);
    for (int i = 0; i < N_PORTS; i++) if (released[i] && switched[i]) shared.released_switched++;
    request_round(cycle, switched);
    round_open = 1;
    rounds_checked++;
    shared.rounds_checked++;
  endfunction

  // ---------------------------------------------------------------------------
  // Round decision
  // ---------------------------------------------------------------------------
  // The connect strobe comes once per round and carries every new
  // connection. A lock on the input's own connection carries none, so such a
  // lock is checked later, by the releases and connections that follow it.
  function automatic void take_decision(longint cycle);
    if (serve_cycle >= 0 && decision_cycle < 0) decision_cycle = cycle;
    if (!round_open) begin
      if (connect_i != '0) mismatch(cycle, "connect strobe with new connections outside a round");
      return;
    end
    for (int i = 0; i < N_PORTS; i++) begin
      int observed;
      observed = connect_i[i] ? int'(connect_output_i[i]) : NO_PORT;
      if (observed == expected_connect[i]) continue;
      if (expected_relock[i] && observed == round_connection[i]) begin
        shared.relocks_connected++;
        continue;
      end
      mismatch(cycle, $sformatf(
               "input %0d: expected %s, connect shows %s",
               i,
               (expected_connect[i] == NO_PORT) ?
                   (expected_relock[i] ? "a lock on its own connection" : "no new connection")
                   : $sformatf(
                   "a connection to output %0d", expected_connect[i]
               ),
               (observed == NO_PORT) ? "none" : $sformatf(
                   "output %0d", observed
               )
               ));
    end
    clear_round();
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
        if (slot_open) close_slot(cycle);
        clear_slot();
        slot_open      = 1;
        boundary_cycle = cycle;
      end

      // Entry and exit of the mode
      if (async_active_i !== 1'b1) begin
        clear_locks();
        clear_round();
      end
      if (load_locks_i === 1'b1) load_locks();

      for (int i = 0; i < N_PORTS; i++) if (release_lock_i[i] === 1'b1) reported[i] = 1;

      if (serve_done_i === 1'b1 && async_active_i === 1'b1 && slot_open) begin
        serve_cycle = cycle - 1;
        run_round(cycle);
      end

      if (connect_valid_i === 1'b1 && async_active_i === 1'b1) take_decision(cycle);
    end

    request_last        = serve_request_i;
    request_output_last = serve_request_output_i;
  end

endmodule
