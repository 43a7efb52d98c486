// =============================================================================
// rz_lc_buffer.sv : free list, releases and cell ownership
// =============================================================================

module rz_lc_buffer
  import rz_lc_pkg::*;
#(
    // The common parameter set of the units; only CELLS sizes this one
    // verilator lint_off UNUSEDPARAM
    parameter  int N_OUTPUTS = 64,
    parameter  int N_CLASSES = 8,
    parameter  int N_SOURCES = 8,
    // verilator lint_on UNUSEDPARAM
    parameter  int CELLS     = 8192,
    localparam int ADDR_W    = $clog2(CELLS),
    localparam int CNT_W     = ADDR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              s_rel_tvalid_i,
    output logic              s_rel_tready_o,
    input  logic [ADDR_W-1:0] s_rel_addr_i,

    rz_lc_cfg_if.unit     cfg,
    rz_lc_alloc_if.buffer alloc,
    rz_lc_depart_if.unit  depart,
    rz_lc_event_if.buffer events
);

  localparam int RELEASE_W = $clog2(RELEASE_FIFO_DEPTH);
  localparam int PREFETCH_DEPTH = 2;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Release FIFO
  // ---------------------------------------------------------------------------
  logic [RELEASE_FIFO_DEPTH-1:0][ADDR_W-1:0] release_entry;
  logic [         RELEASE_W-1:0]             release_write_ptr;
  logic [         RELEASE_W-1:0]             release_read_ptr;
  logic [           RELEASE_W:0]             release_count;
  logic                                      release_full;
  logic                                      release_push;
  logic                                      release_pop;
  logic [            ADDR_W-1:0]             release_head;

  assign release_full   = release_count == (RELEASE_W + 1)'(RELEASE_FIFO_DEPTH);
  assign s_rel_tready_o = rst_ni && !release_full;
  assign release_push   = s_rel_tvalid_i && s_rel_tready_o;
  assign release_pop    = !cfg.enq_phase && (release_count != '0);
  assign release_head   = release_entry[release_read_ptr];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_write_ptr <= '0;
      release_read_ptr  <= '0;
      release_count     <= '0;
    end else begin
      if (release_push) begin
        release_write_ptr <= release_write_ptr + 1'b1;
      end
      if (release_pop) begin
        release_read_ptr <= release_read_ptr + 1'b1;
      end
      release_count <= release_count + (RELEASE_W + 1)'(release_push)
                     - (RELEASE_W + 1)'(release_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_push) begin
      release_entry[release_write_ptr] <= s_rel_addr_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership words
  // ---------------------------------------------------------------------------
  // Builds below 128 cells split their cells over two words, so that every
  // build has a word address.
  localparam int WORD_W = (CELLS >= 128) ? 64 : CELLS / 2;
  localparam int WORDS = CELLS / WORD_W;
  localparam int BIT_W = $clog2(WORD_W);
  localparam int WORD_ADDR_W = $clog2(WORDS);

  logic [      WORDS-1:0] word_valid;
  logic                   set_valid_q;
  logic                   set_write_q;
  logic [     ADDR_W-1:0] set_addr_q;
  logic                   clear_valid_q;
  logic [     ADDR_W-1:0] clear_addr_q;
  logic                   check_read;
  logic [WORD_ADDR_W-1:0] check_read_word;
  logic                   check_word_valid_q;
  logic                   check_collide_q;
  logic [     WORD_W-1:0] check_word;
  logic [     WORD_W-1:0] check_base;
  logic [     WORD_W-1:0] head_bit;
  logic [     WORD_W-1:0] forward_bit;
  logic [     WORD_W-1:0] resolved_word_q;
  logic                   check_forward;
  logic                   owned_head;
  logic                   own_write;
  logic [     ADDR_W-1:0] own_write_addr;
  logic [WORD_ADDR_W-1:0] own_write_word;
  logic [     WORD_W-1:0] own_write_bit;
  logic [     WORD_W-1:0] own_write_data;
  logic [     WORD_W-1:0] own_write_mask;
  logic                   join_cell;

  // Dequeue sets, pending in the E cycle and written in the D cycle after
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      set_valid_q <= 1'b0;
      set_write_q <= 1'b0;
    end else begin
      set_valid_q <= depart.valid;
      set_write_q <= set_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (depart.valid) begin
      set_addr_q <= depart.addr;
    end
  end

  // Passed checks, cleared in the E cycle after
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= join_cell;
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_cell) begin
      clear_addr_q <= release_head;
    end
  end

  // The E cycle before a check reads the word of the entry that the check
  // will take, which is the FIFO head, or the incoming release when the FIFO
  // is empty.
  assign check_read = cfg.enq_phase && ((release_count != '0) || release_push);
  assign check_read_word = (release_count != '0) ? release_head[ADDR_W-1:BIT_W]
                                                 : s_rel_addr_i[ADDR_W-1:BIT_W];

  // A read that meets the clear of its own word is not used, because the
  // register file gives no read data for a word written at the same edge.
  // The check takes the word of the check before it instead.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_word_valid_q <= 1'b0;
      check_collide_q    <= 1'b0;
    end else if (check_read) begin
      check_word_valid_q <= word_valid[check_read_word];
      check_collide_q    <= clear_valid_q
                         && (clear_addr_q[ADDR_W-1:BIT_W] == check_read_word);
    end
  end

  // Release check
  // The check sees the ownership at the start of the cycle. The set written
  // in the check cycle is forwarded, because the read came before it. A set
  // from a dequeue in the check cycle itself is not seen, so a release that
  // preceded its dequeue is an error and the set still takes effect.
  assign head_bit = WORD_W'(1) << release_head[BIT_W-1:0];
  assign check_base = check_collide_q ? resolved_word_q : (check_word_valid_q ? check_word : '0);
  assign check_forward = set_write_q && (set_addr_q == release_head);
  assign owned_head = check_forward || check_base[release_head[BIT_W-1:0]];
  assign join_cell = release_pop && owned_head;
  assign events.release_error = release_pop && !owned_head;

  // Word after the check, for a next check of the same word
  assign forward_bit = (set_write_q && (set_addr_q[ADDR_W-1:BIT_W] == release_head[ADDR_W-1:BIT_W]))
                     ? (WORD_W'(1) << set_addr_q[BIT_W-1:0]) : '0;

  always_ff @(posedge clk_i) begin
    if (release_pop) begin
      resolved_word_q <= (check_base | forward_bit) & ~head_bit;
    end
  end

  // Ownership writes, sets in D cycles and clears in E cycles
  // The first set of a word since reset writes the whole word, because the
  // register file is not cleared.
  assign own_write = set_write_q || clear_valid_q;
  assign own_write_addr = set_write_q ? set_addr_q : clear_addr_q;
  assign own_write_word = own_write_addr[ADDR_W-1:BIT_W];
  assign own_write_bit = WORD_W'(1) << own_write_addr[BIT_W-1:0];
  assign own_write_data = set_write_q ? own_write_bit : '0;
  assign own_write_mask = (set_write_q && !word_valid[own_write_word]) ? '1 : own_write_bit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_valid <= '0;
    end else if (set_write_q) begin
      word_valid[own_write_word] <= 1'b1;
    end
  end

  rz_lc_regfile #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ownership (
      .clk_i  (clk_i),
      .ren_i  (check_read),
      .raddr_i(check_read_word),
      .rdata_o(check_word),
      .wen_i  (own_write),
      .waddr_i(own_write_word),
      .wdata_i(own_write_data),
      .wmask_i(own_write_mask)
  );

`ifndef RZ_LC_ASAP7_MACROS
  // Ownership view
  // The checkers and the formal harness read every bit as it stands at the
  // start of the cycle. That is the model's word, zero while not valid, with
  // a set waiting for its write added and a clear waiting for its write
  // taken out. It reads the model's array, which the macros do not have.
  logic [CELLS-1:0] owned;

  for (genvar w = 0; w < WORDS; w++) begin : g_owned
    logic [WORD_W-1:0] pending_set;
    logic [WORD_W-1:0] pending_clear;

    assign pending_set =
        ((set_valid_q || set_write_q) && (set_addr_q[ADDR_W-1:BIT_W] == WORD_ADDR_W'(w)))
      ? (WORD_W'(1) << set_addr_q[BIT_W-1:0]) : '0;
    assign pending_clear =
        (clear_valid_q && (clear_addr_q[ADDR_W-1:BIT_W] == WORD_ADDR_W'(w)))
      ? (WORD_W'(1) << clear_addr_q[BIT_W-1:0]) : '0;
    assign owned[w*WORD_W+:WORD_W] =
        ((word_valid[w] ? u_ownership.memory[w] : '0) & ~pending_clear) | pending_set;
  end
`endif

  // ---------------------------------------------------------------------------
  // Bump counter and free count
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] bump;
  logic             bump_done;
  logic [CNT_W-1:0] free_count;

  assign bump_done = bump == CNT_W'(CELLS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bump       <= '0;
      free_count <= CNT_W'(CELLS);
    end else begin
      if (alloc.take && !bump_done) begin
        bump <= bump + 1'b1;
      end
      free_count <= free_count + CNT_W'(join_cell) - CNT_W'(alloc.take);
    end
  end

  // ---------------------------------------------------------------------------
  // Free-list RAM: reads in dequeue-phase cycles, writes in enqueue-phase
  // ---------------------------------------------------------------------------
  // A joining address goes straight to the prefetch registers while the RAM
  // holds nothing and a register is free, else it is written to the RAM in
  // the next cycle. ram_count includes that pending write.
  logic [        ADDR_W-1:0] ram_write_ptr;
  logic [        ADDR_W-1:0] ram_read_ptr;
  logic [         CNT_W-1:0] ram_count;
  logic                      ram_read;
  logic                      read_pending;
  logic                      join_bypass;
  logic                      join_to_ram;
  logic                      join_pending;
  logic [        ADDR_W-1:0] join_addr;
  logic                      ram_req;
  logic [        ADDR_W-1:0] ram_addr;
  logic [        ADDR_W-1:0] ram_rdata;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;

  assign ram_read    = !cfg.enq_phase && (ram_count != '0)
                    && (prefetch_count < PREFETCH_CNT_W'(PREFETCH_DEPTH));
  assign join_bypass = join_cell && (ram_count == '0)
                    && (prefetch_count < PREFETCH_CNT_W'(PREFETCH_DEPTH));
  assign join_to_ram = join_cell && !join_bypass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_write_ptr <= '0;
      ram_read_ptr  <= '0;
      ram_count     <= '0;
      read_pending  <= 1'b0;
      join_pending  <= 1'b0;
    end else begin
      read_pending <= ram_read;
      join_pending <= join_to_ram;
      if (ram_read) begin
        ram_read_ptr <= ram_read_ptr + 1'b1;
      end
      if (join_pending) begin
        ram_write_ptr <= ram_write_ptr + 1'b1;
      end
      ram_count <= ram_count + CNT_W'(join_to_ram) - CNT_W'(ram_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (join_to_ram) begin
      join_addr <= release_head;
    end
  end

  assign ram_req  = ram_read || join_pending;
  assign ram_addr = join_pending ? ram_write_ptr : ram_read_ptr;

  rz_lc_ram #(
      .DEPTH(CELLS),
      .WIDTH(ADDR_W)
  ) u_free_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (join_pending),
      .addr_i (ram_addr),
      .wdata_i(join_addr),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Prefetch registers
  // ---------------------------------------------------------------------------
  logic [PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch;
  logic [PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch_next;
  logic [PREFETCH_CNT_W-1:0]             prefetch_count_next;
  logic                                  prefetch_pop;
  logic                                  prefetch_push;
  logic [        ADDR_W-1:0]             prefetch_data;

  assign prefetch_pop  = alloc.take && bump_done;
  assign prefetch_push = read_pending || join_bypass;
  assign prefetch_data = read_pending ? ram_rdata : release_head;

  always_comb begin
    prefetch_next       = prefetch;
    prefetch_count_next = prefetch_count;
    if (prefetch_pop) begin
      for (int i = 0; i < PREFETCH_DEPTH - 1; i++) begin
        prefetch_next[i] = prefetch[i+1];
      end
      prefetch_count_next = prefetch_count_next - 1'b1;
    end
    if (prefetch_push) begin
      for (int i = 0; i < PREFETCH_DEPTH; i++) begin
        if (prefetch_count_next == PREFETCH_CNT_W'(i)) begin
          prefetch_next[i] = prefetch_data;
        end
      end
      prefetch_count_next = prefetch_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prefetch_count <= '0;
    end else begin
      prefetch_count <= prefetch_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    prefetch <= prefetch_next;
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  assign alloc.free_count = free_count;
  assign alloc.addr       = bump_done ? prefetch[0] : bump[ADDR_W-1:0];

endmodule
