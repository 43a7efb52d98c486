=========
Test Plan
=========

1 Environment
=============

The block is verified by simulation in Verilator with every checker bound and
its assertions on, and by SymbiYosys proofs at N = 4. The six units with the
hardest control (VOQ state, weight sorter, greedy matcher, iterative matcher,
asynchronous engine and reconfiguration sequencer) have testbenches of their
own. The top-level testbench drives behavioral line-card and fabric-driver
models through the flat ports of rz_top, and the Python reference model checks
the grant and command trace of every top-level test. Every test runs on a
fixed seed with a readable name, and starts with every variable of the
design and the testbench at a random value, which Verilator draws from a seed
taken from the seed name. State left out of a reset therefore shows in any
test, and so does an assertion that judges the design before the first reset
edge has acted. This holds for the line-card manager's tests of section 6 as
well.

In asynchronous mode the rematch monitor of the top-level testbench keeps its
own copy of the arbitration state of section 9.1 of the interface
specification (locks, grant counts, reservations, pointers and output states)
from reset. In every round it applies the lock checks and the request-grant
round of section 9.2 to the engine's inputs of that slot: the serve result,
the busy ports and the nonempty and urgent flags of the VOQ keys. It then
compares the predicted releases with the engine's release events and the
predicted new connections with the connect strobe. A lock on the input's own
connection sends no connection and no command (section 9.3), so the engine
link shows it exactly as it shows a refused request. The monitor tells the two
apart by its own prediction, and a wrong outcome shows at the next release or
connection that depends on it. Any mismatch fails the test.

The test lists are given in the following table.

=====================  ========================================================  =============
List                   Contents                                                  Target
=====================  ========================================================  =============
unit_tests.txt         Unit testbenches at N = 16 and N = 4, system tests        make test
top_tests.txt          Top-level tests at N = 16 and N = 64                      make test
lc_tests.txt           Line-card manager tests, small and formal builds, and     make test
                       runs at the large and layout builds
long_tests.txt         Unit testbenches and two top tests at N = 64, and nine    make test-long
                       top tests of the manager's large build
=====================  ========================================================  =============

2 Features and Tests
====================

