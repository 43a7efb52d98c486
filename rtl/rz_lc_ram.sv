// =============================================================================
// rz_lc_ram.sv : one-port RAM wrapper, model or ASAP7 macros
// =============================================================================

module rz_lc_ram #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef RZ_LC_ASAP7_MACROS

  // ---------------------------------------------------------------------------
  // fakeram7_2048x39 tiles
  // ---------------------------------------------------------------------------
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]               macro_addr;
  logic [       ROW_W-1:0]               row;
  logic [       ROW_W-1:0]               read_row_q;
  logic [    PADDED_W-1:0]               padded_wdata;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;

  assign padded_wdata = PADDED_W'(wdata_i);

  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    assign row        = addr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign row        = '0;
  end

  // Row of the last access, for the read mux one cycle later
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      read_row_q <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic select;

    assign select = req_i && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (select),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

`else

  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  // Contents are undefined until written, as in the macros
  logic [WIDTH-1:0] memory  [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory[addr_i] <= wdata_i;
      end
      rdata_q <= memory[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
