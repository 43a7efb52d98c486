// =============================================================================
// rz_lc_qstat_if.sv : per-output counts, head stamps and lengths
// =============================================================================

interface rz_lc_qstat_if #(
    parameter int N_OUTPUTS = 64,
    parameter int N_CLASSES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int QUEUE_W = $clog2(N_OUTPUTS * N_CLASSES);
  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int CNT_W = $clog2(CELLS) + 1;

  // Queued cells per output
  logic [N_OUTPUTS-1:0][  CNT_W-1:0] count;

  // A dequeue or flush step left its output nonempty (raised in P + 3)
  logic                              head_event;
  logic [ OUTPUT_W-1:0]              head_output;

  // Head stamps of one output's class queues
  logic [ OUTPUT_W-1:0]              stamp_output;
  logic [N_CLASSES-1:0][STAMP_W-1:0] stamp_class;
  logic [N_CLASSES-1:0]              stamp_nonempty;

  // Length of one queue, for the registers
  logic [  QUEUE_W-1:0]              length_queue;
  logic [    CNT_W-1:0]              length;

  modport store(
      output count,
      output head_event,
      output head_output,
      output stamp_class,
      output stamp_nonempty,
      output length,
      input stamp_output,
      input length_queue
  );

  modport report(
      input count,
      input head_event,
      input head_output,
      input stamp_class,
      input stamp_nonempty,
      output stamp_output
  );

  modport regs(input length, output length_queue);
endinterface
