// =============================================================================
// fakeregfile_128x64.sv : register file macro model for simulation
// =============================================================================

// The pins follow the macro's Liberty and LEF views, which differ from the
// flow's own Verilog model. Neither view gives the polarity of wmask_in or the
// result of a read of the word written at the same edge, so both are unknown
// here unless a plusarg assumes them. rclk and wclk are taken to be one clock.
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

  localparam int WORDS = 128;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] memory           [WORDS];
  bit               mask_high;
  bit               mask_low;
  bit               masked_collision;
  logic             write_maybe;
  logic [WIDTH-1:0] write_bits;
  logic [WIDTH-1:0] maybe_bits;
  logic             same_word;
  logic [WIDTH-1:0] collision;

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  initial begin
    string polarity;
    string same_edge;

    if (!$value$plusargs("FAKEREGFILE_WMASK=%s", polarity)) polarity = "unknown";
    if (!$value$plusargs("FAKEREGFILE_SAME_WORD=%s", same_edge)) same_edge = "word";
    mask_high        = polarity == "active_high";
    mask_low         = polarity == "active_low";
    masked_collision = same_edge == "masked_bits";
    if (!mask_high && !mask_low && polarity != "unknown") begin
      $fatal(1,
             "fakeregfile_128x64: FAKEREGFILE_WMASK=%s is not active_high, active_low or unknown",
             polarity);
    end
    if (!masked_collision && same_edge != "word") begin
      $fatal(1, "fakeregfile_128x64: FAKEREGFILE_SAME_WORD=%s is not word or masked_bits",
             same_edge);
    end
  end

  // ---------------------------------------------------------------------------
  // Undefined values
  // ---------------------------------------------------------------------------
`ifdef VERILATOR
  // A two-state Verilator run gives every X constant one random value for the
  // whole run, so an undefined word takes a fresh random value instead.
  function automatic logic [WIDTH-1:0] undefined_word();
    return {$urandom(), $urandom()};
  endfunction
`else
  function automatic logic [WIDTH-1:0] undefined_word();
    return 'x;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Bits a write at this edge sets, and bits it may change
  // ---------------------------------------------------------------------------
  assign write_maybe = wen_in !== 1'b0;

  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      write_bits[b] = (wen_in === 1'b1) && ((mask_high && (wmask_in[b] === 1'b1))
                                         || (mask_low && (wmask_in[b] === 1'b0)));
      maybe_bits[b] = write_maybe && !((mask_high && (wmask_in[b] === 1'b0))
                                    || (mask_low && (wmask_in[b] === 1'b1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // A write to the word read at the same edge leaves the whole word unknown,
  // or only the bits it may change under FAKEREGFILE_SAME_WORD=masked_bits.
  assign same_word = write_maybe && ($isunknown(waddr_in) || (waddr_in == raddr_in));
  assign collision = !same_word ? '0 : (masked_collision ? maybe_bits : '1);

  always_ff @(posedge rclk) begin
    logic [WIDTH-1:0] noise;

    noise = undefined_word();
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      for (int b = 0; b < WIDTH; b++) begin
        rdata_out[b] <= collision[b] ? noise[b] : memory[raddr_in][b];
      end
    end else begin
      rdata_out <= noise;
    end
  end

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  // A bit that the write may change but need not keeps its value only where
  // the data equals it. An unknown address leaves every word unknown.
  always_ff @(posedge wclk) begin
    logic [WIDTH-1:0] noise;

    noise = undefined_word();
    if (maybe_bits != '0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          memory[word] <= undefined_word();
        end
      end else begin
        for (int b = 0; b < WIDTH; b++) begin
          if (write_bits[b]) begin
            memory[waddr_in][b] <= wdata_in[b];
          end else if (maybe_bits[b] && (wdata_in[b] !== memory[waddr_in][b])) begin
            memory[waddr_in][b] <= noise[b];
          end
        end
      end
    end
  end

endmodule
