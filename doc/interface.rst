=====================================
Ritzville-OCS Interface Specification
=====================================

1 Design
========

Ritzville-OCS is the matching scheduler of an N-port hybrid electro-optical
switch. Line cards keep their cells in virtual output queues (VOQs) and report
arrivals, discards and head stamps to the block. The block keeps one counter
per VOQ, computes input-output matchings, grants one cell per connected input
per slot and tells the fabric driver which connections to change. It carries
no payload.

Three matching modes are provided. Greedy frame mode and iterative frame mode
compute one matching per frame of K slots from a snapshot taken m slots before
the frame boundary. Asynchronous mode runs exhaustive-service dual round-robin
matching (EDRRM) as modified for an optical switch and changes a connection only
when its arbitration finds a new match. The algorithms follow *Frame-based
Matching Algorithms for Optical Switches* (Li, Panwar and Chao), Sections II.B,
II.C and III.

The block has one clock and one synchronous active-low reset. Parameters are
listed in the following table.

=============  =====  =====  ======  ===========================================
Parameter      Large  Small  Formal  Meaning
=============  =====  =====  ======  ===========================================
N_PORTS        64     16     4       Inputs and outputs
PORT_W         6      4      2       Port index width, clog2(N_PORTS)
ITERATIONS     6      4      2       Iterative rounds, clog2(N_PORTS)
OCC_W          16     16     16      Occupancy width, saturating
AGE_W          16     16     16      Age width, with slot counter and stamps of AGE_W + 1 bits
TAG_W          6      6      6       Fabric command tag width
=============  =====  =====  ======  ===========================================

The following constants are fixed in every build.

================  ================  ====================================================
Constant          Value             Meaning
================  ================  ====================================================
MIN_SLOT_LEN      16                Shortest legal slot in cycles
BACKLOG_LIMIT     4                 Sorter backlog per input at which reports stop
SAT_AGE           61440             Stamp age at which a stamp counts as saturated
G_BOUND           3N + 64           Greedy matcher latency bound in cycles (256 at N = 64)
I_BOUND           7 ITERATIONS + 6  Iterative matcher latency bound in cycles (48 at N = 64)
D_FLAG            6N + 80           Latest setting of a VOQ flag, in cycles (section 5.4)
D_SNAP            3N + 80           Lengthening of the flag window per further greedy snapshot, G_BOUND + 16 (section 5.4)
================  ================  ====================================================

2 Ports
=======

Every port is listed in the following table. Directions are seen from the
block. Arrays are packed, input or port index major.

=========================  =====  =================  ==========================================
Port                       Dir    Width              Description
=========================  =====  =================  ==========================================
clk_i                      in     1                  Clock, 425 MHz
rst_ni                     in     1                  Synchronous reset, active low
paddr_i                    in     12                 APB4 address (byte)
psel_i                     in     1                  APB4 select
penable_i                  in     1                  APB4 enable
pwrite_i                   in     1                  APB4 write
pwdata_i                   in     32                 APB4 write data
pstrb_i                    in     4                  APB4 byte strobes
pprot_i                    in     3                  APB4 protection, ignored
prdata_o                   out    32                 APB4 read data
pready_o                   out    1                  APB4 ready, always 1
pslverr_o                  out    1                  APB4 slave error
s_rep_tvalid_i             in     N                  Report valid, per input
s_rep_tready_o             out    N                  Report ready, per input
s_rep_tdata_i              in     N x 32             Report data, per input (section 4)
rep_resync_o               out    N                  Resynchronization request, per input
grant_valid_o              out    N                  Grant, per input, one cycle
grant_port_o               out    N x PORT_W         Granted output, per input
slot_start_o               out    1                  First cycle of a slot
slot_count_o               out    17                 Slot number, wraps at 2^17
frame_start_o              out    1                  First cycle of a frame
fab_cmd_valid_o            out    1                  Fabric command valid
fab_cmd_ready_i            in     1                  Fabric command ready
fab_cmd_conn_valid_o       out    N                  Command map: input connected
fab_cmd_conn_output_o      out    N x PORT_W         Command map: output of each input
fab_cmd_in_mask_o          out    N                  Inputs whose connection changes
fab_cmd_out_mask_o         out    N                  Outputs whose connection changes
fab_cmd_tag_o              out    6                  Command tag
fab_ack_valid_i            in     1                  Acknowledgment valid
fab_ack_tag_i              in     6                  Acknowledged tag
irq_o                      out    1                  Interrupt, level, active high
=========================  =====  =================  ==========================================

The report channels follow AXI4-Stream. A transfer takes place in a cycle in
which tvalid and tready are both high. A line card must hold tvalid and tdata
stable until the transfer. The fabric command channel uses the same valid and
ready rule, and the block holds the command stable until it is accepted. The
acknowledgment channel has no ready and every cycle with fab_ack_valid_i high
carries one acknowledgment.

3 Time Base
===========

3.1 Slots and frames
--------------------

A slot lasts SLOT_LEN cycles. The first cycle of a slot is its boundary, in
which slot_start_o is high and slot_count_o shows the new slot number. The
first boundary is the second cycle in which rst_ni is high, with slot number
0. Slot numbers count up by one and wrap at 2^17.

A frame lasts K slots. While the scheduler is enabled, every K-th boundary is
a frame boundary, marked by frame_start_o. The slots of a frame are numbered
f = 0 to K - 1, with f = 0 at the frame boundary. Setting CTRL.ENABLE makes
the next slot boundary a frame boundary. While the scheduler is disabled no
frame boundary occurs, frame_start_o stays low, and the slot timer keeps
running.

