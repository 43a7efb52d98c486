# Formal Proofs

## 1 Design

The formal build proves the scheduler's safety and progress properties at
N = 4 with SymbiYosys. Each unit under proof is instantiated whole, through its
interfaces, in a harness (rz_<unit>_formal.sv). The harness drives every unit
input freely except where a neighbouring unit gives a guarantee in the
Interface Specification, and each such assumption sits in a comment with its
section. Every proof is a full proof by k-induction with the smtbmc engine.

A harness also asserts induction helpers. These are invariants of the unit
that make the induction close at a short depth, such as the slot position of
each pipeline stage or the equality of a harness count with the unit's own
counter. They are proved together with the properties, so a wrong helper fails
the run instead of weakening it.

Where a property reads a datasheet rule, such as the key order of section 5.2
or the legality rules of section 11.3, the harness holds its own reference of
that rule and does not call the unit's function for it. The key order is kept
in rz_key_order_pkg (rtl/assert), which the sorter harness shares with the
simulation checker. The register harness
also keeps its own register map decode, a reference shadow set, active set,
ERR_STATUS, ERR_IRQ_EN and underflow capture, and reference counts of frames,
grants, command handshakes and valid acknowledgments, all written from the
Interface Specification.

## 2 Running

The proofs are run with `make formal` from the repository root, or with
`make -C dv/formal BUILD=<absolute build folder>`. Up to four runs execute at
once (JOBS), or as many as the job slots allow under `make -j` from the
repository root. Each run writes its SymbiYosys folder and log under the build
folder, and `summary.txt` there lists the status and wall time of every run.
The target fails unless every run reports PASS. A counterexample, an
inconclusive induction (UNKNOWN), a timeout (480 s, and 1,800 s for
lc_top.report_turnover and reach.seq), a tool error and a
missing status all count as failures. The runs of known issues (KNOWN in the
Makefile) are reported in `summary.txt` with their status, and they fail the
target only when they end without a PASS or FAIL verdict.

## 3 Properties

The proved properties are listed in the following table. The depth is the
induction length in cycles.

