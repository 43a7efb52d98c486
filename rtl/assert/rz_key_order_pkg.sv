// =============================================================================
// rz_key_order_pkg.sv : reference key order for checks
// =============================================================================

// Written from the datasheet key order and kept apart from rz_key_gt, so that
// the package compare is checked as well
package rz_key_order_pkg;
  import rz_pkg::*;

  localparam logic [STAMP_W-1:0] STAMP_HALF = STAMP_W'(1) << (STAMP_W - 1);

  function automatic logic stamp_older(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] distance;
    distance = b - a;
    return (distance >= STAMP_W'(1)) && (distance < STAMP_HALF);
  endfunction

  function automatic logic key_greater(input rz_key_t a, input rz_key_t b);
    if (a.nonempty != b.nonempty) begin
      return a.nonempty;
    end else if (!a.nonempty) begin
      return 1'b0;
    end else if (a.urgent != b.urgent) begin
      return a.urgent;
    end else if (a.by_stamp != b.by_stamp) begin
      return a.by_stamp;
    end else if (!a.by_stamp) begin
      return a.value > b.value;
    end else if (a.saturated || b.saturated) begin
      return a.saturated && !b.saturated;
    end
    return stamp_older(a.value, b.value);
  endfunction

  // Entry a belongs before entry b: greater key, or equal key and lower output
  function automatic logic listed_before(input rz_key_t a, input rz_key_t b,
                                         input logic a_output_lower);
    if (key_greater(a, b)) begin
      return 1'b1;
    end else if (key_greater(b, a)) begin
      return 1'b0;
    end
    return a_output_lower;
  endfunction

endpackage
