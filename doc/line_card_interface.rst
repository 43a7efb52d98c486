===========================================================
Ritzville-OCS Line-Card VOQ Manager Interface Specification
===========================================================

1 Design
========

The line-card VOQ manager (rz_lc_top) manages the shared cell buffer of one
line card. It admits cells into virtual output queues, one queue per output
and traffic class, keeps lossless classes free of loss with priority flow
control, reports its queue contents to the scheduler in the scheduler's report
format, and dequeues one cell for every grant. It handles descriptors only.
The line card's datapath owns the buffer memory, writes each admitted cell at
the address that the manager hands out, reads each granted cell from the
address on the dequeue descriptor, and gives the address back on the release
channel once it has read the cell.

Queue q = output x N_CLASSES + class holds the cells of one output and class.
Priority group pg = source x N_CLASSES + class counts the cells that one
ingress source has in the buffer in one class, and carries one pause_o bit.
Every cell address is free, queued, or held by the datapath between its
dequeue and its release.

The manager works with any scheduler that issues grants of the form given in
section 5.1. The report format and the scheduler's handling of reports are
those of the *Ritzville-OCS Interface Specification*, section 4, and its
grants those of its section 6. The report channel can be left unconnected
with m_rep_tready_i tied high.

The block has one clock and one synchronous active-low reset, which is also
the APB PRESETn. The units are listed in the following table.

=============  ==============================================================
Unit           Function
=============  ==============================================================
rz_lc_admit    Priority-group accounting, admission, drop reasons, pause_o
rz_lc_buffer   Free list, release channel, ownership bits, release check
rz_lc_queue    Queue table, per-output counts, link RAM, phase forwarding
rz_lc_dequeue  Grant FIFO, class selection, flush engine, descriptors
rz_lc_report   Shadow counts, count and head reports, resynchronization
rz_lc_regs     APB4 registers, reservation check, counters, errors, irq_o
rz_lc_ram      One-port RAM wrapper
=============  ==============================================================

1.1 Parameters and builds
-------------------------

The builds differ only in parameters. Every parameter is a power of two, so
every index that fits its field names a real output, class, source, queue or
address. The layout build keeps the small build's 1,024 cells with fewer
outputs, classes and sources for layout and its gate-level run. The parameters
and the widths derived from them are listed in the following table.

==========  =====  =====  ======  ======  ==============================================
Parameter   Large  Small  Formal  Layout  Meaning
==========  =====  =====  ======  ======  ==============================================
N_OUTPUTS   64     16     2       4       Scheduler outputs
N_CLASSES   8      8      2       4       Traffic classes
N_SOURCES   8      4      2       2       Ingress sources of the line card
CELLS       8192   1024   8       1024    Buffer cells
N_QUEUES    512    128    4       16      N_OUTPUTS x N_CLASSES
N_PGS       64     32     4       8       N_SOURCES x N_CLASSES
OUTPUT_W    6      4      1       2       clog2(N_OUTPUTS)
CLASS_W     3      3      1       2       clog2(N_CLASSES)
SOURCE_W    3      2      1       1       clog2(N_SOURCES)
ADDR_W      13     10     3       10      Cell address width, clog2(CELLS)
CNT_W       14     11     4       11      Width of counts that can reach CELLS, ADDR_W + 1
==========  =====  =====  ======  ======  ==============================================

The following constants are the same in every build.

==================  =============  ============================================
Constant            Value          Meaning
==================  =============  ============================================
STAMP_W             17             Cell stamp width, as the scheduler's slot count
GRANT_FIFO_DEPTH    4              Grants waiting for their dequeue
RELEASE_FIFO_DEPTH  4              Releases waiting for their check
CFG_SETTLE          8              Settle cycles after a class-table or SHARED_SIZE write
ENQ_RSP_LATENCY     2              Cycles from enqueue acceptance to response
REPORT_BOUND        2N_OUTPUTS+8   Report bound in cycles (136, 40, 12 and 16 cycles in the large, small, formal and layout builds)
==================  =============  ============================================

2 Ports
=======

Every port of rz_lc_top is listed in the following table. Directions are seen
from the block, and pause_o is a packed vector with bit pg for priority group
pg.

