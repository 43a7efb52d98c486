// =============================================================================
// rz_rr_arbiter.sv : two-stage round-robin arbiter, urgent class first
// =============================================================================

module rz_rr_arbiter #(
    parameter  int WIDTH   = 64,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               stage_a_en_i,
    input  logic               stage_b_en_i,
    input  logic [  WIDTH-1:0] request_i,
    input  logic [  WIDTH-1:0] urgent_i,
    input  logic [INDEX_W-1:0] start_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic               urgent_o
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int MEMBER_W = (INDEX_W + 1) / 2;
  localparam int GROUP_W = 2 ** MEMBER_W;
  localparam int GROUPS = WIDTH / GROUP_W;
  localparam int SELECT_W = INDEX_W - MEMBER_W;

  // Search order: urgent from start, urgent wrapped, any from start, any wrapped
  localparam int CLASSES = 4;
  localparam int CLASS_W = $clog2(CLASSES);
  localparam int CLASS_URGENT = 0;
  localparam int CLASS_URGENT_W = 1;
  localparam int CLASS_ANY = 2;
  localparam int CLASS_ANY_W = 3;

  if (WIDTH < 4 || WIDTH != 2 ** INDEX_W) begin : g_width_check
    $error("rz_rr_arbiter: WIDTH must be a power of two of at least 4");
  end

  function automatic logic [MEMBER_W-1:0] first_member(input logic [GROUP_W-1:0] bits);
    logic [MEMBER_W-1:0] index;
    index = '0;
    for (int b = GROUP_W - 1; b >= 0; b--) begin
      if (bits[b]) begin
        index = MEMBER_W'(unsigned'(b));
      end
    end
    return index;
  endfunction

  function automatic logic [SELECT_W-1:0] first_group(input logic [GROUPS-1:0] bits);
    logic [SELECT_W-1:0] index;
    index = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (bits[g]) begin
        index = SELECT_W'(unsigned'(g));
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage A: thermometer mask and per-group find-first
  // ---------------------------------------------------------------------------
  logic [  WIDTH-1:0]                           at_or_after;
  logic [CLASSES-1:0][ WIDTH-1:0]               class_vector;
  logic [CLASSES-1:0][GROUPS-1:0]               group_any_d;
  logic [CLASSES-1:0][GROUPS-1:0][MEMBER_W-1:0] group_first_d;
  logic [CLASSES-1:0][GROUPS-1:0]               group_any_q;
  logic [CLASSES-1:0][GROUPS-1:0][MEMBER_W-1:0] group_first_q;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      at_or_after[k] = INDEX_W'(unsigned'(k)) >= start_i;
    end

    class_vector[CLASS_URGENT]   = request_i & urgent_i & at_or_after;
    class_vector[CLASS_URGENT_W] = request_i & urgent_i;
    class_vector[CLASS_ANY]      = request_i & at_or_after;
    class_vector[CLASS_ANY_W]    = request_i;

    for (int c = 0; c < CLASSES; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_d[c][g]   = |class_vector[c][g*GROUP_W+:GROUP_W];
        group_first_d[c][g] = first_member(class_vector[c][g*GROUP_W+:GROUP_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_a_en_i) begin
      group_any_q   <= group_any_d;
      group_first_q <= group_first_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: class, group and member select
  // ---------------------------------------------------------------------------
  logic [ CLASSES-1:0] class_any;
  logic [ CLASS_W-1:0] class_pick;
  logic [SELECT_W-1:0] group_pick;
  logic                valid_d;
  logic [ INDEX_W-1:0] index_d;
  logic                urgent_d;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      class_any[c] = |group_any_q[c];
    end

    class_pick = CLASS_W'(CLASS_ANY_W);
    for (int c = CLASSES - 1; c >= 0; c--) begin
      if (class_any[c]) begin
        class_pick = CLASS_W'(unsigned'(c));
      end
    end

    group_pick = first_group(group_any_q[class_pick]);
    valid_d    = |class_any;
    urgent_d   = class_any[CLASS_URGENT] | class_any[CLASS_URGENT_W];
    index_d    = {group_pick, group_first_q[class_pick][group_pick]};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else if (stage_b_en_i) begin
      valid_o <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_b_en_i) begin
      index_o  <= index_d;
      urgent_o <= urgent_d;
    end
  end

endmodule
