# Gate-Level Simulation

## 1 Design

The synthesized netlist of the N = 4 build, as written by `make pnr`, is
simulated with the ASAP7 cell models of the OpenROAD flow. Two checks are run.
A reset from unknown state runs in Icarus, where every flip-flop of the
netlist starts at X. A top-level test runs in Verilator on the existing
top-level testbench, and its trace is compared with the reference model. Both
simulations are functional with zero delay. The specify blocks of the cell
models are ignored, and timing is signed off by the static timing of the
layout flow.

The files are listed in the following table.

| File | Contents |
|---|---|
| tb_rz_gate_reset.sv | Reset testbench for Icarus, plain SystemVerilog without classes |
| cells.f | ASAP7 cell models and the flow's empty tap, filler and decap cells, found through FLOW_HOME |
| tb_rz_lc_gate_reset.sv | Reset testbench of the line-card manager for Icarus |
| fakeram7_2048x39.sv | Model of the one-port RAM macro of the line-card manager |
| fakeregfile_128x64.sv | Model of the two-port register file macro of the line-card manager |
| lc_macros.f | The define RZ_LC_ASAP7_MACROS and both macro models, for simulations of the manager's RTL on the macros |

## 2 Running

The checks are run with `make gate` from the repository root, outside CI and
before a release, after `make pnr`. FLOW_HOME must name the OpenROAD flow
directory. The variables of the target are listed in the following table.

| Variable | Default | Meaning |
|---|---|---|
| GATE_NETLIST | Synthesized netlist of `make pnr` under the build folder (results/asap7/rz_n4/base/1_2_yosys.v) | Netlist to simulate, which must be an N = 4 build of rz_top |
| GATE_TEST | greedy_basic | Top-level test run on the netlist |
| GATE_SEED | amber_fox | Seed name of that test |
| GATE_RESETS | 1 8 | Reset lengths in cycles for the reset check |

Every reset length runs twice, once with idle data inputs at 0 and once at X.
The target prints one pass or FAIL line per run and fails when any run fails.
A missing netlist, FLOW_HOME, tool or TEST PASSED line, a build error and a
failed trace check all count as failures.

## 3 Reset From Unknown State

rst_ni is held low from time 0 for the given number of clock edges and then
released. The Interface Specification gives no minimum reset length, so the
check runs with one cycle, the shortest synchronous reset, and with eight
cycles, the length used by the top-level testbench.

In every cycle after the first clock edge, each bit of the following control
outputs must be 0 or 1.

| Output | Width at N = 4 |
|---|---|
| s_rep_tready_o | 4 |
| rep_resync_o | 4 |
| grant_valid_o | 4 |
| slot_start_o | 1 |
| slot_count_o | 17 |
| frame_start_o | 1 |
| fab_cmd_valid_o | 1 |
| irq_o | 1 |
| pready_o | 1 |
| pslverr_o | 1 |

The data outputs in the following table must be known while their qualifier
is high, and are not checked otherwise.

| Output | Qualifier |
|---|---|
| grant_port_o of input i | grant_valid_o of input i |
| fab_cmd_conn_valid_o, fab_cmd_in_mask_o, fab_cmd_out_mask_o, fab_cmd_tag_o | fab_cmd_valid_o |
| fab_cmd_conn_output_o of input i | fab_cmd_valid_o and fab_cmd_conn_valid_o of input i |
| prdata_o | APB read access phase |

The run lasts 3,000 cycles after reset. The testbench also checks the
following values, all taken from the Interface Specification.

| Cycle after reset | Check | Section |
|---|---|---|
| While rst_ni is low | s_rep_tready_o, grant_valid_o, slot_start_o, frame_start_o, fab_cmd_valid_o, irq_o and prdata_o are 0, pready_o is 1 | 12 |
| 0 to 8 | Resync report on every input, taken within 8 cycles, and rep_resync_o falls the cycle after it is taken | 4.3 |
| 0 to 5 | ID reads 0x525A0100, PARAM reads 0x00006204, an unmapped read returns 0 with pslverr_o | 11.1 |
| 1 + 16 k | slot_start_o with slot_count_o = k, and no slot_start_o in other cycles | 3.1 |
| 529 | Start command with tag 0, no connection and both masks all ones | 10.4 |
| 692 to 697 | COMMANDS and ACKS read 1, ERR_STATUS reads 0 | 11.4, 11.5 |
| Up to 708 | No frame_start_o, no grant and no second command while disabled | 3.1 |
| 700 to 707 | LOOKAHEAD = 5, GUARD_LEN = 4, FRAME_LEN = 16, then CTRL enables greedy mode | 11.2, 11.3 |
| 720 on | One arrival per input per slot, every command acknowledged two cycles after its acceptance | 4.1, 10.3 |
| 2,996 | ERR_STATUS reads 0, and at least one frame, one grant and a second command were seen | 11.4 |
| Every cycle | irq_o is 0, with no interrupt enabled, and pready_o is 1 | 11.1, 11.4 |

