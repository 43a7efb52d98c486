// =============================================================================
// rz_greedy_lane.sv : per-input head and next-head tracker
// =============================================================================

module rz_greedy_lane
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frozen list of this input
    input logic    [N_PORTS-1:0][PORT_W-1:0] entry_output_i,
    input rz_key_t [N_PORTS-1:0]             entry_key_i,
    input logic    [N_PORTS-1:0][PORT_W-1:0] rank_i,

    // Matcher control
    input logic              load_i,
    input logic              mask_valid_i,
    input logic [PORT_W-1:0] mask_output_i,
    input logic              commit_i,

    // Current head
    output logic                 head_valid_o,
    output logic    [PORT_W-1:0] head_output_o,
    output rz_key_t              head_key_o
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                  clear_valid_q;
  logic    [ PORT_W-1:0] clear_rank_q;

  logic    [N_PORTS-1:0] nonempty;
  logic    [N_PORTS-1:0] clear_bits;
  logic    [N_PORTS-1:0] live_d;
  logic    [N_PORTS-1:0] live_q;
  logic    [N_PORTS-1:0] live_before;
  logic    [N_PORTS-1:0] live_first;
  logic    [ PORT_W-1:0] search_rank_d;
  logic                  search_found_q;
  logic    [ PORT_W-1:0] search_rank_q;

  logic                  next_valid_q;
  logic    [ PORT_W-1:0] next_output_q;
  rz_key_t               next_key_q;
  logic    [ PORT_W-1:0] next_rank_q;

  logic                  head_masked;
  logic                  promote;
  logic                  head_valid_q;
  logic    [ PORT_W-1:0] head_output_q;
  rz_key_t               head_key_q;
  logic    [ PORT_W-1:0] head_rank_q;

  // ---------------------------------------------------------------------------
  // Masked output to rank
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= mask_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    clear_rank_q <= rank_i[mask_output_i];
  end

  // ---------------------------------------------------------------------------
  // Live entries in rank order
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < N_PORTS; r++) begin : g_nonempty
    assign nonempty[r] = entry_key_i[r].nonempty;
  end

  // The head's own bit is cleared every cycle, so the vector only holds
  // candidates for the next head.
  always_comb begin
    clear_bits = '0;
    if (clear_valid_q) begin
      clear_bits[clear_rank_q] = 1'b1;
    end
    if (head_valid_q) begin
      clear_bits[head_rank_q] = 1'b1;
    end
    live_d = live_q & ~clear_bits;
  end

  // Loaded at every start before it is read, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      live_q <= nonempty;
    end else begin
      live_q <= live_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Next head search
  // ---------------------------------------------------------------------------
  function automatic logic [PORT_W-1:0][N_PORTS-1:0] rank_bit_masks();
    logic [PORT_W-1:0][N_PORTS-1:0] masks;
    for (int b = 0; b < PORT_W; b++) begin
      for (int r = 0; r < N_PORTS; r++) begin
        masks[b][r] = 1'((r >> b) & 1);
      end
    end
    return masks;
  endfunction

  localparam logic [PORT_W-1:0][N_PORTS-1:0] RANK_BIT_MASKS = rank_bit_masks();

  // Prefix OR in log2(N) levels, then encode the first live rank
  always_comb begin
    live_before = live_d << 1;
    for (int shift = 1; shift < N_PORTS; shift = shift * 2) begin
      live_before = live_before | (live_before << shift);
    end
    live_first = live_d & ~live_before;
    for (int b = 0; b < PORT_W; b++) begin
      search_rank_d[b] = |(live_first & RANK_BIT_MASKS[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      search_found_q <= 1'b0;
    end else begin
      search_found_q <= |live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    search_rank_q <= search_rank_d;
  end

  // ---------------------------------------------------------------------------
  // Next head fetch
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= search_found_q;
    end
  end

  always_ff @(posedge clk_i) begin
    next_output_q <= entry_output_i[search_rank_q];
    next_key_q    <= entry_key_i[search_rank_q];
    next_rank_q   <= search_rank_q;
  end

  // ---------------------------------------------------------------------------
  // Head update
  // ---------------------------------------------------------------------------
  // A masked head is replaced by the registered next head without a search.
  // That entry cannot hold the masked output, because a list names each
  // output once.
  assign head_masked = mask_valid_i && (head_output_q == mask_output_i);
  assign promote     = commit_i && (!head_valid_q || head_masked);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (load_i) begin
      head_valid_q <= 1'b0;
    end else if (promote) begin
      head_valid_q <= next_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (promote) begin
      head_output_q <= next_output_q;
      head_key_q    <= next_key_q;
      head_rank_q   <= next_rank_q;
    end
  end

  assign head_valid_o  = head_valid_q;
  assign head_output_o = head_output_q;
  assign head_key_o    = head_key_q;

endmodule
