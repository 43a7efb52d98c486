# =============================================================================
# test_lc_model.py : unit tests of the line-card reference model
# =============================================================================
"""Short traces worked by hand from the line-card specification. Expected
values are written out here, never taken from the model or the design."""

import os
import subprocess
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import rz_lc_model as lm  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
CHECKER = os.path.join(HERE, "check_lc_trace.py")

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def case_lines(name):
    with open(os.path.join(CASES, name), encoding="utf-8") as handle:
        return handle.read().splitlines()


def run_lines(lines):
    return lm.Model(lm.parse_lines(lines)).run()


def replace(lines, old, new):
    assert lines.count(old) == 1, old
    return [new if line == old else line for line in lines]


def insert(lines, new):
    cycle = int(new.split()[1])
    at = next(i for i, line in enumerate(lines)
              if line.split()[0] not in ("#", "PARAM") and not line.startswith("#")
              and int(line.split()[1]) > cycle)
    return lines[:at] + [new] + lines[at:]


def sort_body(lines):
    return lines[:2] + sorted(lines[2:-1], key=lambda l: int(l.split()[1])) + lines[-1:]


def change_report(lines, cycle, data, new_cycle, new_data):
    lines = replace(lines, f"RVALID {cycle} {data}", f"RVALID {new_cycle} {new_data}")
    return sort_body(replace(lines, f"REP {cycle} {data}", f"REP {new_cycle} {new_data}"))


def check_file(tmp_path, lines):
    path = tmp_path / "trace.log"
    path.write_text("\n".join(lines) + "\n")
    return subprocess.run([sys.executable, CHECKER, str(path)], capture_output=True, text=True)


def small_model():
    trace = lm.parse_lines(["PARAM 2 4 2 8", "RST 0 1", "END 0"])
    return lm.Model(trace)


# -----------------------------------------------------------------------------
# Hand-written traces
# -----------------------------------------------------------------------------


def test_basic_enqueue_grant_release():
    model = run_lines(case_lines("lc_basic.trace"))
    assert model.passed(), model.mismatches
    assert model.responses == [(6, 0, 0, 0), (8, 0, 0, 1), (30, 0, 0, 2)]
    # first grant in D cycle 11 pops at 13, selects class 0 at 14, descriptor at 16
    assert model.descriptors == [(16, 0, 1, 0, 0, 5, 0), (28, 1, 1, 1, 1, 5, 0)]
    assert model.checked["REP"] == 4


def test_flush_with_grant_and_late_cell():
    model = run_lines(case_lines("lc_flush.trace"))
    assert model.passed(), model.mismatches
    # count 3 at W + 1: the grant takes A, the steps take B and C, D stays
    assert model.descriptors == [(16, 0, 0, 0, 0, 1, 0), (18, 1, 0, 0, 0, 1, 1),
                                 (20, 2, 0, 0, 0, 1, 1)]
    assert [len(q) for q in model.queues] == [1, 0, 0, 0]
    assert model.counters[lm.CNT_FLUSHED] == 2
    assert model.counters[lm.CNT_CFG_ERRORS] == 1


def test_lossless_regions_and_pause():
    model = run_lines(case_lines("lc_pause.trace"))
    assert model.passed(), model.mismatches
    # minimum, shared, headroom, then HEADROOM_FULL
    assert model.responses == [(18, 0, 0, 0), (20, 0, 0, 1), (22, 0, 0, 2),
                               (24, 1, lm.REASON_HEADROOM_FULL, None)]
    assert model.shared_size == 2
    assert model.classes[1].lossless == 1 and model.classes[1].min == 1
    assert model.pause == 0


def test_append_to_emptied_queue_and_free_list_order():
    model = run_lines(case_lines("lc_append.trace"))
    assert model.passed(), model.mismatches
    # the cell committed in P + 3 becomes the head of the queue emptied in P + 2
    assert model.descriptors[:2] == [(12, 0, 0, 0, 0, 0, 0), (18, 1, 0, 0, 0, 0, 0)]
    # bump order 3 to 7, then the released addresses 0 and 1 in release order
    addresses = [r[3] for r in model.responses if r[0] >= 32 and not r[1]]
    assert addresses == [3, 4, 5, 6, 7, 0, 1]
    assert model.responses[-1] == (46, 1, lm.REASON_NO_BUFFER, None)
    assert model.counters[lm.CNT_STALE_GRANTS] == 1
    assert model.counters[lm.CNT_UNEXPECTED_GRANTS] == 1
    assert model.counters[lm.CNT_RELEASE_ERRORS] == 1