| Group file | Task | Unit | Property | Depth | Solver |
|---|---|---|---|---|---|
| permutation.sby | greedy | rz_greedy_matcher | A delivered matching is a partial permutation | 19 | yices |
| permutation.sby | iter | rz_iter_matcher | A delivered matching is a partial permutation | 8 | yices |
| permutation.sby | async | rz_async_engine | A connect set is a partial permutation | 12 | yices |
| permutation.sby | seq | rz_reconfig_seq | The connection map and every command map are partial permutations | 4 | bitwuzla |
| greedy_maximal.sby | | rz_greedy_matcher | A delivered matching is maximal over the frozen lists, leaves busy ports out and pairs only nonempty VOQs | 19 | bitwuzla |
| async_lock.sby | | rz_async_engine | A connect names an output that no other input holds by a lock or reservation, and the connecting input holds it by a lock | 12 | yices |
| voq_grant.sby | | rz_voq_state | A grant in cycle S + 1 is given exactly when the served VOQ holds a cell after the discards of cycle S | 3 | yices |
| flag_deadline.sby | shortest, short, long | rz_voq_state | A flag whose condition began at the boundary of a slot is set within its window of section 5.4, D_FLAG lengthened by D_SNAP for every counted greedy snapshot after the first, with SLOT_LEN = 16, m = 5 and K = 6, 8 and 12. At most E + 1 snapshots are counted (section 14.1), and the sweep reaches the VOQ within N + 1 cycles without a wait | 24 | yices |
| seq_guard.sby | | rz_reconfig_seq | A port named in a command is busy and unserved from the presentation until its guard ends, and was not served in the slot before the acceptance. The guard ends at the first boundary at which the count of boundaries after the acceptance reaches max(1, L - 1) for the L active at that boundary, so a new L also governs guards in progress | 4 | bitwuzla |
| progress.sby | async | rz_async_engine | A lock stays below the SERVICE_CAP of its latest check and is released after at most SERVICE_CAP grants. A check that finds the grants at or above SERVICE_CAP, including a SERVICE_CAP lowered below them, and the VOQ nonempty ends the lock with a release and a cap expiry, and no other check counts a cap expiry. A locked, unbusy input whose VOQ is empty after the serve is released in that slot and takes part in its round, or switches to its reservation | 12 | yices |
| progress.sby | seq | rz_reconfig_seq | A port whose own command was acknowledged in an earlier cycle, in time or late, and which did not change again, leaves the busy state at every boundary at which the count of boundaries after the acceptance reaches max(1, L - 1) for the L active at that boundary. With an acknowledgment in time this is the end of its guard | 4 | bitwuzla |
| sorter_order.sby | | rz_weight_sorter | In every cycle each list names every output exactly once and is in key order, greatest first and equal keys by the lower output index. The first frozen list carries the keys of the cycle before, and frozen lists stay fixed, with rank their inverse, until the release | 2 | bitwuzla |
| registers.sby | apply | rz_regs | The active set changes only when a legal shadow set is applied, from the cycle after a frame boundary or two cycles after a shadow write whose next cycle has the active ENABLE at 0, as after a write in the boundary cycle that clears ENABLE. The CFG error is raised at the first failing check after each shadow write and at no other check | 2 | bitwuzla |
| registers.sby | error_timing | rz_regs | A failing legality check sets ERR_STATUS.CFG two cycles later (section 11.4), proved with the apply properties as helpers | 2 | bitwuzla |
| registers.sby | status | rz_regs | Each error event of the event interface sets its ERR_STATUS bit two cycles later, and the CFG bit follows the unit's own error stage. A write to ERR_STATUS clears exactly the bits written with 1 in enabled byte lanes, unless an error sets the bit in that cycle | 2 | bitwuzla |
| registers.sby | response | rz_regs | pready_o is always 1. In reset prdata_o is 0 and pslverr_o and irq_o are low. Out of reset pslverr_o is high exactly in the access phase of a read of an unmapped word or a write to a read-only or unmapped word, and a read returns the reference value of every register but the counters (0 for unmapped words and COMMAND). Writes change only the addressed shadow, ERR_IRQ_EN and ERR_STATUS bits. irq_o is the OR of ERR_STATUS AND ERR_IRQ_EN of the cycle before. UNDERFLOW_CAPTURE holds the latest underflow, the lowest input of its cycle, and stays valid until reset | 2 | bitwuzla |
| registers.sby | counters | rz_regs | FRAMES, GRANTS, COMMANDS and ACKS count every event seen at the ports after the cycle of the last CLEAR_COUNTERS write and none before, read 0 from the second cycle after that write, and FRAMES and ACKS read back the same values | 2 | bitwuzla |

The sorter and register properties are also written as concurrent assertions
in rz_weight_sorter_order_checker and rz_regs_checker, which are bound into
every simulation. The stability of frozen lists and the rank inverse are the
existing assertions a_lists_stable, a_frozen_until_release and a_rank_inverse
of rz_weight_sorter_checker. The CFG timing of the error_timing task has no
simulation assertion of its own, and a_error_events checks the same stage.
The checker sees the event interface and not the ports, so its COMMANDS and
ACKS references count the interface pulses, which come one cycle after the
handshake, and take the clear one cycle later. The checker also predicts the
read data of the four port counters, which the response task leaves to the
counters task.

The cover runs in reach.sby show that the antecedents of these properties
occur. The sequencer task reaches, at a frame boundary of a running
scheduler, a lowered and a raised guard while a port is in its guard, and a
change of K and of SLOT_LEN. It also reaches a port that leaves on a lowered
guard before the guard it had at its acceptance, and an acknowledged port
that a raised guard keeps busy past that guard. Each harness has its own task, and every cover must be reached from
reset within the depth of the task. The cover runs use smtbmc yices, except
reach.sorter, which uses smtbmc bitwuzla. The async task reaches a cap expiry
at a check that finds the grants of a lock already at or above a lowered
SERVICE_CAP. The flag task reaches a flag set by
the sweep, a wait for the backlog and a snapshot inside an open window at
K = 6.
A window with two counted snapshots needs more than 110 cycles from reset and
is not covered within the time limit. This was found when the flag cover was
written and has not been tried since.

## 4 Assumptions

The assumptions of each harness are listed in the following table. Section
numbers refer to the Interface Specification.

