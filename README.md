# Ritzville-OCS

Ritzville-OCS is a reconfiguration-aware VOQ matching scheduler for a hybrid
electro-optical switch of 64 ports (16 in the small build). It keeps one
occupancy counter per virtual output queue from the line cards' reports,
computes matchings in one of three modes, issues one grant per connected input
per slot, and sends connection changes to the fabric driver. It carries no
payload. The design is hand-written SystemVerilog for one 425 MHz clock on
ASAP7. The ports, registers, timing rules and wait bounds are specified in
`doc/interface.rst`.

## Block diagram

```
 s_rep_*[N] ──► rz_voq_state ── keys, changes ──► rz_weight_sorter ── lists ──► rz_greedy_matcher ──┐
 rep_resync_o ◄─┘ │  ▲    │                                                                         │ matching
                  │  │    ├── keys at snapshot ──────────────────────────────► rz_iter_matcher ─────┤
                  │  │    └── nonempty, urgent ──► rz_async_engine ── new locks ───────────────────┤
                  │  │ serve                                                                        ▼
                  │  └─────────────────────────────────────────────────────── rz_reconfig_seq ──► grant_*, slot_*,
                  │                                                                                 fab_cmd_*, fab_ack_*
 APB4 ──► rz_regs ── active configuration, time base, counters, errors ──► irq_o
```

## Features

- N² VOQ counters with head and service stamps, sticky urgent and saturated
  flags, a per-input sweep, AXI4-Stream report channels with resynchronization
  after reset, and underflow, stale-grant, overflow and bad-report detection.
- Per-input incrementally sorted lists, by queue length or oldest head, with
  urgent queues first and a two-stage reinsertion at one entry per cycle.
- Greedy frame matching (fixed-frame maximal weight matching) over a pipelined
  wide max tree with input and output masking and a rotating tie-break.
- Iterative frame matching (multiple-iteration weighted request-grant-accept,
  lg N iterations) with an LFSR tie-break.
- Asynchronous EDRRM for an optical switch with kept connections, threshold
  early search with reservation, a service cap and urgent precedence.
- Slot and frame timer, partial reconfiguration of changed ports only, tagged
  fabric commands with a pending change set, per-port busy state and guard,
  and acknowledgment skip, timeout and resend.
- APB4 registers with shadow values applied at frame boundaries, legality
  checks, a run-time mode switch, counters, sticky errors and an interrupt.
  The C header `sw/rz_regs.h` is checked against the register package.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | Package, interfaces, units and top (rz_top); file lists rz_files.f (sources), rz_large.f, rz_small.f, rz_formal.f (builds at N = 64, 16, 4) and rz_assert.f (checkers and binds in rtl/assert) |
| dv/ | Unit testbenches (dv/unit), top-level testbench (dv/tb), Python reference model (dv/model), SymbiYosys harnesses (dv/formal), mutants (dv/mutants), gate-level testbench (dv/gate), coverage exclusions (dv/coverage), test lists and hand-written traces (dv/tests/cases) |
| doc/ | Interface specification, design review, test plan |
| sw/ | C register header |
| syn/ | OpenROAD flow configuration, constraints and reports |

## Running

The test command is `make ci`. `.ci/run` installs the Python packages of
`dv/requirements.txt` and calls it as `make -j<slots> -k ci`, with one job
slot per core and no more than one per 2.5 GB of memory. The EDA tools
(Verilator 5, slang, Yosys with read_slang, SymbiYosys) must be on PATH, and a
missing one fails the run.

Under make -j the lint runs, elaborations, simulation builds, test runs, proof
runs and mutants share the job slots, and the C++ compile of each build takes
its slots from the same jobserver (except at N = 64, see the known issues).
Every testbench is built once per size.
Each check is a part with its own log in
`build/parts` and prints one line when it ends. The closing table lists every
part with its verdict, prints the log of each failed part, and ends with a
line of the form `N passed, N failed`. A failed part never stops the others,
and any failed or missing part fails the run.

