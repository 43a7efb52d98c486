// =============================================================================
// rz_lc_report_checker.sv : assertions bound into rz_lc_report
// =============================================================================

module rz_lc_report_checker
  import rz_lc_pkg::*;
#(
    parameter  int N_OUTPUTS = 64,
    parameter  int CELLS     = 8192,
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
    input logic [N_OUTPUTS-1:0][CNT_W-1:0] shadow_q
);

  localparam int BOUND = 2 * N_OUTPUTS + 8;
  localparam int AGE_W = $clog2(BOUND + 2);

  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(unsigned'(BOUND));

  // ---------------------------------------------------------------------------
  // Sampled history
  // ---------------------------------------------------------------------------
  rz_lc_report_t                            report;
  logic                                     slot_start_q;
  logic                                     slot_start_qq;
  logic                                     waiting_q;
  logic                                     presented;
  logic          [N_OUTPUTS-1:0]            late;
  logic          [N_OUTPUTS-1:0][AGE_W-1:0] age_q;

  logic                                     count_accepted;

  assign report = m_rep_tdata_o;
  assign count_accepted = m_rep_tvalid_o && m_rep_tready_i
                       && ((report.kind == REP_ARRIVAL) || (report.kind == REP_DISCARD));
  assign presented = m_rep_tvalid_o && !waiting_q;

  always_ff @(posedge clk_i) begin
    slot_start_q  <= rst_ni && slot_start_i;
    slot_start_qq <= rst_ni && slot_start_q;
    waiting_q     <= rst_ni && m_rep_tvalid_o && !m_rep_tready_i;
    for (int j = 0; j < N_OUTPUTS; j++) begin
      // Under steady arrivals the difference never returns to zero, so a
      // count report for the output also restarts its age
      if (!rst_ni || !m_rep_tready_i || rep_resync_i || unreported[j] == shadow_q[j]
          || (count_accepted && (32'(report.port) == j))) begin
        age_q[j] <= '0;
      end else if (age_q[j] <= AGE_LIMIT) begin
        age_q[j] <= age_q[j] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < N_OUTPUTS; j++) begin
      late[j] = age_q[j] > AGE_LIMIT;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   presented && $past(resync_owed) |-> report.kind == REP_RESYNC);

  a_no_discard_at_b2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_start_qq && presented |-> report.kind != REP_DISCARD);

  // ---------------------------------------------------------------------------
  // Report bound
  // ---------------------------------------------------------------------------
  a_count_reported_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late == '0);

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
    .shadow_q      (shadow_q)
);