Each feature of the block is listed in the following table with the tests
that exercise it and the cover points that show it was reached. Every test
named beside a cover point hit it in make test, except where the test runs
only at N = 64, which is not instrumented (section 4.1).

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Feature
     - Tests
     - Cover points
   * - Report channels, backpressure and resynchronization after reset
     - Unit voq_corner_cases, voq_random_traffic, voq_backlog_stress; top
       reset_mid_traffic
     - c_report_stalled, c_resync_ended
   * - VOQ counters, underflow, overflow, stale grants and bad reports
     - Unit voq_corner_cases, voq_random_traffic; top err_reports, and top
       err_stale_grant at N = 64
     - c_underflow, c_overflow, c_stale_grant, c_bad_report
   * - Sweep, urgent and saturated flags, and the flag deadline
     - Unit voq_sweep_bound, voq_saturation, voq_flag_deadline; top
       greedy_age, flag_deadline, flag_deadline_hold, flag_deadline_short;
       assertion a_flag_deadline and the top flag monitor in every test
     - c_urgent_key, c_saturated_key
   * - Snapshot hold: its first cycle, its upper and lower limits, every input
       ready again at its end, no report or flag inside it
     - Top flag monitor in every top test, with hold lengths reported by
       flag_deadline_hold; the model's trace check of every top test; model
       tests test_report_in_snapshot_hold_fails,
       test_hold_ends_for_every_input_at_once,
       test_hold_lasts_at_most_eight_cycles, test_hold_drains_a_full_backlog
     - c_sort_hold_with_backlog
   * - Incremental sort, backlog limit and drain
     - Unit sorter_granite, sorter_harbor, sorter_meadow; top greedy_age
     - c_sort_backlog_full, c_sort_hold_with_backlog, c_sort_by_age
   * - Greedy frame matching with masking
     - Unit greedy_all; top greedy_basic, greedy_age
     - c_greedy_full_matching, c_greedy_busy_masked
   * - No checker assertion before the first reset edge has acted. At seed
       quiet_river the random initial state presents a matching whose pair
       names an empty entry at that edge, which fails result_pair_nonempty
       of rz_greedy_matcher_checker unless it is disabled in reset
     - Unit greedy_all at N = 4 (seed quiet_river); every test from its
       random initial state
     - None
   * - Iterative frame matching with LFSR tie-break
     - Unit iter_all; top iter_basic
     - c_iter_full_matching, c_iter_busy_masked
   * - Equal weights
     - Top greedy_equal_weights, iter_equal_weights
     - c_greedy_equal_heads, c_iter_equal_requests
   * - A VOQ emptying on the frame boundary
     - Top voq_empty_at_boundary
     - c_voq_empty_in_frame_slot
   * - Asynchronous locks, kept connections, early search and service cap
     - Unit async_all; top async_heavy, async_mean_delay
     - c_async_entry, c_async_release, c_async_kept_connection,
       c_async_reservation, c_async_cap_expiry
   * - SERVICE_CAP lowered below the grant count of running locks, and
       THRESHOLD rewritten, at frame boundaries
     - Unit async_all (cases cap_lowered_under_lock, threshold_rewrite and
       register_rewrite)
     - c_async_lowered_cap, c_async_reservation
   * - Asynchronous release to round decision by cycle B + 8
     - Unit async_all; top async_heavy, target_async_rematch (release
       monitor)
     - c_async_release
   * - Asynchronous rounds against the rules of section 9.2, and the outcome
       of each released input (locked elsewhere, locked again on its own
       connection, refused, no request, switched)
     - Top async_relock, async_heavy, async_mean_delay, wait_bound_async,
       mode_switch, reset_mid_traffic (round check of the rematch monitor in
       every top test)
     - c_async_release, c_async_kept_connection
   * - Partial reconfiguration, command backpressure and tag window
     - Unit seq_all; top fabric_not_ready, and top window_full at N = 64
     - c_partial_command, c_cmd_stalled, c_cmd_window_full
   * - Acknowledgments late, lost, skipped or with a wrong tag, and resend
     - Unit seq_all; top ack_late, ack_lost_resend, ack_wrong_tag
     - c_late_ack, c_ack_timeout, c_skipped_acks, c_bad_ack, c_resend
   * - Sequencer corner cases: RESEND in the last cycle of a slot, before
       the start command and after a run of lost commands, GUARD_LEN applied
       at a frame boundary, the timeout count at an acknowledgment and a
       superseded late acknowledgment
     - Unit seq_all (resend corners); top resend_slot_end,
       resend_before_start, resend_window_full, guard_rewrite_boundary,
       ack_timeout_count, late_ack_superseded, ack_timeout_same_cycle; the
       reference model's unit tests of sections 10.1, 10.3 and 10.4
     - c_resend_at_boundary, c_resend_in_start
   * - Reports for a port in mid-reconfiguration
     - Top report_busy_port
     - c_report_busy_input
   * - Grants and late matchings
     - Unit seq_all; top greedy_basic
     - c_all_granted, c_late_matching
   * - K or L rewritten mid-frame
     - Unit seq_all (with its guard_rewrites scenario, L, K and SLOT_LEN
       rewritten 120 times with late acknowledgments); top kl_rewrite,
       rewrite_under_traffic_greedy, rewrite_under_traffic_iter,
       rewrite_under_traffic_async
     - c_frame_len_change, c_guard_len_change
   * - A new L applied at a frame boundary to a guard in progress: the exit
       from the busy state and the lateness of an acknowledgment before, in
       and after that boundary cycle, with L lowered and raised, and K
       shortened across a guard, with the next L applied at a boundary of
       the short frame
     - Top guard_lowered_in_progress, guard_raised_in_progress,
       guard_lowered_late_ack, guard_lowered_ack_at_frame,
       guard_raised_ack_at_frame, guard_raised_ack_in_time,
       guard_frame_len_in_progress; the busy-grant check of the model's
       trace check in every top test
     - c_guard_len_change, and c_frame_len_change by
       guard_frame_len_in_progress
   * - Mode switch under traffic
     - Unit seq_all; top mode_switch
     - c_mode_switch
   * - SERVICE_CAP lowered below the counts of running locks, alone and at a
       boundary that also leaves asynchronous mode, and rewritten up and down
       while locks run. Each frame-boundary register rewritten up and down at
       random legal values and times under traffic in each mode
     - Top async_cap_lowered, async_cap_lowered_exit,
       rewrite_under_traffic_greedy, rewrite_under_traffic_iter,
       rewrite_under_traffic_async; model test
       test_edrrm_count_above_lowered_cap
     - c_async_lowered_cap by async_cap_lowered and
       rewrite_under_traffic_async, c_async_cap_expiry by the asynchronous
       runs, c_guard_len_change and c_frame_len_change by the
       rewrite_under_traffic runs
   * - ENABLE set again inside the slot whose frame boundary cleared it, in
       asynchronous and greedy frame mode, with the write completing from
       the boundary cycle to the last cycle of that slot
     - Top reenable_in_disabled_slot_async, reenable_in_disabled_slot_greedy;
       model tests test_enable_inside_disabled_slot,
       test_enable_kept_runs_round_in_slot_12
     - None defined
   * - Registers, legality checks and interrupt
     - Top illegal_cfg, err_reports, regs_access, write_at_disable,
       cfg_error_count, reset_first_access
     - None defined for the register unit
   * - Underflow capture and the counter clear boundary
     - Top underflow_two_inputs, clear_counters_event; assertions
       a_command_event_lag and a_ack_event_lag in unit seq_all and every
       top test
     - None defined for the register unit
   * - Error timing from the ports, section 11.4 of the Interface
       Specification. The ERR_STATUS bit and the error counter are read in
       the last cycle before C + d and in cycle C + d, and irq_o is checked
       in every cycle around its rise. The sources are underflow (with
       UNDERFLOW_CAPTURE read at C + 1 and C + 2), overflow, bad reports,
       bad, late and skipping acknowledgments, the acknowledgment timeout,
       and CFG at a write and at a frame boundary. Stale grants and late
       matchings are not timed, because neither can be caused for certain at
       N = 16.
     - Top error_latency
     - None defined for the register unit
   * - Wait bound of the Interface Specification, section 14, in each mode
       under saturated load
     - Top wait_bound_greedy, wait_bound_iter, wait_bound_async, and the
       per-cell check of every top test that enables it
     - None

