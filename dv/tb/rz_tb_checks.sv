// =============================================================================
// rz_tb_checks.sv : Port invariants, register model and wait bound
// =============================================================================

module rz_tb_checks
  import rz_tb_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic [REG_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [          31:0] prdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i,

    // Reports
    input logic [N_PORTS-1:0]               tvalid_i,
    input logic [N_PORTS-1:0]               tready_i,
    input logic [N_PORTS-1:0][REPORT_W-1:0] tdata_i,
    input logic [N_PORTS-1:0]               resync_i,

    // Grants and time base
    input logic [N_PORTS-1:0]             grant_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] grant_port_i,
    input logic                           slot_start_i,
    input logic [ SLOT_W-1:0]             slot_count_i,
    input logic                           frame_start_i,

    // Fabric
    input logic                             cmd_valid_i,
    input logic                             cmd_ready_i,
    input logic [  N_PORTS-1:0]             conn_valid_i,
    input logic [  N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input logic [  N_PORTS-1:0]             in_mask_i,
    input logic [  N_PORTS-1:0]             out_mask_i,
    input logic [CMD_TAG_W-1:0]             cmd_tag_i,
    input logic                             irq_i,

    // Line-card views
    input int visible_i    [N_PORTS][N_PORTS],
    input int held_i       [N_PORTS][N_PORTS],
    input int explainable_i[N_PORTS][N_PORTS],

    output cfg_t active_cfg_o
);

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  cfg_t                                 shadow;
  cfg_t                                 active;
  longint                               enable_cycle;
  bit                                   frame_pending;
  bit                                   cfg_armed;
  bit                                   pending_valid;
  cfg_t                                 pending_cfg;
  longint                               pending_cycle;
  bit                                   weight_changed;

  // ---------------------------------------------------------------------------
  // Time base state
  // ---------------------------------------------------------------------------
  bit                                   in_reset;
  longint                               reset_cycle;
  longint                               run_cycle;
  bit                                   first_boundary_due;
  int                                   first_boundary_offset;
  longint                               last_boundary;
  longint                               due_low;
  longint                               due_high;
  logic     [   SLOT_W-1:0]             slot_value;
  longint                               abs_slot;
  int                                   boundaries_in_frame;
  int                                   frame_len_now;
  longint                               last_frame_cycle;
  longint                               last_frame_abs;
  bit                                   frames_running;

  int                                   cell_fd;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic                                 cmd_waiting;
  logic     [  N_PORTS-1:0]             held_conn_valid;
  logic     [  N_PORTS-1:0][PORT_W-1:0] held_conn_output;
  logic     [  N_PORTS-1:0]             held_in_mask;
  logic     [  N_PORTS-1:0]             held_out_mask;
  logic     [CMD_TAG_W-1:0]             held_tag;
  int                                   next_tag;
  logic     [  N_PORTS-1:0]             resync_last;
  logic     [  N_PORTS-1:0]             resync_taken_last;
  longint                               granted_slot           [N_PORTS];
  bit                                   enabled_at_boundary;
  bit                                   enabled_after_boundary;

  rz_tb_env                             shared;

  assign active_cfg_o = active;

  initial begin
    shared = env();
    shadow = cfg_reset_value();
    active = cfg_reset_value();
    enable_cycle = -1;
    frame_pending = 0;
    cfg_armed = 1;
    pending_valid = 0;
    pending_cycle = -1;
    weight_changed = 0;
    in_reset = 0;
    reset_cycle = -1;
    run_cycle = -1;
    first_boundary_due = 0;
    first_boundary_offset = -1;
    last_boundary = -1;
    due_low = -1;
    due_high = -1;
    slot_value = '0;
    abs_slot = 0;
    boundaries_in_frame = 0;
    frame_len_now = 0;
    last_frame_cycle = -1;
    last_frame_abs = -1;
    frames_running = 0;
    cell_fd = 0;
    cmd_waiting = 0;
    next_tag = 0;
    resync_last = '0;
    resync_taken_last = '0;
    enabled_at_boundary = 0;
    enabled_after_boundary = 0;
    for (int i = 0; i < N_PORTS; i++) granted_slot[i] = -1;
  end

  function automatic void open_cell_file(string path);
    cell_fd = $fopen(path, "w");
    if (cell_fd == 0) $fatal(1, "cannot open cell file %s", path);
  endfunction

  function automatic void close_cell_file();
    if (cell_fd != 0) $fclose(cell_fd);
    cell_fd = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes and frame boundaries
  // ---------------------------------------------------------------------------
  // New active set, in use from the cycle after this one
  function automatic void make_active(cfg_t cfg, longint cycle);
    bit was_enabled;
    int length;
    was_enabled = active.enable;
    if (cfg.slot_len != active.slot_len && slot_start_i !== 1'b1 && last_boundary >= 0) begin
      // A running slot ends once it has lasted the new length. When it already
      // has, the cycle of its end is accepted within two cycles.
      length = int'(cfg.slot_len);
      if (last_boundary + length > cycle + 1) begin
        due_low  = last_boundary + length;
        due_high = due_low;
      end else begin
        due_low  = cycle + 1;
        due_high = cycle + 3;
      end
    end
    if (cfg.weight != active.weight) weight_changed = 1;
    active = cfg;
    if (!was_enabled && active.enable) begin
      enable_cycle  = cycle + 1;
      frame_pending = 1;
    end
  endfunction

  // A failing check raises an error only once after each shadow write
  function automatic bit check_shadow();
    if (cfg_legal(shadow, N_PORTS)) return 1;
    if (cfg_armed) shared.expect_error(ERR_CFG);
    cfg_armed = 0;
    return 0;
  endfunction

  // Writes while disabled become active two cycles after they complete. At a
  // frame boundary the shadows written before it become active a cycle later.
  function automatic void observe_config(longint cycle);
    bit enabled_now;
    enabled_now = active.enable;
    if (pending_valid && cycle + 1 == pending_cycle) begin
      make_active(pending_cfg, cycle);
      pending_valid = 0;
    end
    if (frame_start_i === 1'b1 && slot_start_i === 1'b1 && enabled_now) begin
      if (check_shadow()) make_active(shadow, cycle);
    end

    // The active set of the next cycle decides, so a write that completes in
    // the boundary cycle that clears ENABLE is checked at once
    if (psel_i && penable_i && pready_i && pwrite_i && is_shadow_addr(paddr_i)) begin
      shadow = cfg_write(shadow, paddr_i, pwdata_i, pstrb_i);
      cfg_armed = 1;
      if (!active.enable && check_shadow()) begin
        pending_valid = 1;
        pending_cfg   = shadow;
        pending_cycle = cycle + 2;
      end
    end
    if (psel_i && penable_i && pready_i && pwrite_i && paddr_i == REG_COMMAND && pstrb_i[0] &&
        pwdata_i[0])
      shared.resend_cycles.push_back(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot and frame timing
  // ---------------------------------------------------------------------------
  function automatic void check_time_base(longint cycle, bit enabled_at_boundary);
    int length;
    bit expect_frame;
    bit either;

    if (frame_start_i === 1'b1 && slot_start_i !== 1'b1)
      $fatal(1, "cycle %0d: frame_start_o without slot_start_o", cycle);
    if (slot_start_i !== 1'b1) begin
      if (last_boundary >= 0 && slot_count_i !== slot_value)
        $fatal(
            1,
            "cycle %0d: slot_count_o changed inside a slot (%0d to %0d)",
            cycle,
            slot_value,
            slot_count_i
        );
      return;
    end

    // Slot number and length
    if (first_boundary_due) begin
      first_boundary_due = 0;
      first_boundary_offset = int'(cycle - run_cycle);
      if (first_boundary_offset != 1)
        $fatal(
            1,
            "cycle %0d: first slot boundary %0d cycles after the first cycle out of reset",
            cycle,
            first_boundary_offset
        );
      if (slot_count_i !== '0)
        $fatal(1, "cycle %0d: first slot number is %0d", cycle, slot_count_i);
    end else if (last_boundary >= 0) begin
      if (slot_count_i !== slot_value + 1'b1)
        $fatal(1, "cycle %0d: slot number %0d follows %0d", cycle, slot_count_i, slot_value);
      if (cycle < due_low || cycle > due_high)
        $fatal(
            1,
            "cycle %0d: slot boundary, expected in cycle %0d (slot from cycle %0d)",
            cycle,
            due_low,
            last_boundary
        );
    end
    slot_value = slot_count_i;
    abs_slot++;

    // Frame boundary
    boundaries_in_frame++;
    either = 0;
    if (frame_pending && cycle < enable_cycle) begin
      // An ENABLE written in the last cycle of a slot is active only from
      // the cycle after this boundary, so the frame starts one slot later
      expect_frame = 0;
    end else if (frame_pending) begin
      expect_frame = 1;
      either = (cycle == enable_cycle);
    end else begin
      expect_frame = enabled_at_boundary && frame_len_now > 0 &&
          boundaries_in_frame >= frame_len_now;
    end
    if (either) begin
      if (frame_start_i === 1'b1) frame_pending = 0;
    end else if (expect_frame != (frame_start_i === 1'b1)) begin
      $fatal(1, "cycle %0d: frame_start_o is %0b, expected %0b (slot %0d of frame length %0d)",
             cycle, frame_start_i, expect_frame, boundaries_in_frame, frame_len_now);
    end
    if (frame_start_i === 1'b1) begin
      frame_pending = 0;
      boundaries_in_frame = 0;
      last_frame_cycle = cycle;
      last_frame_abs = abs_slot;
      shared.frames_seen++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Snapshot slots
  // ---------------------------------------------------------------------------
  // A weight change since the last snapshot slot of a frame mode skips the
  // greedy snapshot, and a skipped snapshot has no hold. Called at a slot
  // boundary once the set of the new slot is active.
  function automatic void note_snapshot_slot(longint cycle, bit enabled_before);
    if (!enabled_before) frames_running = 0;
    if (frame_start_i === 1'b1) frames_running = active.enable;
    if (!active.enable || !frames_running || active.mode == 2'(MODE_ASYNC)) return;
    if (boundaries_in_frame != frame_len_now - int'(active.lookahead)) return;
    if (active.mode == 2'(MODE_GREEDY) && !weight_changed) shared.greedy_hold_from = cycle + 2;
    weight_changed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  function automatic void check_grants(longint cycle, bit enabled_recently);
    int j;
    for (int i = 0; i < N_PORTS; i++) begin
      if (grant_valid_i[i] !== 1'b1) continue;
      j = int'(grant_port_i[i]);
      if (cycle != last_boundary + 2)
        $fatal(
            1, "cycle %0d: grant to input %0d outside cycle B+2 (B = %0d)", cycle, i, last_boundary
        );
      if (granted_slot[i] == abs_slot)
        $fatal(1, "cycle %0d: second grant to input %0d in one slot", cycle, i);
      if (!enabled_recently)
        $fatal(1, "cycle %0d: grant to input %0d while the scheduler is disabled", cycle, i);
      if (visible_i[i][j] <= 0)
        $fatal(1, "cycle %0d: grant %0d->%0d to a VOQ that was empty at the serve", cycle, i, j);
      if (held_i[i][j] <= 0 && explainable_i[i][j] <= 0)
        $fatal(
            1,
            "cycle %0d: grant %0d->%0d, line card holds no cell and no stale discard",
            cycle,
            i,
            j
        );
      granted_slot[i] = abs_slot;
      shared.grants_seen++;
      shared.grants_total++;
      shared.grants_per_input[i]++;
      if (shared.meas_from_abs >= 0 && abs_slot >= shared.meas_from_abs &&
          abs_slot < shared.meas_to_abs)
        shared.meas_grants++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fabric command channel
  // ---------------------------------------------------------------------------
  function automatic void check_command(longint cycle);
    if (cmd_waiting) begin
      if (cmd_valid_i !== 1'b1) $fatal(1, "cycle %0d: command withdrawn before ready", cycle);
      if (conn_valid_i !== held_conn_valid || conn_output_i !== held_conn_output ||
          in_mask_i !== held_in_mask || out_mask_i !== held_out_mask || cmd_tag_i !== held_tag)
        $fatal(1, "cycle %0d: command changed while waiting for ready", cycle);
    end else if (cmd_valid_i === 1'b1) begin
      if (slot_start_i !== 1'b1)
        $fatal(1, "cycle %0d: command presented outside a slot boundary", cycle);
      if (int'(cmd_tag_i) != next_tag)
        $fatal(1, "cycle %0d: command tag %0d, expected %0d", cycle, cmd_tag_i, next_tag);
    end
    if (cmd_valid_i === 1'b1 && cmd_ready_i === 1'b1) next_tag = (int'(cmd_tag_i) + 1) % TAG_COUNT;
    cmd_waiting = (cmd_valid_i === 1'b1) && (cmd_ready_i !== 1'b1);
    held_conn_valid = conn_valid_i;
    held_conn_output = conn_output_i;
    held_in_mask = in_mask_i;
    held_out_mask = out_mask_i;
    held_tag = cmd_tag_i;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values and resynchronization
  // ---------------------------------------------------------------------------
  function automatic void check_reset_outputs(longint cycle);
    if (tready_i !== '0) $fatal(1, "cycle %0d: s_rep_tready_o high in reset", cycle);
    if (cmd_valid_i !== 1'b0) $fatal(1, "cycle %0d: fab_cmd_valid_o high in reset", cycle);
    if (grant_valid_i !== '0) $fatal(1, "cycle %0d: grant_valid_o high in reset", cycle);
    if (slot_start_i !== 1'b0 || frame_start_i !== 1'b0)
      $fatal(1, "cycle %0d: slot or frame start in reset", cycle);
    if (irq_i !== 1'b0) $fatal(1, "cycle %0d: irq_o high in reset", cycle);
    if (prdata_i !== '0) $fatal(1, "cycle %0d: prdata_o not 0 in reset", cycle);
    if (resync_i !== '1) $fatal(1, "cycle %0d: rep_resync_o not all high in reset", cycle);
  endfunction

  function automatic void check_resync(longint cycle);
    logic [N_PORTS-1:0] taken;
    for (int i = 0; i < N_PORTS; i++) begin
      taken[i] = tvalid_i[i] === 1'b1 && tready_i[i] === 1'b1 && resync_i[i] === 1'b1 &&
          tdata_i[i][31:29] == KIND_RESYNC;
      if (resync_last[i] === 1'b1 && resync_taken_last[i] && resync_i[i] !== 1'b0)
        $fatal(1, "cycle %0d: rep_resync_o(%0d) still high after its resync report", cycle, i);
      if (resync_last[i] === 1'b1 && !resync_taken_last[i] && resync_i[i] !== 1'b1)
        $fatal(1, "cycle %0d: rep_resync_o(%0d) fell without a resync report", cycle, i);
      if (resync_last[i] === 1'b0 && resync_i[i] !== 1'b0)
        $fatal(1, "cycle %0d: rep_resync_o(%0d) rose outside reset", cycle, i);
    end
    resync_taken_last = taken;
  endfunction

  // ---------------------------------------------------------------------------
  // Finished cells: cell file, wait bound and delay
  // ---------------------------------------------------------------------------
  function automatic void consume_cells();
    cell_record_t record;
    longint       wait_slots;
    longint       limit;
    while (shared.finished_cells.size() > 0) begin
      record = shared.finished_cells.pop_front();
      if (cell_fd != 0) begin
        $fdisplay(cell_fd, "CELL %0d %0d %0d %0d %0d %0d %0d", record.input_port,
                  record.output_port, record.arrival_cycle, record.arrival_slot,
                  record.queue_position, record.grant_cycle, record.grant_slot);
      end
      shared.cells_written++;
      if (record.input_port == shared.watch_input && record.output_port == shared.watch_output)
        shared.watched_cells.push_back(record);
      wait_slots = (record.grant_abs >= 0) ? record.grant_abs - record.arrival_abs :
          abs_slot - record.arrival_abs;
      if (shared.bound_on && record.arrival_abs >= shared.bound_from_abs) begin
        limit = wait_bound(active, N_PORTS, record.queue_position);
        shared.bound_checked++;
        if (wait_slots > shared.bound_worst_wait || shared.bound_of_worst < 0 ||
            (wait_slots == shared.bound_worst_wait && limit < shared.bound_of_worst)) begin
          shared.bound_worst_wait = wait_slots;
          shared.bound_of_worst   = limit;
        end
        if (shared.bound_smallest < 0 || limit < shared.bound_smallest)
          shared.bound_smallest = limit;
        if (shared.bound_closest_limit < 0 ||
            wait_slots * shared.bound_closest_limit > shared.bound_closest_wait * limit) begin
          shared.bound_closest_wait  = wait_slots;
          shared.bound_closest_limit = limit;
        end
        if (wait_slots > limit)
          $fatal(
              1,
              "cell %0d->%0d arrived in slot %0d waited %0d slots, bound %0d (p = %0d)",
              record.input_port,
              record.output_port,
              record.arrival_slot,
              wait_slots,
              limit,
              record.queue_position
          );
      end
      if (shared.delay_from_abs >= 0 && record.arrival_abs >= shared.delay_from_abs &&
          record.arrival_abs < shared.delay_to_abs) begin
        if (record.grant_abs >= 0) begin
          shared.delay_sum += wait_slots;
          shared.delay_count++;
        end else begin
          shared.delay_ungranted++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked checks
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint cycle;
    bit     enabled_before;
    cycle = now() - 1;

    if (rst_ni !== 1'b1) begin
      if (!in_reset) begin
        in_reset = 1;
        reset_cycle = cycle;
      end else begin
        check_reset_outputs(cycle);
      end
      shadow = cfg_reset_value();
      active = cfg_reset_value();
      frame_pending = 0;
      cfg_armed = 1;
      pending_valid = 0;
      weight_changed = 0;
      frames_running = 0;
      shared.greedy_hold_from = -1;
      last_boundary = -1;
      boundaries_in_frame = 0;
      frame_len_now = 0;
      cmd_waiting = 0;
      next_tag = 0;
      resync_last = resync_i;
      resync_taken_last = '0;
      for (int i = 0; i < N_PORTS; i++) granted_slot[i] = -1;
      shared.grants_seen = 0;
      shared.frames_seen = 0;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        run_cycle = cycle;
        first_boundary_due = 1;
      end
      if (reset_cycle >= 0 && pready_i !== 1'b1) $fatal(1, "cycle %0d: pready_o low", cycle);

      enabled_before = active.enable;
      check_grants(cycle, enabled_at_boundary || enabled_after_boundary);
      observe_config(cycle);
      check_time_base(cycle, enabled_before);
      if (slot_start_i === 1'b1) begin
        enabled_at_boundary = enabled_before;
        enabled_after_boundary = active.enable;
        last_boundary = cycle;
        due_low = cycle + longint'(active.slot_len);
        due_high = due_low;
        if (frame_start_i === 1'b1) frame_len_now = int'(active.frame_len);
        note_snapshot_slot(cycle, enabled_before);
      end
      check_command(cycle);
      if (reset_cycle >= 0) check_resync(cycle);
      resync_last = resync_i;
    end
    consume_cells();

    // Published for the test
    shared.active_cfg = active;
    shared.shadow_cfg = shadow;
    shared.last_boundary = last_boundary;
    shared.last_frame_cycle = last_frame_cycle;
    shared.last_frame_abs = last_frame_abs;
    shared.abs_slot = abs_slot;
    shared.first_boundary_offset = first_boundary_offset;
  end

endmodule
