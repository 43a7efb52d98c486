// =============================================================================
// rz_cfg_if.sv : active configuration and time base
// =============================================================================

interface rz_cfg_if;
  import rz_pkg::*;

  // Registers to units
  rz_cfg_t cfg;
  logic    resend;

  // Sequencer time base
  logic               slot_start;
  logic [STAMP_W-1:0] slot_count;
  logic               frame_start;

  modport regs (
    output cfg,
    output resend,
    input  slot_start,
    input  slot_count,
    input  frame_start
  );

  modport seq (
    input  cfg,
    input  resend,
    output slot_start,
    output slot_count,
    output frame_start
  );

  modport unit (
    input cfg,
    input slot_start,
    input slot_count,
    input frame_start
  );
endinterface