==================  =====  ==========  ==========================================
Port                Dir    Width       Description
==================  =====  ==========  ==========================================
clk_i               in     1           Clock, 425 MHz
rst_ni              in     1           Synchronous reset, active low, also PRESETn
paddr_i             in     12          APB4 byte address
psel_i              in     1           APB4 select
penable_i           in     1           APB4 enable
pwrite_i            in     1           APB4 write
pwdata_i            in     32          APB4 write data
pstrb_i             in     4           APB4 byte strobes
pprot_i             in     3           APB4 protection, ignored
prdata_o            out    32          APB4 read data
pready_o            out    1           APB4 ready, always 1
pslverr_o           out    1           APB4 slave error
s_enq_tvalid_i      in     1           Enqueue request valid
s_enq_tready_o      out    1           Enqueue request ready
s_enq_output_i      in     OUTPUT_W    Output of the cell
s_enq_class_i       in     CLASS_W     Class of the cell
s_enq_source_i      in     SOURCE_W    Ingress source of the cell
m_enq_rsp_valid_o   out    1           Enqueue response valid, one cycle
m_enq_rsp_drop_o    out    1           1 when the cell is dropped
m_enq_rsp_reason_o  out    3           Drop reason (section 4.4), 0 when admitted
m_enq_rsp_addr_o    out    ADDR_W      Buffer address of an admitted cell
pause_o             out    N_PGS       XOFF state per priority group (section 4.6)
grant_valid_i       in     1           Grant of one cell, one cycle per grant
grant_port_i        in     OUTPUT_W    Granted output
slot_start_i        in     1           Scheduler slot boundary
slot_count_i        in     17          Scheduler slot number, used as the cell stamp
m_deq_valid_o       out    1           Dequeue descriptor valid, one cycle
m_deq_addr_o        out    ADDR_W      Address of the dequeued cell
m_deq_output_o      out    OUTPUT_W    Output of the cell
m_deq_class_o       out    CLASS_W     Class of the cell
m_deq_source_o      out    SOURCE_W    Source of the cell
m_deq_stamp_o       out    17          Stamp of the cell
m_deq_discard_o     out    1           1 for a flushed cell, 0 for a granted cell
s_rel_tvalid_i      in     1           Release valid
s_rel_tready_o      out    1           Release ready
s_rel_addr_i        in     ADDR_W      Released address
m_rep_tvalid_o      out    1           Report valid
m_rep_tready_i      in     1           Report ready
m_rep_tdata_o       out    32          Report data (section 7.1)
rep_resync_i        in     1           Resynchronization request from the scheduler
irq_o               out    1           Interrupt, level, active high
==================  =====  ==========  ==========================================

The enqueue, release and report channels follow AXI4-Stream. A transfer takes
place in a cycle in which tvalid and tready are both high, and the sender must
hold tvalid and the data stable until the transfer. The manager holds
m_rep_tdata_o stable while m_rep_tvalid_o is high. The response, grant and
descriptor channels have no ready. Every cycle in which their valid is high
carries one item, and the receiver must take it. Fields of these channels are
defined only while their valid is high.

3 Phases
========

The manager alternates between enqueue-phase cycles (E) and dequeue-phase
cycles (D). The first cycle in which rst_ni is high is an E cycle, the next a
D cycle, and they alternate from then on. An enqueue commits its cell in an E
cycle and a dequeue commits in a D cycle, so the two never change the queue
table, the priority-group counts or the free list in the same cycle. The link
RAM is written only in E cycles and read only in D cycles.

In this document a state "at the start of cycle t" includes every change made
up to the end of cycle t - 1, and no change made in cycle t. A change made in
cycle t is seen from cycle t + 1. Configuration belongs to the state, and a
register write completing in cycle W is seen from cycle W + 1.

4 Enqueue and Admission
=======================

4.1 Acceptance and response
---------------------------

s_enq_tready_o is high in every E cycle and low in every D cycle, with two
exceptions. It is low while rst_ni is low, and it is low in the settle window
of every class-table or SHARED_SIZE write, applied or refused. The window
holds the cycle W in which the write completes and the CFG_SETTLE cycles after
it, W to W + 8 (section 8.4). A request is accepted in the E cycle A
in which s_enq_tvalid_i and s_enq_tready_o are both high. The request is
handled in the cycles listed in the following table.

=======  =====  =============================================================
Cycle    Phase  Event
=======  =====  =============================================================
A        E      Request accepted. The cell's stamp is slot_count_i of cycle A.
A + 1    D      Admission decision on the state at the start of A + 1
A + 2    E      Commit and response. An admitted cell takes its address from
                the free list, is appended to its queue, and is counted in its
                priority group, the free count and the per-output count Q(j)
                at the end of A + 2. m_enq_rsp_valid_o is high in A + 2.
A + 3    D      The cell is visible to class selection (section 5.3)
=======  =====  =============================================================

Every accepted request gets exactly one response, ENQ_RSP_LATENCY = 2 cycles
after its acceptance, so responses come in acceptance order. An admitted cell
has m_enq_rsp_drop_o = 0, reason 0 (NONE) and its address on
m_enq_rsp_addr_o. A dropped cell has m_enq_rsp_drop_o = 1 and its reason, and
the address is not defined.

The decision in A + 1 sees every commit up to the end of A, so it sees the
enqueue of the request accepted in A - 2. It does not see a departure or a
release check made in A + 1 itself.

4.2 Regions and counts
----------------------

Each priority group PG = (source, class) keeps three counts, one per region of
the buffer: MINC in the minimum region, SHC in the shared region and HRC in
the headroom. The global state is listed in the following table, with c the
class of the PG.

=========  ====================================================================
Name       Value
=========  ====================================================================
SH_USED    Sum of SHC over every PG
FREE       Free addresses, CELLS minus the addresses allocated and not yet freed
R          Unused reservations: the sum over every PG of max(MIN(c) - MINC, 0),
           plus the sum over every lossless PG of max(HEADROOM(c) - HRC, 0)
T(c)       Dynamic threshold of class c (section 4.3)
=========  ====================================================================

R is exact in every cycle outside the settle window of a class-table or
SHARED_SIZE write (section 8.4). Inside the window it can lag a change of MIN,
HEADROOM or LOSSLESS, and no admission decision or pause_o update depends on
the lagging value, because no request is accepted in the window and pause_o is
held through it (section 4.6).

4.3 Dynamic threshold
---------------------

The threshold of class c is

T(c) = ALPHA(c) x max(SHARED_SIZE - SH_USED, 0)

