// =============================================================================
// rz_tb_apb.sv : APB4 requester serving the test's register accesses
// =============================================================================

module rz_tb_apb
  import rz_tb_pkg::*;
(
    input  logic                  clk_i,
    output logic [REG_ADDR_W-1:0] paddr_o,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [          31:0] pwdata_o,
    output logic [           3:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic [          31:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);

  timeunit 1ns; timeprecision 100ps;

  rz_tb_env     shared;
  apb_request_t request;

  initial begin
    paddr_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // ---------------------------------------------------------------------------
  // Request loop
  // ---------------------------------------------------------------------------
  // Requests are picked up 2 ns after an edge, after the test has queued them
  // at 1 ns, so a request made in cycle c has its setup phase in cycle c and
  // its access phase in cycle c + 1. The response is sampled before the
  // closing edge.
  initial begin
    shared = env();
    forever begin
      @(posedge clk_i);
      #2;
      while (shared.apb_queue.size() > 0) begin
        request = shared.apb_queue.pop_front();
        paddr_o   <= request.addr;
        pwrite_o  <= request.write;
        pwdata_o  <= request.write ? request.data : 32'd0;
        pstrb_o   <= request.write ? request.strb : 4'd0;
        psel_o    <= 1'b1;
        penable_o <= 1'b0;
        @(posedge clk_i);
        #2;
        penable_o <= 1'b1;
        forever begin
          #(CLK_PERIOD - 4);
          if (pready_i === 1'b1) break;
          @(posedge clk_i);
          #2;
        end
        shared.apb_rdata = prdata_i;
        shared.apb_slverr = pslverr_i;
        shared.apb_complete_cycle = now();
        if (request.write && (request.addr == REG_COMMAND) && request.strb[0]
            && ((request.data & COMMAND_RESEND) != 0) && (pslverr_i !== 1'b1))
          shared.resend_write_cycle = now();
        shared.apb_completed++;
        @(posedge clk_i);
        #2;
        penable_o <= 1'b0;
        if (shared.apb_queue.size() == 0) begin
          psel_o   <= 1'b0;
          pwrite_o <= 1'b0;
        end
      end
    end
  end

endmodule
