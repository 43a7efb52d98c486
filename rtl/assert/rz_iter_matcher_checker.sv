// =============================================================================
// rz_iter_matcher_checker.sv : iterative matcher result assertions
// =============================================================================

module rz_iter_matcher_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                snap_i,
    input rz_mode_e                            mode_i,
    input logic     [N_PORTS-1:0]              in_busy_i,
    input logic     [N_PORTS-1:0]              out_busy_i,
    input rz_key_t  [N_PORTS-1:0][N_PORTS-1:0] key_i,
    input logic                                valid_i,
    input logic     [N_PORTS-1:0]              match_valid_i,
    input logic     [N_PORTS-1:0][ PORT_W-1:0] match_output_i
);

  localparam int ITERATIONS = $clog2(N_PORTS);
  localparam int BOUND = rz_iter_bound(ITERATIONS);
  localparam int WAIT_W = $clog2(BOUND + 2);
  localparam logic [WAIT_W-1:0] BOUND_AGE = WAIT_W'(BOUND);

  // ---------------------------------------------------------------------------
  // Snapshot tracking
  // ---------------------------------------------------------------------------
  logic                            start;
  logic                            capture_q;
  logic                            running_q;
  logic [ WAIT_W-1:0]              age_q;
  logic [N_PORTS-1:0]              in_busy_q;
  logic [N_PORTS-1:0]              out_busy_q;
  logic [N_PORTS-1:0][N_PORTS-1:0] nonempty_q;

  assign start = snap_i && (mode_i == MODE_ITER);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_q  <= 1'b0;
      running_q  <= 1'b0;
      age_q      <= '0;
      in_busy_q  <= '0;
      out_busy_q <= '0;
      nonempty_q <= '0;
    end else begin
      capture_q <= start;
      if (start) begin
        running_q  <= 1'b1;
        age_q      <= WAIT_W'(1);
        in_busy_q  <= in_busy_i;
        out_busy_q <= out_busy_i;
      end else if (valid_i) begin
        running_q <= 1'b0;
      end else if (running_q && age_q <= BOUND_AGE) begin
        age_q <= age_q + 1'b1;
      end
      if (capture_q) begin
        for (int row = 0; row < N_PORTS; row++) begin
          for (int column = 0; column < N_PORTS; column++) begin
            nonempty_q[row][column] <= key_i[row][column].nonempty;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result decode
  // ---------------------------------------------------------------------------
  logic [N_PORTS-1:0] outputs_used;
  logic               output_twice;
  logic [N_PORTS-1:0] pair_nonempty;

  always_comb begin
    outputs_used = '0;
    output_twice = 1'b0;
    for (int port = 0; port < N_PORTS; port++) begin
      pair_nonempty[port] = nonempty_q[port][match_output_i[port]];
      if (match_valid_i[port]) begin
        output_twice |= outputs_used[match_output_i[port]];
        outputs_used[match_output_i[port]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result properties
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk_i);
  endclocking

  assert property (disable iff (!rst_ni) valid_i |=> !valid_i)
  else $error("rz_iter_matcher: result valid longer than one cycle");

  assert property (disable iff (!rst_ni) valid_i |-> running_q)
  else $error("rz_iter_matcher: result without a pending snapshot");

  assert property (disable iff (!rst_ni) running_q && !valid_i |-> age_q < BOUND_AGE)
  else $error("rz_iter_matcher: no result within %0d cycles of the snapshot", BOUND);

  a_result_partial_permutation :
  assert property (disable iff (!rst_ni) valid_i |-> !output_twice)
  else $error("rz_iter_matcher: one output matched to two inputs");

  assert property (disable iff (!rst_ni) valid_i |-> (match_valid_i & in_busy_q) == '0)
  else $error("rz_iter_matcher: busy input matched");

  assert property (disable iff (!rst_ni) valid_i |-> (outputs_used & out_busy_q) == '0)
  else $error("rz_iter_matcher: busy output matched");

  assert property (disable iff (!rst_ni) valid_i |-> (match_valid_i & ~pair_nonempty) == '0)
  else $error("rz_iter_matcher: pair matched on an empty VOQ");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic equal_requests;

  always_comb begin
    equal_requests = 1'b0;
    for (int i = 0; i + 1 < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (key_i[i][j].nonempty && (key_i[i][j] == key_i[i+1][j])) begin
          equal_requests = 1'b1;
        end
      end
    end
  end

  c_iter_full_matching :
  cover property (disable iff (!rst_ni) valid_i && (match_valid_i == '1));

  c_iter_busy_masked :
  cover property (disable iff (!rst_ni) snap_i && (mode_i == MODE_ITER)
                  && ((in_busy_i | out_busy_i) != '0) && ((in_busy_i & out_busy_i) != '1));

  c_iter_equal_requests :
  cover property (disable iff (!rst_ni) snap_i && (mode_i == MODE_ITER) && equal_requests);

endmodule
