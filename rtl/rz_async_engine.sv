// =============================================================================
// rz_async_engine.sv : EDRRM locks, releases and round-robin rounds
// =============================================================================

module rz_async_engine
  import rz_pkg::*;
#(
    parameter  int N_PORTS = 64,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic               clk_i,
    input logic               rst_ni,
          rz_cfg_if.unit      cfg,
          rz_key_if.reader    keys,
          rz_serve_if.monitor serve,
          rz_async_if.engine  link,
          rz_event_if.engine  events
);

  typedef logic [PORT_W-1:0] port_t;

  function automatic port_t next_port(input port_t port);
    return (port == port_t'(N_PORTS - 1)) ? '0 : port + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-input and per-output state
  // ---------------------------------------------------------------------------
  logic  [N_PORTS-1:0]            input_locked_q;
  logic  [N_PORTS-1:0]            input_reserved_q;
  port_t [N_PORTS-1:0]            lock_output_q;
  port_t [N_PORTS-1:0]            reserve_output_q;
  logic  [N_PORTS-1:0][CFG_W-1:0] grant_count_q;
  logic  [N_PORTS-1:0][OCC_W-1:0] countdown_q;
  port_t [N_PORTS-1:0]            input_pointer_q;

  logic  [N_PORTS-1:0]            output_locked_q;
  logic  [N_PORTS-1:0]            output_reserved_q;
  port_t [N_PORTS-1:0]            owner_q;
  port_t [N_PORTS-1:0]            output_pointer_q;

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  // The check runs in B+2, when the serve result and the end-of-S keys are
  // visible. Requests take B+3 and B+4, grants B+5 and B+6, locks B+7, and
  // the connect pulse leaves in B+8.
  logic  [        1:0]            boundary_delay_q;
  logic                           check_stage;
  logic                           request_a_q;
  logic                           request_b_q;
  logic                           grant_a_q;
  logic                           grant_b_q;
  logic                           lock_stage_q;
  logic                           connect_valid_q;
  logic                           round_abort;

  assign check_stage = boundary_delay_q[1] & link.active & ~link.load_locks;
  assign round_abort = ~link.active | link.load_locks;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boundary_delay_q <= '0;
      request_a_q      <= 1'b0;
      request_b_q      <= 1'b0;
      grant_a_q        <= 1'b0;
      grant_b_q        <= 1'b0;
      lock_stage_q     <= 1'b0;
      connect_valid_q  <= 1'b0;
    end else begin
      boundary_delay_q <= {boundary_delay_q[0], cfg.slot_start};
      request_a_q      <= check_stage;
      request_b_q      <= request_a_q & ~round_abort;
      grant_a_q        <= request_b_q & ~round_abort;
      grant_b_q        <= grant_a_q & ~round_abort;
      lock_stage_q     <= grant_b_q & ~round_abort;
      connect_valid_q  <= lock_stage_q & ~round_abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Locked-input check
  // ---------------------------------------------------------------------------
  // A locked input that is not busy is connected to its lock output, so the
  // serve result of the input is the result of its locked VOQ.
  logic [N_PORTS-1:0]            checked;
  logic [N_PORTS-1:0]            served;
  logic [N_PORTS-1:0][  CFG_W:0] count_next;
  logic [N_PORTS-1:0]            lock_empty;
  logic [N_PORTS-1:0]            cap_reached;
  logic [N_PORTS-1:0]            release_now;
  logic [N_PORTS-1:0][OCC_W-1:0] countdown_next;
  logic [N_PORTS-1:0]            switch_now;
  logic [N_PORTS-1:0]            search_idle_now;
  logic [N_PORTS-1:0]            search_early_now;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      checked[i] = check_stage & serve.done & input_locked_q[i] & ~link.in_busy[i];
      served[i] = serve.done & serve.granted[i];
      count_next[i] = {1'b0, grant_count_q[i]} + (CFG_W + 1)'(served[i]);
      lock_empty[i] = serve.occupancy[i] == '0;
      cap_reached[i] = count_next[i] >= {1'b0, cfg.cfg.service_cap};
      release_now[i] = checked[i] & (lock_empty[i] | cap_reached[i]);
      countdown_next[i] = countdown_q[i] - OCC_W'(served[i]);
      switch_now[i]     = checked[i] & input_reserved_q[i]
                        & (release_now[i] | (countdown_next[i] == '0));
      search_idle_now[i] = check_stage & ~link.in_busy[i]
                         & (~input_locked_q[i] | (release_now[i] & ~input_reserved_q[i]));
      search_early_now[i] = checked[i] & ~input_reserved_q[i] & ~release_now[i]
                          & (serve.occupancy[i] < cfg.cfg.threshold);
    end
  end

  // Round inputs, captured in the check cycle
  logic [N_PORTS-1:0][N_PORTS-1:0] nonempty_q;
  logic [N_PORTS-1:0][N_PORTS-1:0] urgent_q;
  logic [N_PORTS-1:0][  OCC_W-1:0] occupancy_q;
  logic [N_PORTS-1:0]              search_idle_q;
  logic [N_PORTS-1:0]              search_early_q;
  logic [N_PORTS-1:0]              lock_end_q;
  logic [N_PORTS-1:0]              switch_q;
  logic [N_PORTS-1:0]              release_q;
  logic [N_PORTS-1:0]              cap_expiry_q;

  always_ff @(posedge clk_i) begin
    if (check_stage) begin
      for (int i = 0; i < N_PORTS; i++) begin
        for (int j = 0; j < N_PORTS; j++) begin
          nonempty_q[i][j] <= keys.key[i][j].nonempty;
          urgent_q[i][j]   <= keys.key[i][j].urgent;
        end
      end
      occupancy_q <= serve.occupancy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      search_idle_q  <= '0;
      search_early_q <= '0;
      lock_end_q     <= '0;
      switch_q       <= '0;
      release_q      <= '0;
      cap_expiry_q   <= '0;
    end else begin
      release_q    <= check_stage ? release_now : '0;
      cap_expiry_q <= check_stage ? (release_now & ~lock_empty) : '0;
      if (check_stage) begin
        search_idle_q  <= search_idle_now;
        search_early_q <= search_early_now;
        lock_end_q     <= release_now | switch_now;
        switch_q       <= switch_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request: one arbiter per input over its outputs
  // ---------------------------------------------------------------------------
  logic  [N_PORTS-1:0][N_PORTS-1:0] request_vector;
  logic  [N_PORTS-1:0][N_PORTS-1:0] request_urgent_vector;
  port_t [N_PORTS-1:0]              request_start;
  logic  [N_PORTS-1:0]              request_valid;
  port_t [N_PORTS-1:0]              request_output;
  logic  [N_PORTS-1:0]              request_urgent;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        request_vector[i][j] = nonempty_q[i][j] & ~link.out_busy[j]
                             & (search_idle_q[i]
                                | (search_early_q[i] & (lock_output_q[i] != port_t'(j))));
      end
      request_urgent_vector[i] = request_vector[i] & urgent_q[i];
      request_start[i] = search_early_q[i] ? next_port(lock_output_q[i]) : input_pointer_q[i];
    end
  end

  for (genvar i = 0; i < N_PORTS; i++) begin : g_input_arbiter
    rz_rr_arbiter #(
        .WIDTH(N_PORTS)
    ) u_input_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .stage_a_en_i(request_a_q),
        .stage_b_en_i(request_b_q),
        .request_i   (request_vector[i]),
        .urgent_i    (request_urgent_vector[i]),
        .start_i     (request_start[i]),
        .valid_o     (request_valid[i]),
        .index_o     (request_output[i]),
        .urgent_o    (request_urgent[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Grant: one arbiter per free output over its requesters
  // ---------------------------------------------------------------------------
  logic  [N_PORTS-1:0]              output_open;
  logic  [N_PORTS-1:0][N_PORTS-1:0] grant_vector;
  logic  [N_PORTS-1:0][N_PORTS-1:0] grant_urgent_vector;
  logic  [N_PORTS-1:0]              grant_valid;
  port_t [N_PORTS-1:0]              grant_input;
  // The class of the winning request is not needed at an output.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [N_PORTS-1:0]              grant_urgent;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    output_open = ~output_locked_q & ~output_reserved_q & ~link.out_busy;
    for (int j = 0; j < N_PORTS; j++) begin
      for (int i = 0; i < N_PORTS; i++) begin
        grant_vector[j][i] = output_open[j] & request_valid[i] & (request_output[i] == port_t'(j));
        grant_urgent_vector[j][i] = grant_vector[j][i] & request_urgent[i];
      end
    end
  end

  for (genvar j = 0; j < N_PORTS; j++) begin : g_output_arbiter
    rz_rr_arbiter #(
        .WIDTH(N_PORTS)
    ) u_output_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .stage_a_en_i(grant_a_q),
        .stage_b_en_i(grant_b_q),
        .request_i   (grant_vector[j]),
        .urgent_i    (grant_urgent_vector[j]),
        .start_i     (output_pointer_q[j]),
        .valid_o     (grant_valid[j]),
        .index_o     (grant_input[j]),
        .urgent_o    (grant_urgent[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Lock: match grants back to requesters
  // ---------------------------------------------------------------------------
  logic  [N_PORTS-1:0] won;
  logic  [N_PORTS-1:0] won_early;
  logic  [N_PORTS-1:0] connect_d;
  port_t [N_PORTS-1:0] connect_output_d;

  always_comb begin
    for (int i = 0; i < N_PORTS; i++) begin
      won[i] = (search_idle_q[i] | search_early_q[i]) & request_valid[i]
             & grant_valid[request_output[i]]
             & (grant_input[request_output[i]] == port_t'(i));
      connect_d[i] = switch_q[i]
                   | (search_idle_q[i] & won[i]
                      & ~(link.conn_valid[i] & (link.conn_output[i] == request_output[i])));
      connect_output_d[i] = switch_q[i] ? lock_output_q[i] : request_output[i];
    end
    for (int j = 0; j < N_PORTS; j++) begin
      won_early[j] = search_early_q[grant_input[j]];
    end
  end

  // ---------------------------------------------------------------------------
  // Input state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      input_locked_q   <= '0;
      input_reserved_q <= '0;
      lock_output_q    <= '0;
      reserve_output_q <= '0;
      grant_count_q    <= '0;
      countdown_q      <= '0;
      input_pointer_q  <= '0;
    end else if (link.load_locks) begin
      input_locked_q   <= link.conn_valid;
      input_reserved_q <= '0;
      lock_output_q    <= link.conn_output;
      grant_count_q    <= '0;
    end else if (!link.active) begin
      input_locked_q   <= '0;
      input_reserved_q <= '0;
      grant_count_q    <= '0;
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        // Check
        if (switch_now[i]) begin
          input_reserved_q[i] <= 1'b0;
          lock_output_q[i]    <= reserve_output_q[i];
          grant_count_q[i]    <= '0;
          input_pointer_q[i]  <= reserve_output_q[i];
        end else if (release_now[i]) begin
          input_locked_q[i]  <= 1'b0;
          grant_count_q[i]   <= '0;
          input_pointer_q[i] <= next_port(lock_output_q[i]);
        end else if (checked[i]) begin
          grant_count_q[i] <= count_next[i][CFG_W-1:0];
          if (input_reserved_q[i]) begin
            countdown_q[i] <= countdown_next[i];
          end
        end

        // Round result
        if (lock_stage_q && request_valid[i]) begin
          if (search_idle_q[i]) begin
            if (won[i]) begin
              input_locked_q[i]  <= 1'b1;
              lock_output_q[i]   <= request_output[i];
              grant_count_q[i]   <= '0;
              input_pointer_q[i] <= request_output[i];
            end else if (request_urgent[i]) begin
              input_pointer_q[i] <= request_output[i];
            end else begin
              input_pointer_q[i] <= next_port(request_output[i]);
            end
          end else if (search_early_q[i] && won[i]) begin
            input_reserved_q[i] <= 1'b1;
            reserve_output_q[i] <= request_output[i];
            countdown_q[i]      <= occupancy_q[i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output state
  // ---------------------------------------------------------------------------
  // Check results reach the outputs one cycle after the inputs (B+3), which
  // keeps the owner lookup out of the check cycle. The grant stage reads the
  // outputs from B+5 on.
  logic  [N_PORTS-1:0] conn_owned;
  port_t [N_PORTS-1:0] conn_owner;

  always_comb begin
    conn_owned = '0;
    conn_owner = '0;
    for (int i = 0; i < N_PORTS; i++) begin
      for (int j = 0; j < N_PORTS; j++) begin
        if (link.conn_valid[i] && link.conn_output[i] == port_t'(j)) begin
          conn_owned[j] = 1'b1;
          conn_owner[j] = conn_owner[j] | port_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      output_locked_q   <= '0;
      output_reserved_q <= '0;
      owner_q           <= '0;
      output_pointer_q  <= '0;
    end else if (link.load_locks) begin
      output_locked_q   <= conn_owned;
      output_reserved_q <= '0;
      owner_q           <= conn_owner;
    end else if (!link.active) begin
      output_locked_q   <= '0;
      output_reserved_q <= '0;
    end else begin
      for (int j = 0; j < N_PORTS; j++) begin
        // Check
        if (request_a_q) begin
          if (output_locked_q[j] && lock_end_q[owner_q[j]]) begin
            output_locked_q[j]  <= 1'b0;
            output_pointer_q[j] <= next_port(owner_q[j]);
          end
          if (output_reserved_q[j] && switch_q[owner_q[j]]) begin
            output_reserved_q[j] <= 1'b0;
            output_locked_q[j]   <= 1'b1;
            output_pointer_q[j]  <= owner_q[j];
          end
        end

        // Round result
        if (lock_stage_q && grant_valid[j]) begin
          owner_q[j] <= grant_input[j];
          if (won_early[j]) begin
            output_reserved_q[j] <= 1'b1;
          end else begin
            output_locked_q[j]  <= 1'b1;
            output_pointer_q[j] <= grant_input[j];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Connects and events
  // ---------------------------------------------------------------------------
  logic  [N_PORTS-1:0] connect_q;
  port_t [N_PORTS-1:0] connect_output_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      connect_q        <= '0;
      connect_output_q <= '0;
    end else if (lock_stage_q) begin
      connect_q        <= connect_d;
      connect_output_q <= connect_output_d;
    end
  end

  assign link.connect_valid  = connect_valid_q;
  assign link.connect        = connect_q;
  assign link.connect_output = connect_output_q;

  assign events.release_lock = release_q;
  assign events.cap_expiry   = cap_expiry_q;

endmodule