| Target | What it does |
|---|---|
| make lint | Verilator -Wall and slang on the large, small and formal builds, with and without checkers |
| make elab | Yosys elaboration of the small and formal builds: no latch, combinational loop, undriven or multiply driven net |
| make test | Header check, model unit tests, unit testbenches, top-level tests with the model's trace check, the half-maximum check and the polling comparison |
| make coverage | Line and branch coverage of the instrumented test runs (below N = 64) and the test plan's cover points, with listed exclusions |
| make formal | SymbiYosys proofs at N = 4 |
| make mutants | Runs the mutant table (deliberate one-line test bugs on copies of the RTL) |
| make ci | lint, elab, test, coverage, formal and mutants |
| make test-long | Large-build unit runs kept out of CI for their build time |
| make synth | OpenROAD flow synthesis and timing of the large build (make synth-units: unit by unit) |
| make pnr | Layout of the whole design at N = 4, at both corners |
| make gate | Gate-level reset from unknown state (Icarus) and a model-checked top test (Verilator) on the N = 4 netlist of make pnr |

## Measured results

Each figure names the target that measured it. Figures from unit testbenches
are the worst seen in those runs, not proofs.

| Figure | Target | Value |
|---|---|---|
| Greedy matching, snapshot to result, N = 64 (target 256 cycles) | make test (top target_greedy_latency) | No late matching in 2 x 48 matchings with m x SLOT_LEN = 258 (m = 2 and m = 6), the smallest legal span, so every result came within 256 cycles |
| Throughput, saturated uniform Bernoulli traffic, N = 64, K = 200, L = 10 (target 0.99 x (1 - L/K) = 0.9405) | make test (top target_greedy_throughput, target_iter_throughput) | Greedy 0.9466, iterative 0.9476 over 2000 slots |
| Asynchronous release-to-lock time, N = 64, heavy load | make test (top target_async_rematch) | Minimum 11, median 16, mean 20.3, 90th percentile 32, maximum 56 slots over 2845 releases |
| Iterative matching, snapshot to result, N = 64 (target 48 cycles) | make test (top target_iter_latency) | No late matching in 64 matchings with m x SLOT_LEN = 50, the smallest legal span, so every result came within 48 cycles |
| Iterative matcher worst latency, unit testbench | make test / make test-long | 22 cycles at N = 16, 44 at N = 64 |
| Greedy matcher worst latency with the sorter drain at its limit, unit testbench | make test / make test-long | 61 cycles at N = 16, 205 at N = 64 (target 256) |
| Sorter drain from hold to frozen, backlog at most 5 | make test / make test-long | 8 cycles at N = 16, 7 at N = 64 (plan 8) |
| Asynchronous round decision after the slot boundary | make test (unit async_all) | B + 8 in every round (target 8 cycles) |
| Asynchronous release-to-lock time, N = 16, heavy load | make test (top async_heavy) | Minimum 5, median 5, mean 8.8, 90th percentile 17, maximum 44 slots |
| Asynchronous mean delay, N = 16, L = 10, load 0.9 | make test (top async_mean_delay, polling.py) | Measured 1910 slots; the polling formula of Section III.B gives 2395 slots |
| Greedy weight over maximum weight (SciPy linear_sum_assignment) | make test (check_half_max.py) | Lowest 0.80 on the decided snapshots of the greedy traces, 0.607 on 300 random snapshots (target at least 0.5) |
| Formal properties at N = 4 | make formal | Every run proved by k-induction (depths 2 to 24 cycles), including the sorter's list order, the register apply, status and error timing, and the flag deadline |
| Coverage, lines and branches of the RTL (target 90 % each) | make coverage | Lines 100 % (298 of 298 Verilator points) and branches 100 % (315 of 315) after 22 listed exclusions, 93.4 % (298 of 319) and 99.7 % (315 of 316) before them; 37 of 37 cover points hit. N = 64 builds are not instrumented |
| Mutants | make mutants | 29 of 30 rows killed, one waived as equivalent |
| Small build synthesis, N = 16 | make synth SYN_N_PORTS=16 | 569,240 cells, 38,865 flip-flops, worst setup slack +337 ps at the slow corner after synthesis (no placement), on an earlier revision of the RTL |
| Large build synthesis, N = 64, unit by unit, worst setup slack at the slow corner after synthesis (target 0 ps at 2.35 ns) | make synth-units | See the table below |
| Layout, N = 4, whole design (48,717 cells, 4,323 flip-flops) | make pnr | 48,661 nets, all routed, 0 router DRC violations. Setup and hold slack +103.7 ps and +80.5 ps at the slow corner, +509.6 ps and +44.0 ps at the fast corner. Run on the RTL before the last changes to the VOQ row reset, the snapshot skip and the register error stage |
| Gate level, N = 4 netlist of the current RTL | make gate | Every control output known from the first cycle after a reset of 1 or 8 cycles from unknown state, with idle data at 0 or unknown; greedy_basic passes the model's trace check |