| Harness | Assumption | Section |
|---|---|---|
| All | Reset is asserted in the first cycle | 12 |
| rz_greedy_matcher_formal | Each frozen list names every output once, rank is its inverse, and keys are sorted greatest first | 7.2 |
| rz_greedy_matcher_formal | Lists stay fixed, and frozen stays high, from the first frozen cycle until the matcher releases them | 7.1 |
| rz_iter_matcher_formal | None beyond reset | |
| rz_async_engine_formal | Slot boundaries are at least MIN_SLOT_LEN cycles apart | 3.1, 11.3 |
| rz_async_engine_formal | Serve results come only in cycle B + 2, and grants only for connected, unbusy inputs | 3.2, 6 |
| rz_async_engine_formal | The map is a partial permutation, and the map and busy ports change only at boundaries | 10.1 |
| rz_async_engine_formal | Asynchronous mode starts and stops in the cycle after a boundary, and locks load as it starts | 3.1, 9.1, 11.2 |
| rz_async_engine_formal | SERVICE_CAP is at least 1. SERVICE_CAP and THRESHOLD change only in the cycle after a boundary, or at any time while asynchronous mode is off | 11.2, 11.3 |
| rz_voq_state_formal | None beyond reset. Reports, serves, the hold and the configuration are free, with no bound on counts | |
| rz_voq_flag_formal | Greedy mode, enabled, with fixed SLOT_LEN, K and m and the first frame at the first boundary. Reset only in the first cycle | 3.1, 7.1, 11.3 |
| rz_voq_flag_formal | Only input 0 is driven. The rows share no state, so the proof holds for every input | |
| rz_voq_flag_formal | A report is held until it is taken, and serves come only in cycle S | 2, 3.2 |
| rz_voq_flag_formal | AGE_LIMIT is legal and constant, and CTRL.WEIGHT changes only in the cycle after a frame boundary, which skips the next snapshot | 7.4, 11.2, 11.3 |
| rz_voq_flag_formal | The sorter reinserts one settled dirty entry per cycle unless frozen, and the backlog is full at BACKLOG_LIMIT dirty entries | 7.2 |
| rz_voq_flag_formal | The lists freeze once in each hold, only with no dirty entry, so that the hold lasts at most 8 cycles, and stay frozen for at most G_BOUND cycles | 7.1, 7.3 |
| rz_reconfig_seq_formal | The configuration is legal. The active set, including SLOT_LEN, K, L, m and ACK_TIMEOUT, changes only in the cycle after a frame boundary or while the scheduler is disabled | 11.2, 11.3 |
| rz_reconfig_seq_formal | Matchings and connect sets are partial permutations | 7.3, 8, 9.3 |
| rz_reconfig_seq_formal | Connect sets arrive in cycle B + 8 | 9.3 |
| rz_weight_sorter_formal | The key of an empty VOQ is zero, and a key differs from the one of the cycle before only with its change notice raised. After a reset, a key differs from zero only with its change notice raised | 5.2, 7.2, 12 |
| rz_weight_sorter_formal | Unsaturated stamps lie in one window of 2^16 slots, whose position is free but fixed for the trace | 5.2, 5.4 |
| rz_regs_formal | An APB access phase follows a setup phase, so writes complete at most every second cycle | 11.1 |
| rz_regs_formal | Frame boundaries occur only while the active ENABLE is 1 | 3.1 |
| rz_regs_formal | Command handshakes and valid acknowledgments reach the event interface one cycle later, through a harness register that stands for the event register of rz_fabric_ctrl | |

The async engine harness has no frames, so SERVICE_CAP and THRESHOLD may
change after every slot boundary, which includes every frame boundary.

The matcher latency rule of section 11.3 is not assumed, because matchings may
arrive at any time in the sequencer harness. The cover run of the sequencer
alone limits SLOT_LEN to 17, K to 4 and ACK_TIMEOUT to 3, so that its traces
fit the depth and the time limit.

The sorter harness checks the list of one input, chosen by a free input that
is fixed for the trace, so the proof holds for every input. The stamp window
is needed because the wrap-safe stamp compare is a total order only over
stamps less than 2^16 slots apart.

## 5 Limits

