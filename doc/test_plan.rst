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
fixed seed with a readable name.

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

=====================  ==================================================  =============
List                   Contents                                            Target
=====================  ==================================================  =============
unit_tests.txt         Unit testbenches at N = 16 and N = 4                make test
top_tests.txt          Top-level tests at N = 16 and N = 64                make test
long_tests.txt         Unit testbenches and two top tests at N = 64        make test-long
=====================  ==================================================  =============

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
     - Unit seq_all; top kl_rewrite
     - c_frame_len_change, c_guard_len_change
   * - Mode switch under traffic
     - Unit seq_all; top mode_switch
     - c_mode_switch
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
Cover points            38 of 38 hit        38 of 38 hit        Every one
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
