// =============================================================================
// rz_lc_buffer_checker.sv : free list, release and ownership assertions
// =============================================================================

module rz_lc_buffer_checker
  import rz_lc_pkg::*;
#(
    parameter  int CELLS          = 8192,
    parameter  int PREFETCH_DEPTH = 2,
    parameter  int WORD_W         = 64,
    localparam int ADDR_W         = $clog2(CELLS),
    localparam int WORDS          = CELLS / WORD_W,
    localparam int BIT_W          = $clog2(WORD_W),
    localparam int WORD_ADDR_W    = $clog2(WORDS),
    localparam int CNT_W          = ADDR_W + 1,
    localparam int RELEASE_W      = $clog2(RELEASE_FIFO_DEPTH),
    localparam int PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enq_phase_i,

    // Release channel
    input logic              s_rel_tvalid_i,
    input logic              s_rel_tready_o,
    input logic [ADDR_W-1:0] s_rel_addr_i,

    // Allocation and departures
    input logic              take_i,
    input logic [ADDR_W-1:0] alloc_addr_i,
    input logic [ CNT_W-1:0] free_count_i,
    input logic              depart_valid_i,
    input logic [ADDR_W-1:0] depart_addr_i,
    input logic              release_error_i,

    // Internal state
    input logic [RELEASE_W:0] release_count_i,
    input logic               release_pop_i,
    input logic [  CELLS-1:0] owned_i,
    input logic               join_cell_i,

    // Ownership pipeline
    input logic [      WORDS-1:0] word_valid_i,
    input logic                   set_valid_i,
    input logic                   set_write_i,
    input logic [     ADDR_W-1:0] set_addr_i,
    input logic                   clear_valid_i,
    input logic [     ADDR_W-1:0] clear_addr_i,
    input logic                   check_read_i,
    input logic [WORD_ADDR_W-1:0] check_read_word_i,
    input logic                   check_collide_i,
    input logic                   check_forward_i,
    input logic                   owned_head_i,
    input logic                   own_write_i,
    input logic [WORD_ADDR_W-1:0] own_write_word_i,
    input logic [     WORD_W-1:0] own_write_data_i,
    input logic [     WORD_W-1:0] own_write_mask_i,

    // Free list
    input logic                      bump_done_i,
    input logic [PREFETCH_CNT_W-1:0] prefetch_count_i,
    input logic [         CNT_W-1:0] ram_count_i,
    input logic                      ram_req_i,
    input logic                      ram_we_i
);

  // ---------------------------------------------------------------------------
  // Release FIFO model
  // ---------------------------------------------------------------------------
  logic [RELEASE_FIFO_DEPTH-1:0][ADDR_W-1:0] fifo_model;
  logic [           RELEASE_W:0]             fifo_count;
  logic                                      push;
  logic                                      check;
  logic [            ADDR_W-1:0]             checked_addr;

  assign push         = s_rel_tvalid_i && s_rel_tready_o;
  assign check        = !enq_phase_i && (fifo_count != '0);
  assign checked_addr = fifo_model[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fifo_count <= '0;
    end else begin
      fifo_count <= fifo_count + (RELEASE_W + 1)'(push) - (RELEASE_W + 1)'(check);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RELEASE_FIFO_DEPTH; i++) begin
      if (check) begin
        if (push && ((RELEASE_W + 1)'(i) == fifo_count - 1'b1)) begin
          fifo_model[i] <= s_rel_addr_i;
        end else if (i < RELEASE_FIFO_DEPTH - 1) begin
          fifo_model[i] <= fifo_model[i+1];
        end
      end else if (push && ((RELEASE_W + 1)'(i) == fifo_count)) begin
        fifo_model[i] <= s_rel_addr_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address state shadow
  // ---------------------------------------------------------------------------
  logic [CELLS-1:0] free_shadow;
  logic [CELLS-1:0] owned_shadow;
  logic [WORDS-1:0] set_words;
  logic [CNT_W-1:0] free_shadow_count;
  logic             joins;

  assign joins = check && owned_shadow[checked_addr];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_shadow       <= '1;
      owned_shadow      <= '0;
      set_words         <= '0;
      free_shadow_count <= CNT_W'(CELLS);
    end else begin
      if (take_i) begin
        free_shadow[alloc_addr_i] <= 1'b0;
      end
      if (joins) begin
        free_shadow[checked_addr]  <= 1'b1;
        owned_shadow[checked_addr] <= 1'b0;
      end
      if (depart_valid_i) begin
        owned_shadow[depart_addr_i]              <= 1'b1;
        set_words[depart_addr_i[ADDR_W-1:BIT_W]] <= 1'b1;
      end
      free_shadow_count <= free_shadow_count + CNT_W'(joins) - CNT_W'(take_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Release handshake and FIFO
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_rel_tready_o);

  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_rel_tready_o == (fifo_count != (RELEASE_W + 1)'(RELEASE_FIFO_DEPTH)));

  a_release_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_count_i == fifo_count);

  a_release_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_count_i <= (RELEASE_W + 1)'(RELEASE_FIFO_DEPTH));

  a_release_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_pop_i |-> release_count_i != '0);

  a_check_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_pop_i == check);

  a_release_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_error_i == (check && !owned_shadow[checked_addr]));

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  a_take_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> enq_phase_i);

  a_depart_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depart_valid_i |-> !enq_phase_i);

  a_ram_write_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_i && ram_we_i |-> enq_phase_i);

  a_ram_read_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_i && !ram_we_i |-> !enq_phase_i);

  // ---------------------------------------------------------------------------
  // Free count, ownership and prefetch
  // ---------------------------------------------------------------------------
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_i == free_shadow_count);

  a_take_with_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> free_count_i != '0);

  a_alloc_addr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_count_i != '0) |-> free_shadow[alloc_addr_i]);

  a_prefetch_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_count_i != '0) && bump_done_i |-> prefetch_count_i != '0);

  a_prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_count_i <= PREFETCH_CNT_W'(PREFETCH_DEPTH));

  a_ram_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_count_i <= CNT_W'(CELLS));

  a_depart_not_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depart_valid_i |-> !free_shadow[depart_addr_i]);