CASE_FILES = ("lc_basic.trace", "lc_flush.trace", "lc_pause.trace", "lc_append.trace",
              "lc_reports.trace", "lc_reserve.trace", "lc_registers.trace",
              "lc_pause_empty.trace")


def test_reports_within_range_and_head_window():
    model = run_lines(case_lines("lc_reports.trace"))
    assert model.passed(), model.mismatches
    # stamps 5, 9 and 12; the grant of 19 takes the stamp-5 cell at P + 2 = 23
    assert model.descriptors == [(24, 0, 0, 0, 0, 5, 0), (34, 2, 0, 0, 1, 12, 1),
                                 (36, 1, 0, 1, 1, 9, 1)]
    assert model.sh == [0, 0]
    assert model.counters[lm.CNT_FLUSHED] == 2


def test_reserve_lowered_under_traffic():
    model = run_lines(case_lines("lc_reserve.trace"))
    assert model.passed(), model.mismatches
    # FREE 2 = R 2 after the commit of 34: the lossless cell goes to the
    # headroom, the lossy one is dropped, no lossless drop
    assert model.responses[6:] == [(54, 0, 0, 6), (56, 1, lm.REASON_SHARED_LIMIT, None),
                                   (58, 0, 0, 7)]
    assert model.counters[lm.CNT_LOSSLESS_DROPS] == 0
    assert (model.hrc[1], model.hrc[3], model.minc[1], model.minc[3]) == (0, 0, 1, 1)
    assert model.pause == 0xA


def test_grant_overflow_counter_clear_and_strobes():
    model = run_lines(case_lines("lc_registers.trace"))
    assert model.passed(), model.mismatches
    assert model.classes[1].weight == 3 and model.classes[1].alpha == 7
    # seven grants, the one of 37 finds four in the FIFO; WEIGHT 3 keeps class 1
    # for three selections
    assert [d[1] for d in model.descriptors] == [0, 2, 3, 6, 1, 4]
    # cleared in 44: the enqueue commit of 44 is lost, the dequeue of 45 counts
    assert model.counters[lm.CNT_ENQUEUED] == 0
    assert model.counters[lm.CNT_DEQUEUED] == 1
    assert model.counters[lm.CNT_GRANT_OVERFLOWS] == 0
    assert model.err_status == 1 << lm.ERR_GRANT_OVERFLOW


def test_empty_lossless_group_never_paused():
    lines = case_lines("lc_pause_empty.trace")
    model = run_lines(lines)
    assert model.passed(), model.mismatches
    pauses = [int(line.split()[2], 16) for line in lines if line.startswith("PAUSE")]
    assert pauses == [0x2, 0x0]
    assert model.counters[lm.CNT_PAUSE_ASSERTIONS] == 1


def test_checker_passes_every_case(tmp_path):
    for name in CASE_FILES:
        result = check_file(tmp_path, case_lines(name))
        assert result.returncode == 0, result.stdout
        assert "check_lc_trace: PASS" in result.stdout


# -----------------------------------------------------------------------------
# Model functions
# -----------------------------------------------------------------------------


def test_threshold_shift():
    assert lm.threshold(7, 100, 40) == 60
    assert lm.threshold(10, 100, 40) == 480
    assert lm.threshold(0, 100, 40) == 0
    assert lm.threshold(6, 101, 0) == 50
    assert lm.threshold(7, 10, 12) == 0


def test_stamp_order_wraps():
    assert lm.stamp_older(131071, 2)
    assert not lm.stamp_older(2, 131071)
    assert lm.oldest_stamp([5, 131070, 3]) == 131070


def test_weighted_round_robin():
    model = small_model()
    model.classes[1].weight = 2
    for c in (0, 1, 3):
        model.queues[c].append((c, 0, 0))
    # weight 2 keeps class 1 for two selections
    assert [model.select_class(0) for _ in range(6)] == [0, 1, 1, 3, 0, 1]
    assert (model.ptr[0], model.credit[0]) == (1, 1)


def test_strict_wins_and_keeps_pointer():
    model = small_model()
    model.classes[2].strict = 1
    model.classes[3].strict = 1
    for c in (0, 2, 3):
        model.queues[c].append((c, 0, 0))
    assert model.select_class(0) == 3
    assert (model.ptr[0], model.credit[0]) == (0, 0)
    assert model.select_class(1) is None


