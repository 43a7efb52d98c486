// =============================================================================
// rz_tb_fabric.sv : Fabric driver model with crossing checks
// =============================================================================

module rz_tb_fabric
  import rz_tb_pkg::*;
#(
    parameter  int N_PORTS = 16,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_start_i,
    input cfg_t active_cfg_i,

    // Command and acknowledgment channels
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  logic [  N_PORTS-1:0]             conn_valid_i,
    input  logic [  N_PORTS-1:0][PORT_W-1:0] conn_output_i,
    input  logic [  N_PORTS-1:0]             in_mask_i,
    input  logic [  N_PORTS-1:0]             out_mask_i,
    input  logic [CMD_TAG_W-1:0]             tag_i,
    output logic                             ack_valid_o,
    output logic [CMD_TAG_W-1:0]             ack_tag_o,

    // Cells sent by the line cards
    input logic [N_PORTS-1:0]             send_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] send_port_i
);

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Types and state
  // ---------------------------------------------------------------------------
  typedef struct {
    int     tag;
    longint serial;
    longint accept_cycle;
    int     boundaries;
  } outstanding_t;

  typedef struct {
    int     tag;
    longint serial;
    int     boundaries_left;
    int     offset_left;
    bit     lost;
  } plan_t;

  outstanding_t outstanding            [      $];
  plan_t        plans                  [      $];
  bit           ignoring;
  longint       start_accept_cycle;
  longint       resend_cycle;
  longint       resend_seen;
  longint       serial_next;
  bit           serial_done            [longint];

  // Connection state kept from accepted commands
  bit           phys_valid             [N_PORTS];
  int           phys_output            [N_PORTS];
  longint       in_serial              [N_PORTS];
  longint       in_accept_abs          [N_PORTS];
  int           in_guard               [N_PORTS];
  longint       out_serial             [N_PORTS];
  longint       out_accept_abs         [N_PORTS];
  int           out_guard              [N_PORTS];

  // Crossings of the current and the next slot
  bit           cross_now_valid        [N_PORTS];
  int           cross_now_port         [N_PORTS];
  bit           cross_next_valid       [N_PORTS];
  int           cross_next_port        [N_PORTS];

  longint       abs_slot;
  int           boundaries_without_ack;
  bit           timeout_armed;
  rz_tb_rng     rng;
  rz_tb_env     shared;

  initial begin
    shared = env();
    ignoring = 1;
    start_accept_cycle = -1;
    resend_cycle = -1;
    resend_seen = -1;
    serial_next = 0;
    abs_slot = 0;
    boundaries_without_ack = 0;
    timeout_armed = 1;
    cmd_ready_o = 1'b1;
    ack_valid_o = 1'b0;
    ack_tag_o = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      phys_valid[i] = 0;
      phys_output[i] = 0;
      in_serial[i] = -1;
      out_serial[i] = -1;
      cross_now_valid[i] = 0;
      cross_next_valid[i] = 0;
    end
  end

  function automatic int guard_now();
    return int'(active_cfg_i.guard_len);
  endfunction

  function automatic int release_boundaries();
    return (guard_now() - 1 > 1) ? guard_now() - 1 : 1;
  endfunction

  // A port reconfigures from acceptance through slot a + L - 1 and until its
  // acknowledgment. A lower L written later shortens the window.
  function automatic bit reconfiguring(longint serial, longint accept_abs, int guard);
    int effective;
    if (serial < 0) return 0;
    effective = (guard < guard_now()) ? guard : guard_now();
    if (abs_slot <= accept_abs + effective - 1) return 1;
    return !serial_done.exists(serial);
  endfunction

  // Lateness counts only while some port still waits on that command
  function automatic bit still_recorded(longint serial);
    for (int i = 0; i < N_PORTS; i++) begin
      if (in_serial[i] == serial || out_serial[i] == serial) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_outstanding(int tag);
    foreach (outstanding[k]) if (outstanding[k].tag == tag) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Acknowledgment seen on the channel
  // ---------------------------------------------------------------------------
  function automatic void observe_ack(int tag, longint cycle);
    int position;
    if (ignoring) return;
    position = -1;
    foreach (outstanding[k]) begin
      if (outstanding[k].tag == tag && position < 0) position = k;
    end
    if (position < 0) begin
      shared.expect_error(ERR_BAD_ACK);
      return;
    end
    if (position > 0) shared.expect_error(ERR_SKIPPED_ACK, position);
    if (outstanding[position].boundaries >= release_boundaries() && still_recorded(
            outstanding[position].serial
        ))
      shared.expect_error(ERR_LATE_ACK);
    shared.valid_acks++;
    boundaries_without_ack = 0;
    timeout_armed = 1;
    for (int k = 0; k <= position; k++) void'(outstanding.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Accepted command
  // ---------------------------------------------------------------------------
  function automatic void check_command();
    bit new_valid[N_PORTS];
    int new_output[N_PORTS];
    int owner[N_PORTS];
    for (int i = 0; i < N_PORTS; i++) begin
      owner[i] = -1;
      if (in_mask_i[i]) begin
        new_valid[i]  = conn_valid_i[i];
        new_output[i] = int'(conn_output_i[i]);
        if (phys_valid[i] && !out_mask_i[phys_output[i]])
          $fatal(
              1,
              "fabric: input %0d changes but its old output %0d is not in out_mask",
              i,
              phys_output[i]
          );
        if (new_valid[i] && !out_mask_i[new_output[i]])
          $fatal(
              1, "fabric: input %0d moves to output %0d, which is not in out_mask", i, new_output[i]
          );
      end else begin
        new_valid[i]  = phys_valid[i];
        new_output[i] = phys_output[i];
        if (conn_valid_i[i] != phys_valid[i] ||
            (phys_valid[i] && int'(conn_output_i[i]) != phys_output[i]))
          $fatal(
              1,
              "fabric: unmasked input %0d carries map %0d:%0d, fabric holds %0d:%0d",
              i,
              conn_valid_i[i],
              conn_output_i[i],
              phys_valid[i],
              phys_output[i]
          );
        if (phys_valid[i] && out_mask_i[phys_output[i]])
          $fatal(1, "fabric: output %0d changes under unmasked input %0d", phys_output[i], i);
      end
    end
    for (int i = 0; i < N_PORTS; i++) begin
      if (new_valid[i]) begin
        if (owner[new_output[i]] >= 0)
          $fatal(
              1,
              "fabric: inputs %0d and %0d both connect to output %0d",
              owner[new_output[i]],
              i,
              new_output[i]
          );
        owner[new_output[i]] = i;
      end
    end
  endfunction

  function automatic void accept_command(longint cycle);
    plan_t        plan;
    outstanding_t entry;
    int           delay;
    check_command();
    if (outstanding.size() == 0) boundaries_without_ack = 0;
    if (ignoring) start_accept_cycle = cycle;
    ignoring = 0;
    shared.commands_accepted++;
    shared.commands_since_reset++;
    shared.last_accept_cycle = cycle;
    for (int i = 0; i < N_PORTS; i++) begin
      shared.last_in_mask[i]  = in_mask_i[i];
      shared.last_out_mask[i] = out_mask_i[i];
    end

    entry.tag = int'(tag_i);
    entry.serial = serial_next;
    entry.accept_cycle = cycle;
    entry.boundaries = 0;
    outstanding.push_back(entry);

    for (int i = 0; i < N_PORTS; i++) begin
      if (in_mask_i[i]) begin
        phys_valid[i] = conn_valid_i[i];
        phys_output[i] = int'(conn_output_i[i]);
        in_serial[i] = serial_next;
        in_accept_abs[i] = abs_slot;
        in_guard[i] = guard_now();
      end
      if (out_mask_i[i]) begin
        out_serial[i] = serial_next;
        out_accept_abs[i] = abs_slot;
        out_guard[i] = guard_now();
      end
    end

    // Acknowledgment plan
    plan.tag = int'(tag_i);
    plan.serial = serial_next;
    plan.offset_left = (shared.ack_offset < 1) ? 1 : shared.ack_offset;
    plan.lost = 0;
    if (shared.late_count > 0) begin
      shared.late_count--;
      delay = release_boundaries() + shared.late_extra;
    end else begin
      delay = rng.range(shared.ack_delay_min, shared.ack_delay_max);
    end
    if (shared.lose_all || shared.lose_count > 0) begin
      if (shared.lose_count > 0) shared.lose_count--;
      plan.lost = 1;
    end
    plan.boundaries_left = delay;
    plans.push_back(plan);
    serial_next++;
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing check
  // ---------------------------------------------------------------------------
  function automatic void check_crossings(longint cycle);
    int j;
    for (int i = 0; i < N_PORTS; i++) begin
      if (!cross_now_valid[i]) continue;
      j = cross_now_port[i];
      if (!phys_valid[i] || phys_output[i] != j)
        $fatal(
            1,
            "fabric: cycle %0d cell %0d->%0d crosses but the fabric connects %0d to %0s",
            cycle,
            i,
            j,
            i,
            phys_valid[i] ? $sformatf(
                "%0d", phys_output[i]
            ) : "nothing"
        );
      if (reconfiguring(in_serial[i], in_accept_abs[i], in_guard[i]))
        $fatal(
            1,
            "fabric: cycle %0d cell %0d->%0d crosses while input %0d reconfigures",
            cycle,
            i,
            j,
            i
        );
      if (reconfiguring(out_serial[j], out_accept_abs[j], out_guard[j]))
        $fatal(
            1,
            "fabric: cycle %0d cell %0d->%0d crosses while output %0d reconfigures",
            cycle,
            i,
            j,
            j
        );
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked behaviour
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint cycle;
    bit     fire;
    int     fire_tag;
    int     bogus_tag;
    bit     resend_now;
    cycle = now() - 1;
    if (rng == null) rng = new(stream_seed(shared.seed, 1000));

    if (rst_ni !== 1'b1) begin
      // The block forgets its commands; the fabric keeps its connections
      outstanding.delete();
      foreach (plans[k]) serial_done[plans[k].serial] = 1;
      plans.delete();
      ignoring = 1;
      start_accept_cycle = -1;
      resend_cycle = -1;
      resend_seen = shared.resend_write_cycle;
      boundaries_without_ack = 0;
      timeout_armed = 1;
      shared.commands_since_reset = 0;
      shared.commands_accepted = 0;
      shared.valid_acks = 0;
    end

    // Slot boundary
    if (slot_start_i === 1'b1 && cycle > 0) begin
      abs_slot++;
      for (int i = 0; i < N_PORTS; i++) begin
        cross_now_valid[i]  = cross_next_valid[i];
        cross_now_port[i]   = cross_next_port[i];
        cross_next_valid[i] = 0;
      end
      foreach (plans[k]) if (plans[k].boundaries_left > 0) plans[k].boundaries_left--;
      foreach (outstanding[k]) outstanding[k].boundaries++;
      if (outstanding.size() > 0) begin
        boundaries_without_ack++;
        if (timeout_armed && boundaries_without_ack >= int'(active_cfg_i.ack_timeout)) begin
          shared.expect_error(ERR_ACK_TIMEOUT);
          timeout_armed = 0;
        end
      end
    end

    // A RESEND write marks the first boundary after its cycle. One that
    // completes before the start command is accepted is dropped (section 10.4).
    if (shared.resend_write_cycle != resend_seen && rst_ni === 1'b1) begin
      resend_seen  = shared.resend_write_cycle;
      resend_cycle = resend_seen;
    end
    resend_now = 0;
    if (resend_cycle >= 0 && cycle > resend_cycle && slot_start_i === 1'b1 && rst_ni === 1'b1) begin
      resend_now   = !ignoring && resend_cycle >= start_accept_cycle;
      resend_cycle = -1;
    end

    // Acknowledgment, then resend, then command, in the same cycle. A resend
    // retires every outstanding command without an acknowledgment and arms
    // the timeout again.
    if (ack_valid_o === 1'b1 && rst_ni === 1'b1) observe_ack(int'(ack_tag_o), cycle);
    if (resend_now) begin
      outstanding.delete();
      boundaries_without_ack = 0;
      timeout_armed = 1;
    end
    if (cmd_valid_i === 1'b1 && cmd_ready_o === 1'b1 && rst_ni === 1'b1) accept_command(cycle);

    // Cells sent in this slot cross in the next one
    for (int i = 0; i < N_PORTS; i++) begin
      if (send_valid_i[i] === 1'b1) begin
        cross_next_valid[i] = 1;
        cross_next_port[i]  = int'(send_port_i[i]);
      end
    end
    check_crossings(cycle);

    // Acknowledgment of the next cycle
    fire = 0;
    fire_tag = 0;
    if (plans.size() > 0 && plans[0].boundaries_left == 0) begin
      if (plans[0].offset_left > 1) begin
        plans[0].offset_left--;
      end else begin
        serial_done[plans[0].serial] = 1;
        if (!plans[0].lost) begin
          fire = 1;
          fire_tag = plans[0].tag;
        end
        void'(plans.pop_front());
      end
    end
    if (!fire && shared.bogus_count > 0 && rst_ni === 1'b1) begin
      bogus_tag = (outstanding.size() > 0) ? outstanding[$].tag + 32 : 17;
      bogus_tag = bogus_tag % TAG_COUNT;
      while (is_outstanding(bogus_tag)) bogus_tag = (bogus_tag + 1) % TAG_COUNT;
      fire = 1;
      fire_tag = bogus_tag;
      shared.bogus_count--;
    end
    if (shared.stray_ack_cycles.size() > 0 && shared.stray_ack_cycles[0] == cycle + 1) begin
      void'(shared.stray_ack_cycles.pop_front());
      if (!fire) begin
        fire = 1;
        fire_tag = 0;
      end
    end
    ack_valid_o <= fire;
    ack_tag_o   <= CMD_TAG_W'(fire_tag);

    // Ready of the next cycle
    if (shared.force_ready_low) cmd_ready_o <= 1'b0;
    else if (shared.ready_stall_percent > 0)
      cmd_ready_o <= !rng.percent(shared.ready_stall_percent);
    else cmd_ready_o <= 1'b1;

    // Published state
    shared.acks_planned = plans.size();
    for (int i = 0; i < N_PORTS; i++) begin
      shared.phys_valid[i]  = phys_valid[i];
      shared.phys_output[i] = phys_output[i];
    end
  end

endmodule