The properties hold for the units as instantiated at N = 4 and are not proved
for the large or small builds. The async engine harness takes the connection
map and the serve results as free inputs within the assumptions above, so it
does not prove that a locked input is connected to its lock output, which the
sequencer provides.
The sequencer harness reads the start and resend marking from the unit itself
when it decides that a port changed.
The harness does not judge the lateness of an acknowledgment, so the
late-acknowledgment and timeout errors under a changing L and ACK_TIMEOUT are
checked only by the reference model of the sequencer unit testbench.

The sorter proof fixes the stamp window for a whole trace, so a window that
moves while stale keys wait in the list is not covered. The register harness
proves the clear rule for the four counters whose events are seen at the
ports. The increments of the other counters are not proved, and neither are
their read values. The one-cycle lag of the command and acknowledgment events
is taken as given here. It is asserted in simulation by a_command_event_lag
and a_ack_event_lag in the sequencer's checker.

The flag deadline is proved for greedy mode at N = 4 with SLOT_LEN = 16 and
m = 5 only, for K = 6, 8 and 12. The harness reads the stamps, flags and sweep
state of the row by name, and the sorter is its model of section 7.2, not
rz_weight_sorter. The window is lengthened by the freeze of every counted
snapshot and the freeze is taken at its longest, G_BOUND cycles after the
lists freeze, so the proof does not show that the design meets a shorter
lengthening than D_SNAP. Mode switches, a reset after the first cycle and
changes of AGE_LIMIT are not covered.

A bounded search of 8 cycles in error_timing once found ERR_STATUS.CFG set
three cycles after its check. The configuration error now enters the error
stage at the check, and the task is a full proof. The Makefile lists no known
issue of the scheduler.

## 6 Results

Every proof run of the scheduler passes. The times below predate the
flag_deadline tasks, the response and counters tasks of registers.sby, the
error_timing proof and the line-card runs, and the whole set has not been
timed since. With two jobs on a shared eight-core machine the set then took
278 s of wall time (make formal with JOBS=2). The longest runs were
greedy_maximal.sby at 81 s and the register cover run reach.regs at 63 s. The
three flag_deadline tasks took 32 s to 52 s each when run alone, three at a
time.

The sequencer runs were timed again after the configuration was allowed to
change at frame boundaries, with
`make -C dv/formal BUILD=<absolute build folder> JOBS=2 seq_guard.main progress.seq permutation.seq reach.seq`
on a shared eight-core machine, which runs them one after another. Their wall
times are listed in the following table, beside those of the same runs with a
constant configuration just before the change.

| Run | Seconds, constant configuration | Seconds, configuration changes |
|---|---|---|
| seq_guard.main | 10 | 17 |
| progress.seq | 40 | 97 |
| permutation.seq | 2 | 3 |
| reach.seq | 112 | 279 |

reach.seq used 205 s of processor time. Its wall-time limit is 1,800 s,
because on two cores shared with the N = 64 build that much processor time
can take more than 480 s of wall time. The machine was more heavily loaded
during the second set.

reach.regs has since moved from bitwuzla to yices, which needed less
processor time for this cover in two runs of each solver. With
`make -C dv/formal BUILD=<absolute build folder> reach.regs` on a shared
eight-core machine, with two other cover runs beside it, the task then took
142 s of processor time and 141 s of wall time.

## 7 Line-Card Manager

### 7.1 Harness

rz_lc_top_formal instantiates rz_lc_top whole at the formal build
(N_OUTPUTS = 2, N_CLASSES = 2, N_SOURCES = 2, CELLS = 8) and drives its ports
only. It keeps a cell model with one state per address (free, queued or held),
and for a queued cell its queue, its source and its rank, the number of cells
ahead of it in its queue. The model follows the enqueue commit, the departure
and the release check inside the block, and the properties compare the
block's own books with it. Section numbers in this chapter refer to the
Ritzville-OCS Line-Card VOQ Manager Interface Specification.

The harness also asserts the invariants that make the inductions close, at
one cycle for the cell and count proofs and at 18 cycles for the report proof.
They are proved with the properties, and they are listed in the following
table.