3.2 Schedule within a slot
--------------------------

Every slot runs the same schedule, given in cycles after its boundary B in the
following table.

=======  ======================================================================
Cycle    Event
=======  ======================================================================
B        Connection map and busy state change, and a pending fabric command is presented
B + 1    Serve cycle S: each connected, unbusy input is served (section 6)
B + 2    Grants appear on grant_valid_o and grant_port_o for one cycle
B + 8    Latest cycle of the asynchronous round's decision (section 9)
=======  ======================================================================

Only slots of a running frame are enabled, so the slot that starts at the
frame boundary applying ENABLE = 0 serves nothing. A slot that is not enabled
also takes no snapshot and runs no round. The connection map, busy state,
fabric commands and acknowledgments keep working.

3.3 Cell crossing
-----------------

A cell granted in slot s crosses the fabric in slot s + 1 over the connection
that its input holds in slot s. The fabric must therefore keep every
connection of slot s in place through slot s + 1. The block sends a change to
the fabric at the earliest one slot after the map changes (section 10), and a
port whose connection changes receives no grant from the map change until
its reconfiguration ends.

4 Report Channel
================

4.1 Format
----------

Each input has one report channel. The fields of s_rep_tdata_i are listed in
the following table.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
31:29    KIND       0 arrival, 1 discard, 2 head, 3 resync, 4 to 7 reserved
28:25    RESERVED   Ignored
24:17    PORT       Output index of the VOQ
16:0     VALUE      Arrival and discard: count in bits 15:0 (bit 16 ignored).
                    Head: slot stamp of the VOQ's new head cell.
=======  =========  ==========================================================

An arrival adds its count to VOQ (input, PORT). A discard removes its count.
A head report gives the slot stamp of the VOQ's head cell. A line card sends a
head report whenever a grant or a discard leaves a VOQ with a new head cell.
The stamp of a cell is the value of slot_count_o in the cycle in which the
arrival report that carried the cell was accepted. A count of zero changes
nothing. A resync report's PORT and VALUE are ignored.

4.2 Acceptance
--------------

Each input accepts at most one report per cycle. s_rep_tready_o of an input is
low in the following cases, and high otherwise.

* rst_ni is low.
* The snapshot hold is active (section 7.1). The hold lasts at most 8 cycles
  and never covers a serve cycle.
* The sorter backlog of that input is at BACKLOG_LIMIT (section 7.2).

A low tready never signals a reset to a line card, which learns of a reset
from rep_resync_o.

4.3 Resynchronization
---------------------

A reset clears every count. rep_resync_o of every input is high from reset
until that input's line card has sent a resync report. While rep_resync_o is
high the input accepts every report, applies resync reports only, and drops
every other report without an error. The cycle after a resync report is
accepted, rep_resync_o falls. The line card then reports its whole queue
contents again, as arrivals followed by head reports. A resync report on an
input whose rep_resync_o is low is a bad report.

4.4 Order within a cycle
------------------------

A report accepted in cycle c takes effect at the end of cycle c. In a serve
cycle S the order on one VOQ is discard, then serve, then arrival or head
report. A serve therefore never grants a cell that is discarded in the same
cycle, and never grants a cell whose arrival is accepted in that cycle.

4.5 Errors
----------

Report errors are listed in the following table. Every error is counted and
sets its bit in ERR_STATUS (section 11).

=====================================  ============================================================
Case                                   Outcome
=====================================  ============================================================
Discard larger than the occupancy      Occupancy set to 0. Let the excess be the count minus the
                                       occupancy. If the excess is at most the number of serves of
                                       that VOQ in cycles in which the report waited with tvalid
                                       high and tready low, a stale-grant event is raised.
                                       Otherwise an underflow error is raised and the input and
                                       output are captured in UNDERFLOW_CAPTURE.
Arrival beyond 2^16 - 1                Occupancy saturates at 65535, overflow error.
KIND reserved                          Report accepted and dropped, bad-report error.
PORT >= N, KIND 0 to 2                 Report accepted and dropped, bad-report error.
Resync while rep_resync_o is low       Report accepted and dropped, bad-report error.
Head report for an empty VOQ           Report accepted and dropped, no error.
=====================================  ============================================================

UNDERFLOW_CAPTURE holds the input and output of the latest underflow error and
stays valid until reset. When underflow errors of several inputs are raised
in the same cycle, as by discard reports accepted in the same cycle, the
lowest of those inputs is kept.

A stale-grant event occurs when a line card has already discarded the cells
of a grant that was issued while its discard report waited. The line card
drops such a grant.

5 VOQ State and Sort Key
========================

5.1 State
---------

Each VOQ (i, j) holds the following state.

==========  ============  ========================================================
Field       Width         Meaning
==========  ============  ========================================================
OCC         16            Occupancy in cells
HS          17            Head stamp, the slot stamp of the head cell
SS          17            Service stamp, the slot of the last grant or of becoming nonempty
URGENT      1             SS age has reached AGE_LIMIT
SS_SAT      1             SS age has reached SAT_AGE
HS_SAT      1             HS age has reached SAT_AGE
==========  ============  ========================================================

The age of a stamp is the current slot number minus the stamp, modulo 2^17.
The state changes as listed in the following table, where t is the current
slot number.

==========================================  ==================================================
Event                                       Update
==========================================  ==================================================
Arrival to an empty VOQ                     HS = SS = t, all three flags cleared
Serve that leaves the VOQ nonempty          SS = t, URGENT and SS_SAT cleared, HS kept
Serve or discard that empties the VOQ       All flags cleared
Head report to a nonempty VOQ               HS = stamp, HS_SAT = (age of stamp >= SAT_AGE)
Sweep visit of a nonempty VOQ               Flags set as below, never cleared
==========================================  ==================================================