# -----------------------------------------------------------------------------
# Negative traces: every comparison must be able to fail
# -----------------------------------------------------------------------------

BROKEN = [
    ("lc_basic.trace", "RSP 8 0 0 1", "RSP 8 0 0 2"),
    ("lc_basic.trace", "DEQ 16 0 1 0 0 5 0", "DEQ 16 0 1 0 0 6 0"),
    ("lc_basic.trace", "DEQ 16 0 1 0 0 5 0", "DEQ 17 0 1 0 0 5 0"),
    ("lc_basic.trace", "APBR 20 0x01c 0x7 0", "APBR 20 0x01c 0x6 0"),
    ("lc_basic.trace", "APBR 21 0x200 0x2 0", "APBR 21 0x200 0x2 1"),
    ("lc_basic.trace", "RVALID 9 0x20001", "RVALID 9 0x20002"),
    ("lc_basic.trace", "REP 9 0x20001", "REP 9 0x20002"),
    ("lc_basic.trace", "RVALID 17 0x40020005", "RVALID 17 0x40020006"),
    ("lc_basic.trace", "RVALID 7 0x20001", "RVALID 7 0x40020001"),
    ("lc_basic.trace", "ETREADY 12 1", "ETREADY 12 0"),
    ("lc_flush.trace", "IRQ 16 1", "IRQ 15 1"),
    ("lc_flush.trace", "IRQ 28 0", "IRQ 27 0"),
    ("lc_flush.trace", "APBR 19 0x018 0x1 0", "APBR 19 0x018 0x0 0"),
    ("lc_flush.trace", "DEQ 20 2 0 0 0 1 1", "DEQ 20 2 0 0 0 1 0"),
    ("lc_pause.trace", "PAUSE 22 0x2", "PAUSE 23 0x2"),
    ("lc_pause.trace", "PAUSE 33 0x0", "PAUSE 34 0x0"),
    ("lc_pause.trace", "RSP 24 1 4 0", "RSP 24 1 3 0"),
    ("lc_pause.trace", "APBW 46 0x01c 0x0 0xf 1", "APBW 46 0x01c 0x0 0xf 0"),
    ("lc_pause.trace", "APBR 34 0x224 0x1 0", "APBR 34 0x224 0x0 0"),
    ("lc_append.trace", "RSP 42 0 0 0", "RSP 42 0 0 1"),
    ("lc_append.trace", "DEQ 18 1 0 0 0 0 0", "DEQ 18 0 0 0 0 0 0"),
    ("lc_append.trace", "APBR 52 0x080 0xa 0", "APBR 52 0x080 0x8 0"),
    # settle window of a refused write, pause_o held through a window
    ("lc_pause.trace", "ETREADY 16 1", "ETREADY 14 1\nETREADY 15 0\nETREADY 16 1"),
    ("lc_reserve.trace", "PAUSE 43 a", "PAUSE 36 a"),
    ("lc_reserve.trace", "PAUSE 43 a", "PAUSE 44 a"),
    ("lc_reserve.trace", "RSP 54 0 0 6", "RSP 54 1 4 0"),
    # grant FIFO overflow, counter clear, strobes
    ("lc_registers.trace", "APBR 38 0x21c 0x1 0", "APBR 38 0x21c 0x0 0"),
    ("lc_registers.trace", "APBR 41 0x21c 0x1 0", "APBR 41 0x21c 0x0 0"),
    ("lc_registers.trace", "APBR 48 0x200 0x0 0", "APBR 48 0x200 0x1 0"),
    ("lc_registers.trace", "APBR 49 0x20c 0x1 0", "APBR 49 0x20c 0x0 0"),
    ("lc_registers.trace", "APBR 5 0x110 0x370 0", "APBR 5 0x110 0x3ff 0"),
    ("lc_registers.trace", "DEQ 40 3 0 1 1 0 0", "DEQ 40 1 0 0 1 0 0"),
    # an empty lossless group with a free minimum
    ("lc_pause_empty.trace", "PAUSE 24 2", "PAUSE 24 a"),
]


@pytest.mark.parametrize("name,old,new", BROKEN)
def test_wrong_output_fails(tmp_path, name, old, new):
    lines = case_lines(name)
    broken = replace(lines, old, new)
    result = check_file(tmp_path, sort_body(broken))
    assert result.returncode != 0, result.stdout
    assert "FAIL" in result.stdout