The specification fixes the first cycle of a greedy snapshot hold, the cycle
after the serve cycle S of the snapshot slot, and bounds its length by 8
cycles. Its end is the drain of
the sorter, which the ports do not show in advance. Because the hold blocks
every input and leaves no backlog, it is seen at the ports as the run of
cycles from S + 1 in which every s_rep_tready_o is low, and every input must
be ready in the first cycle after it. An input refused in the serve cycle S
has a full backlog, which drains at one entry per cycle, so the hold must then
cover S + 1 to S + 3. The top flag monitor checks these rules from the ports
and the active configuration, and refuses a flag set on the key bus in any
cycle of the run. The trace shows tready only for reports that wait, so the
model's trace check bounds the end of each hold by the first accepted report
or by S + 9, and fails an input still refused then unless enough of its keys
may change to refill its backlog.

3 Cover Points
==============

The cover points are cover properties in the checkers, sampled on the rising
clock edge outside reset. Each must be hit at least once by the tests of
make test, except c_cmd_window_full.

A resend retires the window (Interface Specification, section 10.4), so every
outstanding command holds ports of its own busy and a full window of 64
commands forms only when every input waits on its own command. The point
c_cmd_window_full is therefore elaborated only in builds of at least 64 ports.
Those builds are not instrumented, so the top test window_full checks the
full window itself from the fabric command channel. It fails unless exactly 64
commands were outstanding at its peak, with at least one slot boundary passed
in that state, and it fails on a 65th outstanding command. The cover points
are listed in the following table.

=========================  =================  =======================================================
Cover point                Checker of         Hit when
=========================  =================  =======================================================
c_report_stalled           rz_voq_state       A report is held with tready low outside resync
c_report_busy_input        rz_voq_state       A report is accepted for an input in reconfiguration
c_resync_ended             rz_voq_state       rep_resync_o falls on an input
c_voq_empty_in_frame_slot  rz_voq_state       A VOQ empties in the first slot of a frame
c_urgent_key               rz_voq_state       Any key has its urgent flag set
c_saturated_key            rz_voq_state       Any key has its saturated flag set
c_underflow                rz_voq_state       An underflow event
c_overflow                 rz_voq_state       An overflow event
c_bad_report               rz_voq_state       A bad-report event
c_stale_grant              rz_voq_state       A stale-grant event
c_sort_backlog_full        rz_weight_sorter   An input reaches its backlog limit
c_sort_hold_with_backlog   rz_weight_sorter   A snapshot hold starts with entries still dirty
c_sort_by_age              rz_weight_sorter   A frozen list is headed by a key compared by stamp
c_greedy_full_matching     rz_greedy_matcher  A greedy result matches every input
c_greedy_busy_masked       rz_greedy_matcher  A greedy snapshot with some ports busy, not all
c_greedy_equal_heads       rz_greedy_matcher  Frozen lists of adjacent inputs share a head key
c_iter_full_matching       rz_iter_matcher    An iterative result matches every input
c_iter_busy_masked         rz_iter_matcher    An iterative snapshot with some ports busy, not all
c_iter_equal_requests      rz_iter_matcher    An iterative snapshot with two equal keys to one output
c_async_reservation        rz_async_engine    An input holds an early-search reservation
c_async_release            rz_async_engine    A lock is released
c_async_cap_expiry         rz_async_engine    A lock ends at the service cap
c_async_lowered_cap        rz_async_engine    A lock ends at a cap lowered below its grant count
c_async_kept_connection    rz_async_engine    A connection is kept without a lock
c_cmd_stalled              rz_reconfig_seq    A fabric command is held with ready low
c_cmd_window_full          rz_reconfig_seq    64 commands are outstanding (N = 64 builds only)
c_partial_command          rz_reconfig_seq    A command changes some inputs, not all
c_all_granted              rz_reconfig_seq    Every input is granted in one slot
c_late_matching            rz_reconfig_seq    A late-matching event
c_late_ack                 rz_reconfig_seq    A late-acknowledgment event
c_ack_timeout              rz_reconfig_seq    An acknowledgment timeout
c_bad_ack                  rz_reconfig_seq    A bad-acknowledgment event
c_skipped_acks             rz_reconfig_seq    Acknowledgments are skipped
c_resend                   rz_reconfig_seq    A resend is requested
c_resend_at_boundary       rz_reconfig_seq    A resend pulse arrives in a slot boundary cycle
c_resend_in_start          rz_reconfig_seq    A resend is requested before the start command
c_mode_switch              rz_reconfig_seq    The active mode changes while enabled
c_frame_len_change         rz_reconfig_seq    The active FRAME_LEN changes while enabled
c_guard_len_change         rz_reconfig_seq    The active GUARD_LEN changes while enabled
c_async_entry              rz_reconfig_seq    Asynchronous mode is entered and locks are loaded
=========================  =================  =======================================================

4 Coverage
==========

4.1 Measurement
---------------

make test builds every testbench below N = 64 with Verilator's line and user
coverage, and each run writes its own coverage data. Verilator reports two
kinds of code point: line points for blocks and for the arms of if, else and
case statements, and branch points for an if without an else and for each arm
of a conditional operator. Both are counted as the tool reports them. The
design files of rtl/ are instrumented. The testbenches and the checkers get no
line or branch points, and the checkers' cover properties are counted as user
points.

make coverage merges the data of the instrumented runs with
verilator_coverage. It depends on those runs, so called alone it builds and
runs them, and under make ci it shares them with make test. Each point is
keyed by its module and source position before the merge, so a line counts as
covered when any test reached it in any instance and at any size. The summary,
the annotated sources and the list of uncovered lines are written below the
build folder. The target fails when a run's data is missing. A test listed as
a known issue is counted when its run leaves data, and is reported as not
counted when it does not.

The N = 64 builds are not instrumented, because their build and runs already
take the longest part of make test. They run the same source as the N = 16
build, and code elaborated only at N = 64 has no point in the figures.