A serve keeps the old head stamp until the line card's head report arrives, so
a VOQ being served never looks younger than its real head.

5.2 Sort key
------------

Every VOQ has a sort key, derived from its state and the active weight
selection (CTRL.WEIGHT, length or age). The key of an empty VOQ is zero. For a
nonempty VOQ the fields are listed in the following table.

==========  ====================================================================
Field       Value
==========  ====================================================================
NONEMPTY    1
URGENT      URGENT
BY_STAMP    URGENT or weight is age
SATURATED   SS_SAT if URGENT, else HS_SAT if weight is age, else 0
VALUE       SS if URGENT, else HS if weight is age, else OCC
==========  ====================================================================

Key a is greater than key b when the first rule below that tells them apart
says so. Keys that no rule tells apart are equal.

1. A nonempty key is greater than an empty key. Empty keys are equal.
2. An urgent key is greater than a nonurgent key.
3. A key with BY_STAMP set is greater than one without. This only occurs while
   a weight change is being sorted.
4. With BY_STAMP set, a saturated key is greater than a nonsaturated key, two
   saturated keys are equal, and otherwise the older stamp is greater. Stamp a
   is older than stamp b when (b - a) modulo 2^17 is between 1 and 2^16 - 1.
5. With BY_STAMP clear, the larger occupancy is greater.

The passing of time changes no key. Only a report, a serve, a sweep flag, or a
change of the weight selection does.

5.3 Weight change
-----------------

A change of CTRL.WEIGHT at a frame boundary changes the keys of all nonempty
VOQs at once. The sorter then reinserts every entry, and reports of an input
stop while its backlog is at the limit. Reinsertion takes up to N cycles, more
than the snapshot hold allows, so the next greedy snapshot is skipped (section
7.4). The iterative mode reads the keys directly and is not affected.

5.4 Sweep and flags
-------------------

A sweep visits the VOQs of each input in turn and sets the flags of a nonempty
VOQ whose condition holds.

* URGENT when the age of SS is at least AGE_LIMIT.
* SS_SAT when the age of SS is at least SAT_AGE.
* HS_SAT when the age of HS is at least SAT_AGE.

A flag is never set before the first slot in which its condition holds. It
is set no later than cycle B + D_FLAG, where B is the boundary cycle of that
slot and D_FLAG = 6N + 80, provided the VOQ stays nonempty and its stamp
unchanged. Like every state change it takes effect at the end of its cycle, so
the sort key shows it from cycle B + D_FLAG + 1 at the latest. Within that window
the cycle is left to the implementation, so a reference model must treat a
flag whose condition began less than D_FLAG cycles before the state it
samples as undecided. Flags are never set during a snapshot hold.

A greedy snapshot holds the VOQ state and freezes the sorted lists for up to
G_BOUND + 8 cycles, and a visit that changes a key cannot proceed while the
backlog of a frozen list is full. Greedy snapshots are counted from
G_BOUND + 8 cycles before the boundary until the flag is set, and the window
is lengthened by D_SNAP = G_BOUND + 16 cycles for every counted snapshot after
the first. This covers its hold, its freeze and the backlog left at the
release. Skipped snapshots are not counted. A second snapshot can only be
counted when K x SLOT_LEN < D_FLAG + G_BOUND + 8 (section 14.1).

6 Serving and Grants
====================

In the serve cycle S of every enabled slot, each input that holds a
connection in the map and is not busy requests a serve of VOQ (i, map(i)).
If the VOQ is nonempty after the discards of that cycle, one cell is granted,
OCC decreases by one and SS is written as in section 5.1. In cycle S + 1,
grant_valid_o(i) is high and grant_port_o(i) holds the output, for one cycle.
The line card sends the granted VOQ's head cell in the next slot.

The same rule holds in every mode. An input is served over its connection
whether or not it is matched or locked, so an input whose connection is kept
keeps being served.

7 Greedy Frame Mode
===================

7.1 Snapshot
------------

In frame modes the snapshot is taken in the serve cycle S of slot f = K - m of
every enabled frame. The matching sees the VOQ state at the end of cycle S,
that is every report accepted up to and including cycle S, and the serve of
cycle S. It sees busy ports as they are in cycle S.

In greedy mode the VOQ state holds from cycle S + 1 until the sorter has
drained (at most 8 cycles). During the hold no report is accepted and no flag
is set. The iterative mode uses no hold.

7.2 Sorted lists
----------------

Each input keeps its N VOQs sorted by key, greatest first, equal keys ordered
by the lower output index. Every key change makes that entry dirty, and each
input reinserts one dirty entry per cycle. While the dirty count of an input
is at BACKLOG_LIMIT, that input accepts no report, and its sweep pauses at a
visit that would change a key. In the cycle of a change of the active
CTRL.WEIGHT and the 2N + 2 cycles after it, the sweep does not pause for the
backlog.

7.3 Matching
------------

The greedy matching is fixed-frame maximal weight matching as the reference
document gives it in Section II.B, steps 1 to 4, with the following rules.

* Inputs and outputs that are busy in the snapshot cycle take no part. They
  keep their connections.
* Each unmatched input offers its head, the first entry of its list whose
  output is not yet matched and whose key is nonempty.
* The largest offered key is selected. Equal keys go to the input nearest at
  or after the rotation pointer p, in the order p, p + 1, ..., N - 1, 0, ...,
  p - 1. The pair is matched, its input deleted and its output removed from
  every list.
