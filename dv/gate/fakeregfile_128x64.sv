// =============================================================================
// fakeregfile_128x64.sv : register file macro model for netlist simulation
// =============================================================================

// The pins follow the macro's Liberty and LEF views, which differ from the
// flow's own Verilog model. A wmask_in bit of 1 writes its data bit. A read
// returns the word as it was before the edge, except that the bits written
// at the same edge are unknown. The output is unknown after any edge with
// ren_in low, as the macro gives no hold.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory      [128];
  logic        write_maybe;
  logic [63:0] collision;

  assign write_maybe = wen_in !== 1'b0;

  // Bits that a write at the same edge may change in the word read
  always_comb begin
    collision = '0;
    if (write_maybe && ($isunknown(waddr_in) || $isunknown(raddr_in) || waddr_in == raddr_in)) begin
      for (int b = 0; b < 64; b++) begin
        collision[b] = wmask_in[b] !== 1'b0;
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      for (int b = 0; b < 64; b++) begin
        rdata_out[b] <= collision[b] ? 1'bx : memory[raddr_in][b];
      end
    end else begin
      rdata_out <= 'x;
    end
  end

  // A write that may have happened leaves its bits, or every word, unknown
  always_ff @(posedge wclk) begin
    if (write_maybe) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < 128; word++) begin
          memory[word] <= 'x;
        end
      end else begin
        for (int b = 0; b < 64; b++) begin
          if (wen_in === 1'b1 && wmask_in[b] === 1'b1) begin
            memory[waddr_in][b] <= wdata_in[b];
          end else if (wmask_in[b] !== 1'b0) begin
            memory[waddr_in][b] <= 1'bx;
          end
        end
      end
    end
  end

endmodule