4.2 Targets
-----------

Line coverage and branch coverage of the design must each reach 90 %, and
every cover point must be hit at least once.

4.3 Exclusions
--------------

A point is excluded only by a row of the exclusion list
(dv/coverage/exclusions.tsv). A row names the file, the code text on the first
excluded line, the text of the last one where the row spans a function, the
kind of point (any, or one such as if or case) and the reason. Rows are keyed
to code text rather than line numbers, and a row that matches no point fails
the target.

The exclusions are summarized in the following table. Every one of them is
either code that runs only at elaboration, code that no shipped port count
reaches, or a point that Verilator cannot count.

=========================  =====================================================  ======
File                       Excluded code                                          Points
=========================  =====================================================  ======
rz_greedy_lane.sv          Constant function rank_bit_masks                       3
rz_greedy_matcher.sv       Constant function output_bit_masks                     3
rz_sort_lane.sv            Odd tally width for N not a power of two               1
=========================  =====================================================  ======

4.4 Results
-----------

The figures of make coverage are listed in the following table. Verilator
places one line point per block of straight-line code rather than one per
source line, so its line figure is coarser than a count of lines. Expression
and toggle coverage are not measured.

======================  ==================  ==================  ===============
Measure                 Points              Before exclusions   Target
======================  ==================  ==================  ===============
Line                    306 of 306, 100 %   306 of 312, 98.1 %  90 %
Branch                  321 of 321, 100 %   321 of 322, 99.7 %  90 %
Cover points            39 of 39 hit        39 of 39 hit        Every one
======================  ==================  ==================  ===============

Every unit reaches 100 % of its line and branch points after the exclusions.
Before them the lowest units are rz_greedy_lane (15 of 18 line points),
rz_greedy_matcher (26 of 29) and rz_sort_lane (25 of 26 branch points). The
stale-grant cover point is hit only by the VOQ unit tests, because the
top-level test of stale grants runs at N = 64.

5 Proofs
========

The SymbiYosys runs of make formal prove the properties of the following
table at N = 4. Every run is a full proof by k-induction, and the reach runs
are cover searches that must reach every cover point. The runs and their
assumptions are described in the Formal Proofs notes, sections 3 and 4.
Section numbers in the table refer to the Interface Specification.

=========================  ==========================================================
Run                        Property
=========================  ==========================================================
permutation.*              Every matching of each mode is a partial permutation
greedy_maximal.main        A greedy matching is maximal
async_lock.main            A locked output grants no other input
voq_grant.main             No grant goes to an empty VOQ
seq_guard.main             The fabric sees changes only inside the guard window
progress.async, .seq       The progress bounds of section 14.4
sorter_order.main          The sorted lists follow the key order of section 5.2
flag_deadline.*            The flag deadline of section 5.4 with K = 6, 8 and 12,
                           including windows lengthened by D_SNAP
registers.apply            Shadow apply, legality and the raising of the CFG error
registers.status           ERR_STATUS bits set two cycles after each error event, and
                           cleared by writing 1 (section 11.4)
registers.error_timing     ERR_STATUS.CFG set two cycles after a failing check (section 11.4)
registers.response         APB4 response, read data including STATUS.PENDING, irq_o and
                           UNDERFLOW_CAPTURE
registers.counters         The counter clear boundary of section 11.5
reach.*                    Cover points of each harness, including a flag window
                           with a snapshot and the counter clear next to events
=========================  ==========================================================

make mutants also runs the equivalence proofs of the waived mutant rows (make
mutant-proofs). Row 14 is decided equivalent by a SymbiYosys miter of the
sorter against its mutant copy from reset, and the eqy run beside it is
reported.

6 Line-Card VOQ Manager
=======================

6.1 Environment
---------------

The line-card VOQ manager (rz_lc_top) is simulated in Verilator and proved
with SymbiYosys. Every simulation of the manager, unit, top and system alike,
compiles its eight checkers (rz_lc_admit, rz_lc_buffer, rz_lc_regfile,
rz_lc_queue, rz_lc_dequeue, rz_lc_report, rz_lc_regs and rz_lc_top) with
their assertions on, bound to every unit that it instantiates. Its tests are
listed in lc_tests.txt and run under make test on the small build (16
outputs, 8 classes, 4 sources, 1024 cells) or the formal build (2, 2, 2 and
8). One top test, same_queue_append_dequeue, also runs on the layout build
(4, 4, 2 and 1024), whose netlist make gate-lc simulates. The buffer and
queue unit testbenches also run on the RAM macro models of the Gate-Level
Simulation notes (section 7 there) at the small build and at the large build
(64, 8, 8 and 8192), and three top tests run on them at the small build.
Every test runs on a fixed seed with a readable name and from a random
initial state (section 1). Section numbers in this section refer to the
Ritzville-OCS Line-Card VOQ Manager Interface Specification.

The unit testbenches drive rz_lc_queue, rz_lc_report, rz_lc_admit,
rz_lc_buffer and rz_lc_regs through their interfaces and compare each with a
cycle model of their own. rz_lc_dequeue has no unit testbench and is tested
through the top testbench and the system tests.