with ALPHA(c) = 2^(code - 7) for the ALPHA code 0 to 10 of the class table,
which gives 1/128 to 8. It is computed by shifting and is truncated toward
zero, so an ALPHA below 1 shifts right and drops the fraction.

4.4 Admission decision
----------------------

The decision for a cell of class c and priority group PG takes the first rule
of the following table that applies, on the state at the start of A + 1.

====  ===================================================  ==============================
No.   Condition                                            Outcome
====  ===================================================  ==============================
1     CTRL.ENABLE is 0                                     Dropped, reason DISABLED (1)
2     FREE = 0                                             Dropped, reason NO_BUFFER (2)
3     MINC < MIN(c)                                        Admitted to the minimum region
4     SHC < T(c) and SH_USED < SHARED_SIZE and FREE > R    Admitted to the shared region
5     Class c lossless and HRC < HEADROOM(c)               Admitted to the headroom
6     Class c lossless                                     Dropped, reason HEADROOM_FULL (4)
7     Class c lossy                                        Dropped, reason SHARED_LIMIT (3)
====  ===================================================  ==============================

An admitted cell raises the count of its region by one at the end of A + 2. A
drop of a lossless class with reason NO_BUFFER or HEADROOM_FULL is a lossless
drop, which is an error (section 8.5). Whether a drop is lossless is decided
on the class at the start of A + 1. A DISABLED drop is not an error for any
class.

4.5 Departures
--------------

A dequeue or a flush step (section 5) commits in a D cycle and lowers the
counts of the cell's priority group at the end of that cycle. It takes the
cell from HRC if HRC > 0, else from SHC if SHC > 0, else from MINC. The cell
leaves its queue and Q(j) at the same time. FREE does not change at a
departure, because the address stays held by the datapath until its release
(section 6).

4.6 Pause
---------

pause_o has one bit per priority group. For a lossless priority group it is
set when the group's next cell would go to the headroom and cleared when the
group's headroom is empty and its next cell would go to its minimum region or
stay at least XON_DELTA below the threshold. With c the class of the group,
the two conditions are as follows.

* XOFF: HRC > 0, or MINC >= MIN(c) and at least one of SHC >= T(c),
  SH_USED >= SHARED_SIZE and FREE <= R holds.
* XON: HRC = 0, and either MINC < MIN(c), or SHC + XON_DELTA(c) <= T(c) and
  SH_USED < SHARED_SIZE and FREE > R.

The conditions are evaluated in every cycle t on the state at the start of t,
and the bit is registered. pause_o(pg) in cycle t + 1 is 1 when XOFF holds in
t, 0 when XON holds and XOFF does not, and keeps its value of cycle t
otherwise. XOFF wins when both hold, which happens when SHC = T(c) with
XON_DELTA(c) = 0. The bit of a lossy priority group is 0 in cycle t + 1
whenever its class is lossy at the start of t, so a class that becomes lossy
clears its bits. pause_o is 0 in reset and in the first cycle after reset.

The pause register keeps its value in every cycle t in which the settle window
W to W + 8 of a class-table or SHARED_SIZE write is open (section 8.4), so
pause_o(t + 1) = pause_o(t) for t in W to W + 8. pause_o follows the rule
again from W + 10, on the state at the start of W + 9. The hold is needed
because R can lag a class change by a few cycles and catches up within the
window, in which no request is accepted.

Every bit of pause_o that rises counts once in PAUSE_ASSERTIONS, in the cycle
in which pause_o shows it, so several bits rising in one cycle count as
several.

The headroom of a lossless class must cover the cells that a source can send
after its pause_o bit rises. Software sizes it, and with that size no
lossless cell is dropped.

5 Dequeue
=========

5.1 Grants
----------

A grant is a cycle G with grant_valid_i high, naming output j = grant_port_i,
as the scheduler's grant_valid_o and grant_port_o of this line card's input.
At most one grant arrives per cycle. The grant is first checked against the
shadow count SH(j) of section 7.2 at the start of G, with the outcomes listed
in the following table.

===================================  ==========================================
Case at the start of G               Outcome
===================================  ==========================================
SH(j) = 0                            Unexpected grant. Error, counted in G, no
                                     descriptor. SH(j) and G(j) are unchanged.
SH(j) > 0, grant FIFO full           Grant FIFO overflow. Error, counted in G,
                                     no descriptor. SH(j) is lowered by 1 and
                                     G(j) is unchanged.
SH(j) > 0, grant FIFO not full       The grant is pushed into the grant FIFO
                                     at the end of G. SH(j) is lowered by 1
                                     and G(j) raised by 1.
===================================  ==========================================

The grant FIFO holds GRANT_FIFO_DEPTH = 4 grants. It is full when it holds 4
grants at the start of G, whatever is popped in G.

5.2 Dequeue pipeline
--------------------

A pop takes place in every D cycle P in which the grant FIFO is not empty at
the start of P, one pop per D cycle, oldest grant first. A grant of cycle G
pops at G + 1 at the earliest. The popped grant is executed in the cycles
listed in the following table.

=======  =====  =============================================================
Cycle    Phase  Event
=======  =====  =============================================================
P        D      Grant popped
P + 1    E      Class selection for output j on the nonempty queues at the
                start of P + 1 (section 5.3)
