// =============================================================================
// rz_lc_regfile.sv : two-port register file wrapper, model or ASAP7 macros
// =============================================================================

module rz_lc_regfile #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input  logic              ren_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,

    input logic              wen_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i,
    input logic [ WIDTH-1:0] wmask_i
);

`ifdef RZ_LC_ASAP7_MACROS

  // ---------------------------------------------------------------------------
  // fakeregfile_128x64 tiles
  // ---------------------------------------------------------------------------
  // The large build fills one macro exactly. The small build uses 16 of the
  // 128 words of one macro, so that both builds have one macro type.
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]               macro_raddr;
  logic [MACRO_ADDR_W-1:0]               macro_waddr;
  logic [       ROW_W-1:0]               read_row;
  logic [       ROW_W-1:0]               write_row;
  logic [       ROW_W-1:0]               read_row_q;
  logic [    PADDED_W-1:0]               padded_wdata;
  logic [    PADDED_W-1:0]               padded_wmask;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

  // Padding bits are never written, as their mask bits are 0
  assign padded_wdata = PADDED_W'(wdata_i);
  assign padded_wmask = PADDED_W'(wmask_i);

  if (ROWS > 1) begin : g_rows
    assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
    assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
    assign read_row    = raddr_i[ADDR_W-1:MACRO_ADDR_W];
    assign write_row   = waddr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign read_row    = '0;
    assign write_row   = '0;
  end

  // Row of the last read, for the read mux one cycle later
  always_ff @(posedge clk_i) begin
    if (ren_i) begin
      read_row_q <= read_row;
    end
  end

  // A wmask_in bit of 1 writes its data bit
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic read_select;
    logic write_select;

    assign read_select  = ren_i && (read_row == ROW_W'(r));
    assign write_select = wen_i && (write_row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (read_select),
          .raddr_in (macro_raddr),
          .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (write_select),
          .waddr_in (macro_waddr),
          .wdata_in (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (padded_wmask[c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

`else

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  // Contents are undefined until written, as in the macros. A read of the
  // word written in the same cycle returns the old word here, and the macros
  // leave it undefined, so users must not rely on either.
  logic [WIDTH-1:0] memory  [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (wen_i) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wmask_i[b]) begin
          memory[waddr_i][b] <= wdata_i[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ren_i) begin
      rdata_q <= memory[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
