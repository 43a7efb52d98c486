// =============================================================================
// rz_sys_pkg.sv : System testbench constants, scoreboard and shared state
// =============================================================================

package rz_sys_pkg;

  timeunit 1ns; timeprecision 100ps;

  // ---------------------------------------------------------------------------
  // Line-card manager registers
  // ---------------------------------------------------------------------------
  localparam logic [11:0] LC_ID = 12'h000;
  localparam logic [11:0] LC_CTRL = 12'h008;
  localparam logic [11:0] LC_COMMAND = 12'h00C;
  localparam logic [11:0] LC_SHARED_SIZE = 12'h010;
  localparam logic [11:0] LC_FLUSH = 12'h014;
  localparam logic [11:0] LC_STATUS = 12'h018;
  localparam logic [11:0] LC_FREE_CELLS = 12'h01C;
  localparam logic [11:0] LC_SHARED_USED = 12'h020;
  localparam logic [11:0] LC_QUEUE_INDEX = 12'h034;
  localparam logic [11:0] LC_QUEUE_LENGTH = 12'h038;
  localparam logic [11:0] LC_ERR_STATUS = 12'h080;
  localparam logic [11:0] LC_CLASS_BASE = 12'h100;
  localparam logic [11:0] LC_COUNTER_BASE = 12'h200;
  localparam logic [31:0] LC_ID_VALUE = 32'h4C43_0100;

  localparam int CLASS_STRIDE = 16;
  localparam int CLASS_CTRL = 0;
  localparam int CLASS_MIN = 4;
  localparam int CLASS_HEADROOM = 8;
  localparam int CLASS_XON_DELTA = 12;

  localparam int LC_ENQUEUED = 0;
  localparam int LC_DROPPED = 1;
  localparam int LC_LOSSLESS_DROPS = 2;
  localparam int LC_DEQUEUED = 3;
  localparam int LC_FLUSHED = 4;
  localparam int LC_STALE_GRANTS = 5;
  localparam int LC_UNEXPECTED_GRANTS = 6;
  localparam int LC_GRANT_OVERFLOWS = 7;
  localparam int LC_RELEASE_ERRORS = 8;
  localparam int LC_PAUSE_ASSERTIONS = 9;
  localparam int LC_CFG_ERRORS = 10;
  localparam int LC_COUNTER_COUNT = 11;

  localparam int LC_ERR_UNEXPECTED_GRANT = 1;
  localparam int LC_ERR_RELEASE = 3;

  localparam int FLUSH_CLASS_LSB = 8;
  localparam int FLUSH_ALL_BIT = 12;

  localparam int REASON_NONE = 0;
  localparam int REASON_DISABLED = 1;
  localparam int REASON_NO_BUFFER = 2;
  localparam int REASON_SHARED_LIMIT = 3;
  localparam int REASON_HEADROOM_FULL = 4;

  localparam int ENQ_RSP_LATENCY = 2;

  // A grant taken with an empty grant FIFO gives its descriptor this many
  // cycles later, by the phase of the grant cycle
  localparam int DESCRIPTOR_LATENCY_E = 4;
  localparam int DESCRIPTOR_LATENCY_D = 5;

  function automatic logic [11:0] lc_counter_addr(int index);
    return LC_COUNTER_BASE + 12'(4 * index);
  endfunction

  function automatic logic [11:0] lc_class_addr(int class_index, int offset);
    return LC_CLASS_BASE + 12'(CLASS_STRIDE * class_index + offset);
  endfunction

  function automatic string lc_counter_name(int index);
    string names[LC_COUNTER_COUNT] = '{
        "ENQUEUED",
        "DROPPED",
        "LOSSLESS_DROPS",
        "DEQUEUED",
        "FLUSHED",
        "STALE_GRANTS",
        "UNEXPECTED_GRANTS",
        "GRANT_OVERFLOWS",
        "RELEASE_ERRORS",
        "PAUSE_ASSERTIONS",
        "CFG_ERRORS"
    };
    return names[index];
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic classes of every line card
  // ---------------------------------------------------------------------------
  // Classes 0 and 1 are lossless, the rest lossy, and the highest class is
  // strict. A source presents no new cell of a paused group from PAUSE_DELAY
  // cycles after pause_o rises, and sends a request it already presents.
  // Headroom then takes the cells of the group accepted from two cycles
  // before the rise through PAUSE_DELAY cycles after it, one per enqueue
  // cycle, which is at most (PAUSE_DELAY + 4) / 2 = 5. Three cells of margin
  // are added.
  localparam int LOSSLESS_CLASSES = 2;
  localparam int PAUSE_DELAY = 6;
  localparam int LOSSLESS_HEADROOM = 8;
  localparam int LOSSLESS_MIN = 2;
  localparam int LOSSLESS_XON_DELTA = 2;
  localparam int LOSSY_MIN = 2;
  localparam int LOSSLESS_ALPHA = 7;
  localparam int LOSSY_ALPHA = 6;
  localparam int LOSSLESS_WEIGHT = 1;
  localparam int LOSSY_WEIGHT = 2;
  localparam int SHARED_SIZE = 128;

  function automatic bit class_lossless(int class_index);
    return class_index < LOSSLESS_CLASSES;
  endfunction

  // Releases come back this many cycles after the descriptor at most
  localparam int RELEASE_DELAY_MAX = 40;

  // ---------------------------------------------------------------------------
  // Cells and traffic
  // ---------------------------------------------------------------------------
  typedef struct {
    longint serial;
    int     input_port;
    int     output_port;
    int     class_index;
    int     source;
    int     sequence_number;
    int     stamp;
    longint admitted_cycle;
  } cell_t;

  typedef struct {
    longint cycle;
    int     port;
  } grant_note_t;

  typedef struct {
    real load;
    int  hotspot;
    int  hotspot_percent;
  } traffic_t;

  // ---------------------------------------------------------------------------
  // Shared state and scoreboard
  // ---------------------------------------------------------------------------
  class rz_sys_env;
    int              n_ports;
    int              n_classes;
    longint unsigned seed;
    longint          errors;
    longint          cycle;

    traffic_t        traffic;
    bit              sources_on;

    // Per line card, published by its datapath model
    int              queued                 [] [];
    int              queued_class           [] []   [];
    bit              flush_running          [];
    int              pending_grants         [] [];
    int              held                   [];
    int              in_flight              [];
    bit              card_idle              [];

    // Per input, published by the occupancy model
    int              occupancy              [] [];

    // Output side: next sequence number per (input, output, class), and the
    // cells that leave a queue without crossing, flushed or lost in a reset
    int              next_delivery          [] []   [];
    int              admitted_per_queue     [] []   [];
    bit              delivered[longint];
    bit              removed[longint];

    // Grants that found SH(j) = 0 at a manager and are not yet retired by
    // its datapath model, by input
    grant_note_t     unexpected_notes       [] [$ ];

    // Stale counts a manager's reset left at the scheduler, by input, and
    // the addresses its datapath held
    int              stale                  [] [];
    longint          stale_at_reset;
    int              reset_card;
    longint          held_at_reset;
    bit              synced;

    // Totals
    longint          requests;
    longint          admitted;
    longint          dropped;
    longint          lossless_drops;
    longint          delivered_cells;
    longint          window_delivered;
    bit              window_open;
    longint          grants;
    longint          descriptors;
    longint          arrival_reports;
    longint          discard_reports;
    longint          head_reports;
    longint          paused_cycles;
    longint          flushed_cells;
    longint          flush_targets;
    longint          flush_set_cells;
    longint          flush_arrivals;
    longint          lost_cells;
    longint          stale_grant_events;
    longint          unexpected_grants;

    // Per line card since its manager's reset, for its counters
    longint          per_card_admitted      [];
    longint          per_card_dropped       [];
    longint          per_card_descriptors   [];
    longint          per_card_flushed       [];
    longint          per_card_stale         [];
    longint          per_card_unexpected    [];
    longint          per_card_release_errors[];

    function new();
      errors = 0;
      cycle = 0;
      seed = 1;
      sources_on = 0;
      window_open = 0;
      traffic = '{load: 0.0, hotspot: -1, hotspot_percent: 0};
    endfunction

    function void size(int ports, int classes);
      n_ports = ports;
      n_classes = classes;
      queued = new[ports];
      queued_class = new[ports];
      flush_running = new[ports];
      pending_grants = new[ports];
      occupancy = new[ports];
      held = new[ports];
      in_flight = new[ports];
      card_idle = new[ports];
      next_delivery = new[ports];
      admitted_per_queue = new[ports];
      unexpected_notes = new[ports];
      stale = new[ports];
      per_card_admitted = new[ports];
      per_card_dropped = new[ports];
      per_card_descriptors = new[ports];
      per_card_flushed = new[ports];
      per_card_stale = new[ports];
      per_card_unexpected = new[ports];
      per_card_release_errors = new[ports];
      for (int i = 0; i < ports; i++) begin
        queued[i] = new[ports];
        queued_class[i] = new[ports];
        pending_grants[i] = new[ports];
        occupancy[i] = new[ports];
        stale[i] = new[ports];
        next_delivery[i] = new[ports];
        admitted_per_queue[i] = new[ports];
        for (int j = 0; j < ports; j++) begin
          next_delivery[i][j] = new[classes];
          queued_class[i][j] = new[classes];
          admitted_per_queue[i][j] = new[classes];
        end
      end
      clear();
    endfunction

    function void clear();
      requests = 0;
      admitted = 0;
      dropped = 0;
      lossless_drops = 0;
      delivered_cells = 0;
      window_delivered = 0;
      grants = 0;
      descriptors = 0;
      arrival_reports = 0;
      discard_reports = 0;
      head_reports = 0;
      paused_cycles = 0;
      flushed_cells = 0;
      flush_targets = 0;
      flush_set_cells = 0;
      flush_arrivals = 0;
      lost_cells = 0;
      stale_grant_events = 0;
      unexpected_grants = 0;
      stale_at_reset = 0;
      reset_card = -1;
      held_at_reset = 0;
      synced = 0;
      delivered.delete();
      removed.delete();
      for (int i = 0; i < n_ports; i++) begin
        held[i] = 0;
        in_flight[i] = 0;
        card_idle[i] = 1;
        flush_running[i] = 0;
        unexpected_notes[i].delete();
        clear_card(i);
        for (int j = 0; j < n_ports; j++) begin
          queued[i][j] = 0;
          pending_grants[i][j] = 0;
          occupancy[i][j] = 0;
          stale[i][j] = 0;
          for (int c = 0; c < n_classes; c++) begin
            queued_class[i][j][c] = 0;
            next_delivery[i][j][c] = 0;
            admitted_per_queue[i][j][c] = 0;
          end
        end
      end
    endfunction

    function void clear_card(int card);
      per_card_admitted[card] = 0;
      per_card_dropped[card] = 0;
      per_card_descriptors[card] = 0;
      per_card_flushed[card] = 0;
      per_card_stale[card] = 0;
      per_card_unexpected[card] = 0;
      per_card_release_errors[card] = 0;
    endfunction

    function longint queue_key(int input_port, int output_port, int class_index,
                               int sequence_number);
      return (longint'((input_port * 64 + output_port) * 64 + class_index) << 32) |
          longint'(sequence_number);
    endfunction

    // A cell that leaves its queue without crossing the fabric
    function void remove(cell_t cell_entry);
      removed[queue_key(
          cell_entry.input_port,
          cell_entry.output_port,
          cell_entry.class_index,
          cell_entry.sequence_number
      )] = 1;
    endfunction

    // Next sequence number of a queue that is still to cross
    function int next_to_cross(int input_port, int output_port, int class_index);
      int sequence_number;
      sequence_number = next_delivery[input_port][output_port][class_index];
      while (removed.exists(
          queue_key(input_port, output_port, class_index, sequence_number)
      ))
      sequence_number++;
      next_delivery[input_port][output_port][class_index] = sequence_number;
      return sequence_number;
    endfunction

    // Grants of a manager that raised its grant count G(j)
    function int counted_grants(int card, int output_port);
      int total;
      total = pending_grants[card][output_port];
      foreach (unexpected_notes[card][k])
      if (unexpected_notes[card][k].port == output_port) total--;
      return total;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, message);
      else if (errors == 41) $display("ERROR: further errors are counted and not printed");
    endfunction

    // Output side of the fabric. Cells of one (input, output, class) queue
    // must arrive in admission order, each once, at the output they were
    // admitted for. A flushed or lost cell is passed over.
    function void deliver(int input_port, int output_port, cell_t cell_entry);
      if (delivered.exists(cell_entry.serial)) begin
        fail($sformatf(
             "output %0d: cell %0d of input %0d delivered twice",
             output_port,
             cell_entry.serial,
             input_port
             ));
        return;
      end
      delivered[cell_entry.serial] = 1;
      delivered_cells++;
      if (window_open) window_delivered++;
      if (cell_entry.input_port != input_port)
        fail($sformatf(
             "output %0d: cell %0d of input %0d arrives from input %0d",
             output_port,
             cell_entry.serial,
             cell_entry.input_port,
             input_port
             ));
      if (cell_entry.output_port != output_port)
        fail($sformatf(
             "output %0d: cell %0d of input %0d for output %0d arrives here",
             output_port,
             cell_entry.serial,
             input_port,
             cell_entry.output_port
             ));
      if (cell_entry.sequence_number != next_to_cross(
              cell_entry.input_port, cell_entry.output_port, cell_entry.class_index
          ))
        fail($sformatf(
             "output %0d: queue (%0d, %0d, class %0d) delivers sequence number %0d, expected %0d",
             output_port,
             cell_entry.input_port,
             cell_entry.output_port,
             cell_entry.class_index,
             cell_entry.sequence_number,
             next_delivery[cell_entry.input_port][cell_entry.output_port][cell_entry.class_index]
             ));
      next_delivery[cell_entry.input_port][cell_entry.output_port][cell_entry.class_index] = cell_entry.sequence_number + 1;
    endfunction

    function bit system_idle();
      for (int i = 0; i < n_ports; i++) begin
        if (!card_idle[i]) return 0;
        for (int j = 0; j < n_ports; j++) if (occupancy[i][j] != 0) return 0;
      end
      return 1;
    endfunction
  endclass

  rz_sys_env env_handle;

  function automatic rz_sys_env sys_env();
    if (env_handle == null) env_handle = new();
    return env_handle;
  endfunction

endpackage
