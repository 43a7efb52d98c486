// =============================================================================
// rz_lc_event_if.sv : event pulses from the units to the counters
// =============================================================================

interface rz_lc_event_if #(
    parameter int N_CLASSES = 8,
    parameter int N_SOURCES = 8
);
  import rz_lc_pkg::*;

  localparam int CLASS_W = $clog2(N_CLASSES);
  localparam int PG_W = $clog2(N_SOURCES * N_CLASSES);

  // Admission, in the commit cycle
  logic               enqueued;
  logic               dropped;
  logic [CLASS_W-1:0] drop_class;
  logic               lossless_drop;
  logic [     PG_W:0] pause_rises;

  // Dequeue
  logic               dequeued;
  logic               flushed;
  logic               stale_grant;
  logic               grant_overflow;

  // Reports
  logic               unexpected_grant;

  // Releases
  logic               release_error;

  modport admit(
      output enqueued,
      output dropped,
      output drop_class,
      output lossless_drop,
      output pause_rises
  );

  modport dequeue(output dequeued, output flushed, output stale_grant, output grant_overflow);

  modport report(output unexpected_grant);

  modport buffer(output release_error);

  modport regs(
      input enqueued,
      input dropped,
      input drop_class,
      input lossless_drop,
      input pause_rises,
      input dequeued,
      input flushed,
      input stale_grant,
      input grant_overflow,
      input unexpected_grant,
      input release_error
  );
endinterface
