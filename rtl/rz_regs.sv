// =============================================================================
// rz_regs.sv : APB4 registers, shadows, counters and errors
// =============================================================================

module rz_regs
  import rz_pkg::*;
#(
    parameter  int N_PORTS    = 64,
    localparam int PORT_W     = $clog2(N_PORTS),
    localparam int ITERATIONS = $clog2(N_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    rz_cfg_if.regs      cfg,
    rz_serve_if.monitor serve,
    rz_event_if.regs    events,

    output logic irq_o
);

  localparam int CNT_W = 32;
  localparam int POPCOUNT_W = PORT_W + 1;

  localparam logic [CFG_W-1:0] GREEDY_MIN_SPAN = CFG_W'(rz_greedy_bound(N_PORTS) + 2);
  localparam logic [CFG_W-1:0] ITER_MIN_SPAN = CFG_W'(rz_iter_bound(ITERATIONS) + 2);

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  logic                  access;
  logic                  write_access;
  logic                  read_access;
  logic [APB_ADDR_W-1:0] addr;
  logic [          31:0] byte_mask;

  assign access       = psel_i && penable_i && rst_ni;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;
  assign addr         = {paddr_i[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow registers
  // ---------------------------------------------------------------------------
  rz_cfg_t shadow;
  rz_cfg_t active;
  logic    shadow_written;

  logic [31:0] shadow_ctrl_word;
  logic [31:0] ctrl_word;

  assign shadow_ctrl_word = 32'({shadow.weight, shadow.mode, shadow.enable});
  assign ctrl_word        = merge(shadow_ctrl_word, pwdata_i, byte_mask);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow         <= CFG_RESET;
      shadow_written <= 1'b0;
    end else begin
      shadow_written <= 1'b0;
      if (write_access) begin
        unique case (addr)
          REG_CTRL: begin
            shadow.enable  <= ctrl_word[CTRL_ENABLE_BIT];
            shadow.mode    <= rz_mode_e'(ctrl_word[CTRL_MODE_LSB+:$bits(rz_mode_e)]);
            shadow.weight  <= rz_weight_e'(ctrl_word[CTRL_WEIGHT_BIT]);
            shadow_written <= 1'b1;
          end
          REG_SLOT_LEN: begin
            shadow.slot_len <= CFG_W'(merge(32'(shadow.slot_len), pwdata_i, byte_mask));
            shadow_written  <= 1'b1;
          end
          REG_FRAME_LEN: begin
            shadow.frame_len <= CFG_W'(merge(32'(shadow.frame_len), pwdata_i, byte_mask));
            shadow_written   <= 1'b1;
          end
          REG_GUARD_LEN: begin
            shadow.guard_len <= CFG_W'(merge(32'(shadow.guard_len), pwdata_i, byte_mask));
            shadow_written   <= 1'b1;
          end
          REG_LOOKAHEAD: begin
            shadow.lookahead <= CFG_W'(merge(32'(shadow.lookahead), pwdata_i, byte_mask));
            shadow_written   <= 1'b1;
          end
          REG_THRESHOLD: begin
            shadow.threshold <= CFG_W'(merge(32'(shadow.threshold), pwdata_i, byte_mask));
            shadow_written   <= 1'b1;
          end
          REG_SERVICE_CAP: begin
            shadow.service_cap <= CFG_W'(merge(32'(shadow.service_cap), pwdata_i, byte_mask));
            shadow_written     <= 1'b1;
          end
          REG_AGE_LIMIT: begin
            shadow.age_limit <= CFG_W'(merge(32'(shadow.age_limit), pwdata_i, byte_mask));
            shadow_written   <= 1'b1;
          end
          REG_ACK_TIMEOUT: begin
            shadow.ack_timeout <= CFG_W'(merge(32'(shadow.ack_timeout), pwdata_i, byte_mask));
            shadow_written     <= 1'b1;
          end
          REG_LFSR_SEED: begin
            shadow.lfsr_seed <= merge(shadow.lfsr_seed, pwdata_i, byte_mask);
            shadow_written   <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Legality of the shadow set
  // ---------------------------------------------------------------------------
  logic [2*CFG_W-1:0] lookahead_span;
  logic               frame_ok;
  logic               span_ok;
  logic               shadow_legal;

  assign lookahead_span = shadow.lookahead * shadow.slot_len;

  assign frame_ok = (shadow.frame_len >= CFG_W'(2))
                 && (shadow.guard_len >= CFG_W'(1))
                 && (shadow.guard_len < shadow.frame_len)
                 && (shadow.lookahead >= CFG_W'(1))
                 && (shadow.lookahead < shadow.frame_len);

  always_comb begin
    unique case (shadow.mode)
      MODE_GREEDY: span_ok = lookahead_span >= (2 * CFG_W)'(GREEDY_MIN_SPAN);
      MODE_ITER:   span_ok = lookahead_span >= (2 * CFG_W)'(ITER_MIN_SPAN);
      default:     span_ok = 1'b1;
    endcase
  end

  assign shadow_legal = (shadow.slot_len >= CFG_W'(MIN_SLOT_LEN))
                     && frame_ok
                     && span_ok
                     && (shadow.mode inside {MODE_GREEDY, MODE_ITER, MODE_ASYNC})
                     && (shadow.service_cap >= CFG_W'(1))
                     && (shadow.age_limit >= CFG_W'(1))
                     && (shadow.age_limit < CFG_W'(SAT_AGE))
                     && (shadow.ack_timeout >= CFG_W'(1))
                     && (shadow.lfsr_seed != '0);

  // ---------------------------------------------------------------------------
  // Apply at frame boundaries, or at once while disabled
  // ---------------------------------------------------------------------------
  logic apply_check;
  logic cfg_raise;
  logic error_reported;

  assign apply_check = cfg.frame_start || (shadow_written && !active.enable);
  assign cfg_raise   = apply_check && !shadow_legal && (!error_reported || shadow_written);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active         <= CFG_RESET;
      error_reported <= 1'b0;
    end else begin
      if (shadow_written) begin
        error_reported <= 1'b0;
      end
      if (apply_check) begin
        if (shadow_legal) begin
          active <= shadow;
        end else if (cfg_raise) begin
          error_reported <= 1'b1;
        end
      end
    end
  end

  assign cfg.cfg = active;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic resend;
  logic clear_counters;
  logic clear_late;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resend         <= 1'b0;
      clear_counters <= 1'b0;
      clear_late     <= 1'b0;
    end else begin
      resend <= write_access && (addr == REG_COMMAND) && pstrb_i[0] && pwdata_i[COMMAND_RESEND_BIT];
      clear_counters <= write_access && (addr == REG_COMMAND)
                     && pstrb_i[0] && pwdata_i[COMMAND_CLEAR_COUNTERS_BIT];
      clear_late <= clear_counters;
    end
  end

  assign cfg.resend = resend;

  // ---------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------
  // Every count and every ERR_STATUS bit passes through this one register, so
  // the per-input events reach the counter adders as short counts, and each
  // error sets its bit and counts from the same staged value. The underflow
  // capture takes the unstaged event and is valid one cycle earlier.
  function automatic logic [POPCOUNT_W-1:0] popcount(input logic [N_PORTS-1:0] bits);
    logic [POPCOUNT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      sum = sum + POPCOUNT_W'(bits[i]);
    end
    return sum;
  endfunction

  typedef struct packed {
    logic                  frame;
    logic                  matching;
    logic [POPCOUNT_W-1:0] matched_pairs;
    logic [POPCOUNT_W-1:0] grants;
    logic                  command;
    logic                  ack;
    logic [POPCOUNT_W-1:0] releases;
    logic [POPCOUNT_W-1:0] cap_expiries;
    logic                  late_matching;
    logic [POPCOUNT_W-1:0] stale_grants;
    logic [POPCOUNT_W-1:0] underflows;
    logic [POPCOUNT_W-1:0] overflows;
    logic [POPCOUNT_W-1:0] bad_reports;
    logic                  late_ack;
    logic                  ack_timeout;
    logic                  bad_ack;
    logic [TAG_W:0]        skipped_acks;
    logic                  cfg;
  } event_counts_t;

  event_counts_t seen;
  event_counts_t staged;

  always_comb begin
    seen.frame         = events.frame;
    seen.matching      = events.matching;
    seen.matched_pairs = events.matching ? events.matched_pairs : '0;
    seen.grants        = popcount(serve.granted & {N_PORTS{serve.done}});
    seen.command       = events.command;
    seen.ack           = events.ack;
    seen.releases      = popcount(events.release_lock);
    seen.cap_expiries  = popcount(events.cap_expiry);
    seen.late_matching = events.late_matching;
    seen.stale_grants  = popcount(events.stale_grant);
    seen.underflows    = popcount(events.underflow);
    seen.overflows     = popcount(events.overflow);
    seen.bad_reports   = popcount(events.bad_report);
    seen.late_ack      = events.late_ack;
    seen.ack_timeout   = events.ack_timeout;
    seen.bad_ack       = events.bad_ack;
    seen.skipped_acks  = events.skipped_acks;
    seen.cfg           = cfg_raise;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      staged <= '0;
    end else begin
      staged <= seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // FRAMES, GRANTS and a CFG error at a frame boundary enter the event stage
  // in the cycle they are seen at the ports. Commands,
  // acknowledgments and every other error arrive one cycle later, so their
  // counters take the clear again one cycle after the others, to drop the
  // events of the write cycle as well. CFG_ERRORS needs no late clear because
  // a shadow write cannot complete in the cycle of the COMMAND write.
  localparam logic [COUNTER_COUNT-1:0] LATE_AT_INTERFACE = COUNTER_COUNT'(
      (64'd1 << CNT_COMMANDS)
    | (64'd1 << CNT_ACKS)
    | (64'd1 << CNT_LATE_MATCHINGS)
    | (64'd1 << CNT_STALE_GRANTS)
    | (64'd1 << CNT_UNDERFLOWS)
    | (64'd1 << CNT_OVERFLOWS)
    | (64'd1 << CNT_BAD_REPORTS)
    | (64'd1 << CNT_LATE_ACKS)
    | (64'd1 << CNT_ACK_TIMEOUTS)
    | (64'd1 << CNT_BAD_ACKS)
    | (64'd1 << CNT_SKIPPED_ACKS)
  );

  logic [COUNTER_COUNT-1:0][CNT_W-1:0] counter;
  logic [COUNTER_COUNT-1:0][CNT_W-1:0] increment;
  logic [COUNTER_COUNT-1:0]            counter_clear;

  always_comb begin
    increment                     = '0;
    increment[CNT_FRAMES]         = CNT_W'(staged.frame);
    increment[CNT_MATCHINGS]      = CNT_W'(staged.matching);
    increment[CNT_MATCHED_PAIRS]  = CNT_W'(staged.matched_pairs);
    increment[CNT_GRANTS]         = CNT_W'(staged.grants);
    increment[CNT_COMMANDS]       = CNT_W'(staged.command);
    increment[CNT_ACKS]           = CNT_W'(staged.ack);
    increment[CNT_RELEASES]       = CNT_W'(staged.releases);
    increment[CNT_CAP_EXPIRIES]   = CNT_W'(staged.cap_expiries);
    increment[CNT_LATE_MATCHINGS] = CNT_W'(staged.late_matching);
    increment[CNT_STALE_GRANTS]   = CNT_W'(staged.stale_grants);
    increment[CNT_UNDERFLOWS]     = CNT_W'(staged.underflows);
    increment[CNT_OVERFLOWS]      = CNT_W'(staged.overflows);
    increment[CNT_BAD_REPORTS]    = CNT_W'(staged.bad_reports);
    increment[CNT_LATE_ACKS]      = CNT_W'(staged.late_ack);
    increment[CNT_ACK_TIMEOUTS]   = CNT_W'(staged.ack_timeout);
    increment[CNT_BAD_ACKS]       = CNT_W'(staged.bad_ack);
    increment[CNT_SKIPPED_ACKS]   = CNT_W'(staged.skipped_acks);
    increment[CNT_CFG_ERRORS]     = CNT_W'(staged.cfg);
  end

  assign counter_clear = {COUNTER_COUNT{clear_counters}}
                       | ({COUNTER_COUNT{clear_late}} & LATE_AT_INTERFACE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter <= '0;
    end else begin
      for (int c = 0; c < COUNTER_COUNT; c++) begin
        if (counter_clear[c]) begin
          counter[c] <= '0;
        end else begin
          counter[c] <= counter[c] + increment[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error status, capture and interrupt
  // ---------------------------------------------------------------------------
  logic [ERR_COUNT-1:0] error_events;
  logic [ERR_COUNT-1:0] err_status;
  logic [ERR_COUNT-1:0] err_irq_en;
  logic                 irq_q;
  logic [ERR_COUNT-1:0] err_clear;
  logic [   PORT_W-1:0] capture_input;
  logic [   PORT_W-1:0] capture_output;
  logic                 capture_valid;

  always_comb begin
    error_events                    = '0;
    error_events[ERR_UNDERFLOW]     = staged.underflows != '0;
    error_events[ERR_OVERFLOW]      = staged.overflows != '0;
    error_events[ERR_BAD_REPORT]    = staged.bad_reports != '0;
    error_events[ERR_STALE_GRANT]   = staged.stale_grants != '0;
    error_events[ERR_LATE_MATCHING] = staged.late_matching;
    error_events[ERR_LATE_ACK]      = staged.late_ack;
    error_events[ERR_ACK_TIMEOUT]   = staged.ack_timeout;
    error_events[ERR_BAD_ACK]       = staged.bad_ack;
    error_events[ERR_SKIPPED_ACK]   = staged.skipped_acks != '0;
    error_events[ERR_CFG]           = staged.cfg;
  end

  always_comb begin
    err_clear = '0;
    if (write_access && (addr == REG_ERR_STATUS)) begin
      err_clear = ERR_COUNT'(pwdata_i & byte_mask);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_status <= '0;
      err_irq_en <= '0;
      irq_q      <= 1'b0;
    end else begin
      err_status <= (err_status & ~err_clear) | error_events;
      if (write_access && (addr == REG_ERR_IRQ_EN)) begin
        err_irq_en <= ERR_COUNT'(merge(32'(err_irq_en), pwdata_i, byte_mask));
      end
      irq_q <= |(err_status & err_irq_en);
    end
  end

  // Gated so that irq_o is low from the first cycle of a reset, one cycle
  // before the synchronous reset clears irq_q
  assign irq_o = irq_q && rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_input  <= '0;
      capture_output <= '0;
      capture_valid  <= 1'b0;
    end else begin
      for (int i = N_PORTS - 1; i >= 0; i--) begin
        if (events.underflow[i]) begin
          capture_input  <= PORT_W'(i);
          capture_output <= events.underflow_output[i];
          capture_valid  <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] COUNTER_END = REG_COUNTER_BASE + APB_ADDR_W'(4 * COUNTER_COUNT);

  logic [          31:0] read_data;
  logic                  read_ok;
  logic                  write_ok;
  logic                  in_counters;
  logic [APB_ADDR_W-3:0] counter_index;

  assign in_counters   = (addr >= REG_COUNTER_BASE) && (addr < COUNTER_END);
  assign counter_index = paddr_i[APB_ADDR_W-1:2] - REG_COUNTER_BASE[APB_ADDR_W-1:2];

  function automatic logic [31:0] cfg_word(input rz_cfg_t c, input logic [APB_ADDR_W-1:0] offset);
    logic [31:0] word;
    unique case (offset)
      REG_CTRL:        word = 32'({c.weight, c.mode, c.enable});
      REG_SLOT_LEN:    word = 32'(c.slot_len);
      REG_FRAME_LEN:   word = 32'(c.frame_len);
      REG_GUARD_LEN:   word = 32'(c.guard_len);
      REG_LOOKAHEAD:   word = 32'(c.lookahead);
      REG_THRESHOLD:   word = 32'(c.threshold);
      REG_SERVICE_CAP: word = 32'(c.service_cap);
      REG_AGE_LIMIT:   word = 32'(c.age_limit);
      REG_ACK_TIMEOUT: word = 32'(c.ack_timeout);
      REG_LFSR_SEED:   word = c.lfsr_seed;
      default:         word = '0;
    endcase
    return word;
  endfunction

  function automatic logic is_cfg(input logic [APB_ADDR_W-1:0] offset);
    return (offset == REG_CTRL) || ((offset >= REG_SLOT_LEN) && (offset <= REG_LFSR_SEED));
  endfunction

  logic [31:0] shadow_word;
  logic [31:0] active_word;

  assign shadow_word = cfg_word(shadow, addr);
  assign active_word = cfg_word(active, addr - REG_ACTIVE_OFFSET);

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    if (is_cfg(addr)) begin
      read_data = shadow_word;
      write_ok  = 1'b1;
    end else if (is_cfg(addr - REG_ACTIVE_OFFSET) && (addr >= REG_ACTIVE_OFFSET)) begin
      read_data = active_word;
    end else if (in_counters) begin
      read_data = counter[counter_index];
    end else begin
      unique case (addr)
        REG_ID:     read_data = ID_VALUE;
        REG_PARAM:  read_data = 32'({4'(TAG_W), 4'(ITERATIONS), 8'(N_PORTS)});
        REG_COMMAND: begin
          read_data = '0;
          write_ok  = 1'b1;
        end
        REG_ERR_STATUS: begin
          read_data = 32'(err_status);
          write_ok  = 1'b1;
        end
        REG_ERR_IRQ_EN: begin
          read_data = 32'(err_irq_en);
          write_ok  = 1'b1;
        end
        REG_UNDERFLOW_CAPTURE: begin
          read_data = {
            capture_valid, 15'd0, PORT_FIELD_W'(capture_output), PORT_FIELD_W'(capture_input)
          };
        end
        REG_STATUS: read_data = {31'd0, shadow != active};
        default:    read_ok = 1'b0;
      endcase
    end
  end

  assign pready_o  = 1'b1;
  assign prdata_o  = read_access ? read_data : '0;
  assign pslverr_o = access && (pwrite_i ? !write_ok : !read_ok);

  // pprot is accepted and ignored
  logic unused_prot;
  assign unused_prot = ^pprot_i;

endmodule
