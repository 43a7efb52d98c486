// =============================================================================
// rz_sys_occupancy.sv : Scheduler VOQ occupancy rebuilt from its ports
// =============================================================================

module rz_sys_occupancy
  import rz_sys_pkg::*;
#(
    parameter  int N_PORTS = 4,
    localparam int PORT_W  = $clog2(N_PORTS)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [N_PORTS-1:0]             manager_rst_ni,
    input logic [N_PORTS-1:0]             tvalid_i,
    input logic [N_PORTS-1:0]             tready_i,
    input logic [N_PORTS-1:0][      31:0] tdata_i,
    input logic [N_PORTS-1:0]             resync_i,
    input logic [N_PORTS-1:0]             grant_valid_i,
    input logic [N_PORTS-1:0][PORT_W-1:0] grant_port_i
);

  timeunit 1ns; timeprecision 100ps;

  localparam int KIND_ARRIVAL = 0;
  localparam int KIND_DISCARD = 1;
  localparam int KIND_HEAD = 2;
  localparam int KIND_RESYNC = 3;

  localparam int REPORT_BOUND = 2 * N_PORTS + 8;

  rz_sys_env shared;

  // Report taken in the previous cycle, applied around the serve of that
  // cycle, whose grant shows in this one
  bit        taken       [N_PORTS];
  int        taken_kind  [N_PORTS];
  int        taken_port  [N_PORTS];
  int        taken_count [N_PORTS];
  int        taken_waited[N_PORTS];
  int        occupancy   [N_PORTS] [N_PORTS];

  // Grants served to the VOQ of a report while it waited with tready low,
  // which bound the stale-grant margin of a discard
  int        waited      [N_PORTS];
  bit        was_waiting [N_PORTS];

  // Line-card shadow of the same counts
  int        shadow      [N_PORTS] [N_PORTS];
  bit        bound_open  [N_PORTS];
  bit        waiting     [N_PORTS];

  // Count obligations: every cycle in which U(j) and SH(j) differ owes that
  // difference, lowered by the count reports of its kind accepted from then
  // on and cut at every later cycle to the difference of its kind standing.
  // Cells reported are summed per kind, arrival first, and an obligation is
  // met once the sum reaches its target.
  typedef struct {
    longint cycle;
    int     cells;
    longint target;
  } obligation_t;

  obligation_t obligations[N_PORTS] [N_PORTS] [$];
  int          owed_sign  [N_PORTS] [N_PORTS];
  longint      reported   [N_PORTS] [N_PORTS] [2];

  // Counts that a manager's reset leaves at the scheduler
  int          stale      [N_PORTS] [N_PORTS];
  bit          in_reset   [N_PORTS];

  initial begin
    shared = sys_env();
    clear();
  end

  function automatic void clear();
    foreach (taken[i]) taken[i] = 0;
    foreach (occupancy[i, j]) begin
      occupancy[i][j]   = 0;
      shadow[i][j]      = 0;
      stale[i][j]       = 0;
      owed_sign[i][j]   = 0;
      reported[i][j][0] = 0;
      reported[i][j][1] = 0;
      obligations[i][j].delete();
    end
    foreach (bound_open[i]) begin
      bound_open[i] = 0;
      waiting[i] = 0;
      waited[i] = 0;
      was_waiting[i] = 0;
      in_reset[i] = 0;
    end
  endfunction

  function automatic int report_port(int i);
    return int'(tdata_i[i][24:17]);
  endfunction

  // Shadow as the line card keeps it: the grant of a cycle, then the report.
  // A grant that finds SH(j) = 0 is an unexpected grant, which only a count
  // left by the manager's reset may cause.
  function automatic void shadow_cycle(int i);
    logic        [31:0] word;
    grant_note_t        note;
    int                 kind;
    int                 j;
    int                 count;
    if (grant_valid_i[i]) begin
      j = int'(grant_port_i[i]);
      if (shadow[i][j] > 0) begin
        shadow[i][j]--;
      end else begin
        note.cycle = rz_tb_pkg::now() - 1;
        note.port  = j;
        shared.unexpected_notes[i].push_back(note);
        if (stale[i][j] > 0) stale[i][j]--;
        else
          shared.fail($sformatf(
                      "input %0d: grant for output %0d finds SH(j) = 0 with no stale count", i, j));
      end
    end
    bound_open[i] = tready_i[i] && !resync_i[i];
    waiting[i] = tvalid_i[i] && !tready_i[i];
    if (!(tvalid_i[i] && tready_i[i])) return;
    word  = tdata_i[i];
    kind  = int'(word[31:29]);
    j     = int'(word[24:17]);
    count = int'(word[15:0]);
    if (kind == KIND_RESYNC) begin
      for (int k = 0; k < N_PORTS; k++) shadow[i][k] = 0;
    end else if (j < N_PORTS && (kind == KIND_ARRIVAL || kind == KIND_DISCARD)) begin
      shadow[i][j] = (kind == KIND_ARRIVAL) ? shadow[i][j] + count :
          (count > shadow[i][j]) ? 0 : shadow[i][j] - count;
      reported[i][j][kind] += count;
    end
  endfunction

  function automatic void take_report(int i, logic [31:0] word, bit resync);
    int kind;
    int port;
    kind = int'(word[31:29]);
    port = int'(word[24:17]);
    if (resync) begin
      if (kind == KIND_RESYNC) for (int j = 0; j < N_PORTS; j++) occupancy[i][j] = 0;
      return;
    end
    if (kind > KIND_RESYNC || port >= N_PORTS || kind == KIND_RESYNC) begin
      shared.fail($sformatf("input %0d: bad report 0x%08h", i, word));
      return;
    end
    case (kind)
      KIND_ARRIVAL: shared.arrival_reports++;
      KIND_DISCARD: shared.discard_reports++;
      default:      shared.head_reports++;
    endcase
    if (kind == KIND_ARRIVAL || kind == KIND_DISCARD) begin
      if (word[15:0] == 16'd0)
        shared.fail($sformatf("input %0d: count report of zero cells, 0x%08h", i, word));
      taken[i] = 1;
      taken_kind[i] = kind;
      taken_port[i] = port;
      taken_count[i] = int'(word[15:0]);
      taken_waited[i] = waited[i];
    end
  endfunction

  // A discard beyond the count is a stale-grant event when the excess is
  // within the grants served while it waited, and an underflow otherwise
  function automatic void apply_discard(int i);
    int j;
    int excess;
    j = taken_port[i];
    excess = taken_count[i] - occupancy[i][j];
    if (excess > 0 && excess <= taken_waited[i]) begin
      shared.stale_grant_events++;
    end else if (excess > 0) begin
      shared.fail($sformatf(
                  "input %0d: discard of %0d cells from VOQ %0d holding %0d, %0d grants while it waited",
                  i,
                  taken_count[i],
                  j,
                  occupancy[i][j],
                  taken_waited[i]
                  ));
    end
    occupancy[i][j] = (excess > 0) ? 0 : occupancy[i][j] - taken_count[i];
  endfunction

  // Discard, then serve, then arrival, for the reports of one serve cycle
  always @(posedge clk_i) begin
    int j;
    bit manager_reset;
    if (rst_ni !== 1'b1) begin
      clear();
    end else begin
      for (int i = 0; i < N_PORTS; i++) begin
        manager_reset = manager_rst_ni[i] !== 1'b1;
        if (taken[i] && taken_kind[i] == KIND_DISCARD) apply_discard(i);
        if (grant_valid_i[i]) begin
          j = int'(grant_port_i[i]);
          if (occupancy[i][j] == 0)
            shared.fail($sformatf("input %0d: grant for output %0d with no cell reported", i, j));
          else occupancy[i][j]--;
        end
        if (taken[i] && taken_kind[i] == KIND_ARRIVAL) begin
          j = taken_port[i];
          occupancy[i][j] += taken_count[i];
        end
        taken[i] = 0;

        if (was_waiting[i] && grant_valid_i[i] && int'(grant_port_i[i]) == report_port(i))
          waited[i]++;
        if (tvalid_i[i] && tready_i[i]) take_report(i, tdata_i[i], resync_i[i]);
        if (!(tvalid_i[i] && !tready_i[i])) waited[i] = 0;
        was_waiting[i] = tvalid_i[i] && !tready_i[i];

        if (manager_reset) begin
          // The manager ignores grants and sends nothing while in reset
          for (int k = 0; k < N_PORTS; k++) begin
            shadow[i][k] = 0;
            stale[i][k]  = occupancy[i][k];
          end
          bound_open[i] = 0;
          waiting[i] = 0;
          in_reset[i] = 1;
        end else begin
          if (in_reset[i]) begin
            for (int k = 0; k < N_PORTS; k++) shared.stale_at_reset += stale[i][k];
            in_reset[i] = 0;
          end
          shadow_cycle(i);
        end
      end
    end
    foreach (occupancy[i, j]) begin
      shared.occupancy[i][j] = occupancy[i][j];
      shared.stale[i][j] = stale[i][j];
    end
  end

  // A count report rising in this cycle lies within the range of the line-card
  // specification, section 7.3, taken from U(j) and SH(j) at its start: an
  // arrival from 1 to U - SH, a discard from max(SH - U, 1) to SH
  function automatic int unreported_cells(int i, int j);
    int cells;
    cells = shared.queued[i][j] - shared.counted_grants(i, j);
    return (cells < 0) ? 0 : cells;
  endfunction

  function automatic void check_count(int i);
    logic [31:0] word;
    int          kind;
    int          j;
    int          unreported;
    int          low;
    int          high;
    word = tdata_i[i];
    kind = int'(word[31:29]);
    j    = int'(word[24:17]);
    if (j >= N_PORTS || (kind != KIND_ARRIVAL && kind != KIND_DISCARD)) return;
    unreported = unreported_cells(i, j);
    if (kind == KIND_ARRIVAL) begin
      low  = 1;
      high = unreported - shadow[i][j];
    end else begin
      low  = (shadow[i][j] - unreported > 1) ? shadow[i][j] - unreported : 1;
      high = shadow[i][j];
    end
    if (high > 65535) high = 65535;
    if (int'(word[15:0]) < low || int'(word[15:0]) > high)
      shared.fail($sformatf(
                  "input %0d: %0s report for output %0d counts %0d, allowed %0d to %0d",
                  i,
                  (kind == KIND_ARRIVAL) ? "arrival" : "discard",
                  j,
                  word[15:0],
                  low,
                  high
                  ));
  endfunction

  // A count obligation is met within the bound while tready stays high. It
  // is cut to the difference still standing, and ends with it.
  function automatic void check_obligations(int i, int j, int difference);
    obligation_t entry;
    int          sign;
    int          kind;
    longint      standing;
    sign = (difference > 0) ? 1 : (difference < 0) ? -1 : 0;
    if (!bound_open[i] || sign != owed_sign[i][j]) obligations[i][j].delete();
    owed_sign[i][j] = sign;
    if (!bound_open[i] || sign == 0) return;
    kind = (sign > 0) ? KIND_ARRIVAL : KIND_DISCARD;
    standing = reported[i][j][kind] + ((sign > 0) ? difference : -difference);
    entry.cycle = shared.cycle + 1;
    entry.cells = (sign > 0) ? difference : -difference;
    entry.target = standing;
    obligations[i][j].push_back(entry);
    for (int k = obligations[i][j].size() - 1; k >= 0; k--) begin
      entry = obligations[i][j][k];
      if (standing < entry.target) begin
        entry.target = standing;
        obligations[i][j][k] = entry;
      end
      if (reported[i][j][kind] >= entry.target) begin
        obligations[i][j].delete(k);
      end else if (shared.cycle - entry.cycle > REPORT_BOUND) begin
        shared.fail($sformatf(
                    "input %0d: %0d cells for output %0d owed since cycle %0d and not reported",
                    i,
                    entry.cells,
                    j,
                    entry.cycle
                    ));
        obligations[i][j].delete(k);
      end
    end
  endfunction

  // Count obligations, and the scheduler counts no cell that its line card does not queue, beyond
  // the discard the card owes and the counts its reset left behind. A grant
  // for a flushed cell counts toward the discard owed until it is retired
  // as stale, so the owed discard is taken before the clamp of U(j). Checked
  // between edges, after every model has taken the cycle.
  always @(negedge clk_i) begin
    int difference;
    int counted_now;
    int owed_discard;
    if (rst_ni === 1'b1) begin
      for (int i = 0; i < N_PORTS; i++) begin
        if (tvalid_i[i] && !waiting[i]) check_count(i);
        for (int j = 0; j < N_PORTS; j++) begin
          difference = unreported_cells(i, j) - shadow[i][j];
          check_obligations(i, j, difference);

          counted_now = occupancy[i][j] - stale[i][j];
          if (taken[i] && taken_kind[i] == KIND_DISCARD && taken_port[i] == j)
            counted_now -= (taken_count[i] > counted_now) ? counted_now : taken_count[i];
          owed_discard = shadow[i][j] - (shared.queued[i][j] - shared.counted_grants(i, j));
          if (owed_discard < 0) owed_discard = 0;
          if (counted_now + shared.counted_grants(i, j) > shared.queued[i][j] + owed_discard)
            shared.fail($sformatf(
                        "input %0d: scheduler counts %0d cells for output %0d with %0d grants pending, %0d stale and %0d owed as discards, line card queues %0d",
                        i,
                        occupancy[i][j],
                        j,
                        shared.counted_grants(
                            i, j
                        ),
                        stale[i][j],
                        owed_discard,
                        shared.queued[i][j]
                        ));
        end
      end
    end
  end

endmodule