* The steps repeat until no head is offered.

The rotation pointer is 0 for the first greedy snapshot after reset and
advances by one, modulo N, at every greedy snapshot taken. A skipped snapshot
leaves it. An equivalent statement of the rule is that the block repeatedly
takes, among the free unbusy pairs with nonempty keys, the greatest key, then
the input first in rotation order, then the lower output index.

The matching is delivered within G_BOUND = 3N + 64 cycles of the snapshot
cycle (256 at N = 64). The result is a partial permutation and is maximal: no
unmatched, unbusy input and output pair has a nonempty key in the snapshot.

7.4 Applying a matching
-----------------------

A matching is applied at the next frame boundary if it was delivered before
that boundary cycle. Each matched pair (i, j) with map(i) /= j connects i to j.
The old connection of i and the old connection of j are torn down. An
unmatched port keeps its connection unless its partner receives a new one. A
matching not delivered in time is dropped, the old connections stay, and a
late-matching error is raised. A frame boundary whose snapshot was not taken
applies nothing and raises no error. This is the case at the following
boundaries.

* The first boundary after enable, because no frame ran before it.
* A boundary that ends a frame that started in asynchronous mode.
* In greedy mode, a boundary that ends a frame whose snapshot was skipped. A
  greedy snapshot is skipped when the active CTRL.WEIGHT changed after the
  previous snapshot slot of a frame mode (or after reset, if there was none)
  and up to its own snapshot slot. A snapshot slot counts whether or not its
  snapshot was taken. A change while the scheduler is disabled counts as
  well.

8 Iterative Frame Mode
======================

The iterative matching is the frame-based multiple iteration weighted matching
of the reference document, Section II.C, run for exactly ITERATIONS
iterations. The matcher captures the keys of all VOQs as they are at the end
of the snapshot cycle S, and busy ports as they are in cycle S.

In every iteration the following steps run.

1. Each unmatched, unbusy input requests every unmatched, unbusy output j
   whose key (i, j) is nonempty.
2. Each output that has requests grants the request with the greatest
   {key, random field}. Keys compare as in section 5.2, then the larger random
   field wins, then the lower input index.
3. Each input that has grants accepts the grant with the greatest
   {key, random field}, then the lower output index. The pair is matched.

The random fields come from a 32-bit Galois LFSR. One step is
next(s) = (s >> 1) XOR (s[0] ? 0x80200003 : 0), the polynomial
x^32 + x^22 + x^2 + x + 1. The LFSR is loaded with LFSR_SEED when reset ends
and whenever the active LFSR_SEED value changes, and otherwise keeps its state
from one matching to the next. Iteration k, from 0 to ITERATIONS - 1, uses the
state G(k) in its grant step and A(k) = next(G(k)) in its accept step. G(0)
is the state when the matching starts, G(k + 1) = next(A(k)), and after the
matching the LFSR holds next(A(ITERATIONS - 1)). The random field of pair
(i, j) in state s is the 4-bit slice s[4q + 3 : 4q] with q = (i + j) mod 8.

The matching is delivered within I_BOUND = 7 ITERATIONS + 6 cycles of the
snapshot cycle (48 at N = 64) and applied as in section 7.4. It is a partial
permutation, and it need not be maximal.

9 Asynchronous Mode
===================

9.1 State
---------

Asynchronous mode is EDRRM as modified for an optical switch, reference
document Section III, with the threshold early search that Section III
proposes. Each input has a round-robin pointer, a state (idle or locked), a
lock output, a grant count, and an optional reservation with a countdown. Each
output has a round-robin pointer and is free, locked or reserved. Pointers are
0 after reset and keep their values across mode changes.

Enabling the scheduler with MODE 2 enters asynchronous mode, and the frame
boundary that applies ENABLE = 0 leaves it. On entering asynchronous mode at a
frame boundary every connected input becomes locked to its current output with
a grant count of 0, and its output becomes locked by it. On leaving it every
lock and reservation is dropped and the connections stay.

9.2 Slot sequence
-----------------

In every enabled slot the engine uses the VOQ state at the end of the serve
cycle S, the grants of cycle S, and the busy state of the slot. An input or
output that is busy takes no part in anything below. First every locked input
is checked, then one request-grant round runs.

Check of a locked input i with lock output j:

* If cycle S granted VOQ (i, j), the grant count increases by one.
* If VOQ (i, j) is empty, the lock is released. Otherwise, if the grant count
  is at least SERVICE_CAP, the lock is released and a cap expiry is counted.
* If the input holds a reservation and was not released, its countdown
  decreases by one for a grant in cycle S. When the countdown reaches 0, the
  input switches.
* A release sets the input pointer to j + 1 and the output pointer of j to
  i + 1, makes the input idle and frees j. If the input held a reservation,
  it switches instead.
* A switch to reserved output r locks i to r with a grant count of 0, sets the
  input pointer to r, the output pointer of r to i, and the output pointer of
  j to i + 1, and frees j.

Round:

* Requesters are the idle inputs, and the locked inputs without a reservation
  whose VOQ (i, lock) holds fewer than THRESHOLD cells (early search).
* An idle input requests the first urgent nonempty VOQ at or after its pointer
  in round-robin order. If it has none, it requests the first nonempty VOQ at
  or after its pointer. An early-search input searches the same way from
  lock + 1 with its lock output excluded. Busy outputs are excluded.
* Each free, unbusy output that has requests grants the first requester at or
  after its pointer whose requested VOQ is urgent, or, if none is urgent, the
  first requester at or after its pointer.