P + 2    D      Dequeue commit of the selected queue. Its head is taken from
                the queue table, the link RAM is read at the head address,
                the queue length and Q(j) are lowered by one, the ownership
                bit of the address is set and the priority-group departure is
                committed, all at the end of P + 2. G(j) is lowered by one in
                the same cycle as Q(j).
P + 3    E      Descriptor on m_deq_*, with discard 0. The next head of the
                queue is installed from the link RAM read.
=======  =====  =============================================================

When no queue of output j is nonempty at the start of P + 1, the grant is
stale. A stale grant makes no descriptor, is counted in STALE_GRANTS in
P + 2, and lowers G(j) in P + 2. It is not an error. A grant whose FIFO was
empty gives its descriptor 4 cycles after G when G is an E cycle and 5 cycles
after G when G is a D cycle.

Cells of one queue leave in the order of their enqueue commits. The
descriptor carries the address, output, class, source and stamp of the cell.

5.3 Class selection
-------------------

Selection at P + 1 sees the nonempty queues of output j at the start of
P + 1. When at least one nonempty class has STRICT set, the highest-indexed
of those classes wins. Otherwise the nonempty classes without STRICT share by
weighted round robin, with a pointer PTR(j) and a credit CREDIT(j) per output,
both 0 after reset. The round robin is computed as follows.

1. c is the first nonempty non-strict class at or after PTR(j), cyclically.
2. credit' = CREDIT(j) + 1 when c = PTR(j), else credit' = 1.
3. When credit' >= WEIGHT(c), PTR(j) = (c + 1) mod N_CLASSES and
   CREDIT(j) = 0. Otherwise PTR(j) = c and CREDIT(j) = credit'.

A strict selection, a stale grant and a flush step leave PTR(j) and CREDIT(j)
unchanged. A weight written while a class holds credit takes effect at the
next selection of that class, so a CREDIT(j) already at or above the new
weight moves the pointer on at that selection.

5.4 Flush
---------

A write to FLUSH in cycle W starts a flush of queue (OUTPUT, CLASS) when
ALL = 0, or of every class queue of OUTPUT when ALL = 1. The write is refused
as a configuration error and nothing is flushed when a flush is running
(STATUS.FLUSH_BUSY reads 1 in W), or when ALL = 0 and CLASS >= N_CLASSES, or
when OUTPUT >= N_OUTPUTS.

Each target queue gets a remaining count, loaded with its length at the start
of W + 1. Every dequeue from a queue whose remaining count is above 0, by a
grant or by a flush step, lowers that count by one in its commit cycle P + 2,
including a dequeue committed in W + 1. A cell committed to a target queue in
W + 1 or later is therefore not flushed. The remaining count of a queue never
exceeds its length.

A flush step uses a D cycle P, from W + 1 on, in which no grant pops. At
P + 1 the flush engine picks the lowest class of the flushed output whose
remaining count is above 0 at the start of P + 1. At P + 2 the head of that
queue is dequeued as in section 5.2, and at P + 3 its descriptor leaves with
discard 1. A flushed cell counts in FLUSHED, not in DEQUEUED, and changes no
grant state. When no count is above 0 at P + 1, the step does nothing.

The flush ends when every remaining count is 0. STATUS.FLUSH_BUSY reads 1
from W + 1 through the cycle in which the last remaining count reaches 0, and
0 from the cycle after. When every target queue is empty at the start of
W + 1, it reads 1 in W + 1 only. Grants keep precedence, so a flush can wait
while a grant pops in every D cycle.

6 Release and Free List
=======================

6.1 Release
-----------

The datapath returns every dequeued address, discarded or sent, on s_rel_*.
s_rel_tready_o is low while rst_ni is low and in every cycle at whose start
the release FIFO holds RELEASE_FIFO_DEPTH = 4 entries, and high otherwise, so
releases can be accepted one per cycle.

In each D cycle the oldest entry of the release FIFO that was accepted in an
earlier cycle is checked against the ownership bit of its address at the start
of that cycle. When the bit is set, it is cleared and the address joins the
free list, and FREE rises by one, at the end of the check cycle. When the bit
is clear, the release is a release error, which is counted in the check cycle
and dropped. Each entry is therefore checked in the first D cycle after its
acceptance that follows the check of the entry ahead of it.

6.2 Allocation
--------------

After reset the addresses are handed out in the order 0, 1, 2 up to
CELLS - 1. After that, released addresses are handed out in the order in
which they joined the free list. An address released before CELLS addresses
have been handed out waits until the addresses not yet used are exhausted.
An allocation never waits, because a cell is admitted only when FREE > 0.
FREE_CELLS reads FREE.

7 Scheduler Reports
===================

7.1 Format
----------

The fields of m_rep_tdata_o are listed in the following table. They follow
the scheduler's report format.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
31:29    KIND       0 arrival, 1 discard, 2 head, 3 resync
28:25    RESERVED   0
24:17    PORT       Output j, 0 for a resync report
16:0     VALUE      Arrival and discard: count in bits 15:0, bit 16 is 0.
                    Head: stamp. Resync: 0.
=======  =========  ==========================================================

7.2 Shadow and pending grants
-----------------------------

For every output j the manager keeps three values. Q(j) is the number of
queued cells of the output. G(j) is the number of grants taken into the grant
FIFO and not yet executed or retired as stale. SH(j) is a copy of the
scheduler's occupancy of this input's VOQ for output j, changed exactly as the
scheduler changes it. The changes of SH(j) are listed in the following table.

