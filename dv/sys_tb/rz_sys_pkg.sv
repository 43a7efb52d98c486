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
  localparam logic [11:0] LC_SHARED_SIZE = 12'h010;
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

  localparam int REASON_NONE = 0;
  localparam int REASON_DISABLED = 1;
  localparam int REASON_NO_BUFFER = 2;
  localparam int REASON_SHARED_LIMIT = 3;
  localparam int REASON_HEADROOM_FULL = 4;

  localparam int ENQ_RSP_LATENCY = 2;
  localparam int DESCRIPTOR_LATENCY_MAX = 5;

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
  // Class 0 is lossless and class 1 lossy. A source presents no new cell of
  // a paused group from PAUSE_DELAY cycles after pause_o rises, and sends a
  // request it already presents. Headroom then takes the cells of the group
  // accepted from two cycles before the rise through PAUSE_DELAY cycles after
  // it, one per enqueue cycle, which is at most (PAUSE_DELAY + 4) / 2 = 5.
  // Three cells of margin are added.
  localparam int LOSSLESS_CLASS = 0;
  localparam int LOSSY_CLASS = 1;
  localparam int PAUSE_DELAY = 6;
  localparam int LOSSLESS_HEADROOM = 8;
  localparam int LOSSLESS_MIN = 2;
  localparam int LOSSLESS_XON_DELTA = 2;
  localparam int LOSSY_MIN = 2;
  localparam int LOSSLESS_ALPHA = 7;
  localparam int LOSSY_ALPHA = 6;
  localparam int LOSSLESS_WEIGHT = 1;
  localparam int LOSSY_WEIGHT = 2;
  localparam int SHARED_SIZE = 40;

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
    int              queued              [] [];
    int              pending_grants      [] [];
    int              held                [];
    int              in_flight           [];
    bit              card_idle           [];

    // Per input, published by the occupancy model
    int              occupancy           [] [];

    // Output side: next sequence_number number per (input, output, class)
    int              next_delivery       [] [] [];
    int              admitted_per_queue  [] [] [];
    bit              delivered[longint];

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
    longint          per_card_admitted   [];
    longint          per_card_dropped    [];
    longint          per_card_descriptors[];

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
      pending_grants = new[ports];
      occupancy = new[ports];
      held = new[ports];
      in_flight = new[ports];
      card_idle = new[ports];
      next_delivery = new[ports];
      admitted_per_queue = new[ports];
      per_card_admitted = new[ports];
      per_card_dropped = new[ports];
      per_card_descriptors = new[ports];
      for (int i = 0; i < ports; i++) begin
        queued[i] = new[ports];
        pending_grants[i] = new[ports];
        occupancy[i] = new[ports];
        next_delivery[i] = new[ports];
        admitted_per_queue[i] = new[ports];
        for (int j = 0; j < ports; j++) begin
          next_delivery[i][j] = new[classes];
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
      delivered.delete();
      for (int i = 0; i < n_ports; i++) begin
        held[i] = 0;
        in_flight[i] = 0;
        card_idle[i] = 1;
        per_card_admitted[i] = 0;
        per_card_dropped[i] = 0;
        per_card_descriptors[i] = 0;
        for (int j = 0; j < n_ports; j++) begin
          queued[i][j] = 0;
          pending_grants[i][j] = 0;
          occupancy[i][j] = 0;
          for (int c = 0; c < n_classes; c++) begin
            next_delivery[i][j][c] = 0;
            admitted_per_queue[i][j][c] = 0;
          end
        end
      end
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, message);
      else if (errors == 41) $display("ERROR: further errors are counted and not printed");
    endfunction

    // Output side of the fabric. Cells of one (input, output, class) queue
    // must arrive in admission order, each once, at the output they were
    // admitted for.
    function void deliver(int input_port, int output_port, cell_t cell_entry);
      if (delivered.exists(cell_entry.serial)) begin
        fail($sformatf(
             "output %0d: cell_entry %0d of input %0d delivered twice",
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
             "output %0d: cell_entry %0d of input %0d arrives from input %0d",
             output_port,
             cell_entry.serial,
             cell_entry.input_port,
             input_port
             ));
      if (cell_entry.output_port != output_port)
        fail($sformatf(
             "output %0d: cell_entry %0d of input %0d for output %0d arrives here",
             output_port,
             cell_entry.serial,
             input_port,
             cell_entry.output_port
             ));
      if (cell_entry.sequence_number != next_delivery[cell_entry.input_port][cell_entry.output_port][cell_entry.class_index])
        fail($sformatf(
             "output %0d: queue (%0d, %0d, class %0d) delivers sequence_number %0d, expected %0d",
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
