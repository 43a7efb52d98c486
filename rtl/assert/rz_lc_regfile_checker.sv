// =============================================================================
// rz_lc_regfile_checker.sv : register file port assertions
// =============================================================================

module rz_lc_regfile_checker #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input logic              ren_i,
    input logic [ADDR_W-1:0] raddr_i,
    input logic [ WIDTH-1:0] rdata_o,

    input logic              wen_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i,
    input logic [ WIDTH-1:0] wmask_i
);

  // ---------------------------------------------------------------------------
  // Shadow of the written bits
  // ---------------------------------------------------------------------------
  // The wrapper has no reset, so the shadow starts empty at time zero and
  // only bits written since then are compared. The initial block needs
  // plain always blocks beside it.
  logic [WIDTH-1:0] shadow     [DEPTH];
  logic [WIDTH-1:0] written    [DEPTH];
  logic             read_q;
  logic [WIDTH-1:0] expected_q;
  logic [WIDTH-1:0] compared_q;
  logic [WIDTH-1:0] collision;

  initial begin
    read_q = 1'b0;
    for (int w = 0; w < DEPTH; w++) begin
      written[w] = '0;
    end
  end

  always @(posedge clk_i) begin
    if (wen_i) begin
      shadow[waddr_i]  <= (shadow[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      written[waddr_i] <= written[waddr_i] | wmask_i;
    end
  end

  // A word written in the cycle of its read is undefined in the macros
  assign collision = (wen_i && (waddr_i == raddr_i)) ? '1 : '0;

  always @(posedge clk_i) begin
    read_q <= ren_i;
    if (ren_i) begin
      expected_q <= shadow[raddr_i];
      compared_q <= written[raddr_i] & ~collision;
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  a_read_data :
  assert property (@(posedge clk_i) read_q |-> ((rdata_o ^ expected_q) & compared_q) == '0);

  a_write_mask :
  assert property (@(posedge clk_i) wen_i |-> wmask_i != '0);

  c_read_after_write :
  cover property (@(posedge clk_i) read_q && (compared_q != '0));

  c_collision :
  cover property (@(posedge clk_i) ren_i && (collision != '0));

endmodule

bind rz_lc_regfile rz_lc_regfile_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_regfile_checker (
    .clk_i  (clk_i),
    .ren_i  (ren_i),
    .raddr_i(raddr_i),
    .rdata_o(rdata_o),
    .wen_i  (wen_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .wmask_i(wmask_i)
);