The top testbench drives the flat ports of rz_lc_top. Its datapath model
sends cells from the sources, sees pause_o PAUSE_DELAY cycles late (4 unless
a test sets it), keeps every queue in order, checks each response and
descriptor against it, and releases every dequeued address after a random
delay. Its scheduler model keeps the scheduler's occupancy from the reports,
grants from it on a slot time of its own and applies the scheduler's report
rules. It also times every change of the queued cells less the waiting grants
to the first count report of its output that rises after it. At the end of a
test the block is drained, and every counter, FREE_CELLS, SHARED_USED and a
sample of the queue lengths and group counts is read back and compared. A
test fails on a lossless drop, unless it allows one, and on a count change
that was never reported.

Each top test writes a trace of the ports, and the reference model's trace
check replays its stimulus (resets, slot times, enqueue requests, grants,
releases, register accesses, report handshakes and resync). It predicts every
enqueue response, descriptor, register read, pause_o, irq_o and s_enq_tready_o
value cycle by cycle. Reports are not predicted one by one, because the
cycle in which a report rises is left to the implementation. Each count
report is checked against the range of section 7.3 from U(j) and SH(j) at
the start of its rising cycle, and each head report against the head stamps
of the five cycle starts up to its rise (section 7.4). Every report is also
checked against the scheduler's count, the discard timing of section 7.3, the
count and head bounds of section 7.5 and the resync rules of section 7.6.
The scheduler model keeps the head stamp that the scheduler would hold for
every output and fails a stamp that names a cell gone for longer than
HEAD_BOUND + 2 cycles while the output stayed nonempty. A top test passes
only when both the simulation and the trace check pass. The unit
testbenches and the system tests have no trace check.

The system tests (unit_tests.txt) connect the scheduler at N = 4 to four
managers of 4 outputs with the small build's 8 classes, 4 sources and 1024
cells, with line-card and fabric models. system_greedy and system_async run
8000 slots of uniform load 0.8, 4000 slots of incast at load 1.2 to one
output and 8000 slots of load 1.1 with a 30 % hotspot, then drain. The
line-card model checks every descriptor 4 or 5 cycles after its grant, tells
each grant without a descriptor as unexpected or stale from the
specification, rebuilds the flush set of every FLUSH write and checks the
allocation order. The occupancy model checks the count bound per cycle and
every error counter of both blocks at the end.

6.2 Tests
---------