`ifndef RZ_LC_ASAP7_MACROS
  // The macro build has no ownership view, so these two are left out there
  a_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owned_i == owned_shadow);

  a_free_not_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_shadow & owned_i) == '0);
`endif

  // ---------------------------------------------------------------------------
  // Ownership pipeline
  // ---------------------------------------------------------------------------
  logic [     WORD_W-1:0] set_bit;
  logic [     WORD_W-1:0] clear_bit;
  logic [      WORDS-1:0] pending_word;
  logic [     ADDR_W-1:0] depart_addr_q;
  logic                   read_q;
  logic [WORD_ADDR_W-1:0] read_word_q;
  logic                   joins_q;
  logic [     ADDR_W-1:0] joined_addr_q;
  logic                   set_valid_q;
  logic [     ADDR_W-1:0] set_addr_q;
  logic                   own_write_q;
  logic [WORD_ADDR_W-1:0] own_write_word_q;

  assign set_bit = WORD_W'(1) << set_addr_i[BIT_W-1:0];
  assign clear_bit = WORD_W'(1) << joined_addr_q[BIT_W-1:0];
  assign pending_word = (set_valid_i || set_write_i) ? (WORDS'(1) << set_addr_i[ADDR_W-1:BIT_W])
                                                     : '0;

  always_ff @(posedge clk_i) begin
    depart_addr_q    <= depart_addr_i;
    read_q           <= check_read_i;
    read_word_q      <= check_read_word_i;
    joined_addr_q    <= checked_addr;
    set_valid_q      <= set_valid_i;
    set_addr_q       <= set_addr_i;
    own_write_q      <= own_write_i;
    own_write_word_q <= own_write_word_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      joins_q <= 1'b0;
    end else begin
      joins_q <= joins;
    end
  end

  a_check_sees_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check |-> owned_head_i == owned_shadow[checked_addr]);

  a_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_cell_i == joins);

  a_read_before_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check |-> read_q && (read_word_q == checked_addr[ADDR_W-1:BIT_W]));

  a_read_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_read_i |=> check);

  a_read_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_read_i |-> enq_phase_i);

  a_set_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depart_valid_i |=> set_valid_i);

  a_set_from_depart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |-> $past(depart_valid_i));

  a_set_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_valid_i |-> set_addr_i == depart_addr_q);

  a_set_write_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |=> set_write_i);

  a_set_write_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_write_i |-> set_valid_q && (set_addr_i == set_addr_q));

  a_set_write_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_write_i |-> !enq_phase_i);

  a_clear_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_valid_i == joins_q);

  a_clear_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_valid_i |-> clear_addr_i == joined_addr_q);

  a_forward_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check && set_write_i && (set_addr_i == checked_addr) |-> check_forward_i && owned_head_i);

  // A read never meets a set, and a read that meets the clear of its word
  // is replaced by the word of the check before
  a_read_not_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_read_i |-> !set_write_i);

  a_read_meets_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_read_i && own_write_i && (own_write_word_i == check_read_word_i) |=> check_collide_i);

  a_collide_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check && check_collide_i |-> own_write_q
                                && (own_write_word_q == checked_addr[ADDR_W-1:BIT_W]));

  a_write_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(set_write_i && clear_valid_i));

  a_write_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_write_i == (set_write_i || clear_valid_i));

  a_set_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_write_i |-> (own_write_word_i == set_addr_i[ADDR_W-1:BIT_W])
                   && (own_write_data_i == set_bit)
                   && (own_write_mask_i == (word_valid_i[set_addr_i[ADDR_W-1:BIT_W]] ? set_bit
                                                                                    : '1)));

  a_clear_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_valid_i |-> (own_write_word_i == joined_addr_q[ADDR_W-1:BIT_W])
                     && (own_write_data_i == '0) && (own_write_mask_i == clear_bit));

  // A word is valid once the write of its first set is done
  a_word_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (word_valid_i | pending_word) == set_words);

  c_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && check_forward_i);

  c_read_meets_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check_read_i && clear_valid_i && (check_read_word_i == clear_addr_i[ADDR_W-1:BIT_W]));

  c_word_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && check_collide_i && owned_head_i);

  c_first_set_of_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      set_write_i && !word_valid_i[set_addr_i[ADDR_W-1:BIT_W]]);

  c_check_meets_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && depart_valid_i && (depart_addr_i == checked_addr));

  c_every_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i == '1);

