// =============================================================================
// rz_slot_timer.sv : slot, frame and snapshot timing
// =============================================================================

module rz_slot_timer
  import rz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Active configuration
    input logic                   enable_i,
    input rz_mode_e               mode_i,
    input logic       [CFG_W-1:0] slot_len_i,
    input logic       [CFG_W-1:0] frame_len_i,
    input logic       [CFG_W-1:0] lookahead_i,
    input rz_weight_e             weight_i,

    // Time base
    output logic               slot_start_o,
    output logic [STAMP_W-1:0] slot_count_o,
    output logic               frame_start_o,
    output logic               slot_end_o,
    output logic               slot_live_o,
    output logic               snap_o
);

  localparam int WIDE_W = CFG_W + 1;

  // ---------------------------------------------------------------------------
  // Slot timer
  // ---------------------------------------------------------------------------
  logic               boot_q;
  logic [  CFG_W-1:0] position_q;
  logic               slot_start_q;
  logic [STAMP_W-1:0] slot_count_q;
  logic               slot_end;

  // The boot term places the first boundary in the first cycle after reset.
  assign slot_end = boot_q || (WIDE_W'(position_q) + 1'b1 >= WIDE_W'(slot_len_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_q       <= 1'b1;
      position_q   <= '0;
      slot_start_q <= 1'b0;
      slot_count_q <= '0;
    end else begin
      boot_q       <= 1'b0;
      slot_start_q <= slot_end;
      if (slot_end) begin
        position_q   <= '0;
        slot_count_q <= boot_q ? '0 : slot_count_q + 1'b1;
      end else begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame counter
  // ---------------------------------------------------------------------------
  logic             frame_start;
  logic [CFG_W-1:0] frame_slot_q;
  logic             frame_wrap_q;
  logic             start_pending_q;
  logic             slot_live_q;

  // A boundary reached with enable set and no frame running opens a frame.
  assign frame_start = slot_start_q && enable_i && (start_pending_q || frame_wrap_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_slot_q    <= '0;
      frame_wrap_q    <= 1'b0;
      start_pending_q <= 1'b1;
      slot_live_q     <= 1'b0;
    end else begin
      if (!enable_i) begin
        start_pending_q <= 1'b1;
      end else if (frame_start) begin
        start_pending_q <= 1'b0;
      end

      if (frame_start) begin
        frame_slot_q <= '0;
      end else if (slot_start_q && (frame_slot_q != '1)) begin
        frame_slot_q <= frame_slot_q + 1'b1;
      end

      frame_wrap_q <= WIDE_W'(frame_slot_q) + 1'b1 >= WIDE_W'(frame_len_i);

      if (slot_start_q) begin
        slot_live_q <= enable_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot slot
  // ---------------------------------------------------------------------------
  logic                    frame_mode;
  logic       [WIDE_W-1:0] snap_slot;
  logic                    snap_slot_hit;
  logic                    snap_q;
  rz_weight_e              weight_q;
  logic                    weight_change;
  logic                    weight_changed_q;
  logic                    resort_pending;

  assign frame_mode = (mode_i == MODE_GREEDY) || (mode_i == MODE_ITER);
  assign snap_slot = WIDE_W'(frame_len_i) - WIDE_W'(lookahead_i);
  assign snap_slot_hit = slot_start_q && enable_i && !frame_start && frame_mode
                      && (WIDE_W'(frame_slot_q) + 1'b1 == snap_slot);

  // A weight change dirties every sorted entry, and reinsertion takes up to N
  // cycles, longer than the snapshot hold. The next greedy snapshot slot after
  // the change is therefore skipped.
  assign weight_change = weight_i != weight_q;
  assign resort_pending = weight_changed_q || weight_change;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snap_q           <= 1'b0;
      weight_q         <= CFG_RESET.weight;
      weight_changed_q <= 1'b0;
    end else begin
      snap_q           <= snap_slot_hit && !(resort_pending && (mode_i == MODE_GREEDY));
      weight_q         <= weight_i;
      weight_changed_q <= weight_change || (weight_changed_q && !snap_slot_hit);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign slot_start_o  = slot_start_q;
  assign slot_count_o  = slot_count_q;
  assign frame_start_o = frame_start;
  assign slot_end_o    = slot_end;
  assign slot_live_o   = slot_live_q && enable_i;
  assign snap_o        = snap_q;

endmodule