The manager's tests are listed in the following table. A row names every
seed that lc_tests.txt or unit_tests.txt runs for the test. A test whose name
ends in _macro runs on the RAM macro models in place of the behavioural RAM
and register file. These models leave a word written at the edge of its read
undefined. Every such test that holds the register file takes its write mask
as active high (+FAKEREGFILE_WMASK=active_high), except
buffer_hazards_macro_mask.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Test
     - Build and seeds
     - Covers
   * - enq_basic
     - Small, amber_fox
     - 60 cells of a random mix with no grants. Admission, FREE_CELLS,
       QUEUE_LENGTH of the filled queues, and arrival reports that add up to
       60 cells
   * - deq_basic
     - Small, amber_fox
     - Cells dequeued by grants with the highest class strict and weights 1
       to 8. Strict selection and weighted round robin (section 5.3)
   * - same_queue_append_dequeue
     - Small, amber_fox
     - A cell appended 0 to 7 cycles after the grant of the queue's only
       cell, 16 times (section 10)
   * - back_to_back_one_queue
     - Small, amber_fox
     - A backlog of 200 cells on one queue, then 600 more enqueued while it is
       granted in every 2-cycle slot
   * - fill_and_grant_consecutive
     - Small, amber_fox
     - A cell of the strict class enqueued 0 to 7 cycles after a grant of its
       output, 24 times, so that selection meets enqueue commits
   * - flush_race
     - Small, amber_fox
     - Flush of one queue with a grant and an arrival 0 to 5 cycles after the
       write, 16 times. Cells committed after the write stay (section 5.4)
   * - flush_output
     - Small, amber_fox
     - Flush of a whole output holding 48 cells while arrivals to it go on,
       a second flush refused while FLUSH_BUSY reads 1, and an unchanged
       neighbouring output
   * - report_pending_grant
     - Small, amber_fox
     - Single cells granted at light load. Arrival reports equal admissions,
       with no discard report and no stale grant (section 7.2)
   * - report_discard_timing
     - Small, amber_fox
     - A flush at every offset within a 16-cycle slot while its output is
       granted. No discard rises in B + 2 and the scheduler sees no underflow
       (section 7.3)
   * - report_bound
     - Small, amber_fox
     - Load of 30 % on every output, then 100 % on half of them, with tready
       always high. The longest time from a count change to its report
       (section 7.5)
   * - head_flush_deep
     - Small, amber_fox
     - 400 cells of one class on output 3 flushed whole while outputs 4 to 15
       are granted and fed. Every owed head report sent with a current stamp
       within HEAD_BOUND, the scheduler model's stamp check, and FLUSHED of
       400 (sections 7.4 and 7.5)
   * - head_grant_fastest
     - Small, amber_fox
     - A backlog of 300 cells on output 5, then a grant every second cycle
       with arrivals as fast for 6000 cycles. Head reports within HEAD_BOUND
       under back-to-back dequeues and at least 2992 cells dequeued
   * - reservation_lowered
     - Small, amber_fox
     - MIN of every class and the shared pool lowered under full load with
       slow releases, class 3 lossless. No lossless drop (sections 4.4 and
       4.6)
   * - pause_empty_pg
     - Small, amber_fox
     - SHARED_SIZE 0 with MIN and HEADROOM 64, and ALPHA 1/128 with lossy
       classes holding the shared pool. No pause_o bit stays set for three
       cycles on an empty group with a minimum (section 4.6)
   * - min_headroom_lowered
     - Small, amber_fox
     - MIN and HEADROOM of a lossless class with XON_DELTA 4, and MIN of every
       other class, lowered under full load (sections 4.2 and 8.4)
   * - lossless_no_drop
     - Small, short_pause, medium_pause and long_pause (PAUSE_DELAY 2, 16 and
       64)
     - Every source sends to one output in two lossless classes and one
       lossy class, with HEADROOM (PAUSE_DELAY + 13) / 2 + 2 cells. No
       lossless drop, and at least one pause_o rise
   * - lossy_settle
     - Small, amber_fox
     - One lossy group fills a shared pool of 1000 cells at ALPHA codes 4, 7,
       8 and 10, and its PG_SHARED is read back
   * - throughput
     - Small, amber_fox
     - Enqueue and dequeue rates over 4000 cycles on one queue and on a
       random mix, and the longest grant-to-descriptor time
   * - release_errors
     - Small, amber_fox
     - Six corrupted and six repeated releases under traffic. RELEASE_ERRORS,
       its ERR_STATUS bit and irq_o
   * - unexpected_grant
     - Small, amber_fox
     - Grants while SH(j) = 0, for an empty output and for cells not yet
       reported. No descriptor, counter, bit and irq_o set and cleared
   * - grant_overflow
     - Small, amber_fox
     - A burst of 12 grants to one output. GRANT_OVERFLOWS against a model of
       the 4-entry grant FIFO
   * - disabled_drop
     - Small, amber_fox
     - DISABLED drops while CTRL.ENABLE is 0, before and after it is set
   * - regs_access
     - Small, amber_fox
     - Reset values, pslverr on unmapped and read-only addresses, byte
       strobes and field widths, refused configuration writes, ERR_STATUS
       and irq_o, and COMMAND.CLEAR_COUNTERS
   * - reset_mid_traffic
     - Small, amber_fox
     - Reset under 60 % load with tready low 10 % of the time, resync after
       it, and a second resync requested later (sections 7.6 and 9)
   * - reset_first_access
     - Small, amber_fox
     - An enqueue, a release and an APB write in the first cycle after reset
       (section 9)
   * - reset_at_pause_rise
     - Small, amber_fox
     - Twenty resets first sampled at the edge that closes the cycle of a
       pause_o rise and at each of the four edges after it, half of them with
       one lossless group congested and half with a 16-cell pool whose
       exhaustion raises eight bits in one cycle. Each offset meets both
       configurations with a one-cycle reset and with one of 2 to 6 cycles.
       The rise is sampled at the falling edge of its cycle, where the
       earliest reset is driven. PAUSE_ASSERTIONS reads 0 in the first access
       after each reset, and the counters match the testbench after a last
       congested run (sections 4.6, 8.6 and 9)
   * - random_traffic
     - Small, amber_fox, cobalt_heron and quiet_river
     - Random class table, slot length, tready rate and release delay, and
       eight phases of random load, each ending with a flush, a resync, an
       ENABLE toggle, a new slot length, a new tready rate or a class rewrite
   * - random_traffic_macro
     - Small, cobalt_heron
     - random_traffic on the RAM macro models, with flushes and releases
       against the register file
   * - back_to_back_one_queue_macro
     - Small, amber_fox
     - back_to_back_one_queue on the RAM macro models, where neighbouring
       addresses are dequeued and released within a few cycles
   * - reset_mid_traffic_macro
     - Small, amber_fox
     - reset_mid_traffic on the RAM macro models
   * - queue_hazards
     - Small, base
     - Unit rz_lc_queue, directed cases: enqueue in the first cycle, append
       to a queue whose only cell is dequeued, back-to-back cells, fill and
       grant in consecutive phases, an output emptied and refilled, reset
       with cells queued
   * - queue_random_few, queue_random_many
     - Small, harbor_light and granite_ridge
     - Unit rz_lc_queue, random enqueues and dequeues on 3 queues and on
       every queue against the unit's model
   * - queue_hazards_macro
     - Small and large, base
     - queue_hazards on the RAM macro models
   * - queue_random_many_macro
     - Small, granite_ridge
     - queue_random_many on the RAM macro models
   * - queue_random_few_macro
     - Large, harbor_light
     - queue_random_few on the RAM macro models
   * - report_random
     - Small, amber
     - Unit rz_lc_report against a scheduler model, 30 % enqueues, 3 %
       flush steps and tready low 20 % of the time. Count ranges, head
       reports owed and within the five-cycle stamp window, the stale-grant
       margin and the report bound (a difference left for 2 x N_OUTPUTS + 10
       cycles fails)
   * - report_light
     - Small, birch
     - Unit rz_lc_report as report_random at 4 % enqueues
   * - report_l1, report_l2
     - Small, amber
     - Unit rz_lc_report, design review rows L1 (grant pops held back for 40
       cycles at a time) and L2 (flush steps in serve cycles)
   * - report_resync
     - Small, birch
     - Unit rz_lc_report under repeated resync requests
   * - report_backpressure
     - Small, amber
     - Unit rz_lc_report with tready low 70 % of the time
   * - report_flood
     - Small, amber
     - Unit rz_lc_report with enqueues and flush steps on every output and
       tready always high, so that count and head obligations stand on every
       output at once. The count bound with one obligation per cycle and the
       head bound of section 7.5
   * - report_focus_flush
     - Small, amber
     - Unit rz_lc_report with back-to-back flush steps of one deep output
       beside light traffic. Head reports within HEAD_BOUND while discard
       reports are owed after every step
   * - admit_unit
     - Small, admit_mix. Formal, lossless_squeeze
     - Unit rz_lc_admit against a cycle model of section 4 with random class
       tables and traffic: decisions, region counts, R, pause_o, tready and
       the settle window
   * - buffer_all
     - Small, first_light and river_bend. Formal, first_light
     - Unit rz_lc_buffer: allocation order, a full drain, release checks that
       meet the dequeue of their address, a starved free list, a random mix,
       reset, and the cases of buffer_hazards
   * - buffer_hazards
     - Small and formal, close_calls
     - Unit rz_lc_buffer, ownership register file: a set and a check on one
       word in consecutive cycles, a release of the address dequeued in the
       cycle before, back-to-back duplicate releases, releases of addresses
       never allocated or held across a reset (section 6.1)
   * - buffer_words
     - Small and formal, every_word
     - Unit rz_lc_buffer: every address set, checked and freed twice, so that
       every word of the register file is used
   * - buffer_hazards_macro
     - Small and large, close_calls
     - buffer_hazards on the RAM macro models, where a check read that meets
       the clear of its word returns an undefined word
   * - buffer_words_macro
     - Small and large, every_word
     - buffer_words on the RAM macro models, so that every ownership word
       is written and read in the register file macro
   * - buffer_hazards_macro_mask
     - Small, close_calls
     - buffer_hazards on the RAM macro models with the mask polarity left
       unknown. Known issue, as a release of an owned address is refused
       as a release error
   * - regs_all
     - Small and formal, first_light
     - Unit rz_lc_regs: reset values, unmapped addresses, every register
       written and read, refusals, the settle window sampled from W - 1 to
       W + 9, counters and their clear, errors and irq_o, flush commands and
       random accesses
   * - system_greedy, system_async
     - N = 4 with four managers, copper_tide and slate_harbor
     - Scheduler in greedy or asynchronous mode with four managers. Every
       admitted cell delivered in order within its queue, each descriptor 4
       or 5 cycles after its grant and in its slot, count reports within
       the range of section 7.3, no discard beyond the scheduler's count, no
       error in either block, every cell free at the end, at least one
       pause_o rise and one lossy drop
   * - system_flush
     - N = 4 with four managers, amber_sluice
     - A one-queue flush and then a whole-output flush on each card in turn
       under incast, then four whole-output flushes under uniform load. Only
       cells queued at the write are flushed, lowest class first and in
       queue order, cells arriving after it are delivered, FLUSH_BUSY,
       FLUSHED, STALE_GRANTS and FREE_CELLS follow the model, and the
       scheduler sees the discard reports with no error
   * - system_manager_reset
     - N = 4 with four managers, quiet_ember
     - One manager alone reset for 5 cycles at load 0.8 and set up again.
       rep_resync_o never rises, every count left at the scheduler comes back
       as exactly one unexpected grant with no descriptor, each address held
       at the reset gives one release error, the other three cards are
       unaffected, and cells admitted after the reset are delivered in order
       (section 9)
   * - system_ack_stall, system_ack_stall_async
     - N = 4 with four managers, heron_drift and cinder_ford
     - Six bursts of fabric acknowledgments 2 to 9 slots late with a guard
       of 3, in greedy and asynchronous mode. No cell lost or duplicated,
       LATE_ACKS equal to the fabric model's count, and every other scheduler
       error 0

