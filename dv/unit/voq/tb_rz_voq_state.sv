// =============================================================================
// tb_rz_voq_state.sv : self-checking unit testbench for rz_voq_state
// =============================================================================

module tb_rz_voq_state
  import rz_pkg::*;
#(
    parameter int N_PORTS = 16
);

  localparam int PORT_W = $clog2(N_PORTS);
  localparam int D_FLAG = 6 * N_PORTS + 80;
  localparam int G_BOUND = 3 * N_PORTS + 64;
  localparam int HOLD_MAX = 8;
  localparam int FLAGS = 3;
  localparam int URGENT = 0;
  localparam int SERVICE_SAT = 1;
  localparam int HEAD_SAT = 2;
  localparam int OCC_LIMIT = 65535;
  localparam int STAMP_MASK = (1 << STAMP_W) - 1;
  localparam int SAT_LIMIT = int'(SAT_AGE);

  // ---------------------------------------------------------------------------
  // Clock, stimulus and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1 clk = ~clk;

  function automatic rz_cfg_t enabled_cfg();
    rz_cfg_t value;
    value        = CFG_RESET;
    value.enable = 1'b1;
    return value;
  endfunction

  logic                                rst_n = 1'b0;
  logic     [N_PORTS-1:0]              tvalid;
  logic     [N_PORTS-1:0][TDATA_W-1:0] tdata;
  logic     [N_PORTS-1:0]              tready;
  logic     [N_PORTS-1:0]              resync;
  rz_cfg_t                             cfg_value;
  logic                                slot_start = 1'b0;
  logic     [STAMP_W-1:0]              slot_count = '0;
  logic     [N_PORTS-1:0]              serve_req;
  logic     [N_PORTS-1:0][ PORT_W-1:0] serve_output;
  logic                                snap_pulse;
  rz_mode_e                            snap_mode;
  logic     [N_PORTS-1:0]              backlog_full = '0;
  logic                                drained = 1'b0;

  // Stand-in stimulus (auto) and scenario stimulus (direct), merged
  logic     [N_PORTS-1:0]              auto_report = '0;
  logic     [N_PORTS-1:0]              auto_tvalid = '0;
  logic     [N_PORTS-1:0][TDATA_W-1:0] auto_tdata = '0;
  logic     [N_PORTS-1:0]              direct_tvalid = '0;
  logic     [N_PORTS-1:0][TDATA_W-1:0] direct_tdata = '0;
  logic     [N_PORTS-1:0]              auto_serve_req = '0;
  logic     [N_PORTS-1:0][ PORT_W-1:0] auto_serve_output = '0;
  logic     [N_PORTS-1:0]              direct_serve_req = '0;
  logic     [N_PORTS-1:0][ PORT_W-1:0] direct_serve_output = '0;
  logic                                auto_snap_pulse = 1'b0;
  rz_mode_e                            auto_snap_mode = MODE_GREEDY;
  logic                                direct_snap_pulse = 1'b0;
  rz_mode_e                            direct_snap_mode = MODE_GREEDY;
  rz_cfg_t                             cfg_auto = enabled_cfg();
  rz_cfg_t                             cfg_direct = enabled_cfg();
  bit                                  auto_frame_cfg = 1'b0;

  // Scenario code writes the direct values with blocking assignments right
  // after a rising edge. They reach the DUT through the falling edge, which
  // keeps them clear of the edge that samples them.
  logic     [N_PORTS-1:0]              staged_report = '0;
  logic     [N_PORTS-1:0]              staged_tvalid = '0;
  logic     [N_PORTS-1:0][TDATA_W-1:0] staged_tdata = '0;
  logic     [N_PORTS-1:0]              staged_serve_req = '0;
  logic     [N_PORTS-1:0][ PORT_W-1:0] staged_serve_output = '0;
  logic                                staged_snap_pulse = 1'b0;
  rz_mode_e                            staged_snap_mode = MODE_GREEDY;
  rz_cfg_t                             cfg_staged = enabled_cfg();

  always @(negedge clk) begin
    staged_report       <= auto_report;
    staged_tvalid       <= direct_tvalid;
    staged_tdata        <= direct_tdata;
    staged_serve_req    <= direct_serve_req;
    staged_serve_output <= direct_serve_output;
    staged_snap_pulse   <= direct_snap_pulse;
    staged_snap_mode    <= direct_snap_mode;
    cfg_staged          <= cfg_direct;
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_stimulus
    assign tvalid[i]       = staged_report[i] ? auto_tvalid[i] : staged_tvalid[i];
    assign tdata[i]        = staged_report[i] ? auto_tdata[i] : staged_tdata[i];
    assign serve_output[i] = staged_serve_req[i] ? staged_serve_output[i] : auto_serve_output[i];
  end
  assign serve_req  = auto_serve_req | staged_serve_req;
  assign snap_pulse = auto_snap_pulse || staged_snap_pulse;
  assign snap_mode  = staged_snap_pulse ? staged_snap_mode : auto_snap_mode;
  assign cfg_value  = auto_frame_cfg ? cfg_auto : cfg_staged;

  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_snap_if #(.N_PORTS(N_PORTS)) snap_bus ();
  rz_key_if #(.N_PORTS(N_PORTS)) key_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  assign cfg_bus.cfg          = cfg_value;
  assign cfg_bus.resend       = 1'b0;
  assign cfg_bus.slot_start   = slot_start;
  assign cfg_bus.slot_count   = slot_count;
  assign cfg_bus.frame_start  = 1'b0;
  assign serve_bus.req        = serve_req;
  assign serve_bus.req_output = serve_output;
  assign snap_bus.snap        = snap_pulse;
  assign snap_bus.mode        = snap_mode;
  assign snap_bus.in_busy     = '0;
  assign snap_bus.out_busy    = '0;
  assign key_bus.backlog_full = backlog_full;
  assign key_bus.drained      = drained;

  rz_voq_state #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_rep_tvalid_i(tvalid),
      .s_rep_tready_o(tready),
      .s_rep_tdata_i (tdata),
      .rep_resync_o  (resync),
      .cfg           (cfg_bus.unit),
      .serve         (serve_bus.voq),
      .snap          (snap_bus.unit),
      .keys          (key_bus.voq),
      .events        (event_bus.voq)
  );

  // Record peeks, compared with the model every cycle
  logic [N_PORTS-1:0]              peek_flag [  FLAGS] [N_PORTS];
  logic [N_PORTS-1:0][STAMP_W-1:0] peek_head [N_PORTS];
  logic [N_PORTS-1:0][STAMP_W-1:0] peek_serve[N_PORTS];

  for (genvar i = 0; i < N_PORTS; i++) begin : g_peek
    assign peek_flag[URGENT][i]      = u_dut.g_row[i].u_row.urgent_q;
    assign peek_flag[SERVICE_SAT][i] = u_dut.g_row[i].u_row.service_sat_q;
    assign peek_flag[HEAD_SAT][i]    = u_dut.g_row[i].u_row.head_sat_q;
    assign peek_head[i]              = u_dut.g_row[i].u_row.head_stamp_q;
    assign peek_serve[i]             = u_dut.g_row[i].u_row.service_stamp_q;
  end

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int      m_occ             [N_PORTS] [N_PORTS];
  int      m_head            [N_PORTS] [N_PORTS];
  int      m_serve           [N_PORTS] [N_PORTS];
  bit      m_flag            [N_PORTS] [N_PORTS] [FLAGS];
  bit      m_may_set         [N_PORTS] [N_PORTS] [FLAGS];
  bit      m_pending         [N_PORTS] [N_PORTS] [FLAGS];
  longint  m_since           [N_PORTS] [N_PORTS] [FLAGS];
  longint  m_pause_base      [N_PORTS] [N_PORTS] [FLAGS];
  bit      m_resync          [N_PORTS];
  int      m_margin          [N_PORTS];
  bit      m_hold;
  bit      m_serve_slot;
  rz_key_t m_key_prev        [N_PORTS] [N_PORTS];
  bit      m_key_prev_valid;
  bit      m_valid;

  // Expected registered outputs for the next cycle
  bit      x_done;
  bit      x_req             [N_PORTS];
  bit      x_granted         [N_PORTS];
  int      x_granted_output  [N_PORTS];
  int      x_occupancy       [N_PORTS];
  bit      x_underflow       [N_PORTS];
  int      x_underflow_output[N_PORTS];
  bit      x_overflow        [N_PORTS];
  bit      x_bad             [N_PORTS];
  bit      x_stale           [N_PORTS];

  function automatic int stamp_age(int stamp);
    return (int'(slot_count) - stamp) & STAMP_MASK;
  endfunction

  function automatic bit flag_condition(int i, int j, int flag);
    if (m_occ[i][j] == 0) return 1'b0;
    case (flag)
      URGENT:      return stamp_age(m_serve[i][j]) >= int'(cfg_value.age_limit);
      SERVICE_SAT: return stamp_age(m_serve[i][j]) >= SAT_LIMIT;
      default:     return stamp_age(m_head[i][j]) >= SAT_LIMIT;
    endcase
  endfunction

  // Sort key
  function automatic rz_key_t model_key(int i, int j);
    rz_key_t key;
    bit      by_age;
    key    = '0;
    by_age = cfg_value.weight == WEIGHT_AGE;
    if (m_occ[i][j] == 0) return key;
    key.nonempty = 1'b1;
    key.urgent   = m_flag[i][j][URGENT];
    key.by_stamp = m_flag[i][j][URGENT] || by_age;
    if (m_flag[i][j][URGENT]) begin
      key.saturated = m_flag[i][j][SERVICE_SAT];
      key.value     = STAMP_W'(m_serve[i][j]);
    end else if (by_age) begin
      key.saturated = m_flag[i][j][HEAD_SAT];
      key.value     = STAMP_W'(m_head[i][j]);
    end else begin
      key.value = STAMP_W'(m_occ[i][j]);
    end
    return key;
  endfunction

  function automatic void clear_flags(int i, int j);
    for (int f = 0; f < FLAGS; f++) m_flag[i][j][f] = 1'b0;
  endfunction

  // The sorter is reset with the VOQ state, so a reset raises no change notice
  function automatic void model_reset();
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        m_key_prev[i][j] = '0;
        m_occ[i][j] = 0;
        m_head[i][j] = 0;
        m_serve[i][j] = 0;
        for (int f = 0; f < FLAGS; f++) begin
          m_flag[i][j][f]    = 1'b0;
          m_may_set[i][j][f] = 1'b0;
          m_pending[i][j][f] = 1'b0;
        end
      end
      m_resync[i]           = 1'b1;
      m_margin[i]           = 0;
      x_req[i]              = 1'b0;
      x_granted[i]          = 1'b0;
      x_granted_output[i]   = 0;
      x_occupancy[i]        = 0;
      x_underflow[i]        = 1'b0;
      x_underflow_output[i] = 0;
      x_overflow[i]         = 1'b0;
      x_bad[i]              = 1'b0;
      x_stale[i]            = 1'b0;
    end
    m_hold       = 1'b0;
    m_serve_slot = 1'b0;
    x_done       = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  string  test_name;
  string  seed_name;
  longint cycle;
  longint watchdog_limit;
  longint last_boundary;
  longint paused_total            [N_PORTS];
  bit     relaxed_deadline;
  bit     accepted                [N_PORTS];
  longint reset_release_cycle;

  // Observed outcomes
  int     seen_stale              [N_PORTS];
  int     seen_underflow          [N_PORTS];
  int     seen_overflow           [N_PORTS];
  int     seen_bad                [N_PORTS];
  int     seen_grant;
  int     seen_hold;
  int     seen_weight_change;
  int     seen_reset;
  int     seen_first_cycle_accept;
  int     seen_collision          [      4];
  int     seen_adopt              [  FLAGS];
  int     seen_changed;
  longint worst_flag_delay        [  FLAGS];
  int     hold_length;
  int     worst_hold;

  // Outputs of the cycle last checked, for scenario code
  bit     sampled_granted         [N_PORTS];
  int     sampled_occupancy       [N_PORTS];
  bit     sampled_underflow       [N_PORTS];
  int     sampled_underflow_output[N_PORTS];
  bit     sampled_stale           [N_PORTS];
  bit     sampled_ready           [N_PORTS];
  bit     sampled_hold;

  function automatic void fail(string what);
    $display("cycle %0d: %s", cycle, what);
    $fatal(1, "TEST FAILED: %s (test %s, seed %s, N_PORTS %0d)", what, test_name, seed_name,
           N_PORTS);
  endfunction

  function automatic void expect_true(bit condition, string what);
    if (!condition) fail($sformatf("expectation not met: %s", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, against the state at the start of this cycle
  // ---------------------------------------------------------------------------
  function automatic void check_outputs();
    rz_key_t key;
    bit      expected_ready;

    for (int i = 0; i < N_PORTS; i++) begin
      expected_ready = rst_n && !m_hold && !backlog_full[i];
      if (tready[i] !== expected_ready) begin
        fail($sformatf("tready[%0d] %b, expected %b", i, tready[i], expected_ready));
      end
      if (resync[i] !== (m_resync[i] || !rst_n)) begin
        fail($sformatf("rep_resync[%0d] %b, expected %b", i, resync[i], m_resync[i] || !rst_n));
      end
      if (serve_bus.granted[i] !== x_granted[i]) begin
        fail($sformatf("granted[%0d] %b, expected %b", i, serve_bus.granted[i], x_granted[i]));
      end
      if (x_req[i]) begin
        if (serve_bus.granted_output[i] !== PORT_W'(x_granted_output[i])) begin
          fail($sformatf(
               "granted_output[%0d] %0d, expected %0d",
               i,
               serve_bus.granted_output[i],
               x_granted_output[i]
               ));
        end
        if (serve_bus.occupancy[i] !== OCC_W'(x_occupancy[i])) begin
          fail($sformatf(
               "serve occupancy[%0d] %0d, expected %0d", i, serve_bus.occupancy[i], x_occupancy[i]
               ));
        end
      end
      if (event_bus.underflow[i] !== x_underflow[i] || event_bus.overflow[i] !== x_overflow[i] ||
          event_bus.bad_report[i] !== x_bad[i] || event_bus.stale_grant[i] !== x_stale[i]) begin
        fail($sformatf(
             "events[%0d] underflow %b overflow %b bad %b stale %b, expected %b %b %b %b",
             i,
             event_bus.underflow[i],
             event_bus.overflow[i],
             event_bus.bad_report[i],
             event_bus.stale_grant[i],
             x_underflow[i],
             x_overflow[i],
             x_bad[i],
             x_stale[i]
             ));
      end
      if (x_underflow[i] && event_bus.underflow_output[i] !== PORT_W'(x_underflow_output[i])) begin
        fail($sformatf(
             "underflow_output[%0d] %0d, expected %0d",
             i,
             event_bus.underflow_output[i],
             x_underflow_output[i]
             ));
      end
      sampled_granted[i]          = serve_bus.granted[i];
      sampled_occupancy[i]        = int'(serve_bus.occupancy[i]);
      sampled_underflow[i]        = event_bus.underflow[i];
      sampled_underflow_output[i] = int'(event_bus.underflow_output[i]);
      sampled_stale[i]            = event_bus.stale_grant[i];
      sampled_ready[i]            = tready[i];
      seen_stale[i] += int'(x_stale[i]);
      seen_underflow[i] += int'(x_underflow[i]);
      seen_overflow[i] += int'(x_overflow[i]);
      seen_bad[i] += int'(x_bad[i]);
      seen_grant += int'(x_granted[i]);
    end
    if (key_bus.hold !== m_hold) fail($sformatf("hold %b, expected %b", key_bus.hold, m_hold));
    sampled_hold = key_bus.hold;
    if (serve_bus.done !== x_done) begin
      fail($sformatf("serve done %b, expected %b", serve_bus.done, x_done));
    end

    // Counts, stamps and flags. A flag the model holds open may be taken from
    // the design only where the model allows it to be set.
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (u_dut.occupancy[i][j] !== OCC_W'(m_occ[i][j])) begin
          fail($sformatf(
               "occupancy (%0d,%0d) %0d, expected %0d", i, j, u_dut.occupancy[i][j], m_occ[i][j]));
        end
        if (m_occ[i][j] != 0 && (peek_head[i][j] !== STAMP_W'(m_head[i][j]) ||
                                 peek_serve[i][j] !== STAMP_W'(m_serve[i][j]))) begin
          fail($sformatf(
               "stamps (%0d,%0d) head %0d serve %0d, expected %0d %0d",
               i,
               j,
               peek_head[i][j],
               peek_serve[i][j],
               m_head[i][j],
               m_serve[i][j]
               ));
        end
        for (int f = 0; f < FLAGS; f++) begin
          if (peek_flag[f][i][j] !== m_flag[i][j][f]) begin
            if (peek_flag[f][i][j] === 1'b1 && m_may_set[i][j][f]) begin
              m_flag[i][j][f] = 1'b1;
              seen_adopt[f]++;
              if (m_pending[i][j][f] && cycle - m_since[i][j][f] > worst_flag_delay[f]) begin
                worst_flag_delay[f] = cycle - m_since[i][j][f];
              end
            end else begin
              fail($sformatf(
                   "flag %0d of (%0d,%0d) is %b, expected %b (may set %b)",
                   f,
                   i,
                   j,
                   peek_flag[f][i][j],
                   m_flag[i][j][f],
                   m_may_set[i][j][f]
                   ));
            end
          end
        end
      end
    end

    // Flag window
    if (slot_start) last_boundary = cycle;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        for (int f = 0; f < FLAGS; f++) begin
          if (!m_flag[i][j][f] && flag_condition(i, j, f)) begin
            if (!m_pending[i][j][f]) begin
              m_pending[i][j][f]    = 1'b1;
              m_since[i][j][f]      = last_boundary;
              m_pause_base[i][j][f] = paused_total[i];
            end
            if (cycle > m_since[i][j][f] + D_FLAG +
                (relaxed_deadline ? paused_total[i] - m_pause_base[i][j][f] : 0)) begin
              fail($sformatf(
                   "flag %0d of (%0d,%0d) not set %0d cycles after boundary %0d",
                   f,
                   i,
                   j,
                   cycle - m_since[i][j][f],
                   m_since[i][j][f]
                   ));
            end
          end else begin
            m_pending[i][j][f] = 1'b0;
          end
        end
      end
    end

    // Keys and change notices
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        key = model_key(i, j);
        if (key_bus.key[i][j] !== key) begin
          fail($sformatf("key (%0d,%0d) %h, expected %h", i, j, key_bus.key[i][j], key));
        end
        if (m_key_prev_valid && key_bus.changed[i][j] !== (key != m_key_prev[i][j])) begin
          fail($sformatf(
               "changed (%0d,%0d) %b, key %h after %h",
               i,
               j,
               key_bus.changed[i][j],
               key,
               m_key_prev[i][j]
               ));
        end
        seen_changed += int'(key_bus.changed[i][j]);
        m_key_prev[i][j] = key;
      end
    end
    m_key_prev_valid = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Model update with the inputs of this cycle
  // ---------------------------------------------------------------------------
  function automatic void model_update();
    bit         condition_before[N_PORTS] [FLAGS];
    bit         service_written [N_PORTS];
    bit         head_written    [N_PORTS];
    rz_report_t report;
    bit         ready;
    bit         apply;
    bit         grant;
    bit         paused;
    int         port;
    int         count;
    int         target;
    int         excess;

    if (!rst_n) begin
      model_reset();
      for (int i = 0; i < N_PORTS; i++) accepted[i] = 1'b0;
      return;
    end

    for (int i = 0; i < N_PORTS; i++) begin
      paused = m_hold || backlog_full[i];
      paused_total[i] += int'(paused);
      for (int j = 0; j < N_PORTS; j++) begin
        for (int f = 0; f < FLAGS; f++) condition_before[j][f] = flag_condition(i, j, f);
        service_written[j] = 1'b0;
        head_written[j]    = 1'b0;
      end

      report      = rz_report_t'(tdata[i]);
      ready       = !m_hold && !backlog_full[i];
      accepted[i] = tvalid[i] && ready;
      port        = int'(report.port);
      count       = int'(report.value[OCC_W-1:0]);
      apply       = accepted[i] && !m_resync[i] && report.kind <= REP_HEAD && port < N_PORTS;
      grant       = 1'b0;
      target      = int'(serve_output[i]);

      if (accepted[i] && cycle == reset_release_cycle) seen_first_cycle_accept++;
      if (apply && serve_req[i] && port == target) seen_collision[report.kind]++;

      x_underflow[i] = 1'b0;
      x_stale[i] = 1'b0;
      x_overflow[i] = 1'b0;
      x_bad[i]       = accepted[i] && !m_resync[i] &&
                       (report.kind > REP_HEAD || (report.kind <= REP_HEAD && port >= N_PORTS));
      x_underflow_output[i] = port;

      // Discard
      if (apply && report.kind == REP_DISCARD && count != 0) begin
        if (count > m_occ[i][port]) begin
          excess = count - m_occ[i][port];
          if (excess <= m_margin[i]) x_stale[i] = 1'b1;
          else x_underflow[i] = 1'b1;
          m_occ[i][port] = 0;
        end else begin
          m_occ[i][port] -= count;
        end
        if (m_occ[i][port] == 0) clear_flags(i, port);
      end

      // Serve
      if (serve_req[i] && m_occ[i][target] > 0) begin
        grant = 1'b1;
        m_occ[i][target]--;
        if (m_occ[i][target] > 0) begin
          m_serve[i][target]             = int'(slot_count);
          m_flag[i][target][URGENT]      = 1'b0;
          m_flag[i][target][SERVICE_SAT] = 1'b0;
          service_written[target]        = 1'b1;
        end else begin
          clear_flags(i, target);
        end
      end

      // Arrival or head
      if (apply && report.kind == REP_ARRIVAL && count != 0) begin
        if (m_occ[i][port] == 0) begin
          m_head[i][port]  = int'(slot_count);
          m_serve[i][port] = int'(slot_count);
          clear_flags(i, port);
          service_written[port] = 1'b1;
          head_written[port]    = 1'b1;
        end
        m_occ[i][port] += count;
        if (m_occ[i][port] > OCC_LIMIT) begin
          m_occ[i][port] = OCC_LIMIT;
          x_overflow[i]  = 1'b1;
        end
      end
      if (apply && report.kind == REP_HEAD && m_occ[i][port] > 0) begin
        m_head[i][port] = int'(report.value);
        m_flag[i][port][HEAD_SAT] = ((int'(slot_count) - int'(report.value)) & STAMP_MASK) >=
                                    SAT_LIMIT;
        head_written[port] = 1'b1;
      end

      // Resync
      if (accepted[i] && m_resync[i] && report.kind == REP_RESYNC) m_resync[i] = 1'b0;

      // Stale-grant margin
      if (!tvalid[i] || accepted[i]) begin
        m_margin[i] = 0;
      end else if (report.kind == REP_DISCARD && port < N_PORTS && serve_req[i] &&
                   target == port && grant) begin
        m_margin[i]++;
      end

      // Sweep allowance for the flags that may appear next cycle. A visit
      // that moves no key, or one in the reinsertion after a weight change,
      // does not wait for the backlog, so only the hold forbids a setting.
      for (int j = 0; j < N_PORTS; j++) begin
        m_may_set[i][j][URGENT] = !m_hold && condition_before[j][URGENT] && m_occ[i][j] != 0 &&
                                  !service_written[j];
        m_may_set[i][j][SERVICE_SAT] = !m_hold && condition_before[j][SERVICE_SAT] &&
                                       m_occ[i][j] != 0 && !service_written[j];
        m_may_set[i][j][HEAD_SAT] = !m_hold && condition_before[j][HEAD_SAT] &&
                                    m_occ[i][j] != 0 && !head_written[j];
      end

      x_req[i]            = serve_req[i];
      x_granted[i]        = grant;
      x_granted_output[i] = target;
      x_occupancy[i]      = serve_req[i] ? m_occ[i][target] : 0;
    end

    x_done       = m_serve_slot || (|serve_req);
    m_serve_slot = slot_start && cfg_value.enable;
    if (m_hold) begin
      hold_length++;
      if (drained) m_hold = 1'b0;
    end else begin
      hold_length = 0;
      if (snap_pulse && snap_mode == MODE_GREEDY) begin
        m_hold = 1'b1;
        seen_hold++;
      end
    end
    if (hold_length > worst_hold) worst_hold = hold_length;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer stand-in: slots, frames, serves and snapshots
  // ---------------------------------------------------------------------------
  int slot_len;
  int slot_phase = 0;
  int frame_len;
  int lookahead;
  int slot_in_frame = 0;
  bit auto_serve;
  bit auto_snap;
  int serve_permille;
  int reset_hold;
  bit next_reset;
  bit plan_req          [N_PORTS];
  int plan_output       [N_PORTS];
  int age_limits        [      7] = '{1, 2, 3, 5, 12, 60, 4096};

  function automatic void advance_time();
    bit boundary;
    if (next_reset || !rst_n) begin
      // First boundary is the first cycle after reset, with slot 0
      slot_phase    <= 0;
      slot_start    <= !next_reset;
      slot_count    <= '0;
      slot_in_frame <= 0;
      return;
    end
    boundary = slot_phase + 1 >= slot_len;
    slot_phase <= boundary ? 0 : slot_phase + 1;
    slot_start <= boundary;
    if (boundary) begin
      slot_count    <= slot_count + 1'b1;
      slot_in_frame <= (slot_in_frame + 1 >= frame_len) ? 0 : slot_in_frame + 1;
    end
  endfunction

  // Configuration changes take effect in the cycle after a frame boundary
  function automatic void frame_config();
    if (!auto_frame_cfg || !rst_n || !slot_start || slot_in_frame != 0) return;
    if (chance(300)) begin
      cfg_auto.weight <= (cfg_auto.weight == WEIGHT_AGE) ? WEIGHT_LENGTH : WEIGHT_AGE;
      seen_weight_change++;
    end
    if (chance(400)) cfg_auto.age_limit <= CFG_W'(age_limits[below(7)]);
  endfunction

  function automatic int pick_output(int i);
    int start;
    start = int'(below(N_PORTS));
    if (chance(700)) begin
      for (int k = 0; k < N_PORTS; k++) begin
        if (m_occ[i][(start+k)%N_PORTS] != 0) return (start + k) % N_PORTS;
      end
    end
    return start;
  endfunction

  function automatic void serve_auto();
    bit next_is_serve;
    auto_serve_req  <= '0;
    auto_snap_pulse <= 1'b0;
    for (int i = 0; i < N_PORTS; i++) plan_req[i] = 1'b0;
    next_is_serve = rst_n && !next_reset && slot_start && cfg_value.enable;
    if (!next_is_serve) return;
    if (auto_serve) begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (chance(serve_permille)) begin
          plan_req[i]    = 1'b1;
          plan_output[i] = pick_output(i);
          auto_serve_req[i]    <= 1'b1;
          auto_serve_output[i] <= PORT_W'(plan_output[i]);
        end
      end
    end
    if (auto_snap && slot_in_frame == frame_len - lookahead) begin
      auto_snap_pulse <= 1'b1;
      auto_snap_mode  <= chance(700) ? MODE_GREEDY : MODE_ITER;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sorter stand-in: dirty bitmap, one reinsertion per cycle, freeze after
  // a greedy snapshot, or random backpressure
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] dirty                [N_PORTS];
  int                 freeze_left;
  int                 hold_seen;
  int                 drain_delay;
  bit                 random_backlog;
  int                 backlog_burst        [N_PORTS];
  int                 force_backlog        [N_PORTS];
  bit                 longest_stall = 1'b0;

  function automatic void sorter_standin();
    int count;
    bit drain;
    if (!rst_n) begin
      for (int i = 0; i < N_PORTS; i++) dirty[i] = '0;
      freeze_left = 0;
      hold_seen   = 0;
      drained <= 1'b0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) dirty[i] |= key_bus.changed[i];
      if (key_bus.hold) begin
        hold_seen++;
        drain = 1'b1;
        if (hold_seen == 1) drain_delay = longest_stall ? HOLD_MAX : int'(below(HOLD_MAX));
      end else begin
        if (hold_seen != 0) begin
          freeze_left = longest_stall ? G_BOUND - HOLD_MAX : int'(below(G_BOUND - HOLD_MAX));
        end
        hold_seen = 0;
        drain     = freeze_left == 0;
        if (freeze_left > 0) freeze_left--;
      end
      if (drain) begin
        for (int i = 0; i < N_PORTS; i++) begin
          for (int j = 0; j < N_PORTS; j++) begin
            if (dirty[i][j]) begin
              dirty[i][j] = 1'b0;
              break;
            end
          end
        end
      end
      if (key_bus.hold) begin
        count = 0;
        for (int i = 0; i < N_PORTS; i++) count += $countones(dirty[i]);
        drained <= (count == 0 && hold_seen >= drain_delay) || hold_seen >= HOLD_MAX - 1;
      end else begin
        drained <= drained && chance(500);
      end
    end

    for (int i = 0; i < N_PORTS; i++) begin
      if (force_backlog[i] >= 0) begin
        backlog_full[i] <= force_backlog[i] != 0;
      end else if (random_backlog) begin
        if (backlog_burst[i] > 0) begin
          backlog_burst[i]--;
        end else if (chance(40)) begin
          backlog_burst[i] = int'(below(3 * N_PORTS)) + 1;
        end
        backlog_full[i] <= backlog_burst[i] > 0 || chance(150);
      end else begin
        backlog_full[i] <= $countones(dirty[i]) >= BACKLOG_LIMIT;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line-card stand-in
  // ---------------------------------------------------------------------------
  bit auto_generate  [N_PORTS];
  int valid_permille;

  function automatic logic [TDATA_W-1:0] make_report(logic [2:0] kind, int port, int value);
    rz_report_t report;
    report          = '0;
    report.kind     = kind;
    report.reserved = 4'(below(16));
    report.port     = PORT_FIELD_W'(port);
    report.value    = STAMP_W'(value);
    return report;
  endfunction

  function automatic logic [TDATA_W-1:0] random_report(int i);
    rz_report_t       report;
    int               roll;
    int               port;
    int               occ;
    int               value;
    logic       [2:0] kind;

    roll = int'(below(1000));
    port = chance(500) ? int'(below(3)) : int'(below(N_PORTS));
    if (plan_req[i] && chance(300)) port = plan_output[i];
    occ = m_occ[i][port];
    if (m_resync[i] && chance(600)) return make_report(REP_RESYNC, int'(below(256)), 0);
    if (roll < 420) begin
      kind = REP_ARRIVAL;
      if (chance(20)) value = OCC_LIMIT - occ + int'(below(3)) - 1;
      else if (chance(60)) value = 0;
      else value = int'(below(chance(800) ? 4 : 40)) + 1;
    end else if (roll < 640) begin
      kind = REP_DISCARD;
      if (chance(250)) value = occ + int'(below(3));
      else if (chance(60)) value = 0;
      else value = occ > 0 ? int'(below(occ)) + 1 : 1;
    end else if (roll < 880) begin
      kind = REP_HEAD;
      if (chance(150)) value = int'(slot_count) - SAT_LIMIT + int'(below(5)) - 2;
      else if (chance(50)) value = int'(below(1 << STAMP_W));
      else value = int'(slot_count) - int'(below(64));
    end else if (roll < 920) begin
      kind  = REP_RESYNC;
      value = 0;
    end else if (roll < 960) begin
      kind  = 3'(4 + below(4));
      value = int'(below(1 << STAMP_W));
    end else begin
      kind  = 3'(below(3));
      port  = N_PORTS + int'(below(256 - N_PORTS));
      value = int'(below(8));
    end
    if (kind == REP_ARRIVAL || kind == REP_DISCARD) value = value & OCC_LIMIT;
    report = rz_report_t'(make_report(kind, port, value & STAMP_MASK));
    // Bit 16 of a count is ignored, so set it now and then
    if ((kind == REP_ARRIVAL || kind == REP_DISCARD) && chance(50)) report.value[OCC_W] = 1'b1;
    return report;
  endfunction

  function automatic void line_cards();
    for (int i = 0; i < N_PORTS; i++) begin
      if (auto_tvalid[i] && !accepted[i]) continue;
      if (auto_report[i] && auto_generate[i] && chance(valid_permille)) begin
        auto_tvalid[i] <= 1'b1;
        auto_tdata[i]  <= random_report(i);
      end else begin
        auto_tvalid[i] <= 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  // All per-cycle work runs here once, so that scenario code only waits
  event cycle_done;
  bit   running = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      cycle++;
      if (cycle > watchdog_limit) fail("watchdog: cycle limit reached");
      if (m_valid) check_outputs();
      model_update();
      if (!rst_n) m_valid = 1'b1;
      next_reset = reset_hold > 0;
      sorter_standin();
      frame_config();
      serve_auto();
      line_cards();
      advance_time();
      if (next_reset) begin
        rst_n <= 1'b0;
        reset_hold--;
      end else if (!rst_n) begin
        rst_n <= 1'b1;
        reset_release_cycle = cycle + 1;
      end
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // Drive reset for the given number of cycles, starting with the next one.
  // On return the next cycle is still in reset.
  task automatic pulse_reset(int length);
    seen_reset++;
    reset_hold = length;
    steps(length);
  endtask

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------
  // Stop the stand-ins; a report already presented is held until taken
  task automatic quiet();
    for (int i = 0; i < N_PORTS; i++) begin
      auto_generate[i] = 1'b0;
      force_backlog[i] = 0;
    end
    auto_serve = 1'b0;
    auto_snap  = 1'b0;
    while (|(auto_report & auto_tvalid)) step();
    auto_report = '0;
  endtask

  // Present one report and wait until it is taken
  task automatic send(int i, logic [2:0] kind, int port, int value);
    direct_tvalid[i] = 1'b1;
    direct_tdata[i]  = make_report(kind, port, value);
    step();
    while (!accepted[i]) step();
    direct_tvalid[i] = 1'b0;
  endtask

  // Step until the cycle to be driven next is a serve cycle
  task automatic to_serve_cycle();
    step();
    while (!(slot_start && rst_n && cfg_value.enable)) step();
  endtask

  task automatic resync_all();
    for (int i = 0; i < N_PORTS; i++) begin
      direct_tvalid[i] = 1'b1;
      direct_tdata[i]  = make_report(REP_RESYNC, 0, 0);
    end
    step();
    direct_tvalid = '0;
    step();
    for (int i = 0; i < N_PORTS; i++) expect_true(!m_resync[i], "resync taken on every input");
  endtask

  task automatic fresh_start();
    quiet();
    pulse_reset(2);
    step();
    resync_all();
  endtask

  function automatic void background();
    for (int i = 0; i < N_PORTS; i++) begin
      auto_generate[i] = 1'b1;
      force_backlog[i] = -1;
    end
    auto_report = '1;
    auto_serve  = 1'b1;
  endfunction

  // Serve one input in the next serve cycle
  task automatic serve_next(int i, int target);
    to_serve_cycle();
    direct_serve_req[i]    = 1'b1;
    direct_serve_output[i] = PORT_W'(target);
    step();
    direct_serve_req[i] = 1'b0;
  endtask

  // Drive one report together with a serve of the same input in cycle S
  task automatic report_with_serve(int i, logic [2:0] kind, int port, int value, int target);
    to_serve_cycle();
    direct_tvalid[i]       = 1'b1;
    direct_tdata[i]        = make_report(kind, port, value);
    direct_serve_req[i]    = 1'b1;
    direct_serve_output[i] = PORT_W'(target);
    step();
    expect_true(accepted[i], "report taken in the serve cycle");
    direct_tvalid[i]    = 1'b0;
    direct_serve_req[i] = 1'b0;
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic run_random(longint length, int reset_permille_per_k);
    background();
    auto_snap      = 1'b1;
    auto_frame_cfg = 1'b1;
    for (longint c = 0; c < length; c++) begin
      if (c % 1000 == 999 && chance(reset_permille_per_k)) begin
        pulse_reset(1 + int'(below(3)));
      end
      if (c % 5000 == 0) valid_permille = 300 + int'(below(700));
      step();
    end
  endtask

  task automatic corner_cases();
    int stamp;
    int baseline;

    fresh_start();

    // Reset in mid-traffic, with reports held over the reset
    $display("cycle %0d: reset in mid-traffic, with reports held over the reset", cycle);
    background();
    steps(300);
    quiet();
    direct_tvalid[0] = 1'b1;
    direct_tdata[0] = make_report(REP_RESYNC, 0, 0);
    direct_tvalid[1] = 1'b1;
    direct_tdata[1] = make_report(REP_ARRIVAL, 2, 7);
    baseline = seen_first_cycle_accept;
    pulse_reset(3);
    steps(2);
    expect_true(accepted[0] && accepted[1], "reports taken in the first cycle after reset");
    expect_true(seen_first_cycle_accept == baseline + 2, "first-cycle acceptance counted");
    direct_tvalid = '0;
    step();
    expect_true(!m_resync[0] && m_resync[1], "resync falls only where a resync was taken");
    expect_true(m_occ[1][2] == 0, "report baseline resync is dropped");
    send(1, REP_HEAD, 0, 0);
    send(1, REP_RESYNC, 0, 0);
    send(1, REP_ARRIVAL, 2, 7);
    step();
    expect_true(m_occ[1][2] == 7 && !m_resync[1], "arrival after resync applied");
    fresh_start();

    // Discard, serve and arrival or head on one VOQ in the serve cycle
    $display("cycle %0d: discard, serve and arrival or head on one voq in the serve cycle", cycle);
    send(0, REP_ARRIVAL, 1, 5);
    report_with_serve(0, REP_DISCARD, 1, 2, 1);
    expect_true(sampled_granted[0] && sampled_occupancy[0] == 2, "discard 2, serve of 5");

    report_with_serve(0, REP_ARRIVAL, 1, 3, 1);
    expect_true(sampled_granted[0] && sampled_occupancy[0] == 4, "serve of 2, arrival 3");
    expect_true(m_serve[0][1] == int'(slot_count), "serve leaving cells stamps SS");

    stamp = int'(slot_count) - 9;
    report_with_serve(0, REP_HEAD, 1, stamp, 1);
    expect_true(sampled_granted[0] && m_occ[0][1] == 3, "serve of 4 with head report");
    expect_true(m_head[0][1] == (stamp & STAMP_MASK), "head stamp applied after the serve");

    send(0, REP_ARRIVAL, 2, 1);
    report_with_serve(0, REP_HEAD, 2, 5, 2);
    expect_true(sampled_granted[0] && m_occ[0][2] == 0, "last cell served, head dropped");

    send(0, REP_ARRIVAL, 3, 1);
    steps(3);
    report_with_serve(0, REP_ARRIVAL, 3, 2, 3);
    stamp = int'(slot_count);
    expect_true(
        sampled_granted[0] && m_occ[0][3] == 2 && m_head[0][3] == stamp && m_serve[0][3] == stamp,
        "emptied by the serve, refilled and stamped anew");

    report_with_serve(0, REP_DISCARD, 1, 3, 1);
    expect_true(!sampled_granted[0] && m_occ[0][1] == 0, "discard empties baseline the serve");
    expect_true(!sampled_underflow[0] && !sampled_stale[0], "exact discard, no error");

    send(0, REP_ARRIVAL, 2, 2);
    report_with_serve(0, REP_DISCARD, 2, 5, 2);
    expect_true(sampled_underflow[0] && sampled_underflow_output[0] == 2 && !sampled_granted[0],
                "underflow with the output captured");

    // Stale grant: one grant while the discard waits, excess 1
    $display("cycle %0d: stale grant: one grant while the discard waits, excess 1", cycle);
    send(1, REP_ARRIVAL, 2, 2);
    force_backlog[1] = 1;
    steps(2);
    direct_tvalid[1] = 1'b1;
    direct_tdata[1]  = make_report(REP_DISCARD, 2, 2);
    serve_next(1, 2);
    steps(2);
    force_backlog[1] = 0;
    baseline = seen_stale[1];
    step();
    while (!accepted[1]) step();
    direct_tvalid[1] = 1'b0;
    steps(2);
    expect_true(seen_stale[1] == baseline + 1 && m_occ[1][2] == 0, "stale grant within margin");

    // Underflow: one grant while the discard waits, excess 2
    $display("cycle %0d: underflow: one grant while the discard waits, excess 2", cycle);
    send(1, REP_ARRIVAL, 3, 2);
    force_backlog[1] = 1;
    steps(2);
    direct_tvalid[1] = 1'b1;
    direct_tdata[1]  = make_report(REP_DISCARD, 3, 3);
    serve_next(1, 3);
    steps(2);
    force_backlog[1] = 0;
    baseline = seen_underflow[1];
    step();
    while (!accepted[1]) step();
    direct_tvalid[1] = 1'b0;
    steps(2);
    expect_true(seen_underflow[1] == baseline + 1 && m_occ[1][3] == 0, "underflow beyond margin");

    // Two grants while the discard waits, excess 2 is stale
    $display("cycle %0d: two grants while the discard waits, excess 2 is stale", cycle);
    send(1, REP_ARRIVAL, 3, 3);
    force_backlog[1] = 1;
    steps(2);
    direct_tvalid[1] = 1'b1;
    direct_tdata[1]  = make_report(REP_DISCARD, 3, 3);
    serve_next(1, 3);
    serve_next(1, 3);
    steps(2);
    force_backlog[1] = 0;
    baseline = seen_stale[1];
    step();
    while (!accepted[1]) step();
    direct_tvalid[1] = 1'b0;
    steps(2);
    expect_true(seen_stale[1] == baseline + 1 && m_occ[1][3] == 0, "two grants of margin");

    // Overflow, alone and after a serve
    $display("cycle %0d: overflow, alone and after a serve", cycle);
    send(2, REP_ARRIVAL, 0, 65000);
    baseline = seen_overflow[2];
    send(2, REP_ARRIVAL, 0, 1000);
    steps(2);
    expect_true(seen_overflow[2] == baseline + 1 && m_occ[2][0] == OCC_LIMIT, "overflow saturates");
    report_with_serve(2, REP_ARRIVAL, 0, 5, 0);
    step();
    expect_true(seen_overflow[2] == baseline + 2 && m_occ[2][0] == OCC_LIMIT,
                "serve then overflow");

    // Bad reports change nothing
    $display("cycle %0d: bad reports change nothing", cycle);
    baseline = seen_bad[2];
    send(2, 3'd4, 1, 3);
    send(2, 3'd5, 1, 3);
    send(2, 3'd6, 1, 3);
    send(2, 3'd7, 1, 3);
    send(2, REP_ARRIVAL, N_PORTS, 3);
    send(2, REP_RESYNC, 0, 0);
    steps(2);
    expect_true(seen_bad[2] == baseline + 6 && m_occ[2][1] == 0, "bad reports dropped");

    // Head report and zero counts on an empty VOQ
    $display("cycle %0d: head report and zero counts on an empty voq", cycle);
    send(2, REP_HEAD, 3, 100);
    send(2, REP_ARRIVAL, 3, 0);
    send(2, REP_DISCARD, 3, 0);
    steps(2);
    expect_true(m_occ[2][3] == 0 && m_head[2][3] == 0, "empty VOQ untouched");

    // A VOQ emptying in the snapshot serve
    $display("cycle %0d: a voq emptying in the snapshot serve", cycle);
    send(3, REP_ARRIVAL, 1, 1);
    baseline = seen_hold;
    to_serve_cycle();
    direct_serve_req[3]    = 1'b1;
    direct_serve_output[3] = PORT_W'(1);
    direct_snap_pulse      = 1'b1;
    direct_snap_mode       = MODE_GREEDY;
    step();
    direct_serve_req[3] = 1'b0;
    direct_snap_pulse   = 1'b0;
    direct_tvalid[3]    = 1'b1;
    direct_tdata[3]     = make_report(REP_ARRIVAL, 2, 1);
    step();
    expect_true(sampled_hold && !sampled_ready[3] && m_occ[3][1] == 0 && !accepted[3],
                "hold with the served VOQ empty");
    step();
    while (!accepted[3]) step();
    direct_tvalid[3] = 1'b0;
    expect_true(seen_hold == baseline + 1, "one hold");

    // Iterative snapshot takes no hold
    $display("cycle %0d: iterative snapshot takes no hold", cycle);
    to_serve_cycle();
    direct_snap_pulse = 1'b1;
    direct_snap_mode  = MODE_ITER;
    step();
    direct_snap_pulse = 1'b0;
    steps(2);
    expect_true(!sampled_hold, "no hold for the iterative matcher");

    // Weight change with urgent VOQs among nonurgent ones
    $display("cycle %0d: weight change with urgent voqs among nonurgent ones", cycle);
    cfg_direct.age_limit = CFG_W'(2);
    send(0, REP_ARRIVAL, 0, 2);
    send(0, REP_ARRIVAL, 1, 4);
    steps(4 * slot_len + D_FLAG);
    expect_true(m_flag[0][0][URGENT] && m_flag[0][1][URGENT], "urgent after the age limit");
    cfg_direct.age_limit = CFG_W'(4096);
    send(0, REP_ARRIVAL, 2, 2);
    steps(2);
    stamp = 0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) stamp += int'(m_occ[i][j] != 0 && !m_flag[i][j][URGENT]);
    end
    expect_true(stamp > 0 && m_flag[0][0][URGENT], "urgent and nonurgent VOQs present");
    baseline = seen_changed;
    cfg_direct.weight = WEIGHT_AGE;
    seen_weight_change++;
    steps(2);
    cfg_direct.weight = WEIGHT_LENGTH;
    seen_weight_change++;
    steps(2);
    expect_true(seen_changed == baseline + 2 * stamp, "one notice per nonurgent VOQ and change");

    // Background traffic over everything
    $display("cycle %0d: background traffic over everything", cycle);
    background();
    steps(3000);
    quiet();
    steps(20);

    expect_true(
        seen_collision[REP_ARRIVAL] > 0 && seen_collision[REP_DISCARD] > 0 &&
                seen_collision[REP_HEAD] > 0,
        "report and serve met on one VOQ");
    expect_true(seen_adopt[URGENT] > 0, "urgent flag set by the sweep");
  endtask

  // Fast slots age stamps to saturation and wrap the slot counter
  task automatic saturation();
    fresh_start();
    cfg_direct.age_limit = CFG_W'(40);
    cfg_direct.weight = WEIGHT_AGE;
    for (int i = 0; i < N_PORTS; i += 3) begin
      send(i, REP_ARRIVAL, (i * 5) % N_PORTS, 3);
      send(i, REP_ARRIVAL, (i * 5 + 1) % N_PORTS, 1);
      send(i, REP_HEAD, (i * 5 + 1) % N_PORTS, int'(slot_count) - SAT_LIMIT + 30);
    end
    slot_len = 1;
    for (int k = 0; k < 2; k++) begin
      steps(SAT_LIMIT / 3);
      // A serve now and then renews SS and clears the service flags
      serve_next(0, 0);
    end
    // Past the wrap of the slot counter, where every flag must have stayed set
    steps((1 << STAMP_W) - int'(slot_count) + 3000);
    expect_true(int'(slot_count) < 4000, "slot counter wrapped");
    for (int i = 0; i < N_PORTS; i += 3) begin
      expect_true(m_flag[i][(i*5+1)%N_PORTS][HEAD_SAT], "head stamp saturated");
    end
    slot_len = 16;
    expect_true(seen_adopt[URGENT] > 0 && seen_adopt[SERVICE_SAT] > 0 && seen_adopt[HEAD_SAT] > 0,
                "every flag set by the sweep");
  endtask

  // Pile-up on one input: the flags of half its VOQs fall due inside the
  // longest sorter freeze, then a weight change, a key-changing report in
  // every cycle the input is ready and a serve in every slot follow
  task automatic sweep_bound();
    int old_count;
    int due_slot;
    int port;
    int spent;

    fresh_start();
    for (int i = 0; i < N_PORTS; i++) force_backlog[i] = -1;
    longest_stall        = 1'b1;
    old_count            = N_PORTS / 2;
    cfg_direct.age_limit = CFG_W'(100);
    to_serve_cycle();
    due_slot = int'(slot_count) + 100;
    port     = 0;
    repeat (old_count) begin
      send(0, REP_ARRIVAL, port, 40);
      port++;
    end
    expect_true(int'(slot_count) < due_slot - 30, "due VOQs filled in time");
    while (int'(slot_count) < due_slot - 30) step();
    repeat (N_PORTS - old_count) begin
      send(0, REP_ARRIVAL, port, 40);
      port++;
    end
    expect_true(int'(slot_count) < due_slot - 1, "other VOQs filled before the snapshot slot");

    // Snapshot one slot before the flags fall due
    while (!(slot_start && int'(slot_count) == due_slot - 1)) step();
    direct_serve_req[0]    = 1'b1;
    direct_serve_output[0] = PORT_W'(old_count);
    direct_snap_pulse      = 1'b1;
    direct_snap_mode       = MODE_GREEDY;
    step();
    direct_serve_req[0] = 1'b0;
    direct_snap_pulse = 1'b0;

    spent = 1;
    repeat (G_BOUND + D_FLAG + 2 * slot_len) begin
      if (!direct_tvalid[0] || accepted[0]) begin
        direct_tvalid[0] = 1'b1;
        direct_tdata[0] = make_report(REP_ARRIVAL, old_count + int'(below(N_PORTS - old_count)), 1);
      end
      direct_serve_req[0]    = slot_start;
      direct_serve_output[0] = PORT_W'(old_count + int'(below(N_PORTS - old_count)));
      if (spent == G_BOUND + 1) cfg_direct.weight = WEIGHT_AGE;
      step();
      spent++;
    end
    direct_serve_req[0] = 1'b0;
    while (!accepted[0]) step();
    direct_tvalid[0] = 1'b0;
    steps(4);
    expect_true(seen_adopt[URGENT] >= old_count, "every due flag set");
  endtask

  // Every VOQ of input 0 falls due at the boundary of a greedy snapshot slot.
  // The longest sorter freeze follows, then a weight change at the frame
  // boundary m slots later, on the shortest slot that makes m x SLOT_LEN
  // exactly G_BOUND + 2. A key-changing report is offered in every cycle and
  // one VOQ is served in every slot, as a fixed connection would be.
  task automatic flag_deadline();
    int span;
    int due_slot;
    int snap_slot;
    int frame_slot;
    int connection;
    int port;
    int spent;

    fresh_start();
    for (int i = 0; i < N_PORTS; i++) force_backlog[i] = -1;
    longest_stall = 1'b1;
    span = 16;
    while ((G_BOUND + 2) % span != 0) span++;
    cfg_direct.weight = WEIGHT_LENGTH;

    // Fill every VOQ of input 0 within one long slot, so all stamps agree
    slot_len = N_PORTS + 8;
    to_serve_cycle();
    step();
    for (port = 0; port < N_PORTS; port++) send(0, REP_ARRIVAL, port, 40);
    expect_true(m_serve[0][0] == m_serve[0][N_PORTS-1], "one stamp for the whole input");
    slot_len = span;

    // The age limit puts the condition at the snapshot slot
    snap_slot            = int'(slot_count) + 3;
    due_slot             = snap_slot;
    frame_slot           = snap_slot + (G_BOUND + 2) / span;
    cfg_direct.age_limit = CFG_W'(due_slot - m_serve[0][0]);
    connection           = N_PORTS - 1;

    while (!(slot_start && int'(slot_count) == snap_slot)) begin
      if (slot_start) begin
        direct_serve_req[0]    = 1'b1;
        direct_serve_output[0] = PORT_W'(connection);
      end
      step();
      direct_serve_req[0] = 1'b0;
    end
    direct_serve_req[0]    = 1'b1;
    direct_serve_output[0] = PORT_W'(connection);
    direct_snap_pulse      = 1'b1;
    direct_snap_mode       = MODE_GREEDY;
    step();
    direct_serve_req[0] = 1'b0;
    direct_snap_pulse   = 1'b0;

    spent = 1;
    repeat (2 * D_FLAG) begin
      // Reports go to VOQs whose key they still change
      if (!direct_tvalid[0] || accepted[0]) begin
        port = int'(below(N_PORTS));
        for (int k = 0; k < N_PORTS; k++) begin
          if (!m_flag[0][(port+k)%N_PORTS][URGENT]) begin
            port = (port + k) % N_PORTS;
            break;
          end
        end
        direct_tvalid[0] = 1'b1;
        if (cfg_direct.weight == WEIGHT_LENGTH) begin
          direct_tdata[0] = make_report(REP_ARRIVAL, port, 1);
        end else begin
          direct_tdata[0] = make_report(REP_HEAD, port, int'(slot_count) - int'(below(8)));
        end
      end
      direct_serve_req[0]    = slot_start;
      direct_serve_output[0] = PORT_W'(connection);
      if (slot_start && int'(slot_count) == frame_slot) begin
        cfg_direct.weight = WEIGHT_AGE;
        seen_weight_change++;
        connection = 0;
      end
      step();
      spent++;
    end
    direct_serve_req[0] = 1'b0;
    while (!accepted[0]) step();
    direct_tvalid[0] = 1'b0;
    steps(4);
    expect_true(seen_weight_change > 0 && seen_hold > 0, "freeze and weight change reached");
    expect_true(seen_adopt[URGENT] >= N_PORTS - 1, "every due flag set");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint unsigned hash;
    longint          length;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "voq_random_traffic";
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "first_light";
    if (!$value$plusargs("CYCLES=%d", length)) length = 0;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int k = 0; k < seed_name.len(); k++) begin
      hash = (hash ^ longint'(seed_name[k])) * 64'h0000_0100_0000_01b3;
    end
    rng_state           = hash | 64'h1;

    reset_hold          = 0;
    next_reset          = 1'b0;
    cycle               = 0;
    last_boundary       = 0;
    m_valid             = 1'b0;
    m_key_prev_valid    = 1'b0;
    relaxed_deadline    = 1'b0;
    random_backlog      = 1'b0;
    valid_permille      = 700;
    serve_permille      = 800;
    auto_serve          = 1'b0;
    auto_snap           = 1'b0;
    auto_frame_cfg      = 1'b0;
    freeze_left         = 0;
    hold_seen           = 0;
    drain_delay         = 0;
    hold_length         = 0;
    worst_hold          = 0;
    reset_release_cycle = -1;
    for (int i = 0; i < N_PORTS; i++) begin
      auto_generate[i] = 1'b0;
      force_backlog[i] = -1;
      backlog_burst[i] = 0;
      paused_total[i]  = 0;
      dirty[i]         = '0;
      accepted[i]      = 1'b0;
      plan_req[i]      = 1'b0;
      plan_output[i]   = 0;
    end

    // Slot and frame shape of a legal greedy configuration
    slot_len  = 16 + int'(below(24));
    lookahead = (G_BOUND + 2 + slot_len - 1) / slot_len;
    frame_len = lookahead + 2 + int'(below(6));

    model_reset();
    watchdog_limit = 64'd400_000;
    running        = 1'b1;
    step();
    step();

    case (test_name)
      "voq_random_traffic": begin
        if (length == 0) length = 20_000 * 64 / N_PORTS;
        watchdog_limit = length + 10_000;
        fresh_start();
        run_random(length, 100);
      end
      "voq_backlog_stress": begin
        if (length == 0) length = 10_000 * 64 / N_PORTS;
        watchdog_limit   = length + 10_000;
        relaxed_deadline = 1'b1;
        random_backlog   = 1'b1;
        fresh_start();
        run_random(length, 50);
      end
      "voq_corner_cases": begin
        watchdog_limit = 200_000;
        corner_cases();
      end
      "voq_sweep_bound": begin
        watchdog_limit = 100_000;
        sweep_bound();
      end
      "voq_flag_deadline": begin
        watchdog_limit = 100_000;
        flag_deadline();
      end
      "voq_saturation": begin
        watchdog_limit = 300_000;
        saturation();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("cycles %0d, grants %0d, holds %0d (longest %0d), weight changes %0d, resets %0d",
             cycle, seen_grant, seen_hold, worst_hold, seen_weight_change, seen_reset);
    $display("collisions arrival %0d discard %0d head %0d, first-cycle accepts %0d",
             seen_collision[REP_ARRIVAL], seen_collision[REP_DISCARD], seen_collision[REP_HEAD],
             seen_first_cycle_accept);
    $display("flags set urgent %0d service_sat %0d head_sat %0d, latest %0d %0d %0d of D_FLAG %0d",
             seen_adopt[URGENT], seen_adopt[SERVICE_SAT], seen_adopt[HEAD_SAT],
             worst_flag_delay[URGENT], worst_flag_delay[SERVICE_SAT], worst_flag_delay[HEAD_SAT],
             D_FLAG);
    begin
      int stale_total;
      int underflow_total;
      int overflow_total;
      int bad_total;
      stale_total     = 0;
      underflow_total = 0;
      overflow_total  = 0;
      bad_total       = 0;
      for (int i = 0; i < N_PORTS; i++) begin
        stale_total += seen_stale[i];
        underflow_total += seen_underflow[i];
        overflow_total += seen_overflow[i];
        bad_total += seen_bad[i];
      end
      $display("events stale %0d underflow %0d overflow %0d bad %0d, change notices %0d",
               stale_total, underflow_total, overflow_total, bad_total, seen_changed);
      expect_true(seen_grant > 0 && seen_changed > 0, "traffic reached the checks");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