| Group | Invariant |
|---|---|
| Queue table and link RAM | The head of a nonempty queue names its cell of rank 0 with that cell's source, and its tail the cell of the last rank. A head being installed comes from a link read that names the cell of rank 0. Every queued cell but the last links to the cell of the next rank and carries its source. Ranks of one queue are distinct and below its length |
| Free list | Every free address appears exactly once among the unused addresses above the bump counter, the prefetch registers, the free-list RAM entries between its pointers, and the RAM read and write in flight. FREE equals the free cells of the model, and the queue lengths add up to its queued cells |
| Ownership | The ownership view of rz_lc_buffer equals the held cells. A release check reads the bit of its address as it stands at the start of the check cycle, through the word read in the cycle before, or the word resolved by the check before it when that read met a clear of the same word, and the forwarded set. A set is pending in an enqueue-phase cycle and written in a dequeue-phase cycle, and a clear is written in an enqueue-phase cycle. The word resolved by a passed check, with the pending set of that word added, equals the ownership view of the word while its clear is pending (h_clear_word), and the word that a check resolves from, with the set written in its cycle added, equals the view of the word it checks (h_check_word) |
| Release FIFO | The count is at most RELEASE_FIFO_DEPTH and the write pointer leads the read pointer by the count |
| Admission pipeline | A request carries its group and the counts of that group at the decision. A commit carries a valid region, and an admitted cell fits that region under the limits of the decision cycle |
| Pipeline stages | Every stage works in its own phase, a remaining flush count never exceeds its queue length, and a departure takes a nonempty queue. A queue is nonempty exactly when its length is above 0, and the count of an output is the sum of its class lengths |
| Grant FIFO | The count is at most GRANT_FIFO_DEPTH, the full flag is set exactly at that count, and the write pointer leads the read pointer by the count. G(j) equals the FIFO entries for output j plus its grants in the select and commit stages of rz_lc_dequeue |
| Shadow | SH(j) is at most CELLS, and a valid arrival report leaves SH(j) plus its count at most CELLS |
| Report pipeline | The fetch stage holds Q(j) and G(j) of its output, and SH(j) while it is valid. A valid compute stage holds Q(j) - G(j), and until its count report is launched also SH(j) and Q(j) - G(j) - SH(j). The pick, fetch and compute stages hold different outputs, and neither the pick nor the fetch stage holds the output of a report waiting in the report register. A compute stage whose output has a waiting report has launched that report, and it keeps a head report owed for its output. Its head stamp age is between 2 and 4 |

Every property is also a concurrent assertion in rz_lc_top_checker, which is
bound into rz_lc_top in every simulation that compiles the line-card
assertion list. The checker keeps the queue order in one list per queue and
opens one report obligation per output and cycle, in place of the free
choices of the harness. The invariants of the design among the helpers are
also there: a_head_oldest, a_tail_newest, a_install_nonempty,
a_free_is_cells, a_request_group, a_request_counts, a_commit_group,
a_commit_min, a_commit_shared, a_commit_headroom, a_release_fifo, a_set_phase
and a_check_owned. The phase of the set write is also asserted by
a_set_write_phase in rz_lc_buffer_checker. The ranks, the link entries and
the free-list occurrences are bookkeeping of the harness and have no
simulation assertion. The grant FIFO, shadow and report pipeline helpers have
none either, and neither have h_clear_phase, h_clear_word and
h_check_word.

### 7.2 Running

The manager's runs alone are started with
`make -C dv/formal BUILD=<absolute build folder> lc`, and `make formal` runs
them with the scheduler's. The verdict rules of section 2 apply, and
`summary.txt` lists the manager's runs after an `lc` run.

The base case of a one-cycle induction covers the first cycle after reset
only, so a fault of the cell path usually ends lc_top.cells or lc_top.counts
as UNKNOWN, and the log names the helper or property that the induction step
broke. A fault of the report unit is found by the base case of the report
proof or by the bounded run, which end as FAIL with a trace.

The faults of the following table are deliberate test bugs. Each was planted
in a copy of the RTL, never in the product, and the table gives the runs that
found it.

