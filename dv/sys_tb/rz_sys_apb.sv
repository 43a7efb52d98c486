// =============================================================================
// rz_sys_apb.sv : APB4 requester shared by every block of the system
// =============================================================================

module rz_sys_apb #(
    parameter int N_TARGETS = 5
) (
    input  logic                       clk_i,
    output logic [         11:0]       paddr_o,
    output logic [N_TARGETS-1:0]       psel_o,
    output logic                       penable_o,
    output logic                       pwrite_o,
    output logic [         31:0]       pwdata_o,
    output logic [          3:0]       pstrb_o,
    output logic [          2:0]       pprot_o,
    input  logic [N_TARGETS-1:0][31:0] prdata_i,
    input  logic [N_TARGETS-1:0]       pready_i,
    input  logic [N_TARGETS-1:0]       pslverr_i
);

  timeunit 1ns; timeprecision 100ps;

  semaphore bus = new(1);

  initial begin
    paddr_o   = '0;
    psel_o    = '0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // Setup phase in the cycle after the call, access phase in the next, and
  // the response sampled at the edge that closes the access phase
  task automatic access (input int target, input bit write, input logic [11:0] addr,
                         input logic [31:0] data, output logic [31:0] rdata, output logic slverr);
    bus.get(1);
    @(posedge clk_i);
    paddr_o <= addr;
    pwrite_o <= write;
    pwdata_o <= write ? data : 32'd0;
    pstrb_o <= write ? 4'hF : 4'h0;
    psel_o <= N_TARGETS'(1) << target;
    penable_o <= 1'b0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do @(posedge clk_i); while (pready_i[target] !== 1'b1);
    rdata  = prdata_i[target];
    slverr = pslverr_i[target];
    psel_o    <= '0;
    penable_o <= 1'b0;
    pwrite_o  <= 1'b0;
    bus.put(1);
  endtask

endmodule
