// =============================================================================
// tb_rz_async_engine.sv : async engine unit testbench
// =============================================================================

module tb_rz_async_engine;
  import rz_pkg::*;

  parameter int N_PORTS = 16;

  localparam int N = N_PORTS;
  localparam int PORT_W = $clog2(N_PORTS);
  localparam int CLOCK_HALF = 5;
  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int OCC_LIMIT = 60_000;
  localparam int LATEST_DECISION = 8;

  // Loops run to this variable rather than to N, so that Verilator keeps
  // them as loops instead of unrolling them
  int   ports;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #CLOCK_HALF clk_i = ~clk_i;
  end

  rz_cfg_if cfg_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_async_if #(.N_PORTS(N_PORTS)) link_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  rz_async_engine #(
      .N_PORTS(N_PORTS)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg_bus.unit),
      .keys  (key_bus.reader),
      .serve (serve_bus.monitor),
      .link  (link_bus.engine),
      .events(event_bus.engine)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic void seed_from_name(input string name);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int k = 0; k < name.len(); k++) begin
      hash = (hash ^ int'(name[k])) * 32'h0100_0193;
    end
    rng_state = (hash == 0) ? 32'd1 : hash;
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(input int low, input int high);
    if (high <= low) return low;
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(input int permille);
    return int'(rand32() % 1000) < permille;
  endfunction

  function automatic int inc(input int port);
    return (port + 1) % N;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // World: VOQs, connection map and busy ports
  // ---------------------------------------------------------------------------
  int occ[N][N];
  bit urg[N][N];
  bit conn_valid[N];
  int conn_output[N];
  int busy_in[N];
  int busy_out[N];
  bit pending_connect[N];
  int pending_output[N];

  string case_name;
  string test_select;
  string seed_select;
  int run_percent;
  int slot_len;
  int threshold;
  int service_cap;
  int busy_min;
  int busy_max;
  bit async_on;
  bit enter_request;
  bit leave_request;
  int slot_index;

  // Register writes applied at the next boundary, which is then a frame boundary
  bit rewrite_request;
  int rewrite_cap;
  int rewrite_threshold;

  // Traffic, per mille per VOQ and slot
  bit traffic_on;
  int p_arrival;
  int burst_max;
  int p_discard;
  int p_urgent;
  int p_serve_cycle;
  int p_mode;
  int p_rewrite;

  // Serve of the current slot
  bit served_request[N];
  bit granted_s[N];

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  bit m_locked[N];
  int m_lock[N];
  int m_count[N];
  bit m_reserved[N];
  int m_reserve[N];
  int m_countdown[N];
  int m_in_ptr[N];
  bit m_out_locked[N];
  bit m_out_reserved[N];
  int m_owner[N];
  int m_out_ptr[N];

  bit round_ran;
  bit expect_connect[N];
  int expect_output[N];
  bit expect_release[N];
  bit expect_cap[N];

  // Statistics of the model's decisions
  int stat_locks;
  int stat_same_locks;
  int stat_releases;
  int stat_caps;
  int stat_lowered_caps;
  int stat_reserves;
  int stat_switch_count;
  int stat_switch_release;
  int stat_switch_busy;
  int stat_refusals;
  int stat_urgent_refusals;
  int stat_busy_skips;
  int stat_slots;
  int total_slots;
  int total_rounds;

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  int cycle_in_slot;
  int monitor_connects;
  int monitor_cycle;
  bit monitor_connect[N];
  int monitor_output[N];
  int monitor_release[N];
  int monitor_cap[N];
  int worst_decision;
  longint cycle_count;

  always @(posedge clk_i) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
    if (!rst_ni || cfg_bus.slot_start) begin
      cycle_in_slot    = 0;
      monitor_connects = 0;
      monitor_cycle    = -1;
      for (int i = 0; i < ports; i++) begin
        monitor_connect[i] = 1'b0;
        monitor_output[i]  = 0;
        monitor_release[i] = 0;
        monitor_cap[i]     = 0;
      end
    end else begin
      cycle_in_slot++;
    end
    if (rst_ni) begin
      if (link_bus.connect_valid) begin
        monitor_connects++;
        monitor_cycle = cycle_in_slot;
        if (cycle_in_slot > worst_decision) worst_decision = cycle_in_slot;
        for (int i = 0; i < ports; i++) begin
          monitor_connect[i] = link_bus.connect[i];
          monitor_output[i]  = int'(link_bus.connect_output[i]);
        end
      end
      for (int i = 0; i < ports; i++) begin
        if (event_bus.release_lock[i]) monitor_release[i]++;
        if (event_bus.cap_expiry[i]) monitor_cap[i]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic drive_keys();
    rz_key_t key;
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        key               = '0;
        key.nonempty      = occ[i][j] > 0;
        key.urgent        = (occ[i][j] > 0) && urg[i][j];
        key.by_stamp      = 1'(rand32());
        key.saturated     = 1'(rand32());
        key.value         = STAMP_W'(occ[i][j]);
        key_bus.key[i][j] = key;
      end
    end
  endtask

  task automatic drive_link();
    for (int i = 0; i < ports; i++) begin
      link_bus.conn_valid[i]  = conn_valid[i];
      link_bus.conn_output[i] = PORT_W'(conn_output[i]);
      link_bus.in_busy[i]     = busy_in[i] > 0;
      link_bus.out_busy[i]    = busy_out[i] > 0;
    end
  endtask

  task automatic drive_cfg();
    rz_cfg_t cfg;
    cfg             = CFG_RESET;
    cfg.enable      = 1'b1;
    cfg.mode        = async_on ? MODE_ASYNC : MODE_GREEDY;
    cfg.threshold   = CFG_W'(threshold);
    cfg.service_cap = CFG_W'(service_cap);
    cfg.slot_len    = CFG_W'(slot_len);
    cfg_bus.cfg     = cfg;
  endtask

  // Serve answers are random outside the result cycle, and occupancy is
  // random for inputs without a serve, so that the engine cannot lean on them.
  task automatic drive_serve(input bit done);
    serve_bus.done = done;
    for (int i = 0; i < ports; i++) begin
      serve_bus.req[i] = 1'b0;
      serve_bus.req_output[i] = '0;
      if (done && served_request[i]) begin
        serve_bus.granted[i]        = granted_s[i];
        serve_bus.granted_output[i] = PORT_W'(conn_output[i]);
        serve_bus.occupancy[i]      = OCC_W'(occ[i][conn_output[i]]);
      end else begin
        serve_bus.granted[i]        = done ? 1'b0 : 1'(rand32());
        serve_bus.granted_output[i] = PORT_W'(rand32());
        serve_bus.occupancy[i]      = OCC_W'(rand32());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic fail(input string message);
    $fatal(1, "[%s] slot %0d: %s", case_name, slot_index, message);
  endtask

  task automatic check(input bit condition, input string message);
    if (!condition) fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Connection map stand-in
  // ---------------------------------------------------------------------------
  // Every port touched by one change gets the same busy time, so the two
  // ports of a connection always leave the busy state together.
  task automatic apply_connect(input int i, input int o);
    int holder;
    int previous;
    int duration;
    holder   = -1;
    previous = conn_valid[i] ? conn_output[i] : -1;
    for (int k = 0; k < ports; k++) begin
      if (conn_valid[k] && conn_output[k] == o) holder = k;
    end
    duration = rand_range(busy_min, busy_max);
    duration = max2(duration, max2(busy_in[i], busy_out[o]));
    if (holder >= 0) duration = max2(duration, busy_in[holder]);
    if (previous >= 0) duration = max2(duration, busy_out[previous]);
    if (holder >= 0) begin
      conn_valid[holder] = 1'b0;
      busy_in[holder]    = duration;
    end
    if (previous >= 0) busy_out[previous] = duration;
    conn_valid[i]  = 1'b1;
    conn_output[i] = o;
    busy_in[i]     = duration;
    busy_out[o]    = duration;
  endtask

  task automatic boundary_update();
    for (int p = 0; p < ports; p++) begin
      if (busy_in[p] > 0) busy_in[p]--;
      if (busy_out[p] > 0) busy_out[p]--;
    end
    for (int i = 0; i < ports; i++) begin
      if (pending_connect[i]) apply_connect(i, pending_output[i]);
      pending_connect[i] = 1'b0;
    end
    drive_link();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  task automatic random_arrivals(input int permille);
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        if (chance(permille) && occ[i][j] < OCC_LIMIT) begin
          occ[i][j] += rand_range(1, burst_max);
        end
      end
    end
  endtask

  task automatic random_discards(input int permille);
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        if (occ[i][j] > 0 && chance(permille)) begin
          occ[i][j] -= chance(500) ? occ[i][j] : rand_range(1, occ[i][j]);
          if (occ[i][j] == 0) urg[i][j] = 1'b0;
        end
      end
    end
  endtask

  task automatic random_urgency();
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        if (occ[i][j] > 0 && chance(p_urgent)) urg[i][j] = 1'b1;
      end
    end
  endtask

  task automatic random_traffic();
    random_discards(p_discard);
    random_arrivals(p_arrival);
    random_urgency();
    drive_keys();
  endtask

  // Discard, serve, arrival: the order of events on a VOQ in the serve cycle
  task automatic serve_cycle();
    if (traffic_on) random_discards(p_serve_cycle);
    for (int i = 0; i < ports; i++) begin
      served_request[i] = 1'b0;
      granted_s[i]      = 1'b0;
      if (conn_valid[i] && busy_in[i] == 0 && busy_out[conn_output[i]] == 0) begin
        served_request[i] = 1'b1;
        if (occ[i][conn_output[i]] > 0) begin
          granted_s[i] = 1'b1;
          occ[i][conn_output[i]]--;
          urg[i][conn_output[i]] = 1'b0;
        end
      end
    end
    if (traffic_on) random_arrivals(p_serve_cycle);
    drive_serve(1'b1);
    drive_keys();
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    for (int i = 0; i < ports; i++) begin
      m_locked[i]       = 1'b0;
      m_lock[i]         = 0;
      m_count[i]        = 0;
      m_reserved[i]     = 1'b0;
      m_reserve[i]      = 0;
      m_countdown[i]    = 0;
      m_in_ptr[i]       = 0;
      m_out_locked[i]   = 1'b0;
      m_out_reserved[i] = 1'b0;
      m_owner[i]        = 0;
      m_out_ptr[i]      = 0;
    end
  endfunction

  function automatic void model_leave();
    for (int i = 0; i < ports; i++) begin
      m_locked[i]       = 1'b0;
      m_reserved[i]     = 1'b0;
      m_out_locked[i]   = 1'b0;
      m_out_reserved[i] = 1'b0;
    end
  endfunction

  function automatic void model_load_locks();
    model_leave();
    for (int i = 0; i < ports; i++) begin
      if (conn_valid[i]) begin
        m_locked[i]                  = 1'b1;
        m_lock[i]                    = conn_output[i];
        m_count[i]                   = 0;
        m_out_locked[conn_output[i]] = 1'b1;
        m_owner[conn_output[i]]      = i;
      end
    end
  endfunction

  // First VOQ of input i at or after start, urgent ones first, among unbusy
  // outputs other than the excluded one. Returns -1 when there is none.
  function automatic int model_search(input int i, input int start, input int excluded,
                                      output bit urgent);
    urgent = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int d = 0; d < ports; d++) begin
        int k;
        k = (start + d) % N;
        if (k != excluded && busy_out[k] == 0 && occ[i][k] > 0 && (pass == 1 || urg[i][k])) begin
          urgent = urg[i][k];
          return k;
        end
      end
    end
    return -1;
  endfunction

  function automatic void model_slot();
    bit switched[N];
    bit requesting[N];
    bit early[N];
    int request[N];
    bit request_urgent[N];
    int winner[N];

    for (int i = 0; i < ports; i++) begin
      expect_connect[i] = 1'b0;
      expect_output[i]  = 0;
      expect_release[i] = 1'b0;
      expect_cap[i]     = 1'b0;
      switched[i]       = 1'b0;
      requesting[i]     = 1'b0;
      early[i]          = 1'b0;
      request[i]        = -1;
      request_urgent[i] = 1'b0;
      winner[i]         = -1;
    end

    // Check of the locked inputs
    for (int i = 0; i < ports; i++) begin
      if (m_locked[i] && busy_in[i] == 0) begin
        int j;
        bit served_lock;
        bit released;
        bit switch_now;
        bit lowered;
        j           = m_lock[i];
        served_lock = granted_s[i] && conn_valid[i] && conn_output[i] == j;
        released    = 1'b0;
        switch_now  = 1'b0;
        lowered     = m_count[i] >= service_cap;
        if (served_lock) m_count[i]++;
        if (occ[i][j] == 0) begin
          released = 1'b1;
        end else if (m_count[i] >= service_cap) begin
          released      = 1'b1;
          expect_cap[i] = 1'b1;
          stat_caps++;
          if (lowered) stat_lowered_caps++;
        end
        expect_release[i] = released;
        if (released) stat_releases++;
        if (m_reserved[i]) begin
          if (released) begin
            switch_now = 1'b1;
            stat_switch_release++;
          end else begin
            if (served_lock) m_countdown[i]--;
            if (m_countdown[i] == 0) begin
              switch_now = 1'b1;
              stat_switch_count++;
            end
          end
        end
        if (switch_now) begin
          int r;
          r                 = m_reserve[i];
          m_lock[i]         = r;
          m_count[i]        = 0;
          m_reserved[i]     = 1'b0;
          m_in_ptr[i]       = r;
          m_out_ptr[r]      = i;
          m_out_ptr[j]      = inc(i);
          m_out_locked[j]   = 1'b0;
          m_out_reserved[r] = 1'b0;
          m_out_locked[r]   = 1'b1;
          m_owner[r]        = i;
          switched[i]       = 1'b1;
          expect_connect[i] = 1'b1;
          expect_output[i]  = r;
          if (busy_out[r] > 0) stat_switch_busy++;
        end else if (released) begin
          m_locked[i]     = 1'b0;
          m_count[i]      = 0;
          m_in_ptr[i]     = inc(j);
          m_out_ptr[j]    = inc(i);
          m_out_locked[j] = 1'b0;
        end
      end
    end

    // Requests
    for (int i = 0; i < ports; i++) begin
      if (busy_in[i] == 0) begin
        if (!m_locked[i]) begin
          requesting[i] = 1'b1;
          request[i] = model_search(i, m_in_ptr[i], -1, request_urgent[i]);
        end else if (!m_reserved[i] && !switched[i] && occ[i][m_lock[i]] < threshold) begin
          requesting[i] = 1'b1;
          early[i] = 1'b1;
          request[i] = model_search(i, inc(m_lock[i]), m_lock[i], request_urgent[i]);
        end
      end else if (!m_locked[i]) begin
        stat_busy_skips++;
      end
    end

    // Grants
    for (int j = 0; j < ports; j++) begin
      if (!m_out_locked[j] && !m_out_reserved[j] && busy_out[j] == 0) begin
        for (int pass = 0; pass < 2 && winner[j] < 0; pass++) begin
          for (int d = 0; d < ports && winner[j] < 0; d++) begin
            int i;
            i = (m_out_ptr[j] + d) % N;
            if (requesting[i] && request[i] == j && (pass == 1 || request_urgent[i])) winner[j] = i;
          end
        end
      end
    end

    // Locks, reservations and pointer moves
    for (int j = 0; j < ports; j++) begin
      if (winner[j] >= 0) begin
        int w;
        w = winner[j];
        if (early[w]) begin
          m_reserved[w]     = 1'b1;
          m_reserve[w]      = j;
          m_countdown[w]    = occ[w][m_lock[w]];
          m_out_reserved[j] = 1'b1;
          m_owner[j]        = w;
          stat_reserves++;
        end else begin
          m_locked[w]     = 1'b1;
          m_lock[w]       = j;
          m_count[w]      = 0;
          m_in_ptr[w]     = j;
          m_out_ptr[j]    = w;
          m_out_locked[j] = 1'b1;
          m_owner[j]      = w;
          stat_locks++;
          if (conn_valid[w] && conn_output[w] == j) begin
            stat_same_locks++;
          end else begin
            expect_connect[w] = 1'b1;
            expect_output[w]  = j;
          end
        end
      end
    end
    for (int i = 0; i < ports; i++) begin
      if (requesting[i] && !early[i] && request[i] >= 0 && winner[request[i]] != i) begin
        stat_refusals++;
        if (request_urgent[i]) begin
          stat_urgent_refusals++;
          m_in_ptr[i] = request[i];
        end else begin
          m_in_ptr[i] = inc(request[i]);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison with the DUT
  // ---------------------------------------------------------------------------
  function automatic bit changes_map(input int i, input int o);
    return !(conn_valid[i] && conn_output[i] == o);
  endfunction

  task automatic compare_state();
    for (int i = 0; i < ports; i++) begin
      if (int'(dut.input_pointer_q[i]) != m_in_ptr[i]) begin
        fail($sformatf("input %0d pointer %0d, model %0d", i, dut.input_pointer_q[i], m_in_ptr[i]));
      end
      if (dut.input_locked_q[i] != m_locked[i]) begin
        fail($sformatf("input %0d locked %0b, model %0b", i, dut.input_locked_q[i], m_locked[i]));
      end
      if (m_locked[i] && int'(dut.lock_output_q[i]) != m_lock[i]) begin
        fail($sformatf("input %0d lock %0d, model %0d", i, dut.lock_output_q[i], m_lock[i]));
      end
      if (m_locked[i] && int'(dut.grant_count_q[i]) != m_count[i]) begin
        fail($sformatf("input %0d grant count %0d, model %0d", i, dut.grant_count_q[i], m_count[i]
             ));
      end
      if (dut.input_reserved_q[i] != m_reserved[i]) begin
        fail($sformatf(
             "input %0d reserved %0b, model %0b", i, dut.input_reserved_q[i], m_reserved[i]));
      end
      if (m_reserved[i] && (int'(dut.reserve_output_q[i]) != m_reserve[i]
                            || int'(dut.countdown_q[i]) != m_countdown[i])) begin
        fail($sformatf(
             "input %0d reservation %0d/%0d, model %0d/%0d",
             i,
             dut.reserve_output_q[i],
             dut.countdown_q[i],
             m_reserve[i],
             m_countdown[i]
             ));
      end
    end
    for (int j = 0; j < ports; j++) begin
      if (int'(dut.output_pointer_q[j]) != m_out_ptr[j]) begin
        fail($sformatf("output %0d pointer %0d, model %0d", j, dut.output_pointer_q[j], m_out_ptr[j]
             ));
      end
      if (dut.output_locked_q[j] != m_out_locked[j]
          || dut.output_reserved_q[j] != m_out_reserved[j]) begin
        fail($sformatf(
             "output %0d locked/reserved %0b/%0b, model %0b/%0b",
             j,
             dut.output_locked_q[j],
             dut.output_reserved_q[j],
             m_out_locked[j],
             m_out_reserved[j]
             ));
      end
      if ((m_out_locked[j] || m_out_reserved[j]) && int'(dut.owner_q[j]) != m_owner[j]) begin
        fail($sformatf("output %0d owner %0d, model %0d", j, dut.owner_q[j], m_owner[j]));
      end
    end
  endtask

  task automatic compare_slot();
    if (round_ran) begin
      check(monitor_connects == 1, $sformatf(
            "%0d connect pulses in an active slot", monitor_connects));
      check(monitor_cycle <= LATEST_DECISION, $sformatf("connect in cycle B+%0d", monitor_cycle));
      total_rounds++;
    end else begin
      check(monitor_connects == 0, "connect pulse in an inactive slot");
    end
    for (int i = 0; i < ports; i++) begin
      bit dut_change;
      dut_change = round_ran && monitor_connect[i] && changes_map(i, monitor_output[i]);
      if (dut_change != expect_connect[i]
          || (dut_change && monitor_output[i] != expect_output[i])) begin
        fail($sformatf(
             "input %0d connect %0b to %0d, model %0b to %0d",
             i,
             dut_change,
             monitor_output[i],
             expect_connect[i],
             expect_output[i]
             ));
      end
      if (monitor_release[i] != int'(expect_release[i])
          || monitor_cap[i] != int'(expect_cap[i])) begin
        fail($sformatf(
             "input %0d release/cap events %0d/%0d, model %0b/%0b",
             i,
             monitor_release[i],
             monitor_cap[i],
             expect_release[i],
             expect_cap[i]
             ));
      end
      pending_connect[i] = expect_connect[i];
      pending_output[i]  = expect_output[i];
    end
    compare_state();
  endtask

  // ---------------------------------------------------------------------------
  // Slot sequence
  // ---------------------------------------------------------------------------
  task automatic run_slot();
    int traffic_cycle;

    // Boundary B
    @(negedge clk_i);
    boundary_update();
    cfg_bus.slot_start  = 1'b1;
    cfg_bus.slot_count  = cfg_bus.slot_count + 1'b1;
    cfg_bus.frame_start = rewrite_request;

    // Serve cycle S
    @(negedge clk_i);
    cfg_bus.slot_start  = 1'b0;
    cfg_bus.frame_start = 1'b0;
    if (rewrite_request) begin
      service_cap = rewrite_cap;
      threshold   = rewrite_threshold;
    end
    rewrite_request = 1'b0;
    if (enter_request) begin
      async_on = 1'b1;
      link_bus.active = 1'b1;
      link_bus.load_locks = 1'b1;
      model_load_locks();
    end else if (leave_request) begin
      async_on = 1'b0;
      link_bus.active = 1'b0;
      model_leave();
    end
    enter_request = 1'b0;
    leave_request = 1'b0;
    drive_cfg();

    // B+2: serve result and end-of-S keys
    @(negedge clk_i);
    link_bus.load_locks = 1'b0;
    serve_cycle();
    round_ran = async_on;
    if (async_on) begin
      model_slot();
    end else begin
      for (int i = 0; i < ports; i++) begin
        expect_connect[i] = 1'b0;
        expect_release[i] = 1'b0;
        expect_cap[i]     = 1'b0;
      end
    end

    traffic_cycle = rand_range(3, slot_len - 1);
    for (int c = 3; c < slot_len; c++) begin
      @(negedge clk_i);
      if (c == 3) drive_serve(1'b0);
      if (traffic_on && c == traffic_cycle) random_traffic();
    end
    compare_slot();
    slot_index++;
    stat_slots++;
    total_slots++;
  endtask

  // ---------------------------------------------------------------------------
  // Reset and test setup
  // ---------------------------------------------------------------------------
  task automatic clear_world();
    for (int i = 0; i < ports; i++) begin
      for (int j = 0; j < ports; j++) begin
        occ[i][j] = 0;
        urg[i][j] = 1'b0;
      end
      conn_valid[i]      = 1'b0;
      conn_output[i]     = 0;
      busy_in[i]         = 0;
      busy_out[i]        = 0;
      pending_connect[i] = 1'b0;
      pending_output[i]  = 0;
      served_request[i]  = 1'b0;
      granted_s[i]       = 1'b0;
      expect_connect[i]  = 1'b0;
      expect_release[i]  = 1'b0;
      expect_cap[i]      = 1'b0;
    end
    async_on        = 1'b0;
    enter_request   = 1'b0;
    leave_request   = 1'b0;
    rewrite_request = 1'b0;
    model_reset();
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    cfg_bus.slot_start = 1'b0;
    cfg_bus.slot_count = '0;
    cfg_bus.frame_start = 1'b0;
    link_bus.active = 1'b0;
    link_bus.load_locks = 1'b0;
    clear_world();
    drive_link();
    drive_keys();
    drive_cfg();
    drive_serve(1'b0);
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic clear_stats();
    stat_locks           = 0;
    stat_same_locks      = 0;
    stat_releases        = 0;
    stat_caps            = 0;
    stat_lowered_caps    = 0;
    stat_reserves        = 0;
    stat_switch_count    = 0;
    stat_switch_release  = 0;
    stat_switch_busy     = 0;
    stat_refusals        = 0;
    stat_urgent_refusals = 0;
    stat_busy_skips      = 0;
    stat_slots           = 0;
  endtask

  task automatic start_case(input string name, input int case_threshold, input int case_cap,
                            input int busy_slots);
    case_name = name;
    seed_from_name(name);
    slot_len    = MIN_SLOT_LEN;
    threshold   = case_threshold;
    service_cap = case_cap;
    busy_min    = busy_slots;
    busy_max    = busy_slots;
    traffic_on  = 1'b0;
    p_mode      = 0;
    p_rewrite   = 0;
    slot_index  = 0;
    clear_stats();
    apply_reset(4);
  endtask

  task automatic set_voq(input int i, input int j, input int cells, input bit urgent);
    occ[i][j] = cells;
    urg[i][j] = (cells > 0) && urgent;
    drive_keys();
  endtask

  task automatic preset_connection(input int i, input int o);
    conn_valid[i]  = 1'b1;
    conn_output[i] = o;
  endtask

  task automatic rewrite_registers(input int cap, input int new_threshold);
    rewrite_request   = 1'b1;
    rewrite_cap       = cap;
    rewrite_threshold = new_threshold;
  endtask

  // ---------------------------------------------------------------------------
  // Expectations of the directed cases
  // ---------------------------------------------------------------------------
  task automatic expect_connect_to(input int i, input int o);
    check(monitor_connects == 1 && monitor_connect[i] && monitor_output[i] == o && changes_map(i, o
          ), $sformatf("expected connect of input %0d to %0d", i, o));
  endtask

  task automatic expect_no_change(input int i);
    check(!(monitor_connect[i] && changes_map(i, monitor_output[i])), $sformatf(
          "unexpected connect of input %0d", i));
  endtask

  task automatic expect_input_pointer(input int i, input int value);
    check(int'(dut.input_pointer_q[i]) == value, $sformatf(
          "input %0d pointer %0d, expected %0d", i, dut.input_pointer_q[i], value));
  endtask

  task automatic expect_output_pointer(input int j, input int value);
    check(int'(dut.output_pointer_q[j]) == value, $sformatf(
          "output %0d pointer %0d, expected %0d", j, dut.output_pointer_q[j], value));
  endtask

  task automatic expect_locked(input int i, input int o);
    check(
        dut.input_locked_q[i] && int'(dut.lock_output_q[i]) == o
          && dut.output_locked_q[o] && int'(dut.owner_q[o]) == i,
        $sformatf("expected input %0d locked to %0d", i, o));
  endtask

  task automatic expect_idle(input int i);
    check(!dut.input_locked_q[i], $sformatf("expected input %0d idle", i));
  endtask

  task automatic expect_reserved(input int i, input int r, input int countdown);
    check(
        dut.input_reserved_q[i] && int'(dut.reserve_output_q[i]) == r
          && int'(dut.countdown_q[i]) == countdown
          && dut.output_reserved_q[r] && int'(dut.owner_q[r]) == i,
        $sformatf("expected input %0d reserving %0d with countdown %0d", i, r, countdown));
  endtask

  task automatic expect_not_reserved(input int i);
    check(!dut.input_reserved_q[i], $sformatf("unexpected reservation of input %0d", i));
  endtask

  task automatic expect_events(input int i, input int releases, input int caps);
    check(monitor_release[i] == releases && monitor_cap[i] == caps, $sformatf(
          "input %0d release/cap events %0d/%0d, expected %0d/%0d",
          i,
          monitor_release[i],
          monitor_cap[i],
          releases,
          caps
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_grant_refusal_release();
    start_case("grant_refusal_release", 0, 64, 2);
    set_voq(0, 2, 3, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_connect_to(0, 2);
    expect_locked(0, 2);
    expect_input_pointer(0, 2);
    expect_output_pointer(2, 0);

    // Output 2 busy: input 1 has nothing to request
    set_voq(1, 2, 2, 1'b0);
    repeat (2) begin
      run_slot();
      expect_no_change(1);
      expect_input_pointer(1, 0);
    end

    // Refused by the locked output
    run_slot();
    check(granted_s[0], "locked input 0 not served");
    expect_no_change(1);
    expect_input_pointer(1, 3 % N);
    run_slot();
    expect_input_pointer(1, 3 % N);

    // Release, and the released output taken in the same round
    run_slot();
    expect_events(0, 1, 0);
    expect_idle(0);
    expect_input_pointer(0, 3 % N);
    expect_connect_to(1, 2);
    expect_locked(1, 2);
    expect_input_pointer(1, 2);
    expect_output_pointer(2, 1);
  endtask

  task automatic case_cap_and_kept_lock();
    start_case("cap_and_kept_lock", 0, 3, 2);
    preset_connection(0, 1);
    set_voq(0, 1, 10, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_locked(0, 1);
    check(int'(dut.grant_count_q[0]) == 1, "grant count not 1 after the first serve");
    run_slot();
    check(int'(dut.grant_count_q[0]) == 2, "grant count not 2");

    // Cap expiry, then a relock over the kept connection
    run_slot();
    expect_events(0, 1, 1);
    expect_no_change(0);
    expect_locked(0, 1);
    expect_input_pointer(0, 1);
    expect_output_pointer(1, 0);
    check(int'(dut.grant_count_q[0]) == 0, "grant count not cleared by the relock");
    run_slot();
    check(busy_in[0] == 0 && granted_s[0], "relocked input 0 not served at once");
    check(int'(dut.grant_count_q[0]) == 1, "grant count not 1 after the relock");
  endtask

  task automatic case_kept_connection_served();
    start_case("kept_connection_served", 0, 64, 2);
    preset_connection(0, 1);
    set_voq(0, 1, 1, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_events(0, 1, 0);
    expect_idle(0);
    expect_input_pointer(0, 2 % N);
    expect_output_pointer(1, 1);

    set_voq(0, 1, 3, 1'b0);
    run_slot();
    check(served_request[0] && granted_s[0], "kept connection of idle input 0 not served");
    expect_no_change(0);
    expect_locked(0, 1);
    expect_input_pointer(0, 1);
    expect_output_pointer(1, 0);
  endtask

  task automatic case_reserve_switch_countdown();
    start_case("reserve_switch_countdown", 3, 64, 2);
    preset_connection(0, 1);
    preset_connection(2, 3);
    set_voq(0, 1, 4, 1'b0);
    set_voq(0, 3, 5, 1'b0);
    set_voq(2, 3, 1, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_locked(0, 1);
    expect_not_reserved(0);
    expect_events(2, 1, 0);
    expect_idle(2);
    expect_output_pointer(3, 3 % N);

    // Early search: 2 cells left, output 3 reserved for input 0
    set_voq(2, 3, 4, 1'b0);
    run_slot();
    expect_reserved(0, 3, 2);
    expect_no_change(0);
    expect_input_pointer(0, 0);
    expect_output_pointer(3, 3 % N);
    check(granted_s[2], "kept connection of input 2 to output 3 not served");
    expect_no_change(2);
    expect_input_pointer(2, inc(3));

    set_voq(0, 1, occ[0][1] + 1, 1'b0);
    run_slot();
    expect_reserved(0, 3, 1);
    check(granted_s[2], "reserved output 3 stopped serving its kept connection");
    expect_no_change(2);

    set_voq(0, 1, occ[0][1] + 1, 1'b0);
    run_slot();
    expect_events(0, 0, 0);
    expect_connect_to(0, 3);
    expect_locked(0, 3);
    expect_not_reserved(0);
    expect_input_pointer(0, 3);
    expect_output_pointer(3, 0);
    expect_output_pointer(1, 1);
    check(!dut.output_locked_q[1], "old lock output 1 not freed by the switch");
    expect_no_change(2);
  endtask

  task automatic case_reserve_switch_release();
    start_case("reserve_switch_release", 3, 64, 2);
    preset_connection(0, 1);
    set_voq(0, 1, 3, 1'b0);
    set_voq(0, 2, 4, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_reserved(0, 2, 2);

    // A discard empties the locked VOQ before the countdown ends
    set_voq(0, 1, 0, 1'b0);
    run_slot();
    expect_events(0, 1, 0);
    expect_connect_to(0, 2);
    expect_locked(0, 2);
    expect_not_reserved(0);
    expect_input_pointer(0, 2);
    expect_output_pointer(2, 0);
    expect_output_pointer(1, 1);
  endtask

  task automatic case_urgent_input();
    start_case("urgent_input", 0, 64, 2);
    set_voq(0, 1, 2, 1'b0);
    set_voq(0, 3, 2, 1'b1);
    set_voq(1, 3, 2, 1'b1);
    set_voq(2, 3, 2, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_connect_to(0, 3);
    expect_no_change(1);
    expect_no_change(2);
    // The refused urgent request stays, the refused normal one moves on
    expect_input_pointer(1, 3);
    expect_input_pointer(2, inc(3));
  endtask

  task automatic case_urgent_output();
    start_case("urgent_output", 0, 64, 2);
    set_voq(0, 1, 2, 1'b0);
    set_voq(2, 1, 2, 1'b1);
    enter_request = 1'b1;
    run_slot();
    expect_connect_to(2, 1);
    expect_no_change(0);
    expect_input_pointer(0, 2);
    expect_output_pointer(1, 2);
  endtask

  // Inputs 0 and 2 keep relocking outputs 0 and 1 every SERVICE_CAP grants.
  // Input 1 must win one of them within the hold time of a lock.
  task automatic case_starvation_urgent_repeat();
    int cap;
    int busy;
    int hold_limit;
    int won_slot;
    cap = 4;
    busy = 2;
    hold_limit = 2 * (busy + 2 + cap);
    start_case("starvation_urgent_repeat", 0, cap, busy);
    preset_connection(0, 0);
    preset_connection(2, 1);
    set_voq(0, 0, 1000, 1'b0);
    set_voq(0, 1, 1000, 1'b0);
    set_voq(2, 0, 1000, 1'b0);
    set_voq(2, 1, 1000, 1'b0);
    set_voq(1, 0, 5, 1'b1);
    set_voq(1, 1, 5, 1'b1);
    enter_request = 1'b1;
    won_slot = -1;
    for (int s = 0; s < hold_limit && won_slot < 0; s++) begin
      run_slot();
      if (monitor_connect[1]) won_slot = s;
    end
    check(won_slot >= 0, $sformatf("input 1 not granted within %0d slots", hold_limit));
    check(monitor_output[1] == 0 || monitor_output[1] == 1, "input 1 locked to a wrong output");
    check(stat_caps >= 2, "inputs 0 and 2 did not reach the service cap");
    $display("  starvation case: input 1 locked in slot %0d (limit %0d)", won_slot, hold_limit);
  endtask

  task automatic case_busy_exclusion();
    start_case("busy_exclusion", 0, 64, 2);
    set_voq(0, 1, 2, 1'b0);
    set_voq(0, 2, 2, 1'b0);
    set_voq(2, 0, 2, 1'b0);
    busy_out[1] = 2;
    busy_in[2] = 2;
    enter_request = 1'b1;
    run_slot();
    expect_connect_to(0, 2);
    expect_input_pointer(0, 2);
    expect_no_change(2);
    expect_idle(2);
    expect_input_pointer(2, 0);
    run_slot();
    expect_connect_to(2, 0);
  endtask

  task automatic case_guard_discard();
    start_case("guard_discard", 0, 64, 3);
    set_voq(0, 2, 3, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_connect_to(0, 2);
    run_slot();
    check(busy_in[0] > 0, "input 0 not busy after its connect");

    // The VOQ empties during the guard: no release while busy
    set_voq(0, 2, 0, 1'b0);
    repeat (2) begin
      run_slot();
      check(busy_in[0] > 0, "guard shorter than planned");
      expect_locked(0, 2);
      expect_events(0, 0, 0);
    end
    run_slot();
    check(busy_in[0] == 0, "guard longer than planned");
    expect_events(0, 1, 0);
    expect_idle(0);
  endtask

  task automatic case_mode_exit_entry();
    int pointer;
    start_case("mode_exit_entry", 0, 64, 2);
    preset_connection(0, 1);
    preset_connection(1, 0);
    set_voq(0, 1, 50, 1'b0);
    set_voq(1, 0, 50, 1'b0);
    set_voq(2, 3, 5, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_locked(0, 1);
    expect_locked(1, 0);
    expect_connect_to(2, 3);
    pointer = int'(dut.input_pointer_q[2]);

    leave_request = 1'b1;
    run_slot();
    for (int i = 0; i < ports; i++) begin
      check(!dut.input_locked_q[i] && !dut.output_locked_q[i] && !dut.output_reserved_q[i],
            "a lock survived leaving async mode");
    end
    expect_input_pointer(2, pointer);

    enter_request = 1'b1;
    run_slot();
    expect_locked(0, 1);
    expect_locked(1, 0);
    expect_locked(2, 3);
  endtask

  // Inputs 0, 2 and 3 hold locks of 5 grants when SERVICE_CAP drops to 3.
  // Input 0 expires at the next check, input 2 empties in the same check and
  // expires not, input 3 is busy and expires at its first check after that,
  // and input 1, locked later, runs on to the new cap.
  task automatic case_cap_lowered_under_lock();
    start_case("cap_lowered_under_lock", 0, 64, 2);
    for (int i = 0; i < 4; i++) preset_connection(i, i);
    set_voq(0, 0, 20, 1'b0);
    set_voq(2, 2, 6, 1'b0);
    set_voq(3, 3, 20, 1'b0);
    enter_request = 1'b1;
    run_slot();
    expect_events(1, 1, 0);
    expect_idle(1);
    run_slot();
    run_slot();

    set_voq(1, 1, 20, 1'b0);
    run_slot();
    expect_no_change(1);
    expect_locked(1, 1);
    run_slot();
    for (int i = 0; i < 4; i++) begin
      check(int'(dut.grant_count_q[i]) == ((i == 1) ? 1 : 5), $sformatf(
            "input %0d grant count %0d before the cap change", i, dut.grant_count_q[i]));
    end

    // Cap written below the running counts
    rewrite_registers(3, 0);
    busy_in[3] = 2;
    run_slot();
    expect_events(0, 1, 1);
    expect_events(1, 0, 0);
    expect_events(2, 1, 0);
    expect_events(3, 0, 0);
    expect_locked(0, 0);
    check(int'(dut.grant_count_q[0]) == 0, "input 0 not relocked with a new count");
    expect_locked(1, 1);
    check(int'(dut.grant_count_q[1]) == 2, "input 1 grant count not 2");
    expect_idle(2);
    expect_locked(3, 3);

    run_slot();
    check(busy_in[3] == 0 && granted_s[3], "input 3 still busy");
    expect_events(0, 0, 0);
    expect_events(1, 1, 1);
    expect_events(3, 1, 1);
    check(stat_lowered_caps == 2, $sformatf(
          "%0d releases under a lowered cap, expected 2", stat_lowered_caps));

    // A raised cap leaves the new lock of input 0 running
    rewrite_registers(64, 0);
    repeat (4) run_slot();
    expect_locked(0, 0);
    check(int'(dut.grant_count_q[0]) == 5, "input 0 grant count not 5 under the raised cap");
  endtask

  // THRESHOLD raised under a lock starts an early search at the next check,
  // lowered again it leaves the reservation running, and a cap lowered below
  // the grant count turns the release into a switch with a cap expiry.
  task automatic case_threshold_rewrite();
    start_case("threshold_rewrite", 0, 64, 2);
    preset_connection(0, 1);
    set_voq(0, 1, 10, 1'b0);
    set_voq(0, 2, 4, 1'b0);
    enter_request = 1'b1;
    run_slot();
    run_slot();
    expect_locked(0, 1);
    expect_not_reserved(0);

    rewrite_registers(64, 12);
    run_slot();
    expect_reserved(0, 2, 7);
    expect_no_change(0);

    rewrite_registers(64, 0);
    run_slot();
    expect_reserved(0, 2, 6);
    expect_events(0, 0, 0);
    check(int'(dut.grant_count_q[0]) == 4, "input 0 grant count not 4");

    rewrite_registers(2, 0);
    run_slot();
    expect_events(0, 1, 1);
    expect_connect_to(0, 2);
    expect_locked(0, 2);
    expect_not_reserved(0);
    expect_input_pointer(0, 2);
    expect_output_pointer(2, 0);
    expect_output_pointer(1, 1);
    check(stat_lowered_caps == 1, "switch not counted as a lowered-cap expiry");
  endtask

  // ---------------------------------------------------------------------------
  // Random tests
  // ---------------------------------------------------------------------------
  task automatic random_map();
    int order[N];
    for (int k = 0; k < ports; k++) order[k] = k;
    for (int k = ports - 1; k > 0; k--) begin
      int pick;
      int swap;
      pick = rand_range(0, k);
      swap = order[k];
      order[k] = order[pick];
      order[pick] = swap;
    end
    for (int i = 0; i < ports; i++) begin
      if (chance(700)) preset_connection(i, order[i]);
    end
  endtask

  task automatic random_test(input string name, input int slots, input int test_threshold,
                             input int test_cap, input int test_busy_max, input int arrival,
                             input int burst, input int discard, input int urgent,
                             input int mode_toggle, input bit reset_midway, input int rewrite);
    int run_slots;
    if (test_select != "all" && test_select != "random" && test_select != name) return;
    start_case(name, test_threshold, test_cap, 1);
    if (seed_select != "") seed_from_name({seed_select, "/", name});
    busy_max      = test_busy_max;
    slot_len      = rand_range(MIN_SLOT_LEN, MIN_SLOT_LEN + 8);
    traffic_on    = 1'b1;
    p_arrival     = arrival;
    burst_max     = burst;
    p_discard     = discard;
    p_urgent      = urgent;
    p_serve_cycle = arrival / 4;
    p_mode        = mode_toggle;
    p_rewrite     = rewrite;
    run_slots     = max2(50, slots * run_percent / 100);

    random_map();
    random_arrivals(300);
    drive_keys();
    enter_request = 1'b1;
    for (int s = 0; s < run_slots; s++) begin
      if (reset_midway && s == run_slots / 2) begin
        // Reset lands in the middle of a slot, between the round and the
        // next boundary, and async mode is entered again afterwards.
        repeat (rand_range(1, slot_len)) @(negedge clk_i);
        apply_reset(3);
        random_map();
        random_arrivals(300);
        drive_keys();
        enter_request = 1'b1;
      end
      if (s > 0 && chance(p_mode)) begin
        if (async_on) leave_request = 1'b1;
        else enter_request = 1'b1;
      end
      if (p_rewrite > 0 && chance(p_rewrite)) begin
        rewrite_registers(rand_range(1, test_cap), rand_range(0, test_threshold));
      end
      run_slot();
    end

    $display(
        "  %-22s N=%0d seed=%s slots=%0d locks=%0d same=%0d releases=%0d caps=%0d reserves=%0d",
        name, N, (seed_select != "") ? {seed_select, "/", name} : name, stat_slots, stat_locks,
        stat_same_locks, stat_releases, stat_caps, stat_reserves);
    if (rewrite > 0) begin
      $display("  %-22s releases under a lowered cap=%0d", "", stat_lowered_caps);
      check(stat_lowered_caps > 0, "no lock was released under a lowered cap");
    end
    $display("  %-22s switches count/release/busy=%0d/%0d/%0d refusals=%0d urgent=%0d busy=%0d",
             "", stat_switch_count, stat_switch_release, stat_switch_busy, stat_refusals,
             stat_urgent_refusals, stat_busy_skips);
    check(stat_locks > 0 && stat_releases > 0, "random test made no locks or releases");
    if (test_threshold > 0) begin
      check(stat_reserves > 0 && stat_switch_count + stat_switch_release > 0,
            "threshold test made no reservation and switch");
    end
    if (urgent > 0) check(stat_urgent_refusals > 0, "no urgent request was refused");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    ports               = N;
    cycle_count         = 0;
    worst_decision      = 0;
    total_slots         = 0;
    total_rounds        = 0;
    busy_min            = 1;
    busy_max            = 1;
    slot_len            = MIN_SLOT_LEN;
    threshold           = 0;
    service_cap         = 64;
    case_name           = "reset";
    rng_state           = 1;
    rst_ni              = 1'b0;
    cfg_bus.slot_start  = 1'b0;
    cfg_bus.slot_count  = '0;
    cfg_bus.frame_start = 1'b0;

    if (!$value$plusargs("TEST=%s", test_select)) test_select = "all";
    if (!$value$plusargs("SEED=%s", seed_select)) seed_select = "";
    if (!$value$plusargs("RUN_PERCENT=%d", run_percent)) run_percent = 100;
    $display("tb_rz_async_engine: N_PORTS=%0d test=%s run=%0d%%", N, test_select, run_percent);

    if (test_select == "all" || test_select == "directed") begin
      case_grant_refusal_release();
      case_cap_and_kept_lock();
      case_kept_connection_served();
      case_reserve_switch_countdown();
      case_reserve_switch_release();
      case_urgent_input();
      case_urgent_output();
      case_starvation_urgent_repeat();
      case_busy_exclusion();
      case_guard_discard();
      case_mode_exit_entry();
    end
    if (test_select inside {"all", "directed", "cap_lowered_under_lock"}) begin
      case_cap_lowered_under_lock();
    end
    if (test_select inside {"all", "directed", "threshold_rewrite"}) begin
      case_threshold_rewrite();
    end
    if (test_select inside {"all", "directed", "cap_lowered_under_lock", "threshold_rewrite"}) begin
      $display("  directed cases passed");
    end

    // Random tests, each seeded by its name, or by SEED/name when +SEED is given
    // verilog_format: off
    //          name                   slots thr cap busy arrival burst discard urgent mode reset rewrite
    random_test("light_load",          2000, 0,  64, 3,   20,     4,    20,     0,     0,   1'b0, 0);
    random_test("heavy_load",          2000, 0,  16, 6,   120,    8,    10,     0,     0,   1'b0, 0);
    random_test("urgent_mix",          2000, 0,  8,  4,   80,     4,    30,     60,    0,   1'b0, 0);
    random_test("early_search_storm",  2000, 6,  12, 4,   90,     6,    40,     20,    0,   1'b0, 0);
    random_test("tight_cap_mode_flip", 1500, 2,  2,  2,   60,     3,    20,     30,    20,  1'b0, 0);
    random_test("reset_mid_traffic",   1000, 3,  5,  5,   70,     5,    30,     30,    0,   1'b1, 0);
    random_test("register_rewrite",    2000, 8,  12, 4,   90,     6,    30,     20,    0,   1'b0, 100);
    // verilog_format: on

    check(total_rounds > 0, $sformatf("no test matches +TEST=%s", test_select));
    $display("tb_rz_async_engine: %0d slots, %0d rounds, worst decision cycle B+%0d", total_slots,
             total_rounds, worst_decision);
    check(worst_decision <= LATEST_DECISION, "decision later than B+8");
    $display("TEST PASSED");
    $finish;
  end

endmodule