def test_settle_window_starts_in_the_access_cycle():
    # the class-table write of 4, an E cycle, holds s_enq_tready_o low in 4
    lines = insert(case_lines("lc_registers.trace"), "ETREADY 4 1")
    model = run_lines(insert(lines, "ETREADY 5 0"))
    assert [(m.cycle, m.kind) for m in model.mismatches] == [(4, "ETREADY")]


@pytest.mark.parametrize("cycle,old,new,text", [
    (11, "0x2", "0x0", "U 3, SH 0"),
    (11, "0x2", "0x4", "U 3, SH 0"),
    (15, "0x20000001", "0x20000004", "U 3, SH 3"),
    (37, "0x20000002", "0x20000001", "U 0, SH 2"),
    (27, "0x40000005", "0x4000000c", "stamp 12"),
])
def test_report_out_of_range_fails(cycle, old, new, text):
    model = run_lines(change_report(case_lines("lc_reports.trace"), cycle, old, cycle, new))
    assert any(m.cycle == cycle and text in m.text for m in model.mismatches), model.mismatches


def test_head_report_from_p_plus_4():
    # the dequeue commits in 23 and leaves stamps 9 and 12 queued, so the
    # owed bit is marked in 24 and the report can rise from 25
    good = change_report(case_lines("lc_reports.trace"), 27, "0x40000005", 25, "0x40000009")
    assert run_lines(good).passed()
    early = change_report(case_lines("lc_reports.trace"), 27, "0x40000005", 24, "0x40000009")
    assert [m.text for m in run_lines(early).mismatches] == \
        ["head report for output 0 that is not owed"]


def test_dequeue_that_empties_owes_no_head_report():
    # the commit of 11 empties output 0 and the enqueue of 12 refills it, so
    # no head report is owed for the cell of stamp 0
    lines = insert(case_lines("lc_append.trace"), "RVALID 15 0x40000000")
    model = run_lines(insert(lines, "REP 15 0x40000000"))
    assert [(m.cycle, m.text) for m in model.mismatches] == \
        [(15, "head report for output 0 that is not owed")]


def test_head_report_owed_again_after_a_report():
    # the commit of 39 owes a report from 41 although one rose in 39, and the
    # commit of 45 leaves one cell, so a report is owed from 47
    lines = case_lines("lc_registers.trace")
    model = run_lines(lines)
    assert model.passed(), model.mismatches
    assert model.figures["head reports"] == 6
    lines = [line for line in lines if line not in ("RVALID 47 0x40000000", "REP 47 0x40000000")]
    # HEAD_BOUND is 20 cycles at N_OUTPUTS 2
    assert [(m.cycle, m.text) for m in run_lines(lines).mismatches] == \
        [(67, "head report for output 0 owed from cycle 47 not sent by cycle 67")]


@pytest.mark.parametrize("cycle,value,text", [
    (23, "0x40000005", "not owed"),
    (28, "0x40000005", "stamp 5"),
])
def test_head_report_outside_its_window_fails(cycle, value, text):
    model = run_lines(change_report(case_lines("lc_reports.trace"), 27, "0x40000005",
                                    cycle, value))
    assert any(m.kind == "REP" and text in m.text for m in model.mismatches), model.mismatches


def test_l2_discard_in_b_plus_2_fails(tmp_path):
    # the discard owed from cycle 20 may not rise in 20, because SLOT 18 is B
    lines = case_lines("lc_flush.trace")
    lines = replace(lines, "RVALID 21 0x20000001", "RVALID 20 0x20000001")
    lines = replace(lines, "REP 21 0x20000001", "REP 20 0x20000001")
    model = run_lines(sort_body(lines))
    assert any("B + 2" in m.text for m in model.mismatches)


def test_l1_arrival_of_granted_cell_fails():
    # with the grant of cycle 11 waiting, U(1) = SH(1): an arrival would name a missing cell
    lines = insert(case_lines("lc_basic.trace"), "RVALID 13 0x20001")
    lines = insert(lines, "REP 13 0x20001")
    model = run_lines(lines)
    assert not model.passed()
    assert any(m.kind == "REP" and m.cycle == 13 for m in model.mismatches)


