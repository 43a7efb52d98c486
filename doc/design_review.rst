=============
Design Review
=============

1 Scope
=======

The design of the block was checked before the RTL was written by working
concrete cases through it step by step, from the requirements alone. Only
faults that a case could show are listed. Rows R1 to R13 come from these
cases, and rows S1 to S6 from six cases added later. The design was changed
for every finding, and the specification carries the result.

2 Findings
==========

The findings are listed in the following table with the test or run that
covers each. Severity is high where the case loses cells, starves a queue or
stops the switch, and medium where it breaks a budget or wastes fabric time.
Rows D1 to D4 come from a later reading of the RTL and from the register
proofs. Rows D5 to D11 come from the flag deadline worked through on paper,
the register tests and proofs, and the synthesis of the per-port modules.
Rows from D12 on come from the error and counter timing read against the
ports, the iterative matcher's timing at N = 64 and a reading of the
sequencer where requests meet. Rows from D24 on come from a reading of the
checkers, the proof harnesses and the synthesis report against the
registers applied at frame boundaries (section 11.2) and the reset (section
12). Each of the D rows was checked with its failing case. Section numbers refer to the Ritzville-OCS Interface
Specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Age weight at SLOT_LEN 16 with 60 of 64 VOQs nonempty. A key holding
       the age changed every slot for every VOQ, the sorter never caught up,
       tready stayed low and the snapshot drain took 64 cycles (greedy 260
       cycles, over 256).
     - High
     - Keys hold stamps compared wrap-safe, so time changes no key. Urgent
       and saturated are sticky flags set once by the sweep, which pauses
       during the hold and while the backlog is full.
     - Unit tests voq_sweep_bound and voq_backlog_stress; sorter unit test drain figure; top test greedy_age
   * - R2
     - VOQ (0,1) gets 3 cells at slot 0 and VOQ (0,2) one at slot 5. Stamping
       at the serve made (0,2) look older after (0,1) was served, and head age
       at a grant never measured a cell's wait.
     - High
     - A head report carries the true arrival stamp of the new head. Wait is
       measured per cell from its arrival report to its grant.
     - Top test greedy_age (head reports and the per-cell wait check of every top test)
   * - R3
     - THRESHOLD 3, input 0 locked to output 2 with 2 cells left. The early
       search found (0,2) itself and reserved an output that then idled.
     - Medium
     - The early search masks the locked output and starts after it. The
       reserved output keeps serving its kept connection until the switch.
     - Unit test async_all (reservation and switch cases)
   * - R4
     - Asynchronous mode, L 10, acknowledgments about L slots after issue,
       about one lock per slot. Four outstanding commands blocked new locks
       for six slots and locks found meanwhile had nowhere to go.
     - High
     - Tagged commands with per-port tag records, up to 64 outstanding, and
       one pending change set that merges changes while they cannot go out.
     - Unit test seq_all (64 outstanding commands, merging); top test async_heavy
   * - R5
     - Input 1 released from output 3, three cells arrive, and it relocks
       output 3 over its kept connection. A command and a guard were spent on
       a connection that did not change.
     - Medium
     - A lock equal to the current connection changes nothing and sends no
       command.
     - Unit test async_all (lock on the kept connection)
   * - R6
     - VOQ (3,5) with one cell. A serve and a discard of one in the same cycle
       granted a discarded cell and raised a false underflow. A 45-cycle hold
       spanning three slot boundaries granted three discarded cells.
     - Medium
     - The order in a cycle is discard, serve, arrival. The hold lasts at most
       8 cycles and no serve falls in it. An excess within the grants issued
       while the discard waited is a stale-grant event.
     - Unit test voq_corner_cases (same-cycle discard and serve, stale grant); sorter unit test drain figure
   * - R7
     - A lock, a discard and a release inside the guard made a second command
       name ports still reconfiguring. A fabric not ready for three slots let
       grants flow toward an output the fabric did not yet hold. K 11, L 10
       with acknowledgments at 11 slots moved a port mid-reconfiguration.
     - High
     - Per-port busy state from the map change until the guard has passed and
       the acknowledgment has arrived. Busy ports get no grant and take no
       part in matching, arbitration or release.
     - Unit test seq_all; top tests report_busy_port, fabric_not_ready and ack_late
   * - R8
     - A stray acknowledgment was credited to the oldest command, so its ports
       were granted while still moving and every later acknowledgment was off
       by one. A reset, the only recovery, erased 500 counted cells.
     - High
     - Acknowledgments carry the tag, and a wrong tag is flagged and ignored.
       After reset the block waits ACK_TIMEOUT slots and disconnects every
       port. RESEND resends the map. Line cards report their contents again
       after a reset.
     - Top tests ack_wrong_tag, ack_lost_resend and reset_mid_traffic
   * - R9
     - AGE_LIMIT 0 as "off" with length weight starved a one-cell VOQ behind
       two VOQs always at key 2. SERVICE_CAP 0 released every lock inside its
       guard and nothing was ever granted.
     - High
     - AGE_LIMIT and SERVICE_CAP must be at least 1, checked at apply time.
       The starvation guard is always on.
     - Top test illegal_cfg
   * - R10
     - One-cycle sorter reinsertion at N 64 added up to 2.3 to 2.95 ns against
       2.35 ns.
     - Medium
     - Two-stage reinsertion (fetch, then insert) at one entry per cycle.
     - Sorter unit test (two-stage insert at one entry per cycle); timing by make synth-units
   * - R11
     - Asynchronous mode at N 64 and load 0.9 leaves about 4.5 % of outputs
       free, so a released input's first request usually fails. The earlier
       budget of seven cycles counted only a granted request.
     - Medium
     - The rematch figure is release to decision of the released input's
       first round, within 8 cycles. The release-to-lock distribution in slots
       is reported beside it.
     - Unit test async_all (decision by B + 8); top tests async_heavy and target_async_rematch time every release against its round's decision and print the release-to-lock distribution
   * - R12
     - About three million cells at N 64 and 195,000 at N 16, too many to
       route whole.
     - Medium
     - Stamp keys remove the age subtractors and one tree bank serves grant
       and accept. Layout runs at reduced size or unit by unit.
     - make synth-units at N = 64. make pnr at N = 4, whose run predates the
       register unit's last change (every error counter takes the counter
       clear at its cycle at the ports)
   * - R13
     - Throughput at N 64 from empty VOQs needed about 74 frames, and the
       asynchronous delay at N 64 about 3.7 million cycles, over the CI time.
     - Medium
     - VOQs are preloaded, about ten frames are measured at N 64, the polling
       formula is compared at N 16, and long runs are a release target.
     - Top target tests at N = 64 with preloaded VOQs; top test async_mean_delay at N = 16
   * - S1
     - A line card cannot tell a reset from backpressure. After a reset its
       500 reported cells are either never reported again or, if it reports
       after every low tready, counted twice.
     - High
     - rep_resync_o per input, high from reset until a resync report. Other
       reports are dropped until then, and the contents follow.
     - Top test reset_mid_traffic; unit test voq_corner_cases
   * - S2
     - SLOT_LEN 16, a connection changing at the next boundary. A cell granted
       in the last slot crossed while the fabric was already reconfiguring.
     - High
     - A granted cell crosses in the next slot. A command goes out at the
       earliest one slot after the map change, and grants resume one slot
       before the guard ends.
     - Fabric model of the top testbench (no cell crosses a reconfiguring port) in every top test; unit test seq_all
   * - S3
     - The acknowledgment of command 5 is lost. Command 6's acknowledgment was
       a wrong tag, and so was that of the resent map, so every port stayed
       busy until a reset.
     - High
     - An acknowledgment of any outstanding tag retires every older command.
       Ports of skipped commands stay busy until a later command includes
       them, and the skip is flagged.
     - Top test ack_lost_resend; unit test seq_all (skip rule)
   * - S4
     - Asynchronous mode, SERVICE_CAP 8. Input 1 has urgent cells for outputs
       0 and 1, which inputs 0 and 2 relock in the very round they release
       them. Input 1's pointer moved on after each refusal, so its request was
       never present when its output was free.
     - High
     - An urgent request is repeated until it is granted, and a release moves
       both pointers past the released pair.
     - Unit test async_all (starvation case of two urgent VOQs)
   * - S5
     - Greedy, N 64, K 200, L 10. Two rival VOQs hold 20,000 cells older than
       the single cell of (0,0). Ordering urgent VOQs by head age let them win
       about 210 frames in a row, over the stated bound.
     - High
     - Urgent VOQs compare by the service stamp, the slot of the last grant or
       of becoming nonempty, so each rival wins at most once ahead of a
       waiting VOQ.
     - Top tests urgent_rivals and urgent_rivals_iter (rival backlogs sized so that head-age order would break the bound threefold); per-cell wait check of every top test
   * - S6
     - Age weight. The snapshot slot's serve of a VOQ with 4,000-slot-old
       cells restamped it to the current slot, so it lost to a 10-slot-old
       cell and its connection was torn down.
     - Medium
     - A serve keeps the head stamp until the head report arrives. Urgency
       uses the service stamp, and HS_SAT is set from the reported stamp.
     - Unit test voq_corner_cases (serve keeps the head stamp); top test greedy_age
   * - D1
     - Greedy, N 64, SLOT_LEN 16, K 18, m 17. CTRL.WEIGHT changes at a
       boundary, so every nonempty key changes at once and each input has up
       to 64 dirty entries. The snapshot one slot later held reports for about
       50 cycles, over the next serve cycle, and added as much to the matching
       latency.
     - High
     - A greedy snapshot slot is skipped when the active weight changed since
       the previous snapshot slot of a frame mode (interface specification,
       section 7.4).
     - Model cases for the skip; top tests greedy_age, greedy_equal_weights and mode_switch cross a weight change
   * - D2
     - A reset of one cycle. The VOQ rows raised a change notice for every
       VOQ that was nonempty before the reset, the sorter backlog filled, and
       tready stayed low for 13 cycles after the reset, where every port must
       accept a transfer in the first cycle.
     - Medium
     - A reset raises no change notice, since the sorter is reset with the
       rows.
     - Top test reset_first_access; gate-level reset check of one cycle (make
       gate on the netlist of make pnr, which predates the register unit's
       last change)
   * - D3
     - A shadow write completes in the boundary cycle that clears ENABLE. No
       boundary follows while disabled, so the rule that such a write waits
       for the next boundary left it pending.
     - Low
     - The active ENABLE in the cycle after a write decides whether it is
       checked at once (interface specification, section 11.2).
     - Register proof registers.apply; model case
   * - D4
     - An illegal write while disabled. ERR_STATUS.CFG was set three cycles
       after the failing check, one cycle later than section 11.4 allows.
     - Low
     - The configuration error enters the error status without the extra
       register stage.
     - Register proof registers.error_timing
   * - D5
     - Greedy mode, every VOQ of one input falls due as a freeze starts, and
       CTRL.WEIGHT changes at the next frame boundary. The sweep waited for
       the sorter to reinsert all N entries, which the D_FLAG budget did not
       count.
     - Medium
     - A sweep visit waits for a full backlog only when it moves a key, and
       not at all for 2N + 2 cycles after a weight change, whose next greedy
       snapshot is skipped.
     - Unit test voq_flag_deadline; top tests flag_deadline and flag_deadline_hold; proof flag_deadline
   * - D6
     - Greedy frames only just longer than G_BOUND, with every VOQ of an input
       falling due at once. Two snapshot freezes fit in one D_FLAG window, and
       flag visits wait for a backlog that a frozen list does not drain, so a
       flag could be set late.
     - Medium
     - The flag window is lengthened by D_SNAP for every counted snapshot
       after the first, and section 14.1 gives D for such short frames. No
       design change could meet the old window there.
     - Proof flag_deadline (three frame lengths); assertion a_flag_deadline in every test; top test flag_deadline_short
   * - D7
     - A CLEAR_COUNTERS write completing in the cycle before a frame boundary.
       The clear wiped the counter in the cycle after the write, so the frame
       start of that cycle was lost from FRAMES.
     - Medium
     - Every event passes one registered stage, and the clear covers exactly
       the events up to the cycle of the write (section 11.5).
     - Top test clear_counters_event; proof registers.counters
   * - D8
     - ERR_STATUS.CFG and CFG_ERRORS were set from two registers, one cycle
       apart.
     - Low
     - Both take the one staged configuration error.
     - Top test cfg_error_count; proof registers.apply
   * - D9
     - The configuration interface carried an apply strobe that no unit read,
       and the weight sorter had a configuration port that it did not read.
     - Low
     - Both are removed.
     - Lint of every build; sorter unit tests
   * - D10
     - The iterative matcher split into a per-output grant module and a
       per-input accept module. Each held its own max tree, where one tree
       per port had served both steps, so the selection logic and its tree
       registers about doubled.
     - Medium
     - One rz_iter_select per port shares its tree between the grant of
       output t and the accept of input t through the leaf multiplexer, as
       the unit did before the split.
     - Unit test iter_all with unchanged counts. A SymbiYosys miter against
       the unsplit matcher at N = 4 was run for the change and is not kept
   * - D11
     - Synthesis merges identical per-port modules. A per-port module that
       holds another per-port module was not merged, because each instance
       named its own inner module.
     - Medium
     - Inner modules are merged before the modules that hold them.
     - The merge count that make synth-units logs per module
   * - D12
     - A testbench checks the error timing of section 11.4 at the ports. The
       section gave two cycles from an event inside the block, which the
       ports do not show. A report or acknowledgment error reaches
       ERR_STATUS three cycles after its transfer, and a configuration error
       at a frame boundary two cycles after it, so no port figure could be
       checked.
     - Low
     - Section 11.4 gives the delay of each error source from the cycle in
       which its cause is seen at the ports, and section 11.5 the error
       counters' clear boundary in the same terms. The design is unchanged.
     - No kept test yet. Each figure was read from the RTL and confirmed in
       a simulation at N = 16 that is not kept, except STALE_GRANT, which
       takes the register stages of UNDERFLOW and was read only
   * - D13
     - The ACKS clear boundary of section 11.5 relies on a one-cycle lag
       from an acknowledgment at the ports to the register unit's event.
       Only the lag of the command event was asserted, so a change to the
       fabric controller's event stage could shift ACKS across a clear with
       no check failing. The register proof takes both lags as given.
     - Low
     - a_ack_event_lag in rz_reconfig_seq_checker compares the event with
       the checker's own record of valid acknowledgments one cycle earlier.
     - Unit test seq_all and the top tests at N = 16
   * - D14
     - rz_iter_matcher at N = 64 after synthesis. One tie-break LFSR register
       drove about 2,000 tree inputs unbuffered, and the worst setup slack
       was -1601.6 ps.
     - Medium
     - The LFSR's next state, reset included, loads a rotated copy of the
       tie-break fields in every rz_iter_select, so each copy drives only its
       own tree. The behaviour is unchanged cycle for cycle.
     - make synth-units at N = 64 (+441.5 ps). A SymbiYosys miter against the
       single-register matcher at N = 4 proved every result port equal by
       k-induction from reset and is not kept. Proofs permutation.iter and
       reach.iter, unit test iter_all and the iterative top tests
   * - D15
     - The unit timing of make synth-units times each unit against a 705 ps
       budget at every port. That bounds a path across two units only when
       neither side passes it on combinationally. rz_voq_state passes the
       active configuration to its key outputs (cfg to keys.key and
       keys.changed), and rz_reconfig_seq passes it to snap.mode, serve.req
       and the engine link, so a path from the register unit through one of
       them into a third unit is not bounded by the unit figures.
     - Low
     - None in the RTL. The active configuration changes only in the cycle
       after a frame boundary or a write with the scheduler disabled, but no
       multicycle exception is taken for it. These chains are timed only in
       the N = 4 layout of the whole design.
     - make pnr at N = 4. A Yosys query of the formal build, which has no
       make target and was run once, listed every unit input with a
       combinational path to an output
   * - D16
     - A COMMAND.RESEND write completing in the last cycle of a slot. Its
       pulse reached the fabric control in the boundary cycle, where only the
       registered request was read, so every port was marked one slot late.
     - Medium
     - The pulse of a boundary cycle marks that boundary and is not held for
       the next one (section 10.4).
     - Top test resend_slot_end; unit test seq_all; assertion a_resend_mark
   * - D17
     - GUARD_LEN raised from 2 to 6 at a frame boundary F, with a resend
       accepted at the boundary of slot F - 1 and acknowledged before F. The
       reference model applied L = 6 in the boundary cycle itself and kept
       every port busy to F + 4, where the block releases the ports at F. It
       also took the new ACK_TIMEOUT for the timeout count and the start check
       and the new L for the lateness of an acknowledgment in that cycle.
     - Low
     - The reference model and the testbench's fabric model use the values
       active before the boundary for everything decided in the boundary
       cycle, and the new values from the next cycle (sections 10.1 and
       11.2). The top test now expects the grants of slot F.
     - Top test guard_rewrite_boundary; model unit tests of the guard and
       timeout rewrite at a frame boundary
   * - D18
     - A RESEND written after reset and before the start command. A command
       with tag 0 went out before the start boundary, and its acceptance
       ended the start phase, so the start command was never sent and an
       acknowledgment with tag 0 left over from before the reset could
       release ports.
     - High
     - A resend has no effect until the start command is accepted, and no
       command is presented in the start phase before the start boundary
       (section 10.4).
     - Unit test seq_all; assertions a_start_quiet, a_start_full and
       a_start_resend_dropped; top test resend_before_start
   * - D19
     - 64 commands outstanding, all lost. No command could be presented, so
       a resend never went out and every port stayed busy until reset.
     - High
     - At the boundary marked by a resend every outstanding command is
       retired without an acknowledgment, and the acknowledgment timeout is
       armed again (sections 10.3 and 10.4). A command accepted in that cycle
       is not yet outstanding (section 10.2) and stays in the window. Once
       resends retire the window, every outstanding command holds an input
       and an output of its own busy, so the window can fill only at 64
       ports, a size that the small builds do not reach.
     - Unit test seq_all; assertions a_resend_retire and a_window_match;
       proof progress.seq. Top tests resend_window_full, ack_lost_resend and
       ack_wrong_tag check retirement after lost commands, not a full window
   * - D20
     - ACK_TIMEOUT = 4 with command C1 acknowledged exactly in the slot
       boundary cycle B while command C2 is outstanding and not yet
       acknowledged. The reference model counted B toward the timeout and
       expected it at B + 3 slots instead of B + 4.
     - Low
     - A boundary in the cycle of a valid acknowledgment is not counted
       (section 10.3).
     - Top test ack_timeout_count; model unit test of the timeout after an
       acknowledgment at a boundary
   * - D21
     - An acknowledgment after the guard of a command whose ports had all been
       named by a later resend command. The reference model raised
       LATE_ACK, although no port still recorded the acknowledged tag.
     - Low
     - Lateness is judged only where a port still records the tag (section
       10.1). The top test holds its first command at ready low across the
       resend boundary, because a resend now retires the commands outstanding
       at its boundary (section 10.4).
     - Top test late_ack_superseded; model unit test of lateness on the
       recording ports
   * - D22
     - The only outstanding command acknowledged in the cycle of the
       ACK_TIMEOUT-th boundary after its acceptance. The testbench's fabric
       model counted that boundary before taking the acknowledgment and
       expected a timeout that the block rightly does not raise.
     - Low
     - The fabric model takes the acknowledgment of a cycle first and does
       not count the boundary of a cycle with a valid acknowledgment
       (sections 10.3 and 13).
     - Top test ack_timeout_same_cycle
   * - D23
     - A CLEAR_COUNTERS write completing in the cycle of a report transfer
       that raises BAD_REPORT. The report and acknowledgment errors reach the
       register unit one cycle after their transfer, so the clear missed them
       and the error counter counted an error of the write cycle, where
       FRAMES, GRANTS, COMMANDS and ACKS do not count an event of that cycle.
     - Medium
     - Every error counter whose errors reach the unit one cycle after their
       cycle at the ports takes the clear again in the next cycle, as
       COMMANDS and ACKS do. Every counter now drops exactly the events and
       errors of the write cycle and before (section 11.5).
     - Top test clear_counters_event, for UNDERFLOWS, OVERFLOWS, BAD_REPORTS,
       BAD_ACKS and CFG_ERRORS; proof registers.counters
   * - D24
     - Every input locked in asynchronous mode with more than 2 grants, then
       SERVICE_CAP written to 1 with CTRL unchanged. At the frame boundary
       that applies it, a_lock_within_cap of the engine checker failed for
       every lock and stopped the simulation, because it compared every lock
       with the active SERVICE_CAP. The block was right at its ports.
     - Medium
     - The checker holds each lock to the SERVICE_CAP of its latest check,
       and requires a lock whose count is at or above the active SERVICE_CAP
       at a check with a nonempty VOQ to end with a release and a cap expiry
       (sections 9.2 and 14.4). Section 14.4 states the release under a
       lowered SERVICE_CAP.
     - Unit async_all (cap_lowered_under_lock, threshold_rewrite,
       register_rewrite); top async_cap_lowered, async_cap_lowered_exit,
       rewrite_under_traffic_async; proof progress.async; cover
       c_async_lowered_cap
   * - D25
     - The engine's proof harness held SERVICE_CAP and THRESHOLD constant,
       and the sequencer's held SLOT_LEN, K, L, m and ACK_TIMEOUT constant,
       so the progress, guard and permutation proofs left out legal inputs
       of section 11.2. The first assumption hid D24. The sequencer checker
       stopped judging a port's guard and busy exit once GUARD_LEN changed.
     - Medium
     - Both harnesses let these registers change where section 11.2 applies
       them, and state the guard and the busy exit with the L active at each
       boundary (section 10.1). The sequencer checker counts boundaries the
       same way. Every proof stays a k-induction at its depth.
     - Proofs async_lock.main, progress.async, permutation.async,
       reach.async, seq_guard.main, progress.seq, permutation.seq,
       reach.seq; unit seq_all (guard_rewrites)
   * - D26
     - A command accepted with L = 8 and L lowered to 3 at a frame boundary
       during its guard. The reference model's trace check took L from the
       cycle of acceptance for the whole guard, so it flagged the first
       grants after the shortened guard as grants to busy ports, and under
       a raised L it would have passed grants inside the longer guard.
     - Low
     - The trace check takes L at each boundary, as section 10.1 states.
       Section 10.1 now also states lateness when L changes during a guard.
     - Top guard_lowered_in_progress, guard_raised_in_progress,
       guard_lowered_late_ack, guard_lowered_ack_at_frame,
       guard_raised_ack_at_frame, guard_raised_ack_in_time,
       guard_frame_len_in_progress; model unit tests of the busy check
   * - D27
     - The synthesis report at N = 64 measured the slack from rst_ni, then set
       a false path from it before collecting violators, so no run judged the
       reset into the 518,000 flip-flops of the four large units or its
       paths to s_rep_tready_o and rep_resync_o, which section 12 requires
       low in the same cycle.
     - Medium
     - The report adds an estimate of the buffered reset net to the input
       delay of rst_ni, times it into flip-flops and to outputs, and fails
       on negative slack. rz_voq_state misses on both, as listed in the
       known issues of the README. No RTL was changed.
     - make synth-units (report of each unit)