The grants of the greedy phase are not compared with expected values here.
That is done by the top-level test.

## 4 Top-Level Test

The top-level testbench (dv/tb) is built by Verilator with the netlist in
place of the RTL, and GATE_TEST runs with GATE_SEED. The test passes when the
testbench prints TEST PASSED and `dv/model/check_trace.py` accepts its trace.
The testbench keeps its own checks and assertions. The checker modules of
rtl/assert are not bound, because they name RTL internals that synthesis
removes.

The tool messages that are waived are listed in the following table.

| Tool | Message | Reason |
|---|---|---|
| Verilator | PINNOTFOUND on the N_PORTS parameter of rz_top | The netlist has N_PORTS folded in and no parameter left. The reset check reads PARAM, which gives the netlist's N_PORTS. |
| Verilator | SPECIFYIGN in the cell models | Cell timing is not simulated |
| Verilator | TIMESCALEMOD on the netlist modules | The netlist has no timescale, and it has no delays |
| Icarus | "sorry: ifnone with an edge-sensitive path" at three lines of the sequential cell models | These are path delays of DFFASRHQNx1, a flip-flop with asynchronous set and reset that the netlist does not use, and delays are not simulated |

## 5 Results

The results in the following table were measured with `make gate`, with
GATE_NETLIST naming the N = 4 netlist of `make synth SYN_N_PORTS=4`
(1_2_yosys.v). The whole target took about 7 minutes, of which the Verilator
build of the netlist took 4 to 5 minutes with two jobs. The same target gave
the same five results on the netlist of `make pnr`, which was synthesized from
an earlier state of the RTL. The routed netlist has not been simulated.

| Run | Result | Run time |
|---|---|---|
| Reset of 1 cycle, idle data at 0 | FAIL, s_rep_tready_o of every input is X in cycles 1 and 2 and from cycle 5 to the end of the run, no report counts as taken, and after the scheduler is enabled grant_valid_o, fab_cmd_valid_o and the ERR_STATUS read are X as well | 17 s |
| Reset of 1 cycle, idle data at X | FAIL, as above | 22 s |
| Reset of 8 cycles, idle data at 0 | Pass, with 9 commands, 9 frames and 364 grants | 43 s |
| Reset of 8 cycles, idle data at X | Pass, as above | 50 s |
| greedy_basic, amber_fox | Pass, with 0 mismatches in the trace check over 1,312 grants, 42 commands and 1,366 slot boundaries | 27 s, and 1 s for the trace check |

The testbench built by that run also passed the trace check with greedy_basic
(cobalt_heron), greedy_age (quiet_river) and greedy_equal_weights (amber_fox),
each run by hand.

## 6 Line-Card Manager

`make gate-lc` runs the same two checks on the synthesized netlist of one
build of the manager, as written by `make pnr-lc`. The build is named by
GATE_LC_SIZE, and both testbenches take their parameters from the -G lines
of its rtl/rz_lc_<size>.f. The default is the layout build (4 outputs,
4 classes, 2 sources, 1,024 cells), which is the build that `make pnr-lc`
lays out. The variables of the target are listed in the following table.
GATE_RESETS is shared with `make gate`.

| Variable | Default | Meaning |
|---|---|---|
| GATE_LC_SIZE | layout | Build of the netlist, small or layout |
| GATE_LC_NETLIST | Synthesized netlist of `make pnr-lc` for that build under the build folder (lcsyn/<size>_pnr/results/asap7/rz_lc_<size>/base/1_2_yosys.v) | Netlist to simulate, which must be rz_lc_top of build GATE_LC_SIZE |
| GATE_LC_TEST | same_queue_append_dequeue | Top-level test of dv/lc_tb run on the netlist |
| GATE_LC_SEED | amber_fox | Seed name of that test |