def test_report_bound_fails():
    # the last arrival is owed from cycle 31; the bound at N_OUTPUTS 2 is 12 cycles
    lines = [line for line in case_lines("lc_basic.trace") if line not in
             ("RVALID 31 0x1", "REP 31 0x1", "END 33")] + ["END 50"]
    model = run_lines(lines)
    assert any("with no report" in m.text for m in model.mismatches)


def arrival_lines(reports, end, rtready=()):
    # eight cells to output 0 accepted in 4, 6 to 18, committed in 6, 8 to 20,
    # so U(0) - SH(0) gains a cell at the start of 7, 9 to 21
    lines = ["PARAM 2 2 2 16", "RST 0 0", "RTREADY 0 1", "RST 2 1", "APBW 3 0x008 0x1 0xf 0"]
    lines += [f"ETREADY {t} {1 - t % 2}" for t in range(2, end + 1)]
    for k in range(8):
        lines += [f"ENQ {4 + 2 * k} 0 0 0", f"RSP {6 + 2 * k} 0 0 {k}"]
    for cycle, count in reports:
        lines += [f"RVALID {cycle} {count:#x}", f"REP {cycle} {count:#x}"]
    lines += [f"RTREADY {cycle} {value}" for cycle, value in rtready]
    return sort_body(lines + [f"END {end}"])


def bound_texts(model):
    return [(m.cycle, m.text) for m in model.mismatches]


def test_report_bound_per_cycle_of_difference():
    # 3 cells in 18 cover the cells standing since 7, 9 and 11, the cell
    # committed in 18 joins from 19, and the cell standing since 13 is
    # reported in 25 = 13 + REPORT_BOUND
    model = run_lines(arrival_lines([(18, 3), (25, 5)], 30))
    assert model.passed(), model.mismatches
    assert model.figures["count latency max"] == 12


def test_report_bound_one_cycle_late_fails():
    # a report in 18 restarts nothing: the cell standing since 13 is late in 26
    model = run_lines(arrival_lines([(18, 3), (26, 5)], 30))
    assert bound_texts(model) == [(25, "output 0: U 8 and SH 3, the difference of "
                                       "cycle 13 with no report by cycle 25")]


def test_repeated_partial_reports_fail():
    # one cell every 10 cycles while a cell joins every 2 cycles: each report
    # comes within the bound of the one before, and the cell standing since 11
    # is still unreported in 23
    reports = [(11 + 10 * k, 1) for k in range(8)]
    model = run_lines(arrival_lines(reports, 90))
    assert bound_texts(model)[0] == (23, "output 0: U 8 and SH 2, the difference of "
                                         "cycle 11 with no report by cycle 23")


def test_report_bound_only_while_tready_high():
    # m_rep_tready_i low in 12 to 15: the cells standing at the start of 16
    # are timed from 16, so one report of all 8 in 28 is in time
    model = run_lines(arrival_lines([(28, 8)], 32, [(12, 0), (16, 1)]))
    assert model.passed(), model.mismatches
    assert model.figures["count latency max"] == 12
    model = run_lines(arrival_lines([(29, 8)], 32, [(12, 0), (16, 1)]))
    assert bound_texts(model) == [(28, "output 0: U 8 and SH 0, the difference of "
                                       "cycle 16 with no report by cycle 28")]


def flush_lines(reports, end):
    # m_rep_tready_i rises in 11 with U(0) = 3 and SH(0) = 0: two cells of
    # class 0 and one of class 1. The flush of class 0 written in 11 commits
    # in 15 and 17, and a class 1 cell accepted in 16 commits in 18, so U(0)
    # is 2 from 16, 1 from 18 and 2 again from 19
    lines = ["PARAM 2 2 2 16", "RST 0 0", "RTREADY 0 0", "RST 2 1", "APBW 3 0x008 0x1 0xf 0",
             "RTREADY 11 1", "APBW 11 0x014 0x000 0xf 0",
             "DEQ 16 0 0 0 0 0 1", "DEQ 18 1 0 0 0 0 1"]
    lines += [f"ETREADY {t} {1 - t % 2}" for t in range(2, end + 1)]
    for k, (cycle, cls) in enumerate([(4, 0), (6, 0), (8, 1), (16, 1)]):
        lines += [f"ENQ {cycle} 0 {cls} 0", f"RSP {cycle + 2} 0 0 {k}"]
    for cycle, data in reports:
        lines += [f"RVALID {cycle} {data:#x}", f"REP {cycle} {data:#x}"]
    return sort_body(lines + [f"END {end}"])