* An idle input whose request is granted by output j becomes locked to j with
  a grant count of 0, its pointer is set to j and the output pointer of j is
  set to i. An idle input whose request is not granted sets its pointer to
  j + 1, unless the requested VOQ is urgent, in which case the pointer stays
  at j, so that an urgent request is repeated until it is granted.
* An early-search input whose request is granted by output r reserves r, and
  its countdown is set to the occupancy of VOQ (i, lock). Pointers change only
  at the switch. A refused early search changes nothing.

A reserved output grants no other input. It keeps serving whatever input is
connected to it until the switch. If that input moves to another output, the
reserved output becomes busy as a disconnected port, and the switch still
takes place. The output's map entry then changes again and it stays busy until
the command of the switch completes. An input that switches in a slot does not
search early in that slot.

A release that turns into a switch counts as a release (and as a cap expiry
when the cap caused it). A switch by countdown counts as neither.

9.3 Connections
---------------

Every new lock and every switch requests the connection (i, output) at the
next slot boundary, where it is applied as in section 7.4. A lock equal to the
input's current connection changes nothing and sends no command. A released
input keeps its connection and is served over it until its input or its
output receives a new connection.

The decision of the round is final within 8 cycles of the slot boundary. An
input released in a slot takes part in that slot's round.

10 Connection Map and Fabric
============================

10.1 Busy ports
---------------

The connection map holds, for each input, a valid bit and an output. It
changes only at slot boundaries. A port whose map entry or partner changes is
busy from that boundary. A busy port receives no grant, takes no part in
matching or arbitration, and is not released.

A busy port stays busy until the command that carries its latest change has
been accepted (section 10.2). It then leaves the busy state at the first slot
boundary at which both of the following hold.

* At least max(1, L - 1) slot boundaries have passed since the cycle in which
  its command was accepted.
* The acknowledgment of its command arrived in an earlier cycle.

The count of boundaries is compared with the L active at each boundary, so a
new L, whether applied at a frame boundary or while the scheduler is
disabled, also governs guards in progress. In the frame boundary cycle itself
the values active before that boundary still apply (section 11.2), to the
busy exits, to the acknowledgment timeout and to the lateness of an
acknowledgment.

With L constant and an acknowledgment in time, a port whose command is
accepted at the boundary of slot a receives its first grant in slot
a + max(1, L - 1), and that cell crosses in the next slot. The fabric
reconfigures in slots a to a + L - 1. Where a lowered L is already met by a
port's count, the port leaves at the first boundary after the frame boundary
that applies it, once its acknowledgment has arrived.

An acknowledgment is in time when it arrives before the boundary that
completes the max(1, L - 1) boundaries counted from the cycle in which its
command was accepted. Where L changes during a guard, this is judged in the
cycle of the acknowledgment against the L active in that cycle, and the
acknowledgment is late when the boundaries counted up to and including that
cycle number at least max(1, L - 1). A lowered L that the count already meets
therefore makes an acknowledgment late from the cycle after the frame
boundary that applies it, and a raised L can make a later acknowledgment in
time again. A late acknowledgment raises a late-acknowledgment error, and the
port stays busy until it arrives. Lateness is judged on the ports that still
record the acknowledged tag, so an acknowledgment whose ports have all been
given a newer command by a resend raises no late-acknowledgment error.

10.2 Commands
-------------

Changes go to the fabric as commands. At each slot boundary at which no
command is waiting for ready, changes from earlier boundaries are pending,
and fewer than 64 commands are outstanding, one command is presented. It
carries the connection map as it stood before that boundary's own changes,
the input and output masks of every pending change, and the next tag. Tags
count up from 0 and wrap at 64. Changes made at the same boundary, and
changes made while a command waits or while 64 commands are outstanding, merge
into the pending set, so nothing is lost. A command is held stable until
fab_cmd_ready_i is high.

A command is outstanding from the cycle after its acceptance until it is
acknowledged or skipped. Each busy port records the tag of the latest
accepted command whose masks include it, and stays busy while a change of it
is pending.

10.3 Acknowledgments
--------------------

The fabric acknowledges commands in order. An acknowledgment with tag t is
valid when t is the tag of an outstanding command. It then retires every
outstanding command up to and including t. Ports whose command is t count as
acknowledged. Ports whose command was older than t and not yet acknowledged
are skipped: a skipped-acknowledgment error is raised, and they stay busy
until a later command includes them. An acknowledgment whose tag is not
outstanding, or that arrives with nothing outstanding, is ignored and raises
a bad-acknowledgment error. An acknowledgment in the cycle of a command's
acceptance cannot name that command.

While any command is outstanding, an acknowledgment timeout error is raised
at the ACK_TIMEOUT-th slot boundary counted after the cycle of the latest
valid acknowledgment, or after the acceptance of a command while none was
outstanding, whichever is later. A boundary in the cycle of a valid
acknowledgment is therefore not counted and raises no timeout. The error is
raised once, and again only after a later valid acknowledgment or a resend.
An ACK_TIMEOUT lowered to or below the count already reached raises the error
at the next boundary.
The ports stay busy until software resends the map.

10.4 Start and resend
---------------------

After reset every port is busy and disconnected, and acknowledgments are
ignored without error. At the first slot boundary whose slot number is at
least ACK_TIMEOUT the block marks every port changed, and the next boundary
presents a command with tag 0 that disconnects every port. Ports leave the
busy state by the rules of section 10.1.

Writing COMMAND.RESEND marks every port changed and busy at the first slot
boundary after the cycle in which the write completes. At that boundary every
outstanding command is retired without an acknowledgment, so that the full map
can always be presented, even after 64 commands were lost. At that boundary
the timeout is judged against the commands outstanding before it, and a
command accepted in that cycle restarts the count. The full map then goes out
as a command with both masks all ones. An acknowledgment of a retired command
is not valid and raises a bad-acknowledgment error.