| Fault | Run | Result |
|---|---|---|
| Release check without the forwarded set | lc_top.cells | UNKNOWN, h_check_owned broken |
| Release check that uses the word read in the cycle of the clear of that word instead of the resolved word | lc_top.cells, lc_top.counts | UNKNOWN, a_join_held, h_check_owned and h_check_word broken |
| Head install after the last cell of a queue left | lc_top.cells | UNKNOWN, h_install_nonempty and h_install_cell broken |
| rz_lc_report launches an arrival report only for an excess of 2 or more, so a single unreported cell is withheld | lc_top.report | FAIL, a_report_bound in step 17 |
| The same fault | lc_top.report_turnover | FAIL, a_report_bound in step 17 of the base case |

### 7.3 Properties

The properties are listed in the following table. A proof holds for every
reachable state. A bounded check holds for every trace of the given length
from reset, and proves nothing beyond it.

| Run | Property | Mode | Depth | Engine |
|---|---|---|---|---|
| lc_top.cells | FREE plus the queue lengths plus the ownership bits set equals CELLS in every cycle. An allocation takes a free address, a departure a queued one and a release check a held one, the ownership bits are the held addresses, and every free address is in the free structure once. A departure takes the cell of rank 0 of its queue, with the source recorded at its enqueue, so cells leave each queue in enqueue order. The response and the descriptor carry the committed address | proof | 1 | smtbmc bitwuzla |
| lc_top.counts | MINC + SHC + HRC of every priority group equals its queued cells, and SH_USED equals the sum of SHC. MINC, HRC and SH_USED stay at or below MIN, HEADROOM and SHARED_SIZE from one cycle to the next while the limit is the same as in the cycle before, which is the decision cycle. The cell model and its invariants are proved with them | proof | 1 | smtbmc bitwuzla |
| lc_top.pause | pause_o(pg) is 1 in t + 1 when the class of pg is lossless and HRC > 0 at the start of t, outside the settle window. Through the settle window pause_o keeps its value, and in reset it is 0 | proof | 2 | smtbmc yices |
| lc_top.report | With m_rep_tready_i high and rep_resync_i low, the count obligation of output j opened at the start of a freely chosen cycle c reaches 0 by the start of cycle c + REPORT_BOUND + 1, with REPORT_BOUND = 2 x N_OUTPUTS + 8 (c + 13). It starts at the difference U(j) - SH(j) of its kind, accepted count reports of its kind lower it, and the start of every later cycle cuts it to the difference of its kind standing then (section 7.5). SH(j) and G(j) are kept by the harness from the rules of section 7.2 | bounded | 20 | smtbmc yices |
| lc_top.report_turnover | The property of lc_top.report in every reachable state, so also in the 42 cycles of the lc_top.turnover trace | proof | 18 | smtbmc bitwuzla |
| lc_top.turnover | Cover: every one of the eight addresses is allocated, dequeued and freed by its release check twice | cover | 42 | smtbmc bitwuzla |

The limits of lc_top.counts are kept only while the limit is unchanged,
because a write that lowers MIN, HEADROOM or SHARED_SIZE can leave a count
above it (section 8.4). The threshold T(c) bounds SHC only at admission, and
is not checked as a limit.

The report bound is proved by lc_top.report_turnover, a k-induction of 18
cycles with the grant FIFO, shadow and report pipeline helpers of section 7.1
and with the cuts and the length assumption of section 7.4. The run was a
bounded check of 42 cycles, the length of the lc_top.turnover trace in which
all eight cells are recycled twice, and it keeps its name. An induction of 16
cycles ended in a counterexample whose first state, which the helpers did not
exclude, held SH(0) = 14, above CELLS, and a compute stage that had already
launched its count report while a discard difference of 9 stood. The shadow
helpers now exclude an SH(j) above CELLS, and an induction of 16 cycles still
ends in a counterexample of the same kind, with SH(1) = 7 and a discard
difference of 3 left by a sent count report, so the proof keeps 18 cycles.
lc_top.report checks the same bound from reset on the uncut design.

### 7.4 Assumptions and cut points

The assumptions are listed in the following table. Every other input is free,
including grants for any output in any cycle, releases of any address, report
backpressure, rep_resync_i, the stamps and configuration and flush writes at
any time. No assumption on grants was needed.

