// =============================================================================
// rz_tb_flag_monitor.sv : VOQ flag timing seen on the key bus
// =============================================================================

module rz_tb_flag_monitor
  import rz_tb_pkg::*;
  import rz_tb_flag_test_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the block
    input logic [N_PORTS-1:0]               tvalid_i,
    input logic [N_PORTS-1:0]               tready_i,
    input logic [N_PORTS-1:0][REPORT_W-1:0] tdata_i,
    input logic [N_PORTS-1:0]               resync_i,
    input logic [N_PORTS-1:0]               grant_valid_i,
    input logic [N_PORTS-1:0][  PORT_W-1:0] grant_port_i,
    input logic                             slot_start_i,
    input logic [ SLOT_W-1:0]               slot_count_i,
    input logic                             frame_start_i,
    input cfg_t                             active_cfg_i,

    // Key bus between the VOQ state and the sorter
    input rz_pkg::rz_key_t [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input logic            [N_PORTS-1:0]              backlog_full_i
);

  timeunit 1ns; timeprecision 100ps;

  localparam int STAMP_MASK = (1 << SLOT_W) - 1;
  localparam int HOLD_LIMIT = 8;
  localparam int BACKLOG_LIMIT = 4;
  localparam int SNAP_REACH = g_bound(N_PORTS) + 8;

  // ---------------------------------------------------------------------------
  // VOQ state rebuilt from the ports
  // ---------------------------------------------------------------------------
  int                                occupancy      [N_PORTS] [N_PORTS];
  int                                serve_stamp    [N_PORTS] [N_PORTS];
  int                                head_stamp     [N_PORTS] [N_PORTS];
  flag_state_e                       state          [N_PORTS] [N_PORTS] [FLAG_COUNT];
  longint                            since          [N_PORTS] [N_PORTS] [FLAG_COUNT];
  longint                            due            [N_PORTS] [N_PORTS] [FLAG_COUNT];
  bit                                late_noted     [N_PORTS] [N_PORTS] [FLAG_COUNT];

  // Reports of the cycle before, applied once its serve is known
  bit                                held_valid;
  logic          [N_PORTS-1:0]       held_taken;
  logic          [N_PORTS-1:0][31:0] held_data;
  logic          [N_PORTS-1:0]       held_resync;
  int                                held_slot;

  int                                slot_now;
  bit                                slot_known;
  bit                                tracking;

  // Greedy snapshots since reset, by serve cycle
  longint                            snapshots      [      $];
  bit                                frame_known;
  int                                frame_slot;
  logic                              last_weight;
  bit                                weight_changed;

  rz_tb_flag_log                     log;
  rz_tb_env                          shared;

  function automatic int age(int stamp, int slot);
    return (slot - stamp) & STAMP_MASK;
  endfunction

  function automatic bit condition(int i, int j, int flag, int slot);
    case (flag)
      FLAG_URGENT: return age(serve_stamp[i][j], slot) >= log.age_limit;
      FLAG_SS_SAT: return age(serve_stamp[i][j], slot) >= SAT_AGE;
      default:     return age(head_stamp[i][j], slot) >= SAT_AGE;
    endcase
  endfunction

  function automatic void clear_flag(int i, int j, int flag);
    state[i][j][flag] = FLAG_CLEAR;
    since[i][j][flag] = -1;
    due[i][j][flag] = -1;
    late_noted[i][j][flag] = 0;
  endfunction

  function automatic void clear_voq(int i, int j);
    occupancy[i][j] = 0;
    for (int f = 0; f < FLAG_COUNT; f++) clear_flag(i, j, f);
  endfunction

  function automatic void clear_all();
    for (int i = 0; i < N_PORTS; i++) for (int j = 0; j < N_PORTS; j++) clear_voq(i, j);
    held_valid = 0;
    slot_known = 0;
  endfunction

  function automatic void clear_time_base();
    snapshots.delete();
    frame_known = 0;
    frame_slot = 0;
    last_weight = 1'b0;
    weight_changed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Updates of the VOQ state
  // ---------------------------------------------------------------------------
  // Order within a cycle: discard, serve, then arrival or head report
  function automatic void apply_cycle(logic [N_PORTS-1:0] served);
    logic [2:0] kind;
    int         port;
    int         value;
    int         count;
    for (int i = 0; i < N_PORTS; i++) begin
      kind  = held_data[i][31:29];
      port  = int'(held_data[i][24:17]);
      value = int'(held_data[i][16:0]);
      count = int'(held_data[i][15:0]);
      if (!held_taken[i] || held_resync[i] || kind > KIND_RESYNC || port >= N_PORTS) kind = 3'd7;

      if (kind == KIND_DISCARD && occupancy[i][port] > 0) begin
        if (count >= occupancy[i][port]) clear_voq(i, port);
        else occupancy[i][port] -= count;
      end

      if (served[i]) begin
        int j;
        j = int'(grant_port_i[i]);
        if (occupancy[i][j] == 0)
          $fatal(1, "flag monitor: grant %0d->%0d to a VOQ empty by the reports", i, j);
        occupancy[i][j]--;
        if (occupancy[i][j] == 0) begin
          clear_voq(i, j);
        end else begin
          serve_stamp[i][j] = held_slot;
          clear_flag(i, j, FLAG_URGENT);
          clear_flag(i, j, FLAG_SS_SAT);
        end
      end

      if (kind == KIND_ARRIVAL && count > 0) begin
        if (occupancy[i][port] == 0) begin
          clear_voq(i, port);
          serve_stamp[i][port] = held_slot;
          head_stamp[i][port]  = held_slot;
          occupancy[i][port]   = count;
        end else begin
          occupancy[i][port] = (occupancy[i][port] + count > OCC_MAX) ?
              OCC_MAX : occupancy[i][port] + count;
        end
      end

      // A head stamp that is already old enough sets HS_SAT with the report
      if (kind == KIND_HEAD && occupancy[i][port] > 0) begin
        head_stamp[i][port] = value;
        clear_flag(i, port, FLAG_HS_SAT);
        if (age(value, held_slot) >= SAT_AGE) state[i][port][FLAG_HS_SAT] = FLAG_SET;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Greedy snapshots
  // ---------------------------------------------------------------------------
  // The snapshot slot f = K - m of an enabled greedy frame takes its snapshot
  // in the serve cycle, unless the active weight changed since the previous
  // snapshot slot of a frame mode. The configuration is read one slot or more
  // after the frame boundary that applied it.
  longint hold_from;

  function automatic void track_snapshots(longint cycle);
    bit frame_mode;
    if (active_cfg_i.weight !== last_weight) weight_changed = 1;
    last_weight = active_cfg_i.weight;
    if (slot_start_i !== 1'b1) return;
    if (frame_start_i === 1'b1) begin
      frame_known = 1;
      frame_slot  = 0;
      return;
    end
    if (!frame_known) return;
    frame_slot++;
    frame_mode = active_cfg_i.mode == 2'(MODE_GREEDY) || active_cfg_i.mode == 2'(MODE_ITERATIVE);
    if (!active_cfg_i.enable || !frame_mode) return;
    if (frame_slot != int'(active_cfg_i.frame_len) - int'(active_cfg_i.lookahead)) return;
    if (active_cfg_i.mode == 2'(MODE_GREEDY) && !weight_changed) begin
      snapshots.push_back(cycle + 1);
      hold_from = cycle + 2;
      if (log.on) log.snapshots_seen++;
    end
    weight_changed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Flag window
  // ---------------------------------------------------------------------------

  function automatic int snapshots_between(longint from_cycle, longint to_cycle);
    int count;
    count = 0;
    foreach (snapshots[k]) count += int'(snapshots[k] >= from_cycle && snapshots[k] < to_cycle);
    return count;
  endfunction

  function automatic longint window_for(int counted);
    return longint'(log.d_flag) + longint'(log.d_snap) * longint'((counted > 1) ? counted - 1 : 0);
  endfunction

  // Latest setting of a flag whose condition began in cycle since, as far as
  // the snapshots seen so far decide it. A snapshot counts from SNAP_REACH
  // cycles before the boundary until the cycle before the setting.
  function automatic longint flag_due(longint since);
    longint due_cycle;
    longint next_due;
    due_cycle = since + longint'(log.d_flag);
    forever begin
      next_due = since + window_for(snapshots_between(since - SNAP_REACH, due_cycle));
      if (next_due <= due_cycle) return due_cycle;
      due_cycle = next_due;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Key comparison
  // ---------------------------------------------------------------------------
  // The key of cycle c shows the state after the updates of cycle c - 1, so a
  // flag first shown in cycle c was set in cycle c - 1 and needs its
  // condition in the slot of that cycle. A flag whose condition begins at the
  // boundary in cycle B is set in cycle B + D_FLAG at the latest and is shown
  // from cycle B + D_FLAG + 1.
  function automatic void observe(int i, int j, int flag, bit shown, bit visible, longint cycle,
                                  int slot);
    longint set_cycle;
    set_cycle = cycle - 1;
    if (!visible) begin
      if (state[i][j][flag] == FLAG_PENDING) begin
        state[i][j][flag] = FLAG_HIDDEN;
        log.unobserved[flag]++;
      end
      return;
    end
    if (shown) begin
      if (state[i][j][flag] == FLAG_SET) return;
      if (!condition(i, j, flag, slot))
        $fatal(
            1,
            "cycle %0d: %s of VOQ (%0d,%0d) set before its condition holds",
            cycle,
            flag_name(
                flag
            ),
            i,
            j
        );
      if (state[i][j][flag] == FLAG_PENDING) begin
        int counted;
        counted = snapshots_between(since[i][j][flag] - SNAP_REACH, set_cycle);
        log.record(flag, set_cycle - since[i][j][flag], window_for(counted), counted, i, j,
                   since[i][j][flag]);
      end
      state[i][j][flag] = FLAG_SET;
      return;
    end
    case (state[i][j][flag])
      FLAG_SET:
      $fatal(
          1,
          "cycle %0d: %s of VOQ (%0d,%0d) cleared with its stamp unchanged",
          cycle,
          flag_name(
              flag
          ),
          i,
          j
      );
      FLAG_PENDING: begin
        if (set_cycle >= due[i][j][flag] && !late_noted[i][j][flag]) begin
          due[i][j][flag] = flag_due(since[i][j][flag]);
          if (set_cycle >= due[i][j][flag]) begin
            late_noted[i][j][flag] = 1;
            log.note_late(flag, i, j, since[i][j][flag], cycle);
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void compare_keys(longint cycle, int slot);
    rz_pkg::rz_key_t key;
    bit              nonempty;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        key = key_i[i][j];
        nonempty = occupancy[i][j] > 0;
        if (key.nonempty !== nonempty)
          $fatal(
              1,
              "cycle %0d: key of VOQ (%0d,%0d) nonempty %b, %0d cells by the reports",
              cycle,
              i,
              j,
              key.nonempty,
              occupancy[i][j]
          );
        if (!nonempty) continue;
        observe(i, j, FLAG_URGENT, key.urgent, 1'b1, cycle, slot);
        observe(i, j, FLAG_SS_SAT, key.saturated, key.urgent, cycle, slot);
        observe(i, j, FLAG_HS_SAT, key.saturated, !key.urgent && key.by_stamp, cycle, slot);
      end
    end
  endfunction

  // Flags whose condition starts with the slot that begins in this cycle
  function automatic void open_windows(longint cycle, int slot);
    int urgent_opened;
    for (int i = 0; i < N_PORTS; i++) begin
      urgent_opened = 0;
      for (int j = 0; j < N_PORTS; j++) begin
        if (occupancy[i][j] == 0) continue;
        for (int f = 0; f < FLAG_COUNT; f++) begin
          if (state[i][j][f] != FLAG_CLEAR || !condition(i, j, f, slot)) continue;
          state[i][j][f] = FLAG_PENDING;
          since[i][j][f] = cycle;
          due[i][j][f] = cycle + longint'(log.d_flag);
          late_noted[i][j][f] = 0;
          log.opened[f]++;
          urgent_opened += int'(f == FLAG_URGENT);
        end
      end
      if (cycle == log.mark_cycle && urgent_opened > log.due_together)
        log.due_together = urgent_opened;
    end
  endfunction

  function automatic int open_count();
    int total;
    total = 0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        for (int f = 0; f < FLAG_COUNT; f++) total += int'(state[i][j][f] == FLAG_PENDING);
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshot hold
  // ---------------------------------------------------------------------------
  // The hold starts in cycle S + 1 and blocks every input, so it is seen at
  // the ports as the run of cycles from S + 1 in which every tready is low.
  // The first cycle with any tready high ends it. The sorter has drained by
  // then, so no backlog can be at its limit and every tready must be high in
  // that cycle. No flag is set in a cycle of the run.
  //
  // An input refused in cycle S has a full backlog. One entry drains per
  // cycle, so the hold then covers at least BACKLOG_LIMIT - 1 cycles.
  longint                                     hold_last;
  int                                         hold_least;
  logic            [N_PORTS-1:0]              tready_before;
  rz_pkg::rz_key_t [N_PORTS-1:0][N_PORTS-1:0] hold_keys;

  function automatic void check_hold_flags(longint cycle);
    rz_pkg::rz_key_t earlier;
    rz_pkg::rz_key_t later;
    int              flag;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        earlier = hold_keys[i][j];
        later   = key_i[i][j];
        if (!earlier.nonempty || !later.nonempty) continue;
        flag = -1;
        if (!earlier.urgent && later.urgent) flag = FLAG_URGENT;
        else if (!earlier.saturated && later.saturated && earlier.urgent && later.urgent)
          flag = FLAG_SS_SAT;
        else if (!earlier.saturated && later.saturated && !earlier.urgent && !later.urgent &&
                 earlier.by_stamp && later.by_stamp)
          flag = FLAG_HS_SAT;
        if (flag >= 0)
          $fatal(
              1,
              "cycle %0d: %s of VOQ (%0d,%0d) set in cycle %0d, inside the snapshot hold from cycle %0d",
              cycle,
              flag_name(
                  flag
              ),
              i,
              j,
              hold_last,
              hold_from
          );
      end
    end
  endfunction

  function automatic void end_hold(longint cycle);
    longint length;
    length = cycle - hold_from;
    if (tready_i !== '1)
      $fatal(
          1,
          "cycle %0d: snapshot hold from cycle %0d ended, inputs 0x%0h still refused",
          cycle,
          hold_from,
          ~tready_i
      );
    if (length < hold_least)
      $fatal(
          1,
          "cycle %0d: snapshot hold from cycle %0d ended after %0d cycles, a backlog was full in S",
          cycle,
          hold_from,
          length
      );
    log.holds_ended++;
    if (log.hold_shortest < 0 || length < log.hold_shortest) log.hold_shortest = length;
    if (length > log.hold_longest) log.hold_longest = length;
  endfunction

  function automatic void track_hold(longint cycle);
    bit in_hold;
    if (hold_last == cycle - 1) begin
      check_hold_flags(cycle);
      log.hold_checks++;
    end
    if ((shared.greedy_hold_from == cycle) != (hold_from == cycle))
      $fatal(
          1,
          "cycle %0d: snapshot hold start differs, time base check %0d, flag monitor %0d",
          cycle,
          shared.greedy_hold_from,
          hold_from
      );

    in_hold = 0;
    if (cycle == hold_from) begin
      log.holds_checked++;
      hold_least = (tready_before !== '1) ? BACKLOG_LIMIT - 1 : 1;
      if (tready_before !== '1) log.holds_after_full++;
      if (tready_i !== '0)
        $fatal(
            1,
            "cycle %0d: inputs 0x%0h ready in the first cycle of the snapshot hold",
            cycle,
            tready_i
        );
      in_hold = 1;
    end else if (hold_last == cycle - 1) begin
      if (tready_i !== '0) end_hold(cycle);
      else if (cycle - hold_from >= HOLD_LIMIT)
        $fatal(
            1,
            "cycle %0d: snapshot hold from cycle %0d lasts over %0d cycles",
            cycle,
            hold_from,
            HOLD_LIMIT
        );
      else in_hold = 1;
    end

    tready_before = tready_i;
    if (!in_hold) return;
    hold_keys = key_i;
    hold_last = cycle;
    if (log.window_on) log.hold_cycles++;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked tracking
  // ---------------------------------------------------------------------------
  initial begin
    log = flag_log();
    shared = env();
    tracking = 0;
    hold_from = -1;
    hold_last = -1;
    tready_before = '0;
    clear_all();
    clear_time_base();
  end

  final begin
    $display(
        "flag monitor: %0d snapshot holds, %0d ended, %0d to %0d cycles, %0d after a full backlog",
        log.holds_checked, log.holds_ended, log.hold_shortest, log.hold_longest,
        log.holds_after_full);
  end

  always @(posedge clk_i) begin
    longint cycle;
    int     slot_before;
    cycle = now() - 1;
    if (!log.on) begin
      if (tracking) clear_all();
      tracking = 0;
    end else if (rst_ni !== 1'b1) begin
      tracking = 1;
      clear_all();
    end else begin
      tracking = 1;
      if (held_valid) apply_cycle(grant_valid_i);
      slot_before = slot_now;
      if (slot_known) compare_keys(cycle, slot_before);
      if (slot_start_i === 1'b1) begin
        slot_now = int'(slot_count_i);
        slot_known = 1;
        log.boundary_cycle = cycle;
        log.slot_number = slot_now;
        open_windows(cycle, slot_now);
      end
      if (cycle == log.mark_cycle) log.open_at_mark = open_count();
      if (log.window_on) begin
        log.window_cycles++;
        if (backlog_full_i === '1) log.all_full_cycles++;
        if (|backlog_full_i) log.any_full_cycles++;
      end
      held_valid  = slot_known;
      held_taken  = tvalid_i & tready_i;
      held_data   = tdata_i;
      held_resync = resync_i;
      held_slot   = slot_now;
    end

    // Time base and hold, in every test
    if (rst_ni !== 1'b1) begin
      clear_time_base();
      hold_from = -1;
      hold_last = -1;
    end else begin
      track_snapshots(cycle);
      track_hold(cycle);
    end
  end

endmodule

// The key bus is reached by name inside the block, so the monitor is bound
// to the testbench top rather than connected there. A netlist has no key
// bus, so the gate-level build leaves the monitor out.
`ifndef GATE_LEVEL
bind tb_rz_top rz_tb_flag_monitor #(
    .N_PORTS(N_PORTS)
) u_flag_monitor (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .tvalid_i      (s_rep_tvalid),
    .tready_i      (s_rep_tready),
    .tdata_i       (s_rep_tdata),
    .resync_i      (rep_resync),
    .grant_valid_i (grant_valid),
    .grant_port_i  (grant_port),
    .slot_start_i  (slot_start),
    .slot_count_i  (slot_count),
    .frame_start_i (frame_start),
    .active_cfg_i  (active_cfg),
    .key_i         (u_dut.key_bus.key),
    .backlog_full_i(u_dut.key_bus.backlog_full)
);
`endif