A RESEND write that completes before the cycle in which the start command is
accepted has no effect, because the start command already disconnects every
port and marks it changed. A command is presented before the start command
only by the start boundary itself, so that an acknowledgment left over from
before the reset cannot name a new command.

11 Registers
============

11.1 Access
-----------

The registers are reached over APB4 with no wait states. Addresses are byte
addresses of 32-bit registers, and paddr_i[1:0] is ignored. pstrb_i masks the
bytes of a write. A read of an unmapped address returns 0, and a write to an
unmapped address or to a read-only register is ignored. Both raise pslverr_o.
Bits outside the named fields read as 0, and writes to them are ignored. The
register map is given in the following table.

=======  =================  ======  ============  ===============================================
Offset   Name               Access  Reset         Description
=======  =================  ======  ============  ===============================================
0x000    ID                 RO      0x525A0100    Identifier [31:16], version major [15:8], minor [7:0]
0x004    PARAM              RO      build         N_PORTS [7:0], ITERATIONS [11:8], TAG_W [15:12]
0x008    CTRL               RW      0x00000000    ENABLE [0], MODE [2:1], WEIGHT [3]
0x00C    COMMAND            WO      -             RESEND [0], CLEAR_COUNTERS [1], reads as 0
0x010    SLOT_LEN           RW      16            Slot length in cycles [15:0]
0x014    FRAME_LEN          RW      200           Frame length K in slots [15:0]
0x018    GUARD_LEN          RW      10            Guard L in slots [15:0]
0x01C    LOOKAHEAD          RW      17            Snapshot lookahead m in slots [15:0]
0x020    THRESHOLD          RW      0             Early search threshold in cells [15:0]
0x024    SERVICE_CAP        RW      64            Grants per asynchronous lock [15:0]
0x028    AGE_LIMIT          RW      4096          Urgent age in slots [15:0]
0x02C    ACK_TIMEOUT        RW      32            Acknowledgment timeout in slots [15:0]
0x030    LFSR_SEED          RW      0x00000001    Iterative matcher LFSR seed [31:0]
0x048    ACT_CTRL           RO      0x00000000    Active value of CTRL
0x050    ACT_SLOT_LEN       RO      16            Active values, in the order of 0x010 to 0x030
...      ...                RO      ...           ...
0x070    ACT_LFSR_SEED      RO      0x00000001    Active value of LFSR_SEED
0x080    ERR_STATUS         W1C     0             Sticky error bits (section 11.4)
0x084    ERR_IRQ_EN         RW      0             Interrupt enable per error bit
0x088    UNDERFLOW_CAPTURE  RO      0             Input [7:0], output [15:8], valid [31]
0x08C    STATUS             RO      0             PENDING [0]: a shadow differs from its active value
0x100    counters           RO      0             Section 11.5
=======  =================  ======  ============  ===============================================

MODE is 0 for greedy frame, 1 for iterative frame and 2 for asynchronous. WEIGHT
is 0 for length and 1 for oldest age. Each active register sits at its shadow's
offset plus 0x40.

11.2 Shadow registers
---------------------

CTRL and the registers from SLOT_LEN to LFSR_SEED are shadow registers. A write
changes the shadow only. At every frame boundary the shadows are checked and,
if legal, become active from the cycle after the boundary cycle. The new
values govern the frame that starts at that boundary, including its first
slot's length. A write that completes in the frame boundary cycle itself waits
for the next frame boundary if the scheduler stays enabled. A SLOT_LEN that
becomes active while the scheduler is disabled governs the running slot, which
ends once it has lasted the new length, or in the next cycle if it already
has. A write after which the active ENABLE is 0, that is 0 in the cycle after
the write completes, is checked in that cycle and, if legal, becomes active two
cycles after it completes, so the scheduler can be set up and enabled with no
frame running. This includes a write that completes in the boundary cycle
that clears ENABLE. Clearing ENABLE takes effect at the next frame boundary.

11.3 Legality
-------------

The shadow set is legal when every rule in the following table holds. An
illegal set is not applied, the active values stay, and a configuration error
is raised. The set is checked again at every later frame boundary, but the
error is raised only at the first failing check after a shadow register is
written, and not again until a shadow register is written again.

==================================================================  ===========================
Rule                                                                Reason
==================================================================  ===========================
SLOT_LEN >= 16                                                      Slot schedule fits
2 <= K, 1 <= L < K, 1 <= m < K                                      Frame structure
m x SLOT_LEN >= G_BOUND + 2 in greedy mode                          Matching ready in time
m x SLOT_LEN >= I_BOUND + 2 in iterative mode                       Matching ready in time
MODE <= 2                                                           Defined modes only
SERVICE_CAP >= 1                                                    Every lock is served
1 <= AGE_LIMIT < SAT_AGE                                            Starvation guard always on
ACK_TIMEOUT >= 1                                                    Timeout defined
LFSR_SEED /= 0                                                      LFSR does not lock up
==================================================================  ===========================

11.4 Errors and interrupt
-------------------------

Every error sets its bit in ERR_STATUS and advances its counter (section
11.5). Writing 1 to a bit clears it. irq_o is high while any bit of ERR_STATUS
AND ERR_IRQ_EN is set, one cycle after the bit changes. The bits are listed in
the following table.