====================================  ========================================
Event in cycle t                      Change at the end of t
====================================  ========================================
Arrival report for j accepted         SH(j) + count
Discard report for j accepted         max(SH(j) - count, 0)
Grant for j with SH(j) > 0            SH(j) - 1
Resync report accepted                SH(j) = 0 for every output
====================================  ========================================

A grant of cycle t is applied before a report accepted in the same cycle,
because the scheduler served it a cycle earlier. The manager reports against

U(j) = max(Q(j) - G(j), 0)

so a grant lowers U(j) and SH(j) together in the cycle it arrives, and a
grant waiting in the FIFO never looks like an arrival.

7.3 Count reports
-----------------

A count report for output j is owed while U(j) differs from SH(j). The count
of a report whose m_rep_tvalid_o rises in cycle t lies in the range given in
the following table, with U and SH the values of U(j) and SH(j) at the start
of t. The count is never 0 and never above 65535.

=========  ====================================  ================
Kind       Count                                 Needs
=========  ====================================  ================
Arrival    1 <= count <= U - SH                  U > SH
Discard    max(SH - U, 1) <= count <= SH         SH > 0
=========  ====================================  ================

The range allows for a Q(j) that lags recent enqueue commits by a few cycles,
which gives a smaller arrival or a discard while the output still holds cells.
Any difference left after a report stays owed and is reported within the bound
of section 7.5. The report is frozen while its tvalid is high.

No discard report's m_rep_tvalid_o rises in a cycle B + 2, where B is a cycle
with slot_start_i high. The scheduler grants the serve of B + 1 in B + 2, and
a discard count built before that grant would exceed the scheduler's
occupancy without having waited, which the scheduler takes as an underflow
error. An arrival report can rise in B + 2.

7.4 Head reports
----------------

A dequeue or flush step committed in cycle P + 2 that leaves output j
nonempty makes a head report owed for j from P + 4. After a resync report is
accepted in cycle a, every output that is nonempty at the start of a owes a
head report from a + 1. An enqueue to an empty output owes no head report,
because the scheduler stamps the arrival itself.

The VALUE of a head report whose m_rep_tvalid_o rises in cycle t is the
oldest stamp among the head cells of the nonempty class queues of output j at
the start of some cycle s from t - 4 to t. Stamp a is older than stamp b when
(b - a) modulo 2^17 is between 1 and 2^16 - 1. When the head stamps of one
output in cycle s do not lie within 2^16 - 1 slots of each other, VALUE can be
any of them. A head report therefore never carries the stamp of a cell that
left its queue before cycle t - 4.

An owed head report is sent by a head report for j whose cycle s is P + 3 or
later, P + 3 being the first cycle whose state no longer holds the dequeued
cell. An owed report of a resync is sent by any head report for j that rises
after a. One head report can send several owed reports of its output. A head
report built from an earlier state, such as one that rises in the cycle of
the commit, leaves the report owed, and a later head report must follow.

A head report for j rises only when j owes one at the start of some cycle
from t - 4 to t, or when a dequeue or flush step of j has committed in or
after cycle t' - 4, t' being the rising cycle of the previous head report for
j. The second case allows one further head report after a report whose state
may not include that commit. An owed head report is dropped, and none is sent
for it, once output j is empty at the start of a cycle.

7.5 Report selection and bound
------------------------------

At most one report rises per cycle. A round-robin pointer over the outputs
picks the next output with a report owed at or after the pointer, sends its
reports, and moves past it, so an output that owes a count report and a head
report can send both at one visit. Their order is free, except that no head
report for j rises in a cycle at whose start SH(j) is 0 and U(j) is above 0.
The scheduler drops a head report for an empty VOQ, so the arrival goes first
there. The cycle in which a report rises after its output is picked is left to
the implementation, within the bounds below and the rules of sections 7.3, 7.4
and 7.6. A testbench checks each report against the states that those
sections give for its rising cycle, not the order of outputs.

The bounds hold for an obligation whose cycles from c to its bound all have
m_rep_tready_i high and rep_resync_i low, where c is the cycle at whose start
the obligation stands. They are listed in the following table.

===========  ==================  ============================================
Report       Bound               Obligation
===========  ==================  ============================================
Count        REPORT_BOUND =      A difference between U(j) and SH(j) at the
             2 x N_OUTPUTS + 8   start of c is reported no later than
                                 c + REPORT_BOUND, unless it vanishes earlier
Head         HEAD_BOUND =        A head report owed at the start of c is sent
             2 x N_OUTPUTS + 16  no later than c + HEAD_BOUND, unless it is
                                 dropped earlier
===========  ==================  ============================================

HEAD_BOUND is 48 cycles in the small build, 144 in the large build, 20 in
the formal build and 24 in the layout build.

Every cycle c in which U(j) differs from SH(j) is a count obligation of its
own, of the kind of the difference (arrival when U(j) > SH(j), discard when
SH(j) > U(j)). It starts at the size of the difference at the start of c.
Every count report of its kind for j that is accepted in a cycle from c on
lowers it by the report's count, and at the start of every later cycle it is
cut to the difference of its kind standing then (0 when the difference has
the other sign or is 0). It is met when it reaches 0, which must happen no
later than the start of cycle c + REPORT_BOUND + 1. The part of a difference
that departures or grants remove before it is reported is therefore no
longer owed, and a count report that leaves part of a difference unreported
does not restart its wait. A head report is sent in the sense of section 7.4, so under
back-to-back dequeues of one output, as in a flush, a head report with a
current stamp still rises at least every HEAD_BOUND cycles.

