// =============================================================================
// fakeram7_2048x39.sv : RAM macro model for netlist simulation
// =============================================================================

// The flow's own model ORs write data into the old word, so this one is used
// instead. Reads return the word as it was before the edge, and the output is
// unknown after any edge with ce_in low, as the macro gives no hold.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory[2048];

  always_ff @(posedge clk) begin
    rd_out <= (ce_in === 1'b1) ? memory[addr_in] : 'x;

    // A write that may have happened leaves the word, or every word, unknown
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (int word = 0; word < 2048; word++) begin
          memory[word] <= 'x;
        end
      end else begin
        memory[addr_in] <= 'x;
      end
    end
  end

endmodule