====  =============  ===================================================
Bit   Name           Raised by
====  =============  ===================================================
0     UNDERFLOW      Discard beyond the stale-grant margin (section 4.5)
1     OVERFLOW       Arrival beyond 65535 cells
2     BAD_REPORT     Bad report (section 4.5)
3     STALE_GRANT    Discard within the stale-grant margin
4     LATE_MATCHING  Matching not delivered by its frame boundary
5     LATE_ACK       Acknowledgment after the guard
6     ACK_TIMEOUT    No acknowledgment for ACK_TIMEOUT slots
7     BAD_ACK        Acknowledgment of a tag not outstanding
8     SKIPPED_ACK    Acknowledgment that skips outstanding commands
9     CFG            Illegal shadow set at a frame boundary or write
====  =============  ===================================================

An error is timed from the cycle C in which its cause is seen at the ports,
and each source has a fixed delay d, given in the following table. An APB read
of ERR_STATUS whose access phase is in cycle C + d or later returns the bit
set, and a read of the error's counter in cycle C + d or later returns the
error counted, unless a CLEAR_COUNTERS write has completed in cycle C or
later (section 11.5). Reads in earlier cycles return neither. irq_o is high
from cycle C + d + 1 when the bit is enabled in ERR_IRQ_EN by a write that
completed before cycle C + d.

============================================  =================================================  ===
Error                                         Cycle C                                            d
============================================  =================================================  ===
UNDERFLOW, OVERFLOW, BAD_REPORT, STALE_GRANT  Transfer of the report, with s_rep_tvalid_i and    3
                                              s_rep_tready_o of its input both high
LATE_ACK, BAD_ACK, SKIPPED_ACK                The acknowledgment, fab_ack_valid_i high           3
LATE_MATCHING                                 The frame boundary that drops the matching         3
                                              (frame_start_o)
ACK_TIMEOUT                                   The slot boundary that completes the timeout of    3
                                              section 10.3 (slot_start_o)
CFG at a frame boundary                       The frame boundary of the failing check            2
                                              (frame_start_o)
CFG at a write                                The access phase of a shadow write after which     3
                                              the active ENABLE is 0 (section 11.2)
============================================  =================================================  ===

The bit is set in cycle C + d whatever clearing writes completed before that
cycle. A clearing write that completes in cycle C + d or later clears it from
the next cycle. UNDERFLOW_CAPTURE shows an underflow one cycle before its bit,
from cycle C + 2.

11.5 Counters
-------------

The counters are 32-bit, read-only, wrap at 2^32, and are cleared by reset
and by COMMAND.CLEAR_COUNTERS. After a CLEAR_COUNTERS write that completes in
cycle W, every counter counts no event whose cycle at the ports is W or
earlier, and every event of a later cycle. The cycle of an event at the ports
is the cycle in which it is seen there: frame_start_o for FRAMES,
grant_valid_o for GRANTS, the handshake of a command for COMMANDS and the
acknowledgment for ACKS. A read in cycle E + 3 or later returns a port event
of cycle E counted. The cycle of an error is its cycle C of section 11.4,
which is the transfer of the report or acknowledgment, or for an error with
no transfer the frame boundary, slot boundary or write given there. An error
whose transfer is in cycle W is therefore not counted, and one whose transfer
is in cycle W + 1 is. The events of MATCHINGS, MATCHED_PAIRS, RELEASES and
CAP_EXPIRIES are not seen at the ports in their own cycle, so their order
against the clear is free. The counters are listed in the following table at
their offsets.

=======  ===============  ==========================================================
Offset   Counter          Counts
=======  ===============  ==========================================================
0x100    FRAMES           Frame boundaries
0x104    MATCHINGS        Matchings applied
0x108    MATCHED_PAIRS    Pairs in applied matchings
0x10C    GRANTS           Grants
0x110    COMMANDS         Commands accepted by the fabric
0x114    ACKS             Valid acknowledgments
0x118    RELEASES         Asynchronous releases, including cap expiries
0x11C    CAP_EXPIRIES     Releases by SERVICE_CAP
0x120    LATE_MATCHINGS   Matchings dropped as late
0x124    STALE_GRANTS     Stale-grant events
0x128    UNDERFLOWS       Underflow errors
0x12C    OVERFLOWS        Overflow errors
0x130    BAD_REPORTS      Bad reports
0x134    LATE_ACKS        Late acknowledgments
0x138    ACK_TIMEOUTS     Acknowledgment timeouts
0x13C    BAD_ACKS         Bad acknowledgments
0x140    SKIPPED_ACKS     Skipped commands, one count per command. The SKIPPED_ACK
                          bit is set once per acknowledgment.
0x144    CFG_ERRORS       Illegal shadow sets
=======  ===============  ==========================================================

12 Reset
========

The block has one clock domain and one reset. While rst_ni is low every
s_rep_tready_o is low, fab_cmd_valid_o, grant_valid_o, slot_start_o,
frame_start_o and irq_o are low, and APB accesses are not taken (pready_o is
1 but nothing is written and prdata_o is 0). A reset clears every count,
stamp, flag, list, pointer, lock, connection, counter and error bit, and loads
every register with its reset value. rep_resync_o is high from reset (section
4.3). Commands that the fabric had before the reset are forgotten, and
acknowledgments are ignored until the start command (section 10.4). Every
port accepts a transfer from the first cycle in which rst_ni is high.

13 Meeting Requests
===================

The following table gives the outcome wherever requests meet on one VOQ, port
or register.

============================================================  ==================================================
Case                                                          Outcome
============================================================  ==================================================
Discard, serve and arrival on one VOQ in one cycle            Discard, then serve, then arrival (section 4.4)
Discard waiting while a grant empties its VOQ                 Stale-grant event when within the margin (4.5)
Report for a port that is busy                                Accepted as usual, and the VOQ is not served
                                                              until the port leaves the busy state