7.6 Resynchronization
---------------------

rep_resync_i is the scheduler's rep_resync_o for this input. A report that is
valid when rep_resync_i rises stays until it is accepted. A resync report
(KIND 3, PORT 0, VALUE 0) is owed from the first cycle in which rep_resync_i
is sampled high until the resync report is accepted. Its tvalid rises in the
first cycle after the one in which it became owed in which no other report is
valid. No count or head report is loaded while a resync report is owed or
valid. A report loaded in the cycle before rep_resync_i rises can still rise
in that first cycle, and it is then accepted ahead of the resync report. From
the second cycle in which rep_resync_i is high until the cycle after the
resync report is accepted, no count or head report rises.

After a resync report is accepted, every SH(j) is 0 and every nonempty output
owes a head report, so the whole contents are reported again as arrivals
followed by head reports. No further resync report is owed until
rep_resync_i has been sampled low. A count or head report can rise in the
cycle after the resync report is accepted, which is the cycle in which the
scheduler lowers rep_resync_o.

8 Registers
===========

8.1 Access
----------

The registers are reached over APB4 with no wait states. pready_o is always 1.
Addresses are byte addresses of 32-bit registers, and paddr_i[1:0] is ignored.
pstrb_i masks the bytes of a write, and a byte whose strobe is low keeps its
value. In a write-only register a byte whose strobe is low is taken as 0.
pprot_i is ignored. A read of an unmapped address returns 0, and a write to an
unmapped address or to a read-only register is ignored. Both raise pslverr_o.
Fields narrower than their register read 0 in the unused bits, and writes to
those bits are ignored. A read returns the state at the start of its access
cycle.

8.2 Register map
----------------

The register map is given in the following table. The class table and the
counters are given in sections 8.3 and 8.6.

=======  ============  ======  ==========  ====================================================
Offset   Name          Access  Reset       Fields
=======  ============  ======  ==========  ====================================================
0x000    ID            RO      0x4C430100  Identifier 0x4C43 [31:16], major [15:8], minor [7:0]
0x004    PARAM         RO      build       N_OUTPUTS [7:0], N_CLASSES [15:8], N_SOURCES [23:16],
                                           log2(CELLS) [31:24]
0x008    CTRL          RW      0           ENABLE [0]
0x00C    COMMAND       WO      -           CLEAR_COUNTERS [0], reads as 0
0x010    SHARED_SIZE   RW      CELLS       Shared pool size [CNT_W-1:0]
0x014    FLUSH         WO      -           OUTPUT [7:0], CLASS [10:8], ALL [12], reads as 0
0x018    STATUS        RO      0           FLUSH_BUSY [0]
0x01C    FREE_CELLS    RO      CELLS       FREE [CNT_W-1:0]
0x020    SHARED_USED   RO      0           SH_USED [CNT_W-1:0]
0x024    PG_INDEX      RW      0           Priority group [clog2(N_PGS)-1:0]
0x028    PG_MIN        RO      0           MINC of group PG_INDEX [CNT_W-1:0]
0x02C    PG_SHARED     RO      0           SHC of group PG_INDEX [CNT_W-1:0]
0x030    PG_HEADROOM   RO      0           HRC of group PG_INDEX [CNT_W-1:0]
0x034    QUEUE_INDEX   RW      0           Queue [clog2(N_QUEUES)-1:0]
0x038    QUEUE_LENGTH  RO      0           Length of queue QUEUE_INDEX [CNT_W-1:0]
0x080    ERR_STATUS    W1C     0           Sticky error bits [4:0] (section 8.5)
0x084    ERR_IRQ_EN    RW      0           Interrupt enable per error bit [4:0]
0x100    class table   RW      section     Section 8.3
0x200    counters      RO      0           Section 8.6
0x280    class drops   RO      0           Section 8.6
=======  ============  ======  ==========  ====================================================

PARAM reads 0x0D080840 in the large build, 0x0A040810 in the small build,
0x03020202 in the formal build and 0x0A020404 in the layout build. A read of
COMMAND or FLUSH returns 0 without an error.

8.3 Class table
---------------

Each class c has four words at 0x100 + 16 x c, listed in the following table.
Addresses of classes at or above N_CLASSES are unmapped.

========  ==========  =====  ==========  =============================================
Offset    Name        Acc.   Reset       Fields
========  ==========  =====  ==========  =============================================
+0x0      CLASS_CTRL  RW     0x00000170  LOSSLESS [0], STRICT [1], ALPHA [7:4], WEIGHT [15:8]
+0x4      MIN         RW     0           Minimum region per group [CNT_W-1:0]
+0x8      HEADROOM    RW     0           Headroom per lossless group [CNT_W-1:0]
+0xC      XON_DELTA   RW     0           Pause hysteresis in cells [CNT_W-1:0]
========  ==========  =====  ==========  =============================================

At reset every class is lossy and not strict, with ALPHA code 7 (ALPHA = 1)
and WEIGHT 1.

8.4 Configuration changes
-------------------------

