// =============================================================================
// rz_weight_sorter.sv : per-input incremental VOQ sort
// =============================================================================

module rz_weight_sorter
  import rz_pkg::*;
#(
    parameter int N_PORTS = 64
) (
    input logic             clk_i,
    input logic             rst_ni,
          rz_key_if.sorter  keys,
          rz_list_if.sorter lists
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0][N_PORTS-1:0] dirty;
  logic [N_PORTS-1:0]              insert_valid;
  logic                            frozen_q;
  logic                            hold_served_q;
  logic                            fetch_enable;
  logic                            pipeline_idle;
  logic                            freeze;

  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [N_PORTS-1:0]              rank_valid;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Freeze handshake
  // ---------------------------------------------------------------------------
  // The rank stage may still be busy in the deciding cycle. It finishes in
  // that same cycle, so the lists and ranks agree once frozen is seen.
  assign fetch_enable  = !frozen_q;
  assign pipeline_idle = ~|dirty && ~|keys.changed && ~|insert_valid;
  assign freeze        = !frozen_q && keys.hold && !hold_served_q && pipeline_idle;

  // A hold gives one freeze only. The VOQ state can still show hold in the
  // cycle after an early release, which must not freeze the lists again.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frozen_q      <= 1'b0;
      hold_served_q <= 1'b0;
    end else begin
      if (freeze) begin
        frozen_q <= 1'b1;
      end else if (lists.release_lists) begin
        frozen_q <= 1'b0;
      end
      hold_served_q <= keys.hold && (hold_served_q || freeze);
    end
  end

  assign keys.drained = frozen_q;
  assign lists.frozen = frozen_q;

  // ---------------------------------------------------------------------------
  // Input lanes
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < N_PORTS; i++) begin : g_lane
    rz_sort_lane #(
        .N_PORTS(N_PORTS)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .fetch_enable_i(fetch_enable),
        .key_i         (keys.key[i]),
        .changed_i     (keys.changed[i]),
        .backlog_full_o(keys.backlog_full[i]),
        .dirty_o       (dirty[i]),
        .insert_valid_o(insert_valid[i]),
        .rank_valid_o  (rank_valid[i]),
        .entry_output_o(lists.entry_output[i]),
        .entry_key_o   (lists.entry_key[i]),
        .rank_o        (lists.rank[i])
    );
  end

endmodule
