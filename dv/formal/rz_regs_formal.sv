// =============================================================================
// rz_regs_formal.sv : register unit proof harness
// =============================================================================

module rz_regs_formal
  import rz_pkg::*;
#(
    parameter  int N_PORTS    = 4,
    localparam int PORT_W     = $clog2(N_PORTS),
    localparam int ITERATIONS = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 requester
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [           2:0] pprot_i,

    // Sequencer time base
    input logic               slot_start_i,
    input logic [STAMP_W-1:0] slot_count_i,
    input logic               frame_start_i,

    // Serve results and events, unconstrained
    input logic [N_PORTS-1:0]             serve_granted_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] serve_granted_output_i,
    input logic                           serve_done_i,
    input logic [N_PORTS-1:0]             underflow_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] underflow_output_i,
    input logic [N_PORTS-1:0]             overflow_i,
    input logic [N_PORTS-1:0]             bad_report_i,
    input logic [N_PORTS-1:0]             stale_grant_i,
    input logic                           frame_i,
    input logic                           matching_i,
    input logic [   PORT_W:0]             matched_pairs_i,
    input logic                           late_matching_i,
    input logic                           command_accept_i,
    input logic                           valid_ack_i,
    input logic                           late_ack_i,
    input logic                           ack_timeout_i,
    input logic                           bad_ack_i,
    input logic [    TAG_W:0]             skipped_acks_i,
    input logic [N_PORTS-1:0]             release_lock_i,
    input logic [N_PORTS-1:0]             cap_expiry_i
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  rz_cfg_if cfg_bus ();
  rz_serve_if #(.N_PORTS(N_PORTS)) serve_bus ();
  rz_event_if #(.N_PORTS(N_PORTS)) event_bus ();

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  // The fabric controller registers a command handshake and a valid
  // acknowledgment before they reach the event interface
  logic        command_q;
  logic        ack_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      command_q <= 1'b0;
      ack_q     <= 1'b0;
    end else begin
      command_q <= command_accept_i;
      ack_q     <= valid_ack_i;
    end
  end

  assign cfg_bus.slot_start         = slot_start_i;
  assign cfg_bus.slot_count         = slot_count_i;
  assign cfg_bus.frame_start        = frame_start_i;

  assign serve_bus.req              = '0;
  assign serve_bus.req_output       = '0;
  assign serve_bus.done             = serve_done_i;
  assign serve_bus.granted          = serve_granted_i;
  assign serve_bus.granted_output   = serve_granted_output_i;
  assign serve_bus.occupancy        = '0;

  assign event_bus.underflow        = underflow_i;
  assign event_bus.underflow_output = underflow_output_i;
  assign event_bus.overflow         = overflow_i;
  assign event_bus.bad_report       = bad_report_i;
  assign event_bus.stale_grant      = stale_grant_i;
  assign event_bus.frame            = frame_i;
  assign event_bus.matching         = matching_i;
  assign event_bus.matched_pairs    = matched_pairs_i;
  assign event_bus.late_matching    = late_matching_i;
  assign event_bus.command          = command_q;
  assign event_bus.ack              = ack_q;
  assign event_bus.late_ack         = late_ack_i;
  assign event_bus.ack_timeout      = ack_timeout_i;
  assign event_bus.bad_ack          = bad_ack_i;
  assign event_bus.skipped_acks     = skipped_acks_i;
  assign event_bus.release_lock     = release_lock_i;
  assign event_bus.cap_expiry       = cap_expiry_i;

  rz_regs #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .paddr_i  (paddr_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .cfg      (cfg_bus.regs),
      .serve    (serve_bus.monitor),
      .events   (event_bus.regs),
      .irq_o    (irq)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start of every trace
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Sections refer to the Interface Specification. An APB access phase
  // follows a setup phase (11.1), and frame boundaries occur only while the
  // active ENABLE is set (3.1).
  logic setup_q;

  always_ff @(posedge clk_i) begin
    setup_q <= psel_i && !penable_i;
  end

  always_comb begin
    if (!first_q && penable_i) begin
      assume (psel_i && setup_q);
    end
    if (rst_ni && frame_start_i) begin
      assume (cfg_bus.cfg.enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference shadow set
  // ---------------------------------------------------------------------------
  // Written from the register map of section 11.1, apart from the unit
  localparam int WORD_W = APB_ADDR_W - 2;

  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(REG_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_SLOT_LEN = WORD_W'(REG_SLOT_LEN >> 2);
  localparam logic [WORD_W-1:0] WORD_FRAME_LEN = WORD_W'(REG_FRAME_LEN >> 2);
  localparam logic [WORD_W-1:0] WORD_GUARD_LEN = WORD_W'(REG_GUARD_LEN >> 2);
  localparam logic [WORD_W-1:0] WORD_LOOKAHEAD = WORD_W'(REG_LOOKAHEAD >> 2);
  localparam logic [WORD_W-1:0] WORD_THRESHOLD = WORD_W'(REG_THRESHOLD >> 2);
  localparam logic [WORD_W-1:0] WORD_SERVICE_CAP = WORD_W'(REG_SERVICE_CAP >> 2);
  localparam logic [WORD_W-1:0] WORD_AGE_LIMIT = WORD_W'(REG_AGE_LIMIT >> 2);
  localparam logic [WORD_W-1:0] WORD_ACK_TIMEOUT = WORD_W'(REG_ACK_TIMEOUT >> 2);
  localparam logic [WORD_W-1:0] WORD_LFSR_SEED = WORD_W'(REG_LFSR_SEED >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = WORD_W'(REG_ERR_STATUS >> 2);

  logic [WORD_W-1:0] word;
  logic              write_done;
  logic              shadow_write;

  assign word         = paddr_i[APB_ADDR_W-1:2];
  assign write_done   = rst_ni && psel_i && penable_i && pwrite_i;
  assign shadow_write = write_done && (word inside {WORD_CTRL, [WORD_SLOT_LEN : WORD_LFSR_SEED]});

  // Half-word field with byte lanes 0 and 1
  function automatic logic [CFG_W-1:0] lanes16(input logic [CFG_W-1:0] old_value,
                                               input logic [31:0] data, input logic [3:0] strobe);
    logic [CFG_W-1:0] value;
    value[7:0]  = strobe[0] ? data[7:0] : old_value[7:0];
    value[15:8] = strobe[1] ? data[15:8] : old_value[15:8];
    return value;
  endfunction

  function automatic logic [LFSR_W-1:0] lanes32(input logic [LFSR_W-1:0] old_value,
                                                input logic [31:0] data, input logic [3:0] strobe);
    logic [LFSR_W-1:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return value;
  endfunction

  rz_cfg_t shadow_model_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_model_q <= CFG_RESET;
    end else if (write_done) begin
      unique case (word)
        WORD_CTRL: begin
          if (pstrb_i[0]) begin
            shadow_model_q.enable <= pwdata_i[0];
            shadow_model_q.mode   <= rz_mode_e'(pwdata_i[2:1]);
            shadow_model_q.weight <= rz_weight_e'(pwdata_i[3]);
          end
        end
        WORD_SLOT_LEN:
        shadow_model_q.slot_len <= lanes16(shadow_model_q.slot_len, pwdata_i, pstrb_i);
        WORD_FRAME_LEN:
        shadow_model_q.frame_len <= lanes16(shadow_model_q.frame_len, pwdata_i, pstrb_i);
        WORD_GUARD_LEN:
        shadow_model_q.guard_len <= lanes16(shadow_model_q.guard_len, pwdata_i, pstrb_i);
        WORD_LOOKAHEAD:
        shadow_model_q.lookahead <= lanes16(shadow_model_q.lookahead, pwdata_i, pstrb_i);
        WORD_THRESHOLD:
        shadow_model_q.threshold <= lanes16(shadow_model_q.threshold, pwdata_i, pstrb_i);
        WORD_SERVICE_CAP:
        shadow_model_q.service_cap <= lanes16(shadow_model_q.service_cap, pwdata_i, pstrb_i);
        WORD_AGE_LIMIT:
        shadow_model_q.age_limit <= lanes16(shadow_model_q.age_limit, pwdata_i, pstrb_i);
        WORD_ACK_TIMEOUT:
        shadow_model_q.ack_timeout <= lanes16(shadow_model_q.ack_timeout, pwdata_i, pstrb_i);
        WORD_LFSR_SEED:
        shadow_model_q.lfsr_seed <= lanes32(shadow_model_q.lfsr_seed, pwdata_i, pstrb_i);
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Reference legality
  // ---------------------------------------------------------------------------
  // The lookahead rule of section 11.3 is taken from a table of the least
  // slot length per lookahead, so that the reference needs no multiplier.
  localparam int G_BOUND = 3 * N_PORTS + 64;
  localparam int I_BOUND = 7 * ITERATIONS + 6;

  function automatic logic span_fits(input logic [CFG_W-1:0] lookahead,
                                     input logic [CFG_W-1:0] slot_len, input int bound);
    int unsigned need;
    need = bound + 2;
    for (int m = 1; m <= need; m++) begin
      if (lookahead == CFG_W'(m)) begin
        return 32'(slot_len) >= (need + m - 1) / m;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic legal(input rz_cfg_t c);
    logic ok;
    ok = (c.slot_len >= CFG_W'(MIN_SLOT_LEN)) && (c.frame_len >= CFG_W'(2)) &&
        (c.guard_len >= CFG_W'(1)) && (c.guard_len < c.frame_len) &&
        (c.lookahead >= CFG_W'(1)) && (c.lookahead < c.frame_len) &&
        (c.service_cap >= CFG_W'(1)) && (c.age_limit >= CFG_W'(1)) &&
        (c.age_limit < CFG_W'(SAT_AGE)) && (c.ack_timeout >= CFG_W'(1)) &&
        (c.lfsr_seed != '0);
    unique case (c.mode)
      MODE_GREEDY: ok &= span_fits(c.lookahead, c.slot_len, G_BOUND);
      MODE_ITER:   ok &= span_fits(c.lookahead, c.slot_len, I_BOUND);
      MODE_ASYNC:  ;
      default:     ok = 1'b0;
    endcase
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference active set and configuration errors
  // ---------------------------------------------------------------------------
  // The shadows are checked at a frame boundary, and in the cycle after a
  // shadow write when the active ENABLE of that cycle is 0 (section 11.2).
  // This includes a write in the boundary cycle that clears ENABLE. A failing
  // check raises the error when a shadow write completed since the last
  // raised error (section 11.3).
  rz_cfg_t active_model_q;
  rz_cfg_t active_next;
  logic    armed_q;
  logic    written_q;
  logic    write_check_q;
  logic    touched_q;
  logic    check;
  logic    shadow_legal;
  logic    raise;

  assign check        = rst_ni && (frame_start_i || write_check_q);
  assign shadow_legal = legal(shadow_model_q);
  assign raise        = check && !shadow_legal && armed_q;
  assign active_next  = (check && shadow_legal) ? shadow_model_q : active_model_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_model_q <= CFG_RESET;
      armed_q        <= 1'b0;
      written_q      <= 1'b0;
      write_check_q  <= 1'b0;
      touched_q      <= 1'b0;
    end else begin
      active_model_q <= active_next;
      armed_q        <= shadow_write || (armed_q && !(check && !shadow_legal));
      written_q      <= shadow_write;
      write_check_q  <= shadow_write && !active_next.enable;
      touched_q      <= touched_q || shadow_write;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference error status
  // ---------------------------------------------------------------------------
  // The interface events set their bits two cycles after the event, and an
  // error sets its bit even in the cycle of a clearing write (section 11.4).
  logic [ERR_COUNT-1:0] event_bits;
  logic [ERR_COUNT-1:0] event_bits_q;
  logic [ERR_COUNT-1:0] clear_bits;
  logic [ERR_COUNT-1:0] clear_bits_q;
  logic [ERR_COUNT-1:0] status_model_q;
  logic [ERR_COUNT-1:0] status_next;
  logic                 raise_q;
  logic                 raise_qq;
  logic                 last_reset_q;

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

    clear_bits                    = '0;
    if (write_done && (word == WORD_ERR_STATUS)) begin
      for (int b = 0; b < ERR_COUNT; b++) begin
        clear_bits[b] = pstrb_i[b/8] && pwdata_i[b];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    last_reset_q <= !rst_ni;
    if (!rst_ni) begin
      event_bits_q <= '0;
      raise_q      <= 1'b0;
      raise_qq     <= 1'b0;
    end else begin
      event_bits_q <= event_bits;
      raise_q      <= raise;
      raise_qq     <= raise_q;
    end
  end

  // The status bits other than CFG follow the reference. CFG is set by the
  // unit's own error stage, whose timing is a separate property.
  always_comb begin
    status_next = (status_model_q & ~clear_bits) | event_bits_q;
    status_next[ERR_CFG] = (status_model_q[ERR_CFG] && !clear_bits[ERR_CFG]) ||
                           u_dut.error_events[ERR_CFG];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_model_q <= '0;
    end else begin
      status_model_q <= status_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference interrupt and underflow capture
  // ---------------------------------------------------------------------------
  // irq_o follows ERR_STATUS AND ERR_IRQ_EN one cycle later (section 11.4).
  // The capture keeps the latest underflow, the lowest input of one cycle
  // (section 4.5).
  localparam logic [WORD_W-1:0] WORD_ERR_IRQ_EN = WORD_W'(REG_ERR_IRQ_EN >> 2);

  logic [ERR_COUNT-1:0] irq_en_model_q;
  logic                 irq_model_q;
  logic                 underflow_found;
  logic [   PORT_W-1:0] underflow_lowest;
  logic                 capture_valid_q;
  logic [   PORT_W-1:0] capture_input_q;
  logic [   PORT_W-1:0] capture_output_q;

  always_comb begin
    underflow_found  = 1'b0;
    underflow_lowest = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      if (underflow_i[i] && !underflow_found) begin
        underflow_found  = 1'b1;
        underflow_lowest = PORT_W'(i);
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
      if (write_done && (word == WORD_ERR_IRQ_EN)) begin
        for (int b = 0; b < ERR_COUNT; b++) begin
          if (pstrb_i[b/8]) begin
            irq_en_model_q[b] <= pwdata_i[b];
          end
        end
      end
      irq_model_q <= |(status_model_q & irq_en_model_q);
      if (underflow_found) begin
        capture_valid_q  <= 1'b1;
        capture_input_q  <= underflow_lowest;
        capture_output_q <= underflow_output_i[underflow_lowest];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------
  // Every counter counts the events seen at the ports after the cycle of a
  // CLEAR_COUNTERS write (section 11.5). The reference counts each event in
  // the cycle it enters the unit. Frames, grants and a CFG error at a frame
  // boundary enter in their port cycle (early). Commands and acknowledgments
  // enter one cycle later through the harness's own register, and the other
  // errors one cycle later as the sources deliver them, and so does a CFG
  // error at a write, whose port cycle is the write (late). A late event in
  // the cycle after the clearing write is therefore dropped. MATCHINGS,
  // MATCHED_PAIRS, RELEASES and CAP_EXPIRIES have no port cycle and are taken
  // as early. The unit's event stage puts every counter one cycle behind the
  // reference.
  localparam logic [WORD_W-1:0] WORD_COMMAND = WORD_W'(REG_COMMAND >> 2);
  localparam int CNT_W = 32;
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
  logic                                  clear_write_qq;

  assign clear_write = write_done && (word == WORD_COMMAND) && pstrb_i[0] &&
                       pwdata_i[COMMAND_CLEAR_COUNTERS_BIT];

  always_comb begin
    early_events                    = '0;
    early_events[CNT_FRAMES]        = EVENT_W'(frame_i);
    early_events[CNT_GRANTS]        = ones(serve_granted_i & {N_PORTS{serve_done_i}});
    early_events[CNT_MATCHINGS]     = EVENT_W'(matching_i);
    early_events[CNT_MATCHED_PAIRS] = matching_i ? EVENT_W'(matched_pairs_i) : '0;
    early_events[CNT_RELEASES]      = ones(release_lock_i);
    early_events[CNT_CAP_EXPIRIES]  = ones(cap_expiry_i);
    early_events[CNT_CFG_ERRORS]    = EVENT_W'(raise && frame_start_i);

    late_events                     = '0;
    late_events[CNT_COMMANDS]       = EVENT_W'(command_q);
    late_events[CNT_ACKS]           = EVENT_W'(ack_q);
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
      clear_write_qq   <= 1'b0;
      counter_model_q  <= '0;
      counter_expected <= '0;
    end else begin
      clear_write_q    <= clear_write;
      clear_write_qq   <= clear_write_q;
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
  // Reference APB4 response
  // ---------------------------------------------------------------------------
  // Register map of section 11.1. Reads of unmapped words return 0, and
  // writes to read-only or unmapped words change nothing; both raise pslverr.
  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(REG_ID >> 2);
  localparam logic [WORD_W-1:0] WORD_PARAM = WORD_W'(REG_PARAM >> 2);
  localparam logic [WORD_W-1:0] WORD_ACTIVE = WORD_W'(REG_ACTIVE_OFFSET >> 2);
  localparam logic [WORD_W-1:0] WORD_CAPTURE = WORD_W'(REG_UNDERFLOW_CAPTURE >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNTERS = WORD_W'(REG_COUNTER_BASE >> 2);

  function automatic logic is_shadow(input logic [WORD_W-1:0] w);
    return w inside {WORD_CTRL, [WORD_SLOT_LEN : WORD_LFSR_SEED]};
  endfunction

  function automatic logic [31:0] field(input rz_cfg_t c, input logic [WORD_W-1:0] w);
    unique case (w)
      WORD_CTRL:        field = {28'd0, c.weight, c.mode, c.enable};
      WORD_SLOT_LEN:    field = {16'd0, c.slot_len};
      WORD_FRAME_LEN:   field = {16'd0, c.frame_len};
      WORD_GUARD_LEN:   field = {16'd0, c.guard_len};
      WORD_LOOKAHEAD:   field = {16'd0, c.lookahead};
      WORD_THRESHOLD:   field = {16'd0, c.threshold};
      WORD_SERVICE_CAP: field = {16'd0, c.service_cap};
      WORD_AGE_LIMIT:   field = {16'd0, c.age_limit};
      WORD_ACK_TIMEOUT: field = {16'd0, c.ack_timeout};
      WORD_LFSR_SEED:   field = c.lfsr_seed;
      default:          field = '0;
    endcase
  endfunction

  logic              read_done;
  logic              writable;
  logic              readable;
  logic              read_known;
  logic [      31:0] read_expected;
  logic [WORD_W-1:0] active_word;
  logic [WORD_W-1:0] counter_word;

  assign read_done    = rst_ni && psel_i && penable_i && !pwrite_i;
  assign active_word  = word - WORD_ACTIVE;
  assign counter_word = word - WORD_COUNTERS;

  always_comb begin
    writable = is_shadow(word) || (word inside {WORD_COMMAND, WORD_ERR_STATUS, WORD_ERR_IRQ_EN});
    readable = writable || (word inside {WORD_ID, WORD_PARAM, WORD_CAPTURE, WORD_STATUS}) ||
               ((word >= WORD_ACTIVE) && is_shadow(active_word)) ||
        ((word >= WORD_COUNTERS) && (counter_word < WORD_W'(COUNTER_COUNT)));

    read_known = 1'b1;
    read_expected = '0;
    if (is_shadow(word)) begin
      read_expected = field(shadow_model_q, word);
    end else if ((word >= WORD_ACTIVE) && is_shadow(active_word)) begin
      read_expected = field(active_model_q, active_word);
    end else if ((word >= WORD_COUNTERS) && (counter_word < WORD_W'(COUNTER_COUNT))) begin
      // Counter reads are proved with the counters
      read_known = 1'b0;
    end else if (word == WORD_ID) begin
      read_expected = 32'h525A_0100;
    end else if (word == WORD_PARAM) begin
      read_expected = {16'd0, 4'(TAG_W), 4'(ITERATIONS), 8'(N_PORTS)};
    end else if (word == WORD_ERR_STATUS) begin
      read_expected = 32'(status_model_q);
    end else if (word == WORD_ERR_IRQ_EN) begin
      read_expected = 32'(irq_en_model_q);
    end else if (word == WORD_CAPTURE) begin
      read_expected = {capture_valid_q, 15'd0, 8'(capture_output_q), 8'(capture_input_q)};
    end else if (word == WORD_STATUS) begin
      read_expected = {31'd0, shadow_model_q != active_model_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  // Writes complete at most every second cycle. The error stage is reset
  // with an empty record, which stands for the untouched legal reset set.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_shadow_model : assert (u_dut.shadow == shadow_model_q);
      a_written_model : assert (u_dut.shadow_written == written_q);
      a_write_spacing : assert (!(written_q && setup_q));
      a_write_check : assert (!write_check_q || written_q);
    end
  end

`ifndef CHECK_STATUS
  always_comb begin
    if (rst_ni && !first_q) begin
      if (!touched_q) begin
        a_untouched_shadow : assert (shadow_model_q == CFG_RESET);
        a_untouched_active : assert (active_model_q == CFG_RESET);
      end else begin
        a_armed_model : assert (armed_q == (!u_dut.error_reported || u_dut.shadow_written));
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef CHECK_APPLY
  // The active set changes only as the reference applies the shadows, and the
  // error is raised once per failing check after a shadow write
  always_comb begin
    if (rst_ni && !first_q) begin
      a_active_model : assert (cfg_bus.cfg == active_model_q);
      a_cfg_error_once : assert (u_dut.error_events[ERR_CFG] == raise_q);
    end
  end
`endif

`ifdef CHECK_STATUS
  // ERR_STATUS is write-one-to-clear in enabled byte lanes only
  always_comb begin
    if (rst_ni && !first_q) begin
      a_status_model : assert (u_dut.err_status == status_model_q);
    end
  end
`endif

`ifdef CHECK_ERROR_TIMING
  // A failing check sets ERR_STATUS.CFG two cycles later. A write is checked
  // in the cycle after it completes, which gives both CFG delays of section
  // 11.4.
  always_comb begin
    if (rst_ni && !first_q && !last_reset_q && raise_qq) begin
      a_cfg_status_set : assert (u_dut.err_status[ERR_CFG]);
    end
  end
`endif

`ifdef CHECK_RESPONSE
  // APB4 response in reset and out of it (sections 11.1 and 12), the
  // interrupt and the underflow capture
  always_comb begin
    a_ready : assert (pready);
    if (!rst_ni) begin
      a_reset_read : assert (prdata == '0);
      a_reset_error : assert (!pslverr);
      a_reset_irq : assert (!irq);
    end else if (!first_q) begin
      a_status_helper : assert (u_dut.err_status == status_model_q);
      a_irq_en_model : assert (u_dut.err_irq_en == irq_en_model_q);
      a_error : assert (pslverr == (psel_i && penable_i && (pwrite_i ? !writable : !readable)));
      a_irq : assert (irq == irq_model_q);
      a_capture :
      assert ({u_dut.capture_valid, u_dut.capture_input, u_dut.capture_output} ==
              {capture_valid_q, capture_input_q, capture_output_q});
      if (read_done && read_known) begin
        a_read_data : assert (prdata == read_expected);
      end
    end
  end
`endif

`ifdef CHECK_COUNTERS
  // Induction helpers. The reference is 0 in the cycle after a clearing
  // write, and the unit takes the clear one and two cycles after it. The
  // write of that cycle is not a shadow write, so no CFG error of a write
  // check can fall in it.
  always_comb begin
    if (rst_ni && !first_q) begin
      a_clear_stage :
      assert ({u_dut.clear_counters, u_dut.clear_late} == {clear_write_q, clear_write_qq});
      a_clear_not_checked : assert (!(clear_write_q && write_check_q));
      if (clear_write_q) begin
        a_model_cleared : assert (counter_model_q == '0);
      end
    end
  end

  // A counter counts no event of the write cycle or before, and every later
  // one (section 11.5)
  for (genvar k = 0; k < COUNTER_COUNT; k++) begin : g_counter
    always_comb begin
      if (rst_ni && !first_q) begin
        a_count : assert (u_dut.counter[k] == counter_expected[k]);
        if (read_done && (word == WORD_COUNTERS + WORD_W'(k))) begin
          a_read : assert (prdata == counter_expected[k]);
        end
      end
    end
  end
`endif

`ifdef CHECK_REACH
  always_comb begin
    if (rst_ni && !first_q) begin
      c_apply_at_boundary : cover (frame_start_i && shadow_legal && armed_q);
      c_apply_disabled :
      cover (write_check_q && shadow_legal && (shadow_model_q != active_model_q));
      c_error_raised : cover (raise && write_check_q);
      c_error_again : cover (raise && frame_start_i);
      c_error_held : cover (check && !shadow_legal && !armed_q);
      c_write_disabling_boundary :
      cover (frame_start_i && shadow_write && shadow_legal && !shadow_model_q.enable);
      c_status_cleared : cover (|(clear_bits & status_model_q & ~event_bits_q));
      c_clear_frame_same : cover (clear_write && frame_i);
      c_clear_frame_next : cover (clear_write_q && frame_i);
      c_clear_command_same : cover (clear_write && command_accept_i);
      c_clear_command_next : cover (clear_write_q && command_accept_i);
      c_clear_error_same : cover (clear_write_q && underflow_i != '0);
      c_clear_error_next : cover (clear_write_qq && underflow_i != '0);
      c_clear_cfg_boundary : cover (clear_write && raise && frame_start_i);
      c_two_underflows : cover ((underflow_i & (underflow_i - 1'b1)) != '0);
      c_irq_raised : cover (irq);
      c_read_unmapped : cover (read_done && !readable);
      c_write_read_only : cover (write_done && !writable);
    end
  end
`endif

endmodule
