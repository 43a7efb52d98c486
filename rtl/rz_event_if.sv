// =============================================================================
// rz_event_if.sv : event pulses from the units to the counters
// =============================================================================

interface rz_event_if #(
  parameter int N_PORTS = 64
);
  localparam int PORT_W = $clog2(N_PORTS);

  // VOQ state, one bit per input
  logic [N_PORTS-1:0]             underflow;
  logic [N_PORTS-1:0][PORT_W-1:0] underflow_output;
  logic [N_PORTS-1:0]             overflow;
  logic [N_PORTS-1:0]             bad_report;
  logic [N_PORTS-1:0]             stale_grant;

  // Sequencer
  logic                           frame;
  logic                           matching;
  logic [PORT_W:0]                matched_pairs;
  logic                           late_matching;
  logic                           command;
  logic                           ack;
  logic                           late_ack;
  logic                           ack_timeout;
  logic                           bad_ack;
  logic [rz_pkg::TAG_W:0]         skipped_acks;

  // Async engine, one bit per input
  logic [N_PORTS-1:0]             release_lock;
  logic [N_PORTS-1:0]             cap_expiry;

  modport voq (
    output underflow,
    output underflow_output,
    output overflow,
    output bad_report,
    output stale_grant
  );

  modport seq (
    output frame,
    output matching,
    output matched_pairs,
    output late_matching,
    output command,
    output ack,
    output late_ack,
    output ack_timeout,
    output bad_ack,
    output skipped_acks
  );

  modport engine (
    output release_lock,
    output cap_expiry
  );

  modport regs (
    input underflow,
    input underflow_output,
    input overflow,
    input bad_report,
    input stale_grant,
    input frame,
    input matching,
    input matched_pairs,
    input late_matching,
    input command,
    input ack,
    input late_ack,
    input ack_timeout,
    input bad_ack,
    input skipped_acks,
    input release_lock,
    input cap_expiry
  );
endinterface