Report during the snapshot hold                               Not accepted (tready low) until the hold ends
Head report in the cycle its VOQ empties                      Dropped, no error
Command presented and acknowledgment in one cycle             Acknowledgment handled against the commands
                                                              outstanding before that cycle
Two changes of one port before its command goes out           Merged into one pending change
Matching delivered in the frame boundary cycle                Late, dropped
Register write completing in a frame boundary cycle           Applied at the next frame boundary
ERR_STATUS clearing write before an error's bit is set        The bit is set (11.4)
Underflow errors of several inputs in one cycle               UNDERFLOW_CAPTURE keeps the lowest input (4.5)
Port event in the cycle of a CLEAR_COUNTERS write             Not counted, unlike the events of the next cycle
                                                              (11.5)
RESEND and an ordinary change at one boundary                 One command with all masks set
RESEND write in the last cycle of a slot                      Marked at the boundary that follows (10.4)
RESEND before the start command is accepted                   No effect (10.4)
RESEND with 64 commands outstanding                           They are retired, and the full map goes out (10.4)
Valid acknowledgment in a slot boundary cycle                 That boundary is not counted toward the
                                                              acknowledgment timeout (10.3)
New GUARD_LEN or ACK_TIMEOUT applied at a frame boundary      The old values apply in the boundary cycle,
                                                              the new ones from the next cycle (10.1)
Release and grant to the released output in one slot          The released input and output take part in the
                                                              same slot's round
============================================================  ==================================================

14 Wait Bound
=============

14.1 Definitions and assumptions
--------------------------------

The wait of a cell is the number of slots from the slot in which its arrival
report is accepted to the slot in which it is granted. Let p be the number of
cells ahead of it in its VOQ at its arrival, T = SLOT_LEN, and D the latest
delay in slots of a flag. In iterative and asynchronous mode, and in greedy
mode with K T >= D_FLAG + G_BOUND + 8, no flag window is lengthened and
D = ceil(D_FLAG / T) + 1. With shorter greedy frames the window is lengthened
at most E = ceil((D_FLAG + G_BOUND + 8 - K T) / (K T - D_SNAP)) times, and
D = ceil((D_FLAG + E D_SNAP) / T) + 1. K T - D_SNAP is at least 2 because
m T >= G_BOUND + 2, K >= m + 1 and T >= 16. As an example, N = 4 with T = 16, m = 5
and K = 8 gives E = 2 and D = 19.

The bounds assume a constant legal configuration with the scheduler enabled,
no report errors, a fabric that accepts every command at its boundary and
acknowledges it in time (section 10.1), m <= K - L in frame modes, and a wait
shorter than SAT_AGE slots, so that no stamp of a competing VOQ saturates.

14.2 Frame modes
----------------

Let (i, j) hold the cell. SS of (i, j) is at most the cell's arrival slot, so
(i, j) is urgent within AGE_LIMIT + D slots. From then on, at every snapshot
in which (i, j) is not matched, greedy maximality means that input i or output
j is matched to a VOQ with a key at least as great. Such a rival shares row i
or column j, so there are at most 2N - 2 of them. It is urgent, and its SS is
not younger than that of (i, j). It is served in the frame, which makes its SS
younger than that of (i, j), so it can win only once. After at most 2N - 1
snapshots (i, j) is matched, and it is granted from at most m + L slots after
that snapshot, for at least K - L slots or until it is empty. Each such
service episode ends with SS renewed, and the next one starts under the same
argument. The bound for greedy frame mode is

W_greedy(p) = ceil((p + 1) / (K - L)) x (AGE_LIMIT + D + (2N - 1) K + m + K)

The iterative matching is not maximal. In its first iteration the greatest key
among free unbusy pairs is granted and accepted, so in every frame the oldest
urgent VOQ in the whole switch, or one with an equal key, is matched and
served. At most N^2 - 1 VOQs can be older than (i, j). The bound for iterative
frame mode is

W_iter(p) = ceil((p + 1) / (K - L)) x (AGE_LIMIT + D + N^2 K + m + K)

At N = 64 with K = 200 this exceeds SAT_AGE, so the iterative bound is stated
for the assumptions only. The block makes no stronger claim for that mode.

14.3 Asynchronous mode
----------------------

An output is held by one input for at most P = 2 (L + 2 + SERVICE_CAP) slots:
at most L + 2 slots to connect, at most SERVICE_CAP grants while locked, and
as long again while reserved before a switch. Once (i, j) is urgent, input i
finishes its current lock within P slots and then requests urgent VOQs in
pointer order, repeating each until it is granted. Each output grants urgent
requests in round-robin order, so a repeated urgent request is granted within
N holds of that output. At most N - 1 other urgent VOQs of input i come first.
Each lock grants up to SERVICE_CAP cells. The bound for asynchronous mode is

W_async(p) = ceil((p + 1) / SERVICE_CAP) x (AGE_LIMIT + D + (N + 1)^2 P)

14.4 Progress
-------------

The following progress properties hold with acknowledgments in time, and are
checked by assertion.

* A lock is released after at most SERVICE_CAP grants, or at its next check
  when SERVICE_CAP is lowered below its grant count.
* A locked, unbusy input whose VOQ is empty after the serve is released in
  that slot and takes part in that slot's round.
* A matching of a frame mode with a legal configuration is delivered before
  its frame boundary.
* A busy port whose command was acknowledged in time leaves the busy state
  max(1, L - 1) boundaries after the command's acceptance.