A write to CTRL, SHARED_SIZE or the class table that completes in cycle W is
applied at once and seen by every unit from W + 1, because the manager has no
frame. A write to SHARED_SIZE or the class table is refused, and the old
values stay, when the register value after the write, bytes kept under low
strobes included, breaks any rule of the following table. The MIN sum runs
over every class and the HEADROOM sum over the lossless classes.

====================================================================  ==========================
Rule                                                                  Reason
====================================================================  ==========================
N_SOURCES x (sum MIN + sum lossless HEADROOM) + SHARED_SIZE <= CELLS  Every reservation and the
                                                                      shared pool fit the buffer
ALPHA code <= 10                                                      Defined ALPHA values only
WEIGHT >= 1                                                           Every class gets a turn
====================================================================  ==========================

A refused write is a configuration error, counted in W + 1. Every write to
SHARED_SIZE or the class table, applied or refused, whatever its strobes and
even when it changes no value, holds s_enq_tready_o low in W to W + 8. The
window starts in the access cycle W because it is decoded from the setup phase
in W - 1, so no request is accepted in the cycle whose decision would see the
new values first. Several such writes extend the window to eight cycles after
the last. pause_o is held through the window (section 4.6). A write to CTRL
does not open the window.

Counts are never changed by a configuration write. MINC, SHC and HRC can
exceed their new limits after MIN, HEADROOM or SHARED_SIZE are lowered, and
they fall with departures. R follows the new values by the end of the
settle window, so every reserved cell stays backed by a free address.

8.5 Errors and interrupt
------------------------

Every error is counted, sets its sticky bit in ERR_STATUS, and can raise
irq_o. The errors are listed in the following table with the cycle of the
event, which is the cycle in which it is counted.

====  ================  ============================================  ============  ==========================
Bit   Name              Case                                          Event cycle   Action
====  ================  ============================================  ============  ==========================
0     LOSSLESS_DROP     Lossless cell dropped, NO_BUFFER or           A + 2         Dropped with its reason
                        HEADROOM_FULL
1     UNEXPECTED_GRANT  Grant while SH(j) = 0                         G             No descriptor
2     GRANT_OVERFLOW    Grant while the grant FIFO is full            G             Grant dropped
3     RELEASE           Release of an address that is not held        Check cycle   Release dropped
4     CFG               Refused configuration write, or flush while   W + 1         Not applied
                        one runs or of an index out of range
====  ================  ============================================  ============  ==========================

An error whose event falls in cycle t reads 1 in ERR_STATUS from t + 1.
Writing 1 to a bit clears it from the cycle after the write. A bit whose event
falls in the cycle of a clearing write is set. irq_o in cycle t + 1 is the OR
of ERR_STATUS AND ERR_IRQ_EN as read in cycle t, so an error in cycle t raises
irq_o from t + 2 when its bit is enabled.

8.6 Counters
------------

The counters are 32-bit, read-only and wrap at 2^32. They are cleared by
reset and by COMMAND.CLEAR_COUNTERS. After a CLEAR_COUNTERS write that
completes in cycle W, a counter counts no event of cycle W or earlier and
every event of a later cycle. An event counts in the cycle listed in the
following table and is read from the next cycle.

=======  =================  ===================================================  ==========
Offset   Counter            Counts                                               Cycle
=======  =================  ===================================================  ==========
0x200    ENQUEUED           Admitted cells                                       A + 2
0x204    DROPPED            Dropped cells, every reason                          A + 2
0x208    LOSSLESS_DROPS     Lossless drops (section 4.4)                         A + 2
0x20C    DEQUEUED           Cells dequeued by a grant                            P + 2
0x210    FLUSHED            Cells dequeued by a flush step                       P + 2
0x214    STALE_GRANTS       Grants that found output j empty                     P + 2
0x218    UNEXPECTED_GRANTS  Grants while SH(j) = 0                               G
0x21C    GRANT_OVERFLOWS    Grants dropped at a full grant FIFO                  G
0x220    RELEASE_ERRORS     Releases of addresses not held                       Check
0x224    PAUSE_ASSERTIONS   Rising bits of pause_o                               Rising
0x228    CFG_ERRORS         Refused configuration and flush writes               W + 1
=======  =================  ===================================================  ==========

The drops of class c, every reason, are counted at 0x280 + 4 x c in A + 2.
Addresses of classes at or above N_CLASSES are unmapped.

9 Reset
=======

The block has one clock domain and one reset. While rst_ni is low no port
accepts a transfer: s_enq_tready_o and s_rel_tready_o are low,
m_enq_rsp_valid_o, m_deq_valid_o, m_rep_tvalid_o, pause_o and irq_o are low,
grants are ignored, and APB accesses are not taken (pready_o is 1, nothing is
written, prdata_o and pslverr_o are 0). A reset empties every queue, frees
every address, clears every count, shadow, pending grant, ownership bit,
round-robin pointer and credit, flush, counter and error bit, forgets every
request, grant and release in flight, and loads every register with its reset
value. No response or descriptor is given for a request or grant taken before
the reset.

The first cycle after reset is an E cycle. A request in that cycle is
accepted and served normally, and a release or grant in that cycle is taken
as in any other cycle. The allocation order starts again at address 0.