The large build does not fit in this machine's memory for whole-design
synthesis, so make synth-units synthesizes each unit on its own from the same
configuration and SDC. The following table gives the unit results at N = 64
at the slow corner after synthesis, in picoseconds of setup slack. Paths that
cross a unit boundary are timed on each side against the SDC's port budget of
705 ps, and every input port is timed. The rz_regs, rz_voq_row and
rz_async_engine figures come from the RTL before the last small changes to
those units (the change notice at reset, the irq gating, the error stage and
the arbiter valid reset).

| Unit | Cells | Flip-flops | Register to register | Register to output | From inputs |
|---|---|---|---|---|---|
| rz_regs | 10,709 | 1,003 | +1079.2 | +862.8 | +463.3 |
| rz_voq_row (one of the 64 rows of rz_voq_state) | 38,499 | 3,543 | +996.3 | +1228.1 | +312.8 |
| rz_reconfig_seq | 68,118 | 5,175 | +1024.8 | +1364.2 | +454.6 |
| rz_greedy_matcher | 415,481 | 10,333 | +1208.8 | +1545.7 | +685.6 |
| rz_async_engine | 325,963 | 31,688 | +1400.9 | +1545.6 | +844.2 |

## Known issues

Each line gives the issue and its reason. Tests marked known_issue in the test
lists run in CI and are reported, and their failure does not fail the run.

- CI took 38 minutes on a clean clone with eight cores while its parts ran
  one after another, over the half-hour aim. The parts run side by side since,
  and the whole of make ci has not been timed in that form. The longest chain
  is the N = 64 top testbench build and its target runs.
- The peak memory of the N = 64 top testbench build has not been measured, so
  no two N = 64 builds run together, and an N = 64 build compiles with at most
  four jobs of its own instead of taking job slots. Every build logs the peak
  resident size of its largest process.
- Elaboration of the large build needs over 14 GB and 20 minutes, so CI
  elaborates the small and formal builds, which hold every unit. The large
  elaboration has not been completed.
- Large-build synthesis: rz_weight_sorter and rz_iter_matcher have no N = 64
  result. Their unit runs need about 12 GB and 8 GB. Two runs of each were
  stopped for lack of memory while other runs shared the machine, and a third
  sorter run was stopped after 40 minutes in ABC technology mapping, 80
  minutes into synthesis. The whole rz_top at N = 64 is
  not synthesized, rz_voq_state is represented by one rz_voq_row, and paths
  across unit boundaries are not timed as one path. Hold is not checked after
  synthesis.
- The layout figures were measured on the RTL before the last changes, and
  make pnr has not been rerun on the current RTL.
- The iterative-mode wait bound at N = 64 and K = 200 exceeds SAT_AGE, so no
  bound is claimed there (interface specification, section 14.2).
- The flag deadline of the sweep (interface specification, section 5.4) is
  proved only at N = 4 in greedy mode with SLOT_LEN = 16, m = 5 and K = 6, 8
  and 12, against a model of the sorter backlog. At N = 16 and 64 it is
  argued in the VOQ row and checked by a_flag_deadline in simulation. With
  greedy frames shorter than D_FLAG + G_BOUND + 8 cycles the window is
  lengthened by D_SNAP per further snapshot, and the reference model still
  treats a flag as undecided for D_FLAG cycles only.
- After a switch from asynchronous to a frame mode, the reference model treats
  flags that it assumed only inside pointer alternatives as undecided at frame
  snapshots, which is permissive for at most one flag window.
- The formal harnesses refer to unit internals by name. The register proofs
  leave out the counters, read data, pslverr_o, irq_o and the underflow
  capture, and no concurrent assertion covers the APB response.
- Coverage counts Verilator's points, one per block of code, so about 3,400
  lines of RTL give 298 line points. Expression and toggle coverage are not
  measured, and code that exists only at N = 64 has no points.
- The reference model's asynchronous flag search has not been timed on a long
  N = 64 run beyond target_async_rematch.
- The interface specification does not give the outcome of two underflows in
  one cycle for UNDERFLOW_CAPTURE (the design keeps the lowest input), or of a
  counter event in the cycle of CLEAR_COUNTERS (the clear wins).
- The configuration interface carries an apply strobe that no unit reads.
- The model does not check that no report is accepted during a snapshot hold.
