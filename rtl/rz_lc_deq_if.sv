// =============================================================================
// rz_lc_deq_if.sv : dequeue commands and queue state for selection
// =============================================================================

interface rz_lc_deq_if #(
    parameter int N_OUTPUTS = 64,
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 8,
    parameter int CELLS = 8192
);
  import rz_lc_pkg::*;

  localparam int N_QUEUES = N_OUTPUTS * N_CLASSES;
  localparam int QUEUE_W = $clog2(N_QUEUES);
  localparam int OUTPUT_W = $clog2(N_OUTPUTS);
  localparam int SOURCE_W = $clog2(N_SOURCES);
  localparam int ADDR_W = $clog2(CELLS);
  localparam int CNT_W = ADDR_W + 1;

  // Nonempty bit per queue, for class selection
  logic [ N_QUEUES-1:0]            nonempty;

  // Dequeue commit of the head of sel_queue, with its head in the same cycle
  logic                            sel_valid;
  logic [  QUEUE_W-1:0]            sel_queue;
  logic [   ADDR_W-1:0]            head_addr;
  logic [  STAMP_W-1:0]            head_stamp;
  logic [ SOURCE_W-1:0]            head_source;

  // Queue lengths of one output, sampled when a flush starts
  logic [ OUTPUT_W-1:0]            flush_output;
  logic [N_CLASSES-1:0][CNT_W-1:0] flush_length;

  modport dequeue(
      output sel_valid,
      output sel_queue,
      output flush_output,
      input nonempty,
      input head_addr,
      input head_stamp,
      input head_source,
      input flush_length
  );

  modport store(
      input sel_valid,
      input sel_queue,
      input flush_output,
      output nonempty,
      output head_addr,
      output head_stamp,
      output head_source,
      output flush_length
  );

  modport monitor(
      input sel_valid,
      input sel_queue,
      input flush_output,
      input nonempty,
      input head_addr,
      input head_stamp,
      input head_source,
      input flush_length
  );
endinterface