3 Line-Card VOQ Manager
=======================

The design of the line-card VOQ manager was checked in the same way before
its RTL was written, from the requirements and the report and grant rules of
the scheduler (Ritzville-OCS Interface Specification, sections 4 and 6).
Rows L1 to L5 come from that check. The budgets were recomputed for the
report bound, the grant-to-descriptor latency, the port use of the link RAM
and the free-list RAM, and the admission and class-selection paths, with no
fault found. The findings are listed in the following table with the test
that covers each. Section numbers refer to the Ritzville-OCS Line-Card VOQ
Manager Interface Specification.

Rows from M1 on are faults found while the manager was integrated with its
testbenches, its proofs and the scheduler. Rows from C1 on come from a
reading of the RTL, tests and proofs, and from the runs that followed it.
Severity is rated as in section 2.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Output j holds one cell and the shadow count is 1. The grant of that
       cell lowers the shadow to 0 on arrival but waits in the grant FIFO, so
       the queue still counts the cell and an arrival of a cell that no
       longer exists is reported. After the dequeue a discard is owed and
       waits for its turn, and meanwhile the scheduler can grant the missing
       cell, which comes back stale and wastes the input's slot. At light
       load every grant causes one extra arrival and discard pair.
     - High
     - Grants taken in and not yet executed are counted per output, and
       reports follow the queued cells less those grants, so a grant lowers
       both sides of the difference in the cycle it arrives (section 7.2).
     - lc top test report_pending_grant
   * - L2
     - Output j holds one cell and the shadow count is 1. A flush step
       removes the cell in the serve cycle B + 1, while the scheduler serves
       the same VOQ. The report unit still sees the shadow at 1 and sends a
       discard of 1, accepted at once. The scheduler's count is already 0 and
       the report never waited, so the scheduler raises an underflow error. A
       registered report output fails the same way for a flush step at B.
     - High
     - A discard count includes every grant that the scheduler issued before
       the report's tvalid rises, and no discard report rises in B + 2, the
       cycle in which the grant of the B + 1 serve arrives (section 7.3).
     - lc top test report_discard_timing
   * - L3
     - MIN 16 for all 8 classes, class 3 lossless with HEADROOM 64, and
       SHARED_SIZE 6656, which fills the 8192 cells. Every group fills its
       minimum region, and software then writes MIN 0 and SHARED_SIZE 7680,
       both within the reservation check. The old minimum cells stay while
       the groups are busy, so the free list runs empty with 7168 shared
       cells in use and every group below its threshold. No pause_o rises and
       every class-3 cell is dropped as a lossless drop. Cells held by the
       datapath between dequeue and release drain the free list the same way
       with no configuration change.
     - High
     - A cell enters the shared region only while the free cells exceed the
       unused minimum and lossless headroom reservations, which are kept
       exact. A lossless cell refused by this test goes to the headroom and
       raises pause_o (sections 4.4 and 4.6).
     - lc top test reservation_lowered
   * - L4
     - SHARED_SIZE 0, MIN 64 and HEADROOM 64 for lossless class 3. The
       threshold is 0, so every empty lossless group counts as at its
       threshold and pause_o rises with no cell in the buffer, and the clear
       condition (shared count at least XON_DELTA below the threshold) never
       holds. ALPHA 1/128 with lossy traffic keeping the free pool near 15
       cells does the same.
     - Medium
     - pause_o rises only when the group's next cell would go to the
       headroom, and clears when the headroom is empty and either the
       minimum region has room or the shared count is XON_DELTA below the
       threshold (section 4.6).
     - lc top test pause_empty_pg
   * - L5
     - Queue q holds cells A, B and C when its flush is written, so its count
       is 3. A grant takes A, and cell D arrives. The flush removes B, C and
       D, discarding a cell that arrived after the command, a lossless one
       with no drop counted.
     - Medium
     - Every dequeue by a grant from a queue being flushed also lowers that
       queue's remaining count, one count per class queue when a whole
       output is flushed (section 5.4).
     - lc top test flush_race
   * - M1
     - MIN or HEADROOM lowered by a class-table write under traffic. The
       reservation total R is summed by a pipelined adder tree and follows a
       class-table change five cycles late in the large and small builds, so
       pause_o could be set or cleared from a stale R just after the write.
     - Medium
     - The settle window is decoded from the setup phase of the write, so it
       holds s_enq_tready_o low from the access cycle W to W + 8 after every
       class-table or SHARED_SIZE write, applied or refused. No request is
       accepted in it, and pause_o keeps its value through it (sections 4.1,
       4.6 and 8.4).
     - lc top tests reservation_lowered and min_headroom_lowered; unit tests
       admit_unit in the small and formal builds and regs_all; proof
       lc_top.pause
   * - M2
     - A descriptor committed just before a reset appeared on m_deq_* in the
       first reset cycle, and a waiting report held m_rep_tvalid_o high in
       the same cycle, because both valids came straight from registers that
       the reset clears only at the end of that cycle.
     - Medium
     - m_deq_valid_o and m_rep_tvalid_o are also gated by rst_ni (section 9).
     - lc top test reset_mid_traffic, and the top testbench's check that
       every port is idle in every reset cycle
   * - M3
     - One dequeue gave two head reports with the same value, because the
       owed bit of a head report was not cleared when a dequeue of the same
       output followed within two cycles.
     - Low
     - The owed bit is cleared when a head report is loaded into the report
       register. A dequeue commit of the output in the cycle in which that
       report rises marks no new owed bit, because the report stands for it.
       Stamps read before the latest head install of the output are not sent
       (row M4).
     - lc top test report_bound; report unit tests report_random,
       report_light, report_l1, report_l2, report_resync and
       report_backpressure, which fail a head report that is not owed
   * - M4
     - A head report carried the stamp of the cell just dequeued, because the
       stamps were read before the new head was installed in P + 3. The
       value of a report waiting for the report register also aged without
       limit.
     - Medium
     - Stamps are read again while a head report waits. A head report is
       sent only with stamps read after the head install of the latest commit
       of its output before it is loaded, and at most four cycles before it
       rises (section 7.4). A commit in the cycle in which the report rises
       is not excluded (row M3), so such a report can still carry the stamp
       of the cell that this commit removes, which the window of section 7.4
       allows. That case was found by reading the report unit, and no test
       fails on it.
     - lc top test random_traffic (quiet_river); the report unit tests, which
       check each head stamp against the last five cycle starts; the trace
       check of every top test
   * - M5
     - A flush of output j with arrivals to it. A difference of one cell
       between U(j) and SH(j) stayed unreported for longer than the report
       bound while head reports of j went out. The compute stage followed the
       queue count of its fetch with grants and departures but not enqueue
       commits, so an enqueue in the fetch cycle and a flush step in the
       launch cycle made the difference look settled.
     - High, the bound of section 7.5 was broken
     - The compute stage reads Q(j) live, so a visit misses only an enqueue
       committed in its own cycle. An output that owes a count report sends
       it before a head report (section 7.5).
     - lc top test flush_output; assertions a_count_reported_in_bound of
       rz_lc_report_checker and a_report_bound of rz_lc_top_checker in the
       top and system tests; the bounded run lc_top.report, which showed
       the fault at cycle 17 and passes to 20 cycles after the fix
   * - M6
     - Steady arrivals to one output. The report-bound assertion of the
       report unit counted the age of a difference from the last cycle in
       which it was zero, which never comes under steady arrivals, so it
       fired on correct behaviour.
     - Low, checker
     - An accepted count report for the output also restarts the age. The
       assertion now bounds the time between count reports of an output
       while a difference lasts, and a_report_bound of rz_lc_top_checker
       keeps the bound of section 7.5 for every cycle of difference.
     - Every top test, the report unit tests and both system tests, which
       bind the checker
   * - C1
     - Synthesis of the large build. The 8,192 ownership bits of
       rz_lc_buffer sat in flip-flops, each written through two address
       compares and read through an 8,192-to-1 multiplexer in the release
       check. In make synth-lc of the large build, on a shared machine,
       the mapping of the unit had not finished after two hours when the
       run was stopped.
     - High, the large build could not be synthesized
     - The ownership bits are in a two-port register file (rz_lc_regfile,
       one fakeregfile_128x64 in the large build) with a valid flip-flop per
       word cleared by reset. A dequeue sets its bit by a masked write, the
       release check reads its word one cycle ahead, and a passed check
       writes its clear (row C8 gives the write timing). The timing of
       section 6.1 is unchanged.
     - Unit tests buffer_hazards, buffer_words and buffer_all in the small
       and formal builds; assertions of rz_lc_buffer_checker and
       rz_lc_regfile_checker; proof lc_top.cells
   * - C2
     - A flush of a deep output, or grants every second cycle. The report
       unit sent a head report for the output only when its dequeues paused,
       and a head report rising in the cycle of a dequeue commit stood for
       that commit with the stamp of the cell it removed, so the scheduler's
       oldest-age weights and urgent flags read a stale stamp for as long as
       the dequeues went on.
     - High, the scheduler's age weights had no bound on their staleness
     - Head reports are owed until one built from a state after the commit
       is sent, and are bounded by HEAD_BOUND = 2 x N_OUTPUTS + 16 (sections
       7.4 and 7.5). A visit sends the count and the head report of its
       output together, and the count multiplexer moved ahead of the compute
       stage.
     - lc top tests head_flush_deep and head_grant_fastest with the
       scheduler model's stamp check; report unit tests report_flood and
       report_focus_flush; a_head_reported_in_bound
   * - C3
     - A difference of three cells reported as 1 and then 1 under steady
       arrivals. The reference model and the report unit's assertion
       restarted an output's wait at every count report, so an old
       difference could stand past REPORT_BOUND with no check failing.
     - Medium, checker
     - The model and both checkers keep one obligation per cycle of
       difference, lowered by the reports of its kind (section 7.5).
     - Model tests of dv/model; the report unit tests; fails on mutant row
       51
   * - C4
     - Mutant row 51 (a stamp refresh condition in rz_lc_report) survived
       every test, because the delay it caused stayed within the count
       bound.
     - Low, test gap
     - After the change of row C2 the mutant halves the report rate under
       load, and the count bound fails on it. The row runs report_flood,
       and the report unit's five rows joined CI.
     - Unit test report_flood; make mutants
   * - C5
     - Flush steps of output 0 in cycles 8, 10 and 16 and new cells in 11
       and 17, with three cells unreported at cycle 8. Section 7.5 asked for
       reports adding up to the full difference of cycle 8, while the
       design correctly reports the difference still standing, so the
       42-cycle formal run failed in step 21 on legal behaviour.
     - Medium, specification
     - An obligation is cut at the start of every cycle to the difference
       of its kind standing then (section 7.5). The model, both checkers,
       the report unit testbench and the system occupancy model follow it.
     - Model tests of the cut; every lc top test and the system tests. The
       formal run lc_top.report_turnover proves the corrected rule by
       k-induction (18 cycles)
   * - C6
     - Cell conservation, one state per address, FIFO order and the group
       counts held only to 20 cycles from reset, within which at most one
       released address is allocated again.
     - Medium, verification gap
     - Auxiliary invariants over the queue table, link RAM, free list,
       release FIFO, ownership register file and admission pipeline close
       the proofs by k-induction, and the design invariants among them are
       assertions of rz_lc_top_checker.
     - Proofs lc_top.cells and lc_top.counts; cover lc_top.turnover
   * - C7
     - The system test used managers of 64 cells and 2 classes and had no
       flush, manager reset or fabric stall.
     - Medium, verification gap
     - Managers of the small build's classes, sources and cells, and tests
       of a flush under traffic, a reset of one manager alone and late
       fabric acknowledgments.
     - Unit tests system_flush, system_manager_reset, system_ack_stall and
       system_ack_stall_async
   * - C8
     - A release check whose word read met the write of a dequeue's set to
       the same word. The register file's views do not state the read data
       of a word written at the same edge, and the check used the unwritten
       bits of that read. Under a macro that leaves the whole word undefined
       the check of an owned address failed, which counted a release error
       and lost the address from the free list.
     - High, an address could leak with the macro
     - Sets are written in D cycles, two cycles after their dequeue, and
       clears in E cycles, one cycle after a passed check, so a check read
       never meets a set. A failed check writes no clear. A read that meets
       the clear of its own word is not used, and the check takes the word
       that the check before it resolved, with that check's clear and the
       set written in its cycle applied.
     - Unit tests buffer_hazards_macro and buffer_words_macro at the small
       and large builds on the macro models, which leave a word written at
       the edge of its read undefined; lc top tests random_traffic_macro,
       back_to_back_one_queue_macro and reset_mid_traffic_macro on the same
       models; cover points c_read_meets_clear and c_word_forward; proofs
       lc_top.cells and lc_top.counts