endmodule

bind rz_lc_buffer rz_lc_buffer_checker #(
    .CELLS         (CELLS),
    .PREFETCH_DEPTH(PREFETCH_DEPTH),
    .WORD_W        (WORD_W)
) u_buffer_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enq_phase_i      (cfg.enq_phase),
    .s_rel_tvalid_i   (s_rel_tvalid_i),
    .s_rel_tready_o   (s_rel_tready_o),
    .s_rel_addr_i     (s_rel_addr_i),
    .take_i           (alloc.take),
    .alloc_addr_i     (alloc.addr),
    .free_count_i     (alloc.free_count),
    .depart_valid_i   (depart.valid),
    .depart_addr_i    (depart.addr),
    .release_error_i  (events.release_error),
    .release_count_i  (release_count),
    .release_pop_i    (release_pop),
`ifdef RZ_LC_ASAP7_MACROS
    .owned_i          ('0),
`else
    .owned_i          (owned),
`endif
    .join_cell_i      (join_cell),
    .word_valid_i     (word_valid),
    .set_valid_i      (set_valid_q),
    .set_write_i      (set_write_q),
    .set_addr_i       (set_addr_q),
    .clear_valid_i    (clear_valid_q),
    .clear_addr_i     (clear_addr_q),
    .check_read_i     (check_read),
    .check_read_word_i(check_read_word),
    .check_collide_i  (check_collide_q),
    .check_forward_i  (check_forward),
    .owned_head_i     (owned_head),
    .own_write_i      (own_write),
    .own_write_word_i (own_write_word),
    .own_write_data_i (own_write_data),
    .own_write_mask_i (own_write_mask),
    .bump_done_i      (bump_done),
    .prefetch_count_i (prefetch_count),
    .ram_count_i      (ram_count),
    .ram_req_i        (ram_req),
    .ram_we_i         (join_pending)
);