| Assumption | Source |
|---|---|
| Reset is asserted in the first cycle | |
| An APB access phase follows a setup phase with the same address, direction, data and strobes | AMBA APB4 |
| slot_start_i is never high in two consecutive cycles. The scheduler spaces boundaries by at least MIN_SLOT_LEN cycles | Ritzville-OCS Interface Specification, section 3.1 |
| The queue lengths add up to at most CELLS, so that no length or count wraps in the induction. Taken in lc_top.report_turnover only | Proved by lc_top.cells (a_cells_conserved) |

The cover of lc_top.turnover is searched in a plain setting, which shortens
the search and still gives a trace of the design: no reset after the first
cycle, a request offered in every cycle, every descriptor released in its own
cycle, m_rep_tready_i high, rep_resync_i and slot_start_i low, and APB writes
to CTRL and FLUSH only.

The proofs of lc_top.cells, lc_top.counts and lc_top.report_turnover replace
the signals of the following table with free values in every cycle. Each of
them can then take every value that the design drives, so a property proved
with the cuts holds for the design. The cuts leave out the registers, and
for the cell and count proofs also the report unit and the reservation tree,
which those properties do not depend on. lc_top.report, the cover and
lc_top.pause use the design uncut.

| Signal | Runs | Effect |
|---|---|---|
| Configuration bus of rz_lc_regs, except the phase | cells, counts, report_turnover | Any class table, SHARED_SIZE, ENABLE and settle window in any cycle |
| Flush command | cells, counts, report_turnover | Flushes of any queue or output at any time, also while one runs |
| Grant push from rz_lc_report | cells, counts | Grants enter the grant FIFO in any cycle |
| min_open, shared_open and headroom_open of rz_lc_admit | cells, report_turnover | Any region test result, so any admission while FREE > 0 |
| reserve_clear of rz_lc_admit | counts | Any result of the FREE > R test |
| Head stamps of the queue status bus | report_turnover | Any stamp value in a head report. The nonempty bits and head events stay uncut |

### 7.5 Results

The results of `make -C dv/formal BUILD=<absolute build folder> JOBS=2 lc`
on a shared eight-core machine are listed in the following table, with the
time limit and the wall time of each run. The target took 579 s of wall time
and 1,008 s of processor time, of which lc_top.report_turnover used 541 s.
When the report bound became a proof, the bounded run of 42 cycles that it
replaced took 24 s, and lc_top.report_turnover took 294 s of processor time.
In another run of the same target under other load, lc_top.report_turnover
took 696 s. Its limit is 1,800 s, so that the guard stays far above the run
on a slower machine.

| Run | Status | Limit (s) | Seconds |
|---|---|---|---|
| lc_top.report_turnover | PASS, proof | 1800 | 578 |
| lc_top.cells | PASS, proof | 480 | 163 |
| lc_top.counts | PASS, proof | 480 | 164 |
| lc_top.turnover | PASS, cover reached in step 41 | 480 | 153 |
| lc_top.report | PASS, bounded at 20 cycles | 480 | 25 |
| lc_top.pause | PASS, proof | 480 | 3 |

### 7.6 Known issues and limits

The Makefile lists no known issue of the manager. As a bounded run of 42
cycles, lc_top.report_turnover failed in step 21 while the harness checked an
earlier form of the count bound that did not cut an obligation to the
difference still standing. In that trace flush steps of output 0 lowered
U(0) - SH(0) from 3 to 1 before the arrival reports of cycles 11 and 17,
which section 7.5 allows. With the rule of section 7.5 the bounded run did
not finish within 480 s. abc bmc3 reached step 26, and smtbmc yices on the cut
design reached step 24 in 100 s and needed about twice as long for each
further step, so the run was made the proof of section 7.3.

lc_top.report first failed at cycle 17. A cell queued for output 1 with
SH(1) = 0 stayed unreported while a flush of output 1 ran, because the compute
stage of rz_lc_report followed grants, retirements and departures after its
fetch but not enqueue commits (design review M5). The compute stage now
follows enqueue commits too, and the run passes to its depth of 20 cycles.

The proofs hold at the formal build only. The report proof rests on the
length assumption of section 7.4, which lc_top.cells proves with its own cuts.
The head report bound of section 7.5 is not checked by the harness. The cover
is reached in step 41 of the plain setting and in no earlier step of it,
which a search from step 0 showed once. The run in the target checks step 41
only. The proofs read the ownership view of rz_lc_buffer, which the ASAP7
macro build does not have.
