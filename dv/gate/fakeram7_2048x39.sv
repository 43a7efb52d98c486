// =============================================================================
// fakeram7_2048x39.sv : RAM macro model for simulation
// =============================================================================

// The flow's own model ORs write data into the old word, so this one is used
// instead. The Liberty view does not give the read data of a write, so it is
// unknown here, as is the output after an edge with ce_in low.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int WORDS = 2048;
  localparam int WIDTH = 39;

  logic [WIDTH-1:0] memory[WORDS];

`ifdef VERILATOR
  // A two-state Verilator run gives every X constant one random value for the
  // whole run, so an undefined word takes a fresh random value instead.
  function automatic logic [WIDTH-1:0] undefined_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction
`else
  function automatic logic [WIDTH-1:0] undefined_word();
    return 'x;
  endfunction
`endif

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= undefined_word();
    end

    // A write that may have happened leaves the word, or every word, unknown
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          memory[word] <= undefined_word();
        end
      end else begin
        memory[addr_in] <= undefined_word();
      end
    end
  end

endmodule