The test list runs GATE_LC_TEST on the RTL of the layout build, so that a
failure on the netlist can be told from one of the test. The earlier default,
fill_and_grant_consecutive, sends its cells to output 4, which the layout
build does not have. Its output field takes the index as output 0, so the test
runs but reads the testbench's occupancy of output 4 outside its array.

The netlist holds the RAM macros as instances, so the target compiles the
models of this folder in their place. The flow's own Verilog model of
fakeram7_2048x39 ORs the write data into the old word, and its model of
fakeregfile_128x64 has the pins of a one-port RAM, while the Liberty and LEF
views have separate read and write ports with a bit mask. The models of
this folder follow the Liberty and LEF views and are described in section 7.

The reset testbench checks the following control outputs in every cycle
after the first clock edge: s_enq_tready_o, m_enq_rsp_valid_o, pause_o,
m_deq_valid_o, s_rel_tready_o, m_rep_tvalid_o, irq_o, pready_o and pslverr_o.
The fields of the response, descriptor and report channels and prdata_o must
be known while their qualifier is high. The port widths and the expected
PARAM value are derived from the build's parameters, the latter with the
fields of section 8.2 (0x0A020404 in the layout build, 0x0A040810 in the
small build). The run plan needs at least 4 outputs, and the testbench stops
with an error on a smaller build. The testbench also checks the following
values, all taken from the Line-Card Interface Specification.

| Cycle after reset | Check | Section |
|---|---|---|
| While rst_ni is low | Both treadys, every valid, pause_o, irq_o, prdata_o and pslverr_o are 0, pready_o is 1 | 9 |
| Every cycle | s_enq_tready_o is high in even cycles (E) and low in odd cycles (D), pause_o and irq_o are 0, pready_o is 1 | 3, 4.1 |
| 0 to 7 | ID reads 0x4C430100, PARAM reads the build's value, an unmapped read returns 0 with pslverr_o, FREE_CELLS reads CELLS | 8.1, 8.2 |
| Up to 8 | The first report taken is a resync report, with rep_resync_i high from reset until it is taken | 7.6 |
| 10 | CTRL enables admission | 8.2 |
| 20 on | Eight requests to outputs 0 to 3, class 0, source 0, each admitted with the next address from 0 | 4.1, 6.2 |
| 120 on | Eight grants, two per output, each giving a descriptor with the address of its output's next cell, class 0, source 0, no discard | 5.2 |
| After each descriptor | Its address is released and taken | 6.1 |
| 392 to 395 | ERR_STATUS reads 0 and FREE_CELLS reads CELLS | 6.2, 8.5 |

The top-level test is built by Verilator from rtl/rz_lc_pkg.sv, the files
of dv/lc_tb, the cell and macro models and the netlist, with the build's
parameters set on tb_rz_lc_top. The testbench reads no signal inside the
block, so it runs unchanged. It passes when it prints TEST PASSED and
`dv/model/check_lc_trace.py` accepts its trace. The checker modules of
rtl/assert are not bound.

The results of the layout build in the following table were measured with
`make gate-lc` on the netlist synthesized by `make pnr-lc` from the RTL in
which rz_lc_buffer writes its ownership sets in D cycles and its clears in E
cycles (28,556 cells and 2,787 flip-flops, with two fakeram7_2048x39 and one
fakeregfile_128x64). The models ran with +FAKEREGFILE_WMASK=active_high
only, so a word written at the edge of its read was unknown. On a machine
shared with other builds the whole target took 14 minutes 24 s, and its
largest process peaked at 2.3 GB.

| Run | Result |
|---|---|
| Reset of 1 cycle, idle data at 0 | Pass, 8 responses, 13 reports, 8 descriptors and 8 releases |
| Reset of 1 cycle, idle data at X | Pass, as above |
| Reset of 8 cycles, idle data at 0 | Pass, as above |
| Reset of 8 cycles, idle data at X | Pass, as above |
| same_queue_append_dequeue, amber_fox | Pass, 0 mismatches over 138 events (17 cells enqueued, granted, dequeued and released) |

On the netlist of the RTL before that change (27,959 cells), under the
earlier macro models, enq_basic, regs_access, reset_mid_traffic and
report_bound with seed amber_fox, and random_traffic with seeds amber_fox,
cobalt_heron and quiet_river, were also run by hand with the same build and
trace check, with no mismatch. They were not run on the present netlist.