6.3 Targets
-----------

The targets of the manager are those of the Ritzville-OCS Line-Card VOQ
Manager Interface Specification, section 11. Each is listed in the following table with the
check that measures it in make test, or with the target that would.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Item
     - Target
     - Measured by
   * - Clock
     - 425 MHz on ASAP7 at the slow corner, large build synthesized and timed
       whole
     - make synth-lc. No test measures it
   * - Enqueue
     - One request every second cycle, sustained, with any queue mix
       including one queue
     - throughput: enq_rate_one_queue and enq_rate_mix must each reach 0.999
       requests per two cycles. back_to_back_one_queue
   * - Dequeue
     - One grant every second cycle, sustained, descriptor at most 6 cycles
       after the grant
     - throughput: deq_rate_one_queue must reach 0.999 and deq_latency_max
       must not exceed 6 cycles. deq_rate_mix is printed and not checked
   * - Reports
     - Every count change reported within 2 x N_OUTPUTS + 8 cycles while
       m_rep_tready_i is high
     - report_bound: report_latency_max must not exceed 40 cycles in the
       small build. a_report_bound of rz_lc_top_checker and the trace check
       in every top test
   * - Lossless
     - No lossless drop when HEADROOM covers the source's pause response,
       with every source sending to one output
     - lossless_no_drop at response delays of 2, 16 and 64 cycles
   * - Lossy
     - One congested priority group alone settles within one cell of
       ALPHA / (1 + ALPHA) of the free shared pool
     - lossy_settle at ALPHA codes 4, 7, 8 and 10
   * - Integrity
     - Every admitted cell dequeued exactly once, in order within its queue,
       and every address released once
     - The datapath model and the trace check of every top test,
       a_cells_conserved and a_fifo_order of rz_lc_top_checker, the
       delivery order of the system tests, and the proof lc_top.cells

6.4 Cover Points
----------------

The cover properties of the manager's checkers are listed in the following
table. rz_lc_regs_checker defines none. make coverage
merges the data of the manager's tests in lc_tests.txt apart from the
scheduler's, and the manager must reach 90 % line and branch coverage and
hit every cover property, as in section 4.2. The system tests are not counted
for the manager.

