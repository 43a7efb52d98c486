// =============================================================================
// rz_regs_checker.sv : shadow apply and error status assertions
// =============================================================================

module rz_regs_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS    = 64,
    localparam int ITERATIONS = $clog2(N_PORTS),
    localparam int WORD_W     = APB_ADDR_W - 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic    [   WORD_W-1:0] word_i,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic    [         31:0] pwdata_i,
    input logic    [          3:0] pstrb_i,
    input logic                    frame_start_i,
    input rz_cfg_t                 active_i,
    input logic                    cfg_error_i,
    input logic    [ERR_COUNT-1:0] error_events_i,
    input logic    [ERR_COUNT-1:0] err_status_i,
    input logic    [  N_PORTS-1:0] underflow_i,
    input logic    [  N_PORTS-1:0] overflow_i,
    input logic    [  N_PORTS-1:0] bad_report_i,
    input logic    [  N_PORTS-1:0] stale_grant_i,
    input logic                    late_matching_i,
    input logic                    late_ack_i,
    input logic                    ack_timeout_i,
    input logic                    bad_ack_i,
    input logic    [      TAG_W:0] skipped_acks_i
);

  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(REG_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_SLOT_LEN = WORD_W'(REG_SLOT_LEN >> 2);
  localparam logic [WORD_W-1:0] WORD_LFSR_SEED = WORD_W'(REG_LFSR_SEED >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = WORD_W'(REG_ERR_STATUS >> 2);

  localparam int unsigned GREEDY_SPAN = 3 * N_PORTS + 64 + 2;
  localparam int unsigned ITER_SPAN = 7 * ITERATIONS + 6 + 2;

  // ---------------------------------------------------------------------------
  // Reference shadow set
  // ---------------------------------------------------------------------------
  function automatic logic [CFG_W-1:0] lanes16(
      input logic [CFG_W-1:0] old_value, input logic [CFG_W-1:0] data, input logic [1:0] strobe);
    logic [CFG_W-1:0] value;
    value[7:0]  = strobe[0] ? data[7:0] : old_value[7:0];
    value[15:8] = strobe[1] ? data[15:8] : old_value[15:8];
    return value;
  endfunction

  function automatic rz_cfg_t written(input rz_cfg_t old_set, input logic [WORD_W-1:0] word,
                                      input logic [31:0] data, input logic [3:0] strobe);
    rz_cfg_t next_set;
    next_set = old_set;
    if (word == WORD_CTRL) begin
      if (strobe[0]) begin
        next_set.enable = data[0];
        next_set.mode   = rz_mode_e'(data[2:1]);
        next_set.weight = rz_weight_e'(data[3]);
      end
    end else if (word == WORD_LFSR_SEED) begin
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) begin
          next_set.lfsr_seed[8*b+:8] = data[8*b+:8];
        end
      end
    end else begin
      unique case (word - WORD_SLOT_LEN)
        WORD_W'(0): next_set.slot_len = lanes16(old_set.slot_len, data[15:0], strobe[1:0]);
        WORD_W'(1): next_set.frame_len = lanes16(old_set.frame_len, data[15:0], strobe[1:0]);
        WORD_W'(2): next_set.guard_len = lanes16(old_set.guard_len, data[15:0], strobe[1:0]);
        WORD_W'(3): next_set.lookahead = lanes16(old_set.lookahead, data[15:0], strobe[1:0]);
        WORD_W'(4): next_set.threshold = lanes16(old_set.threshold, data[15:0], strobe[1:0]);
        WORD_W'(5): next_set.service_cap = lanes16(old_set.service_cap, data[15:0], strobe[1:0]);
        WORD_W'(6): next_set.age_limit = lanes16(old_set.age_limit, data[15:0], strobe[1:0]);
        WORD_W'(7): next_set.ack_timeout = lanes16(old_set.ack_timeout, data[15:0], strobe[1:0]);
        default: ;
      endcase
    end
    return next_set;
  endfunction

  // THRESHOLD has no legality rule
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic legal(input rz_cfg_t c);
    int unsigned span;
    logic        ok;
    span = int'(c.lookahead) * int'(c.slot_len);
    ok = (c.slot_len >= CFG_W'(MIN_SLOT_LEN)) && (c.frame_len >= CFG_W'(2)) &&
        (c.guard_len >= CFG_W'(1)) && (c.guard_len < c.frame_len) &&
        (c.lookahead >= CFG_W'(1)) && (c.lookahead < c.frame_len) &&
        (c.service_cap >= CFG_W'(1)) && (c.age_limit >= CFG_W'(1)) &&
        (c.age_limit < CFG_W'(SAT_AGE)) && (c.ack_timeout >= CFG_W'(1)) &&
        (c.lfsr_seed != '0);
    unique case (c.mode)
      MODE_GREEDY: ok &= span >= GREEDY_SPAN;
      MODE_ITER:   ok &= span >= ITER_SPAN;
      MODE_ASYNC:  ;
      default:     ok = 1'b0;
    endcase
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic    [WORD_W-1:0] word;
  logic                 write_done;
  logic                 shadow_write;
  rz_cfg_t              shadow_model_q;

  assign word = word_i;
  assign write_done = psel_i && penable_i && pwrite_i;
  assign shadow_write = write_done && (word == WORD_CTRL ||
                                       (word >= WORD_SLOT_LEN && word <= WORD_LFSR_SEED));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_model_q <= CFG_RESET;
    end else if (shadow_write) begin
      shadow_model_q <= written(shadow_model_q, word, pwdata_i, pstrb_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference active set and configuration errors
  // ---------------------------------------------------------------------------
  // A shadow write is checked in the next cycle when the active ENABLE of that
  // cycle is 0. This holds for a write in the boundary cycle that clears
  // ENABLE (section 11.2).
  rz_cfg_t active_model_q;
  rz_cfg_t active_next;
  logic    armed_q;
  logic    write_check_q;
  logic    raise_q;
  logic    check;
  logic    shadow_legal;
  logic    raise;

  assign check        = frame_start_i || write_check_q;
  assign shadow_legal = legal(shadow_model_q);
  assign raise        = check && !shadow_legal && armed_q;
  assign active_next  = (check && shadow_legal) ? shadow_model_q : active_model_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_model_q <= CFG_RESET;
      armed_q        <= 1'b0;
      write_check_q  <= 1'b0;
      raise_q        <= 1'b0;
    end else begin
      active_model_q <= active_next;
      armed_q        <= shadow_write || (armed_q && !(check && !shadow_legal));
      write_check_q  <= shadow_write && !active_next.enable;
      raise_q        <= raise;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference error status
  // ---------------------------------------------------------------------------
  logic [ERR_COUNT-1:0] event_bits;
  logic [ERR_COUNT-1:0] clear_bits;

  always_comb begin
    event_bits                    = '0;
    event_bits[ERR_UNDERFLOW]     = |underflow_i;
    event_bits[ERR_OVERFLOW]      = |overflow_i;
    event_bits[ERR_BAD_REPORT]    = |bad_report_i;
    event_bits[ERR_STALE_GRANT]   = |stale_grant_i;
    event_bits[ERR_LATE_MATCHING] = late_matching_i;
    event_bits[ERR_LATE_ACK]      = late_ack_i;
    event_bits[ERR_ACK_TIMEOUT]   = ack_timeout_i;
    event_bits[ERR_BAD_ACK]       = bad_ack_i;
    event_bits[ERR_SKIPPED_ACK]   = skipped_acks_i != '0;
    event_bits[ERR_CFG]           = raise;

    clear_bits                    = '0;
    if (write_done && word == WORD_ERR_STATUS) begin
      for (int b = 0; b < ERR_COUNT; b++) begin
        clear_bits[b] = pstrb_i[b/8] && pwdata_i[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow apply
  // ---------------------------------------------------------------------------
  a_active_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i == active_model_q);

  a_cfg_error_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_error_i == raise_q);

  // ---------------------------------------------------------------------------
  // Error status
  // ---------------------------------------------------------------------------
  a_error_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> error_events_i == $past(
      event_bits
  ));

  a_status_w1c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> err_status_i == (($past(
      err_status_i
  ) & ~$past(
      clear_bits
  )) | $past(
      error_events_i
  )));

endmodule