The results of the small build in the following table were measured with
`make gate-lc JOBS=2` while the small build was its only build, on the
small-build netlist synthesized by `make pnr-lc` from the RTL in which the
ownership bits moved into the register file (110,621 cells with two
fakeram7_2048x39 and one fakeregfile_128x64). On a machine shared with other
builds the Verilator build of the netlist took 52 minutes at a peak of
4.0 GB. GATE_LC_TEST was deq_basic in that run. The test list then marked
deq_basic as a known issue (head reports held back past HEAD_BOUND), and the
netlist failed the trace check in the same way, with one head report sent 72
cycles after it was owed against the bound of 48. The other tests of the
table were run by hand on the same build.

| Run | Result |
|---|---|
| Reset of 1 cycle, idle data at 0 | Pass, 8 responses, 13 reports, 8 descriptors and 8 releases |
| Reset of 1 cycle, idle data at X | Pass, as above |
| Reset of 8 cycles, idle data at 0 | Pass, as above |
| Reset of 8 cycles, idle data at X | Pass, as above |
| deq_basic, amber_fox | FAIL, trace check as described above (known issue of the RTL) |
| fill_and_grant_consecutive, enq_basic, report_bound, release_errors, flush_race, reset_mid_traffic, amber_fox | Pass, with no mismatch in the trace check |
| random_traffic, amber_fox and cobalt_heron | Pass, with no mismatch in the trace check |

For the small build, the testbench and reference model changed after the
build, and the hand runs used the built testbench with the newer trace
check. The routed netlist of neither build has been simulated.

The small-build table was taken with earlier macro models, which took the
write mask of the register file as active high. The current models leave the
mask polarity unknown unless a plusarg assumes it (section 7.2). With the
current models the reset check was run again in Icarus, on a small-build and
on a layout-build netlist of `make pnr-lc` from the RTL before the change of
the ownership writes. Both gave the results in the following table. The
Verilator top-level test was not run again on the small build.

| Plusargs of the reset runs | Reset of 1 cycle | Reset of 8 cycles |
|---|---|---|
| None | FAIL, ERR_STATUS and FREE_CELLS read X at cycles 393 and 395 | FAIL, as for 1 cycle |
| +FAKEREGFILE_WMASK=active_high | Pass | Pass |
| +FAKEREGFILE_WMASK=active_high +FAKEREGFILE_SAME_WORD=masked_bits | Pass | Pass |

Each of these runs had idle data at 0 and took 4 to 30 s.

## 7 Macro Models

The macro models are written from the Liberty (lib/NLDM) and LEF views of
the macros in the flow's ASAP7 platform. They serve the netlist simulation of
section 6 and the macro build of the manager's RTL, in which rz_lc_ram and
rz_lc_regfile instantiate the macros under the define RZ_LC_ASAP7_MACROS.

### 7.1 Macro Views

The views give the facts in the following table. The LEF views give the same
pin names and directions as the Liberty views, and nothing about function.

| Item | fakeram7_2048x39 | fakeregfile_128x64 |
|---|---|---|
| Size | 2,048 words of 39 bits | 128 words of 64 bits |
| Pins | clk, ce_in, we_in, addr_in[10:0], wd_in[38:0], rd_out[38:0] | rclk, ren_in, raddr_in[6:0], rdata_out[63:0], wclk, wen_in, waddr_in[6:0], wdata_in[63:0], wmask_in[63:0] |
| Clocks | clk, with setup and hold of every input to its rising edge | rclk for ren_in and raddr_in, wclk for wen_in, waddr_in, wdata_in and wmask_in, with setup and hold to the rising edge |
| Read | rd_out is timed from the rising edge of clk (0.218 ns) and reads the word of addr_in | rdata_out is timed from the rising edge of rclk (0.218 ns) and reads the word of raddr_in |
| Write | wd_in is written to the word of addr_in on clk | wdata_in and wmask_in are written to the word of waddr_in on wclk |
| Minimum period | 0.157 ns | 0.157 ns for each clock |

A read therefore has a latency of one edge: the address is taken at an edge
and the data follows that edge. The views do not state the following:

