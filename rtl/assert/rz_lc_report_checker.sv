// =============================================================================
// rz_lc_report_checker.sv : assertions bound into rz_lc_report
// =============================================================================

module rz_lc_report_checker
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int CELLS     = 8192,
    localparam int OUTPUT_W  = $clog2(N_OUTPUTS),
    localparam int CNT_W     = $clog2(CELLS) + 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            m_rep_tvalid_o,
    input logic                            m_rep_tready_i,
    input logic [  TDATA_W-1:0]            m_rep_tdata_o,
    input logic                            rep_resync_i,
    input logic                            slot_start_i,
    input logic                            resync_owed,
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] unreported,
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] shadow_q,
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] queue_count,
    input logic                            head_event,
    input logic [ OUTPUT_W-1:0]            head_output
);

  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int HEAD_BOUND = 2 * N_OUTPUTS + 16;
  localparam int SLOTS = BOUND + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int AGE_W = $clog2(HEAD_BOUND + 2);
  localparam int MARKS = 3;

  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(unsigned'(HEAD_BOUND));

  // ---------------------------------------------------------------------------
  // Sampled history
  // ---------------------------------------------------------------------------
  rz_lc_report_t report;
  logic          slot_start_q;
  logic          slot_start_qq;
  logic          waiting_q;
  logic          presented;
  logic          count_accepted;
  logic          resync_accepted;
  logic          in_bound;

  assign report = m_rep_tdata_o;
  assign count_accepted = m_rep_tvalid_o && m_rep_tready_i
                       && ((report.kind == REP_ARRIVAL) || (report.kind == REP_DISCARD));
  assign resync_accepted = m_rep_tvalid_o && m_rep_tready_i && (report.kind == REP_RESYNC);
  assign presented = m_rep_tvalid_o && !waiting_q;
  assign in_bound = m_rep_tready_i && !rep_resync_i;

  always_ff @(posedge clk_i) begin
    slot_start_q  <= rst_ni && slot_start_i;
    slot_start_qq <= rst_ni && slot_start_q;
    waiting_q     <= rst_ni && m_rep_tvalid_o && !m_rep_tready_i;
  end

  // ---------------------------------------------------------------------------
  // Count obligations
  // ---------------------------------------------------------------------------
  // Every cycle in which U(j) and SH(j) differ opens an obligation in the
  // slot of its cycle. Accepted count reports of its kind lower it, and the
  // start of every later cycle cuts it to the difference of its kind then
  // standing. A slot whose cut value is still above 0 when its cycle comes
  // round again is late.
  logic [   SLOT_W-1:0] slot_q;
  logic                 duty_open_q   [N_OUTPUTS][SLOTS];
  logic                 duty_arrival_q[N_OUTPUTS][SLOTS];
  int                   duty_left_q   [N_OUTPUTS][SLOTS];
  int                   arrival_left  [N_OUTPUTS];
  int                   discard_left  [N_OUTPUTS];
  logic [N_OUTPUTS-1:0] count_late;

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      int standing;
      arrival_left[j] = (unreported[j] > shadow_q[j]) ?
          int'(unreported[j]) - int'(shadow_q[j]) : 0;
      discard_left[j] = (unreported[j] < shadow_q[j]) ?
          int'(shadow_q[j]) - int'(unreported[j]) : 0;
      standing = duty_arrival_q[j][slot_q] ? arrival_left[j] : discard_left[j];
      count_late[j] = duty_open_q[j][slot_q] && (duty_left_q[j][slot_q] > 0) && (standing > 0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_q <= '0;
      for (int j = 0; j < N_OUTPUTS; j++) begin
        for (int k = 0; k < SLOTS; k++) begin
          duty_open_q[j][k] <= 1'b0;
        end
      end
    end else begin
      slot_q <= (int'(slot_q) == SLOTS - 1) ? '0 : slot_q + 1'b1;
      for (int j = 0; j < N_OUTPUTS; j++) begin
        logic arrival_owed;
        logic taken;
        int   count;
        arrival_owed = arrival_left[j] > 0;
        taken = count_accepted && (32'(report.port) == j);
        count = int'(report.value[REP_COUNT_W-1:0]);
        for (int k = 0; k < SLOTS; k++) begin
          int left;
          if (!in_bound) begin
            duty_open_q[j][k] <= 1'b0;
          end else if (k == int'(slot_q)) begin
            left = arrival_owed ? arrival_left[j] : discard_left[j];
            if (taken && ((report.kind == REP_ARRIVAL) == arrival_owed)) begin
              left = left - count;
            end
            duty_open_q[j][k]    <= left > 0;
            duty_arrival_q[j][k] <= arrival_owed;
            duty_left_q[j][k]    <= left;
          end else if (duty_open_q[j][k]) begin
            int standing;
            standing = duty_arrival_q[j][k] ? arrival_left[j] : discard_left[j];
            left = (duty_left_q[j][k] < standing) ? duty_left_q[j][k] : standing;
            if (taken && ((report.kind == REP_ARRIVAL) == duty_arrival_q[j][k])) begin
              left = left - count;
            end
            duty_open_q[j][k] <= left > 0;
            duty_left_q[j][k] <= left;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head obligations
  // ---------------------------------------------------------------------------
  // A commit that leaves output j nonempty shows as head_event in P + 3 and
  // owes a head report from P + 4. A head report that rises four cycles or
  // more after head_event carries a state from P + 3 or later, by the value
  // window of the head rule, so it sends that report. The unit never sends
  // one with such a state earlier. After a resync report every nonempty
  // output owes one, sent by any later head report. Only the oldest owed
  // report is timed, with the marks of the last three cycles kept to find
  // the next one.
  logic [N_OUTPUTS-1:0]            owed_q;
  logic [N_OUTPUTS-1:0][AGE_W-1:0] owed_age_q;
  logic [N_OUTPUTS-1:0][MARKS-1:0] marks_q;
  logic [    AGE_W-1:0]            run_q;
  logic [N_OUTPUTS-1:0]            head_late;

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      head_late[j] = owed_q[j] && (owed_age_q[j] > AGE_LIMIT) && (run_q > AGE_LIMIT);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      owed_age_q <= '0;
      marks_q    <= '0;
      run_q      <= '0;
    end else begin
      if (!in_bound) begin
        run_q <= '0;
      end else if (run_q <= AGE_LIMIT) begin
        run_q <= run_q + 1'b1;
      end
      for (int j = 0; j < N_OUTPUTS; j++) begin
        logic mark;
        logic sent;
        mark = head_event && (32'(head_output) == j);
        sent = presented && (report.kind == REP_HEAD) && (32'(report.port) == j);
        marks_q[j] <= {marks_q[j][MARKS-2:0], mark};
        if (queue_count[j] == '0) begin
          owed_q[j]  <= 1'b0;
          marks_q[j] <= '0;
        end else if (sent) begin
          owed_q[j] <= |marks_q[j] || mark;
          if (marks_q[j][2]) begin
            owed_age_q[j] <= AGE_W'(3);
          end else if (marks_q[j][1]) begin
            owed_age_q[j] <= AGE_W'(2);
          end else if (marks_q[j][0]) begin
            owed_age_q[j] <= AGE_W'(1);
          end else begin
            owed_age_q[j] <= '0;
          end
        end else if (owed_q[j]) begin
          if (owed_age_q[j] <= AGE_LIMIT) begin
            owed_age_q[j] <= owed_age_q[j] + 1'b1;
          end
        end else if (mark || resync_accepted) begin
          owed_q[j]     <= 1'b1;
          owed_age_q[j] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel rules
  // ---------------------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !m_rep_tvalid_o);

  a_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_rep_tvalid_o && !m_rep_tready_i |=> m_rep_tvalid_o && $stable(
      m_rep_tdata_o
  ));

  a_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_rep_tvalid_o |-> report.kind <= REP_RESYNC && report.reserved == '0);

  a_port_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_rep_tvalid_o |-> int'(report.port) < N_OUTPUTS);

  a_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_rep_tvalid_o && (report.kind == REP_ARRIVAL || report.kind == REP_DISCARD)
                   |-> report.value[REP_COUNT_W-1:0] != '0 && !report.value[STAMP_W-1]);

  // ---------------------------------------------------------------------------
  // Resync and discard timing
  // ---------------------------------------------------------------------------
  a_resync_only_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   presented && report.kind == REP_RESYNC |-> rep_resync_i);

  a_resync_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_rep_tvalid_o && report.kind == REP_RESYNC |-> report.port == '0 &&
                   report.value == '0);

  a_only_resync_when_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) presented && $past(
      resync_owed
  ) |-> report.kind == REP_RESYNC);

  a_no_discard_at_b2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_start_qq && presented |-> report.kind != REP_DISCARD);

  // ---------------------------------------------------------------------------
  // Report bound
  // ---------------------------------------------------------------------------
  a_count_reported_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_late == '0);

  a_head_reported_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_late == '0);

  c_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) presented && report.kind == REP_DISCARD);

  c_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) presented && report.kind == REP_HEAD);

  c_resync :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  m_rep_tvalid_o && m_rep_tready_i && report.kind == REP_RESYNC);

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  m_rep_tvalid_o && m_rep_tready_i ##1 m_rep_tvalid_o && m_rep_tready_i);

endmodule

bind rz_lc_report rz_lc_report_checker #(
    .N_OUTPUTS(N_OUTPUTS),
    .CELLS    (CELLS)
) u_report_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .m_rep_tvalid_o(m_rep_tvalid_o),
    .m_rep_tready_i(m_rep_tready_i),
    .m_rep_tdata_o (m_rep_tdata_o),
    .rep_resync_i  (rep_resync_i),
    .slot_start_i  (slot_start_i),
    .resync_owed   (resync_owed),
    .unreported    (unreported),
    .shadow_q      (shadow_q),
    .queue_count   (qstat.count),
    .head_event    (qstat.head_event),
    .head_output   (qstat.head_output)
);
