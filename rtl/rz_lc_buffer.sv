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
  // Ownership and the release check
  // ---------------------------------------------------------------------------
  // The check reads the bit as it stands at the start of the cycle. A set for
  // the same address in the same cycle comes from a dequeue that the release
  // preceded, so the release is an error and the set still takes effect.
  logic [CELLS-1:0] owned;
  logic             join_cell;

  assign join_cell            = release_pop && owned[release_head];
  assign events.release_error = release_pop && !owned[release_head];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned <= '0;
    end else begin
      for (int a = 0; a < CELLS; a++) begin
        if (depart.valid && (depart.addr == ADDR_W'(a))) begin
          owned[a] <= 1'b1;
        end else if (join_cell && (release_head == ADDR_W'(a))) begin
          owned[a] <= 1'b0;
        end
      end
    end
  end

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