A reset of the manager alone leaves the scheduler's counts of this input in
place, and the scheduler raises rep_resync_o only at its own reset. The
scheduler goes on granting the cells that it counted. Each such grant finds
SH(j) = 0 and is an unexpected-grant error with no descriptor, until the
scheduler is reset too. Addresses that the datapath held at the reset give
release errors when returned. The manager and the scheduler must therefore be
reset together.

10 Requests that Meet
=====================

The following table gives the outcome wherever two requests meet on one
queue, priority group, output shadow, address or register in one cycle, or
says that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Enqueue and dequeue commit on one queue
     - Never in one cycle, because they fall in E and D cycles. The queue
       behaves as in phase order.
   * - Enqueue committed in P + 3 to the queue that the dequeue of P + 2
       emptied
     - The new cell becomes head and tail, and the install from the link
       read is suppressed.
   * - Enqueue committed in P + 1 to a queue of output j, selection of
       output j in P + 1
     - Not seen by the selection. A queue that was empty is not selected, and
       when every queue of j was empty the grant is stale. A queue that was
       not empty is dequeued in P + 2 with the new cell behind its head.
   * - Enqueue committed in A + 2 and selection in A + 2
     - Not seen. The cell is seen by selection from A + 4.
   * - Two requests to one priority group, accepted in A and A + 2
     - The second decision (A + 3) sees the first commit.
   * - Admission decision and departure of one group in A + 1
     - The decision does not see the departure.
   * - Admission decision and release check in one D cycle
     - The decision does not see the freed address.
   * - Class-table or SHARED_SIZE write completing in W, applied or
       refused, and admission
     - Decisions up to W use the old values, from W + 1 the new. No request
       is accepted in W to W + 8.
   * - Class-table or SHARED_SIZE write completing in W and pause_o
     - pause_o keeps its value of W through W + 9 and shows the state at the
       start of W + 9 in W + 10.
   * - CTRL write completing in W and admission
     - Decisions up to W use the old ENABLE, from W + 1 the new. Requests are
       accepted as usual.
   * - Grant and report acceptance on one output in one cycle
     - Grant applied first, then the report.
   * - Grant and resync report acceptance in one cycle
     - Grant applied first, then every SH(j) = 0.
   * - Grant while SH(j) = 0 and arrival for j accepted in the same cycle
     - Unexpected grant. The arrival is applied.
   * - Grant with the grant FIFO full and a pop in the same cycle
     - Grant FIFO overflow.
   * - Grant pop and flush step in one D cycle
     - The grant pops and no flush step is taken.
   * - Flush step and grant dequeue on one queue
     - Both lower the remaining count, each in its own P + 2. A later
       selection sees the earlier commit.
   * - Flush write in W and dequeue commit in W + 1 on a target queue
     - The dequeue lowers the count loaded from the length at the start of
       W + 1.
   * - Flush write in W and enqueue commit in W or W + 1
     - A cell committed in W is flushed, and one committed in W + 1 stays
       queued.
   * - Flush write in a cycle in which FLUSH_BUSY reads 1
     - Refused, configuration error.
   * - Dequeue that empties output j and head report owed for j
     - The owed head report is cleared when it is built while j is empty, and
       none is sent.
   * - Dequeue or flush step in P + 2 that leaves output j nonempty
     - A head report is owed from P + 4, with the value of section 7.4.
   * - Resync report owed or valid and a count or head report owed
     - The count or head report waits until the cycle after the resync
       report is accepted.
   * - Count change while a report for the same output is valid
     - The report stays frozen. The rest stays owed.
   * - Discard owed at the start of B + 2
     - Its tvalid rises in B + 3 at the earliest.
   * - Release check and ownership set on one address in P + 2
     - The check sees the bit clear, so the release is an error. The bit is
       set at the end of P + 2.
   * - Release check and allocation of one address
     - Never in one cycle (D and E). An address is allocated only after it
       joined the free list.
   * - Release offered with the release FIFO full and a check in the same
       cycle
     - Not accepted, tready is low.
   * - Two releases of one address without a dequeue between them
     - The first frees it, the second is a release error.
   * - Error event and clearing write of its bit in one cycle
     - The bit is set.
   * - Event and CLEAR_COUNTERS write completing in one cycle
     - The event is not counted.
   * - APB read and a change of the value read in one cycle
     - The read returns the value before the change.
   * - Several pause_o bits rising in one cycle
     - Each counts in PAUSE_ASSERTIONS.
   * - Reports owed for several outputs
     - Sent in round-robin order from the pointer. The cycle of each report
       is free within the bound (section 7.5).
   * - Reset and any request
     - The reset wins, the request is forgotten.

11 Targets
==========

The targets of the block are listed in the following table. They are
requirements, and measured results are not part of this specification.

============  ==============================================================================
Item          Target
============  ==============================================================================
Clock         425 MHz on ASAP7 at the slow corner, large build synthesized and timed whole
Enqueue       One request every second cycle, sustained, with any queue mix including one queue
Dequeue       One grant every second cycle, sustained, descriptor at most 6 cycles after the grant
Reports       Every count change reported within 2 x N_OUTPUTS + 8 cycles while m_rep_tready_i
              is high
Lossless      No lossless drop when HEADROOM covers the source's pause response, with every
              source sending to one output
Lossy         One congested priority group alone settles within one cell of
              ALPHA / (1 + ALPHA) of the free shared pool
Integrity     Every admitted cell dequeued exactly once, in order within its queue, and every
              address released once
============  ==============================================================================
