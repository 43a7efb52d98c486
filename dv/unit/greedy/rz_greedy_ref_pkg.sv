// =============================================================================
// rz_greedy_ref_pkg.sv : greedy matcher reference model and stimulus
// =============================================================================

package rz_greedy_ref_pkg;

  import rz_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int MAX_PORTS = 64;
  localparam int STAMP_SPAN = 1 << STAMP_W;
  localparam int SAT_AGE_INT = int'(SAT_AGE);

  typedef rz_key_t key_matrix_t[MAX_PORTS][MAX_PORTS];

  // ---------------------------------------------------------------------------
  // Named-seed random source
  // ---------------------------------------------------------------------------
  // xorshift64* seeded from the FNV-1a hash of a seed name, so every run is
  // the same on every simulator.
  class rz_named_random;
    local longint unsigned state;

    function new(string name);
      longint unsigned hash;
      hash = 64'hcbf2_9ce4_8422_2325;
      for (int c = 0; c < name.len(); c++) begin
        hash = (hash ^ longint'(name[c])) * 64'h0000_0100_0000_01b3;
      end
      state = (hash == 0) ? 64'h9e37_79b9_7f4a_7c15 : hash;
    endfunction

    function int unsigned next32();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return int'((state * 64'h2545_f491_4f6c_dd1d) >> 32);
    endfunction

    // Uniform in [0, limit)
    function int below(int limit);
      return int'(next32() % $unsigned(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Key order
  // ---------------------------------------------------------------------------
  // Written from the interface specification, section 5.2, rules 1 to 5
  function automatic bit key_greater(rz_key_t a, rz_key_t b);
    logic [STAMP_W-1:0] distance;
    if (a.nonempty !== b.nonempty) return a.nonempty;
    if (!a.nonempty) return 1'b0;
    if (a.urgent !== b.urgent) return a.urgent;
    if (a.by_stamp !== b.by_stamp) return a.by_stamp;
    if (!a.by_stamp) return a.value > b.value;
    if (a.saturated !== b.saturated) return a.saturated;
    if (a.saturated) return 1'b0;
    distance = b.value - a.value;
    return (distance >= 1) && (distance <= STAMP_W'(STAMP_SPAN / 2 - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Key makers
  // ---------------------------------------------------------------------------
  function automatic rz_key_t empty_key();
    return '0;
  endfunction

  function automatic rz_key_t length_key(int occupancy);
    rz_key_t key;
    key          = '0;
    key.nonempty = 1'b1;
    key.value    = STAMP_W'(occupancy);
    return key;
  endfunction

  // An age key. now is the current slot number and age the stamp's age in
  // slots, so the stamp wraps whenever age > now.
  function automatic rz_key_t stamp_key(int now, int age, bit urgent);
    rz_key_t key;
    key           = '0;
    key.nonempty  = 1'b1;
    key.urgent    = urgent;
    key.by_stamp  = 1'b1;
    key.saturated = (age >= SAT_AGE_INT);
    key.value     = STAMP_W'((now - age + STAMP_SPAN) % STAMP_SPAN);
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Sorted lists
  // ---------------------------------------------------------------------------
  // Stable insertion sort of one input's VOQs, greatest key first, equal keys
  // by the lower output index.
  function automatic void sort_row(input key_matrix_t keys, input int n, input int row,
                                   output int order[MAX_PORTS]);
    int count;
    count = 0;
    for (int j = 0; j < n; j++) begin
      int place;
      place = count;
      while (place > 0 && key_greater(
          keys[row][j], keys[row][order[place-1]]
      )) begin
        order[place] = order[place-1];
        place--;
      end
      order[place] = j;
      count++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference greedy matching
  // ---------------------------------------------------------------------------
  // Repeated global maximum over every free, unbusy pair with a nonempty key:
  // greatest key, then the input first in rotation order from pointer, then
  // the lower output. It reads the key matrix, never the lists.
  function automatic void reference_match(
      input key_matrix_t keys, input int n, input bit in_busy[MAX_PORTS],
      input bit out_busy[MAX_PORTS], input int pointer, output bit match_valid[MAX_PORTS],
      output int match_output[MAX_PORTS]);
    bit in_free [MAX_PORTS];
    bit out_free[MAX_PORTS];
    for (int i = 0; i < MAX_PORTS; i++) begin
      match_valid[i]  = 1'b0;
      match_output[i] = 0;
      in_free[i]      = (i < n) && !in_busy[i];
      out_free[i]     = (i < n) && !out_busy[i];
    end
    forever begin
      int      best_input;
      int      best_output;
      rz_key_t best_key;
      best_input  = -1;
      best_output = -1;
      best_key    = '0;
      for (int step = 0; step < n; step++) begin
        int i;
        i = (pointer + step) % n;
        if (in_free[i]) begin
          for (int j = 0; j < n; j++) begin
            if (out_free[j] && keys[i][j].nonempty && (best_input < 0 || key_greater(
                    keys[i][j], best_key
                ))) begin
              best_input  = i;
              best_output = j;
              best_key    = keys[i][j];
            end
          end
        end
      end
      if (best_input < 0) break;
      match_valid[best_input]  = 1'b1;
      match_output[best_input] = best_output;
      in_free[best_input]      = 1'b0;
      out_free[best_output]    = 1'b0;
    end
  endfunction

endpackage
