// =============================================================================
// rz_regs_checker.sv : register access, apply, error and counter assertions
// =============================================================================

module rz_regs_checker
  import rz_pkg::*;
#(
    parameter  int N_PORTS    = 64,
    localparam int PORT_W     = $clog2(N_PORTS),
    localparam int ITERATIONS = $clog2(N_PORTS),
    localparam int WORD_W     = APB_ADDR_W - 2,
    localparam int CNT_W      = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input logic [WORD_W-1:0] word_i,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [      31:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic [      31:0] prdata_o,
    input logic              pready_o,
    input logic              pslverr_o,
    input logic              irq_o,

    // Configuration and commands
    input logic    frame_start_i,
    input rz_cfg_t shadow_i,
    input rz_cfg_t active_i,
    input logic    resend_i,

    // Error status and capture
    input logic [ERR_COUNT-1:0] error_events_i,
    input logic [ERR_COUNT-1:0] err_status_i,
    input logic [ERR_COUNT-1:0] err_irq_en_i,
    input logic                 capture_valid_i,
    input logic [   PORT_W-1:0] capture_input_i,
    input logic [   PORT_W-1:0] capture_output_i,

    // Counted events and counters
    input logic [      N_PORTS-1:0]            grant_i,
    input logic                                matching_i,
    input logic [         PORT_W:0]            matched_pairs_i,
    input logic                                command_i,
    input logic                                ack_i,
    input logic [      N_PORTS-1:0]            release_lock_i,
    input logic [      N_PORTS-1:0]            cap_expiry_i,
    input logic [COUNTER_COUNT-1:0][CNT_W-1:0] counters_i,

    // Error events
    input logic [N_PORTS-1:0]             underflow_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] underflow_output_i,
    input logic [N_PORTS-1:0]             overflow_i,
    input logic [N_PORTS-1:0]             bad_report_i,
    input logic [N_PORTS-1:0]             stale_grant_i,
    input logic                           late_matching_i,
    input logic                           late_ack_i,
    input logic                           ack_timeout_i,
    input logic                           bad_ack_i,
    input logic [    TAG_W:0]             skipped_acks_i
);

  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(REG_ID >> 2);
  localparam logic [WORD_W-1:0] WORD_PARAM = WORD_W'(REG_PARAM >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(REG_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_COMMAND = WORD_W'(REG_COMMAND >> 2);
  localparam logic [WORD_W-1:0] WORD_SLOT_LEN = WORD_W'(REG_SLOT_LEN >> 2);
  localparam logic [WORD_W-1:0] WORD_LFSR_SEED = WORD_W'(REG_LFSR_SEED >> 2);
  localparam logic [WORD_W-1:0] WORD_ACTIVE = WORD_W'(REG_ACTIVE_OFFSET >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = WORD_W'(REG_ERR_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_IRQ_EN = WORD_W'(REG_ERR_IRQ_EN >> 2);
  localparam logic [WORD_W-1:0] WORD_CAPTURE = WORD_W'(REG_UNDERFLOW_CAPTURE >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNTERS = WORD_W'(REG_COUNTER_BASE >> 2);

  localparam int unsigned GREEDY_SPAN = 3 * N_PORTS + 64 + 2;
  localparam int unsigned ITER_SPAN = 7 * ITERATIONS + 6 + 2;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  function automatic logic is_shadow(input logic [WORD_W-1:0] word);
    return (word == WORD_CTRL) || ((word >= WORD_SLOT_LEN) && (word <= WORD_LFSR_SEED));
  endfunction

  function automatic logic is_active(input logic [WORD_W-1:0] word);
    return (word >= WORD_ACTIVE) && is_shadow(word - WORD_ACTIVE);
  endfunction

  function automatic logic is_counter(input logic [WORD_W-1:0] word);
    return (word >= WORD_COUNTERS) && (word < WORD_COUNTERS + WORD_W'(COUNTER_COUNT));
  endfunction

  function automatic logic writable(input logic [WORD_W-1:0] word);
    return is_shadow(word) || (word == WORD_COMMAND) || (word == WORD_ERR_STATUS) ||
        (word == WORD_ERR_IRQ_EN);
  endfunction

  function automatic logic readable(input logic [WORD_W-1:0] word);
    return writable(word) || is_active(word) || is_counter(word) ||
        (word inside {WORD_ID, WORD_PARAM, WORD_CAPTURE, WORD_STATUS});
  endfunction

  function automatic logic [31:0] cfg_field(input rz_cfg_t c, input logic [WORD_W-1:0] offset);
    logic [31:0] value;
    if (offset == WORD_CTRL) begin
      value = 32'({c.weight, c.mode, c.enable});
    end else if (offset == WORD_LFSR_SEED) begin
      value = c.lfsr_seed;
    end else begin
      unique case (offset - WORD_SLOT_LEN)
        WORD_W'(0): value = 32'(c.slot_len);
        WORD_W'(1): value = 32'(c.frame_len);
        WORD_W'(2): value = 32'(c.guard_len);
        WORD_W'(3): value = 32'(c.lookahead);
        WORD_W'(4): value = 32'(c.threshold);
        WORD_W'(5): value = 32'(c.service_cap);
        WORD_W'(6): value = 32'(c.age_limit);
        WORD_W'(7): value = 32'(c.ack_timeout);
        default:    value = '0;
      endcase
    end
    return value;
  endfunction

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
  logic                 access;
  logic                 read_done;
  logic                 write_done;
  logic                 shadow_write;
  logic                 command_write;
  rz_cfg_t              shadow_model_q;

  assign word = word_i;
  assign access = psel_i && penable_i;
  assign read_done = access && !pwrite_i;
  assign write_done = access && pwrite_i;
  assign shadow_write = write_done && is_shadow(word);
  assign command_write = write_done && (word == WORD_COMMAND) && pstrb_i[0];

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
  // Reference error status, interrupt enable and capture
  // ---------------------------------------------------------------------------
  logic [ERR_COUNT-1:0] event_bits;
  logic [ERR_COUNT-1:0] clear_bits;
  logic [ERR_COUNT-1:0] irq_en_model_q;
  logic                 irq_model_q;
  logic                 capture_found;
  logic [   PORT_W-1:0] capture_lowest;
  logic                 capture_valid_q;
  logic [   PORT_W-1:0] capture_input_q;
  logic [   PORT_W-1:0] capture_output_q;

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

  // Lowest input with an underflow in this cycle
  always_comb begin
    capture_found  = 1'b0;
    capture_lowest = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (underflow_i[i] && !capture_found) begin
        capture_found  = 1'b1;
        capture_lowest = PORT_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_en_model_q   <= '0;
      irq_model_q      <= 1'b0;
      capture_valid_q  <= 1'b0;
      capture_input_q  <= '0;
      capture_output_q <= '0;
    end else begin
      if (write_done && word == WORD_ERR_IRQ_EN) begin
        for (int b = 0; b < ERR_COUNT; b++) begin
          if (pstrb_i[b/8]) begin
            irq_en_model_q[b] <= pwdata_i[b];
          end
        end
      end
      irq_model_q <= |(err_status_i & irq_en_model_q);
      if (capture_found) begin
        capture_valid_q  <= 1'b1;
        capture_input_q  <= capture_lowest;
        capture_output_q <= underflow_output_i[capture_lowest];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------
  // The reference counts each event in the cycle it reaches this unit.
  // Frames, grants and a CFG error at a frame boundary arrive in the cycle
  // they are seen at the ports (early). Commands, acknowledgments, the other
  // errors and a CFG error at a write arrive one cycle after their port cycle
  // (late), so a late event of the cycle after the clearing write is dropped.
  // MATCHINGS, MATCHED_PAIRS, RELEASES and CAP_EXPIRIES are taken as early. A
  // counter reads the reference of the cycle before, the event stage of the
  // unit.
  localparam int EVENT_W = (TAG_W > PORT_W) ? TAG_W + 1 : PORT_W + 1;

  function automatic logic [EVENT_W-1:0] ones(input logic [N_PORTS-1:0] bits);
    logic [EVENT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      sum += EVENT_W'(bits[i]);
    end
    return sum;
  endfunction

  logic [COUNTER_COUNT-1:0][EVENT_W-1:0] early_events;
  logic [COUNTER_COUNT-1:0][EVENT_W-1:0] late_events;
  logic [COUNTER_COUNT-1:0][  CNT_W-1:0] counter_model_q;
  logic [COUNTER_COUNT-1:0][  CNT_W-1:0] counter_expected;
  logic                                  clear_write;
  logic                                  clear_write_q;

  assign clear_write = command_write && pwdata_i[COMMAND_CLEAR_COUNTERS_BIT];

  always_comb begin
    early_events                    = '0;
    early_events[CNT_FRAMES]        = EVENT_W'(frame_start_i);
    early_events[CNT_GRANTS]        = ones(grant_i);
    early_events[CNT_MATCHINGS]     = EVENT_W'(matching_i);
    early_events[CNT_MATCHED_PAIRS] = matching_i ? EVENT_W'(matched_pairs_i) : '0;
    early_events[CNT_RELEASES]      = ones(release_lock_i);
    early_events[CNT_CAP_EXPIRIES]  = ones(cap_expiry_i);
    early_events[CNT_CFG_ERRORS]    = EVENT_W'(raise && frame_start_i);

    late_events                     = '0;
    late_events[CNT_COMMANDS]       = EVENT_W'(command_i);
    late_events[CNT_ACKS]           = EVENT_W'(ack_i);
    late_events[CNT_LATE_MATCHINGS] = EVENT_W'(late_matching_i);
    late_events[CNT_STALE_GRANTS]   = ones(stale_grant_i);
    late_events[CNT_UNDERFLOWS]     = ones(underflow_i);
    late_events[CNT_OVERFLOWS]      = ones(overflow_i);
    late_events[CNT_BAD_REPORTS]    = ones(bad_report_i);
    late_events[CNT_LATE_ACKS]      = EVENT_W'(late_ack_i);
    late_events[CNT_ACK_TIMEOUTS]   = EVENT_W'(ack_timeout_i);
    late_events[CNT_BAD_ACKS]       = EVENT_W'(bad_ack_i);
    late_events[CNT_SKIPPED_ACKS]   = EVENT_W'(skipped_acks_i);
    late_events[CNT_CFG_ERRORS]     = EVENT_W'(raise && !frame_start_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_write_q    <= 1'b0;
      counter_model_q  <= '0;
      counter_expected <= '0;
    end else begin
      clear_write_q    <= clear_write;
      counter_expected <= counter_model_q;
      for (int k = 0; k < COUNTER_COUNT; k++) begin
        if (clear_write) begin
          counter_model_q[k] <= '0;
        end else if (clear_write_q) begin
          counter_model_q[k] <= counter_model_q[k] + CNT_W'(early_events[k]);
        end else begin
          counter_model_q[k] <= counter_model_q[k] + CNT_W'(early_events[k]) +
                                CNT_W'(late_events[k]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference read data
  // ---------------------------------------------------------------------------
  // Values of the register map, with the ID of release 1.0
  logic [31:0] read_expected;
  logic        resend_q;

  always_comb begin
    read_expected = '0;
    if (is_shadow(word)) begin
      read_expected = cfg_field(shadow_model_q, word);
    end else if (is_active(word)) begin
      read_expected = cfg_field(active_model_q, word - WORD_ACTIVE);
    end else if (is_counter(word)) begin
      read_expected = counter_expected[word-WORD_COUNTERS];
    end else begin
      unique case (word)
        WORD_ID:         read_expected = 32'h525A_0100;
        WORD_PARAM:      read_expected = {16'd0, 4'(TAG_W), 4'(ITERATIONS), 8'(N_PORTS)};
        WORD_ERR_STATUS: read_expected = 32'(err_status_i);
        WORD_ERR_IRQ_EN: read_expected = 32'(irq_en_model_q);
        WORD_CAPTURE: begin
          read_expected = {
            capture_valid_q, 15'd0, PORT_FIELD_W'(capture_output_q), PORT_FIELD_W'(capture_input_q)
          };
        end
        WORD_STATUS:     read_expected = {31'd0, shadow_model_q != active_model_q};
        default:         read_expected = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resend_q <= 1'b0;
    end else begin
      resend_q <= command_write && pwdata_i[COMMAND_RESEND_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // APB4 response
  // ---------------------------------------------------------------------------
  // Section 11.1 and 12. Reset takes no access and returns 0 without error.
  a_ready :
  assert property (@(posedge clk_i) pready_o);

  a_reset_response :
  assert property (@(posedge clk_i) !rst_ni |-> (prdata_o == '0) && !pslverr_o);

  a_error_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_done |-> pslverr_o == !writable(
      word
  ));

  a_error_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done |-> pslverr_o == !readable(
      word
  ));

  a_error_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> !pslverr_o);

  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done |-> prdata_o == read_expected);

  // Writes change only what they address: the shadow set, ERR_IRQ_EN, the
  // W1C bits of ERR_STATUS below and the COMMAND strobes
  a_shadow_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_i == shadow_model_q);

  a_irq_en_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_irq_en_i == irq_en_model_q);

  a_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resend_i == resend_q);

  // ---------------------------------------------------------------------------
  // Shadow apply
  // ---------------------------------------------------------------------------
  a_active_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i == active_model_q);

  a_cfg_error_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_events_i[ERR_CFG] == raise_q);

  // ---------------------------------------------------------------------------
  // Error status, interrupt and capture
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

  // irq_o follows ERR_STATUS AND ERR_IRQ_EN one cycle later and is low in reset
  a_irq_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !irq_o);

  a_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == irq_model_q);

  // The latest underflow, the lowest input of one cycle, valid until reset
  a_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (capture_valid_i == capture_valid_q) &&
      (capture_input_i == capture_input_q) && (capture_output_i == capture_output_q));

  // ---------------------------------------------------------------------------
  // Counter clear
  // ---------------------------------------------------------------------------
  // Section 11.5: after CLEAR_COUNTERS, no event of the write cycle or before
  // is counted, and every later one is
  for (genvar k = 0; k < COUNTER_COUNT; k++) begin : g_counter
    a_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) counters_i[k] == counter_expected[k]);
  end

endmodule