def test_report_bound_cut_by_flush():
    # the obligation of 11 is cut to 1 in 18, so the arrival of 1 in 20 meets
    # it although 3 cells stood in 11, and the cell of 19 is met in 28
    model = run_lines(flush_lines([(20, 0x1), (21, 0x40000000), (28, 0x1)], 34))
    assert model.passed(), model.mismatches
    assert model.figures["count latency max"] == 9


def test_report_bound_cut_part_still_owed():
    # the flush leaves 1 of the 3 cells of 11 owed, late after 23
    model = run_lines(flush_lines([(24, 0x1), (25, 0x40000000), (28, 0x1)], 34))
    assert bound_texts(model) == [(23, "output 0: U 2 and SH 0, the difference of "
                                       "cycle 11 with no report by cycle 23")]
    # the difference of 19 stays owed in full until 31
    model = run_lines(flush_lines([(20, 0x1), (21, 0x40000000), (32, 0x1)], 34))
    assert bound_texts(model) == [(31, "output 0: U 2 and SH 1, the difference of "
                                       "cycle 19 with no report by cycle 31")]


def head_lines(grants, reports, end):
    # four cells of stamps 5 to 8 to output 0, all reported in 13; a grant in
    # E cycle G pops in G + 1, commits in G + 3 and gives its descriptor in G + 4
    lines = ["PARAM 2 2 2 16", "RST 0 0", "RTREADY 0 1", "RST 2 1", "APBW 3 0x008 0x1 0xf 0"]
    lines += [f"ETREADY {t} {1 - t % 2}" for t in range(2, end + 1)]
    for k in range(4):
        lines += [f"SLOT {3 + 2 * k} {5 + k}", f"ENQ {4 + 2 * k} 0 0 0", f"RSP {6 + 2 * k} 0 0 {k}"]
    lines += ["RVALID 13 0x4", "REP 13 0x4"]
    for k, cycle in enumerate(grants):
        lines += [f"GRANT {cycle} 0", f"DEQ {cycle + 4} {k} 0 0 0 {5 + k} 0"]
    for cycle, stamp in reports:
        lines += [f"RVALID {cycle} {0x40000000 | stamp:#x}", f"REP {cycle} {0x40000000 | stamp:#x}"]
    return sort_body(lines + [f"END {end}"])


def test_head_report_from_the_dequeue_state():
    # the commit of 19 leaves stamp 6 at the head: owed from 21, sent by a
    # report built from 20 or later
    model = run_lines(head_lines([16], [(21, 6)], 50))
    assert model.passed(), model.mismatches
    assert model.figures["head reports"] == 1
    # a report a cycle early is not owed, and the owed one is late
    assert bound_texts(run_lines(head_lines([16], [(20, 6)], 50))) == [
        (20, "head report for output 0 that is not owed"),
        (41, "head report for output 0 owed from cycle 21 not sent by cycle 41")]


def test_head_report_of_an_earlier_state_leaves_it_owed():
    # stamp 5 is the head at the start of 19: a report of it in 22 is in its
    # window, and a later report must follow by 21 + HEAD_BOUND = 41
    model = run_lines(head_lines([16], [(22, 5), (41, 6)], 50))
    assert model.passed(), model.mismatches
    assert model.figures["head latency max"] == 20
    assert bound_texts(run_lines(head_lines([16], [(22, 5), (42, 6)], 50))) == [
        (41, "head report for output 0 owed from cycle 21 not sent by cycle 41")]


def test_head_report_repeated_within_four_cycles():
    # output 0 owes at the start of 21, so a report may rise up to 25
    assert run_lines(head_lines([16], [(21, 6), (25, 6)], 50)).passed()


def test_one_further_head_report_after_a_commit():
    # the commit of 19 falls after 21 - 4, so one further report may follow
    # the one of 21 at any time, and no report after that
    assert run_lines(head_lines([16], [(21, 6), (30, 6)], 50)).passed()
    assert bound_texts(run_lines(head_lines([16], [(21, 6), (30, 6), (31, 6)], 50))) == [
        (31, "head report for output 0 that is not owed")]