- the polarity of ce_in, we_in, ren_in and wen_in
- the polarity of wmask_in
- rd_out after an edge at which we_in is high
- a read of the word that is written at the same edge
- the output after an edge without a read
- the contents at power-up
- how rclk and wclk relate.

### 7.2 Model Behaviour

The models behave as given in the following table. An unknown value is X in
Icarus. Verilator has two states and would give an X constant one random
value for the whole run, so there an unknown word takes a fresh random value
at each edge. A design that uses such a value then fails with high
probability, not with certainty.

| Case | Model |
|---|---|
| ce_in, we_in, ren_in and wen_in | Active high, as their names carry no low-active suffix |
| Output after an edge without a read, or with an unknown enable or address | Unknown |
| rd_out after an edge with we_in high | Unknown |
| Write of fakeram7_2048x39 | The whole word |
| Polarity of wmask_in | Unknown by default, so a bit that the write may change becomes unknown unless its data equals the old value |
| Read of the word written at the same edge | The whole word is unknown by default |
| Write with an unknown address | Every word becomes unknown |
| Contents at power-up | Unknown |
| rclk and wclk | One clock, as the manager connects them |

The register file model takes the plusargs in the following table. Any other
value stops the simulation with an error.

| Plusarg | Values | Default | Effect |
|---|---|---|---|
| FAKEREGFILE_WMASK | unknown, active_high, active_low | unknown | Polarity of wmask_in |
| FAKEREGFILE_SAME_WORD | word, masked_bits | word | On a read of the word written at the same edge, masked_bits leaves only the bits that the write may change unknown |

### 7.3 Testbenches on the Macro Models

The buffer and queue unit testbenches of dv/lc_unit hold rz_lc_regfile and
rz_lc_ram. Beside their behavioural runs, they run on the macro models
through tb_rz_lc_buffer_macros.f and tb_rz_lc_queue_macros.f, which add
lc_macros.f. The top testbench of dv/lc_tb runs on them through
tb_rz_lc_top_macros.f. The ownership view of rz_lc_buffer reads the array of
the behavioural model, so the buffer checker leaves out a_owned and
a_free_not_owned in the macro build. rz_lc_top_checker compares the release
check and the address count with the held cells of its own address shadow
there, in place of that view. The register file runs pass
+FAKEREGFILE_WMASK=active_high, the one assumption of rz_lc_buffer, and
leave a word written at the edge of its read unknown. One run marked
known_issue drops the assumption (section 8).

The runs of lc_tests.txt are listed in the following table.

| Test | Build | Seed | Result |
|---|---|---|---|
| buffer_hazards_macro | small, large | close_calls | Pass |
| buffer_words_macro | small, large | every_word | Pass |
| buffer_hazards_macro_mask | small | close_calls | Known issue, without FAKEREGFILE_WMASK |
| queue_hazards_macro | small, large | base | Pass |
| queue_random_many_macro | small | granite_ridge | Pass |
| queue_random_few_macro | large | harbor_light | Pass |
| random_traffic_macro | small | cobalt_heron | Pass |
| back_to_back_one_queue_macro | small | amber_fox | Pass |
| reset_mid_traffic_macro | small | amber_fox | Pass |

## 8 Known Issues

- A reset of one cycle leaves s_rep_tready_o unknown. The change flags of the
  VOQ rows (flip-flops g_row[i].u_row.changed_q in rz_voq_state) have no reset.
  In the first cycle after a one-cycle reset they still hold their power-up
  value, the sorter's dirty bits load it at the next edge, and the backlog
  limit that gates s_rep_tready_o follows. In silicon the flags take arbitrary
  values, so entries can be marked dirty after reset. In simulation the unknown
  value stays in the sorter for the whole run. A reset of two cycles passes the
  check (GATE_RESETS=2). Either the flags get a reset, or section 12 of the
  Interface Specification states a minimum reset length.
- rz_lc_buffer relies on one property of fakeregfile_128x64 that the
  macro's views do not state, an active-high wmask_in, and it fails on the
  model without it. Without FAKEREGFILE_WMASK the testbench of
  buffer_hazards_macro_mask finds that the release of an address that was
  dequeued is reported as an error, because the set of its bit may have left
  the bit unwritten. The reset check of `make gate-lc` fails for the same
  reason. The mask polarity must be confirmed for the macro. A read of a
  word written at the same edge is no longer used by the release check, so
  FAKEREGFILE_SAME_WORD=masked_bits is not passed by any run.