=========================  ==============  ========================================================
Cover point                Checker of      Hit when
=========================  ==============  ========================================================
c_admit_min                rz_lc_admit     A MINC count changes
c_admit_headroom           rz_lc_admit     An HRC count changes
c_drop_headroom_full       rz_lc_admit     A response with reason HEADROOM_FULL
c_drop_shared_limit        rz_lc_admit     A response with reason SHARED_LIMIT
c_pause_rise               rz_lc_admit     A pause_o bit rises
c_reserve_refused          rz_lc_admit     FREE <= R while SH_USED is below SHARED_SIZE
c_forward                  rz_lc_buffer    A release check takes its bit from the forwarded set
c_read_meets_clear         rz_lc_buffer    A check read and an ownership clear meet on one word
c_word_forward             rz_lc_buffer    A passed check takes the word of the check before
c_first_set_of_word        rz_lc_buffer    A set to a word that is not yet valid
c_check_meets_set          rz_lc_buffer    A release check of the address that departs in that cycle
c_every_word               rz_lc_buffer    Every word of the ownership register file is valid
c_read_after_write         rz_lc_regfile   A read returns bits that were written before it
c_collision                rz_lc_regfile   A read and a write of the same word in one cycle
c_refill_after_last_cell   rz_lc_queue     An enqueue to the queue whose last cell was just dequeued
c_append_after_dequeue     rz_lc_queue     An enqueue to a queue just dequeued and not emptied
c_fifo_full                rz_lc_dequeue   The grant FIFO is full
c_overflow                 rz_lc_dequeue   A grant FIFO overflow
c_stale_grant              rz_lc_dequeue   A stale grant
c_grant_during_flush       rz_lc_dequeue   A grant dequeue while a flush runs
c_flush_step               rz_lc_dequeue   A flush step dequeues a cell
c_discard                  rz_lc_report    A discard report rises
c_head                     rz_lc_report    A head report rises
c_resync                   rz_lc_report    A resync report is accepted
c_back_to_back             rz_lc_report    Reports are accepted in two consecutive cycles
c_pause_headroom           rz_lc_top       A pause_o bit is set outside the settle window
c_buffer_full              rz_lc_top       FREE is 0
=========================  ==============  ========================================================

6.5 Proofs
----------

The manager's SymbiYosys runs work on rz_lc_top whole at the formal build,
through its ports, and are run by make formal. They are listed in the
following table. A bounded run holds for every trace of its length from reset
and proves nothing beyond it. The proofs by k-induction rest on auxiliary
invariants of the harness over the queue table, link RAM, free list, release
FIFO, ownership register file and admission pipeline, each proved with them.
The harness, its cell model, its cut points and its assumptions are described
in the Formal Proofs notes, section 7.

======================  ======================================================  =============  =====
Run                     Property                                                Mode           Depth
======================  ======================================================  =============  =====
lc_top.cells            Cell conservation, the free structure, ownership bits   k-induction    1
                        and FIFO order within each queue
lc_top.counts           Group counts equal queued cells, SH_USED, and the       k-induction    1
                        limits MIN, HEADROOM and SHARED_SIZE while unchanged
lc_top.pause            pause_o follows HRC outside the settle window and       k-induction    2
                        keeps its value through it
lc_top.report           The count bound of section 7.5                          Bounded, BMC   20
lc_top.turnover         Cover: every address allocated, dequeued and freed by   Cover          42
                        its release check twice
lc_top.report_turnover  The count bound of section 7.5 in every reachable       k-induction    18
                        state, on a design with cut configuration inputs
======================  ======================================================  =============  =====

lc_top.report_turnover rests on the bound of the queue lengths by CELLS,
which lc_top.cells proves, and it takes that bound as an assumption. The
head bound of section 7.5 is not in the formal harness.

6.6 Limits
----------

The following points of the manager are not verified.

* The count bound is checked by a bounded run only, to 20 cycles, and the
  42-cycle run checks an earlier, stricter form of it (section 6.5). In
  simulation the trace check, a_count_reported_in_bound of
  rz_lc_report_checker and a_report_bound of rz_lc_top_checker keep one
  obligation for each cycle of difference, cut to the difference standing,
  as section 7.5 states the bound.
* The head bound of section 7.5 is not in the formal harness. It is checked
  in simulation by the trace check, the scheduler model's stamp check and
  a_head_reported_in_bound.
* The proofs use free values for the configuration, the flush command, the
  grant push and the admission tests where the Formal Proofs notes say so,
  and they read the ownership view of rz_lc_buffer, which exists only
  without the ASAP7 macros. In the macro build the checkers leave that view
  out, and rz_lc_top_checker compares the release check and the address
  count with its own shadow of the held cells.
* The large build is simulated whole only by the long runs of make
  test-long. make test runs only the buffer and queue unit testbenches at
  it, on the RAM macro models.
* The register file macro's views do not state the polarity of its write
  mask, and the manager takes it as active high. buffer_hazards_macro_mask
  runs without that assumption and fails, and is listed as a known issue.
* The dequeue rate on a random mix is measured and not checked.
* The system testbench's occupancy model may flag a late count obligation
  one cycle after its deadline. This was found by reading it and is not
  confirmed by a run.
* The manager's mutant rows are 31 to 36, 38 and 40 to 62. Rows 37 and 39
  left the table when the ownership flip-flops that they named were replaced
  by the register file, and rows 61 and 62 were drawn in their place, both
  from rz_lc_buffer. Every row runs in CI.