def resync_head_lines(reports):
    # output 1 gets a cell of stamp 8 committed in 20, the cycle in which the
    # resync report is accepted, so it is empty at the start of the acceptance
    lines = head_lines([], [], 30)[:-1]
    lines += ["RESYNC 19 1", "RVALID 20 0x60000000", "REP 20 0x60000000", "RESYNC 21 0",
              "ENQ 18 1 0 0", "RSP 20 0 0 4", "RVALID 21 0x4", "REP 21 0x4",
              "RVALID 22 0x20001", "REP 22 0x20001"]
    for cycle, data in reports:
        lines += [f"RVALID {cycle} {data:#x}", f"REP {cycle} {data:#x}"]
    return sort_body(lines + ["END 30"])


def test_resync_heads_for_outputs_nonempty_at_acceptance():
    model = run_lines(resync_head_lines([(23, 0x40000005)]))
    assert model.passed(), model.mismatches
    assert model.figures["head reports"] == 1
    model = run_lines(resync_head_lines([(23, 0x40000005), (24, 0x40020008)]))
    assert bound_texts(model) == [(24, "head report for output 1 that is not owed")]


def test_owed_head_reports_dropped_at_an_empty_output():
    # four grants: the commits of 19, 21 and 23 owe reports from 21, 23 and
    # 25, and the commit of 25 empties the output, which drops them
    model = run_lines(head_lines([16, 18, 20, 22], [], 60))
    assert model.passed(), model.mismatches
    assert model.q_out == [0, 0]


def test_head_report_never_ahead_of_the_first_arrival():
    # after the resync, SH(0) is 0 with four cells queued until the arrival
    # is accepted, and the scheduler would drop a head report sent first
    lines = change_report(resync_head_lines([(24, 0x40000005)]), 21, "0x4", 23, "0x4")
    assert run_lines(lines).passed()
    lines = change_report(resync_head_lines([(21, 0x40000005)]), 21, "0x4", 23, "0x4")
    assert bound_texts(run_lines(lines)) == [
        (21, "head report for output 0 rises while SH is 0 and U is 4")]


def resync_lines():
    # output 0 holds one cell of stamp 6 after the basic trace, and a second
    # one (address 3, the next of the bump order) commits in 38
    lines = case_lines("lc_basic.trace")[:-1]
    lines += [f"ETREADY {t} {1 - t % 2}" for t in range(34, 47)]
    lines += ["ENQ 36 0 0 0", "RSP 38 0 0 3", "RVALID 39 0x1", "REP 39 0x1",
              "RESYNC 40 1", "RVALID 41 0x60000000", "REP 41 0x60000000", "RESYNC 42 0",
              "RVALID 43 0x2", "REP 43 0x2", "RVALID 44 0x40000006", "REP 44 0x40000006",
              "END 46"]
    return sort_body(lines)


def test_resync_report_rules():
    good = resync_lines()
    model = run_lines(good)
    assert model.passed(), model.mismatches
    assert model.sh == [2, 0]

    # the resync report rises in the first free cycle after it is owed
    slow = change_report(good, 41, "0x60000000", 42, "0x60000000")
    assert not run_lines(slow).passed()


def test_resync_count_report_in_the_cycle_after_acceptance():
    # rep_resync_i was high in 41: a count report may still rise in 42
    model = run_lines(change_report(resync_lines(), 43, "0x2", 42, "0x2"))
    assert model.passed(), model.mismatches
    assert model.sh == [2, 0]


def test_resync_count_report_in_the_first_resync_cycle():
    # a report loaded before rep_resync_i rises in 40 may rise in 40
    model = run_lines(change_report(resync_lines(), 39, "0x1", 40, "0x1"))
    assert model.passed(), model.mismatches


def test_resync_count_report_while_owed_fails():
    # the resync report is owed from 40, so no count report rises in 41
    lines = change_report(resync_lines(), 41, "0x60000000", 42, "0x60000000")
    model = run_lines(change_report(lines, 39, "0x1", 41, "0x1"))
    assert "report 0x1 rises while resynchronization is owed" in \
        [m.text for m in model.mismatches]


@pytest.mark.parametrize("text", [
    "",
    "PARAM 2 2 2 8\nRST 0 0\n",
    "PARAM 2 2 2 8\nRST 0 0\nBOGUS 3 1\nEND 4\n",
    "PARAM 2 2 2 8\nRST 0 0\nRSP 3 0 0\nEND 4\n",
])
def test_bad_trace_fails(tmp_path, text):
    path = tmp_path / "trace.log"
    path.write_text(text)
    result = subprocess.run([sys.executable, CHECKER, str(path)], capture_output=True, text=True)
    assert result.returncode != 0
    assert "FAIL" in result.stdout
