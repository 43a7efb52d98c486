# =============================================================================
# lc_top.sby : line-card manager cells, counts, pause and reports
# =============================================================================
# cells, counts, pause and report_turnover are full proofs by k-induction,
# whose depth is the induction length in cycles. report is a bounded check
# from reset, whose depth is the trace length in cycles. report_turnover
# proves the bound of report in every reachable state, so also in the 42
# cycles of the turnover cover trace, in which every one of the eight cells
# is allocated, dequeued and freed twice. The cover is reached in step 41
# and, as one search from step 0 showed, in no earlier step of its setting,
# so its run checks step 41 only.
#
# cells, counts and report_turnover cut the configuration and the flush
# command to free values. cells and counts also cut the grant push, cells and
# report_turnover the region tests of the admission decision, counts the
# reservation test and report_turnover the head stamp values. Every cut
# signal can then take any value in every cycle, which includes every value
# that the design drives, so a property proved with the cuts holds for the
# design. pause, report and the cover use the design uncut.

[tasks]
cells
counts
pause
report
report_turnover
turnover

[options]
cells: mode prove
counts: mode prove
pause: mode prove
report: mode bmc
report_turnover: mode prove
turnover: mode cover
~report_turnover: timeout 480
report_turnover: timeout 1800
cells: depth 1
counts: depth 1
pause: depth 2
report: depth 20
report_turnover: depth 18
turnover: depth 42
turnover: skip 41
turnover: vcd_sim on

[engines]
cells: smtbmc bitwuzla
counts: smtbmc bitwuzla
pause: smtbmc yices
report: smtbmc yices
report_turnover: smtbmc bitwuzla
turnover: smtbmc bitwuzla

[script]
cells: read_slang -D FORMAL -D CHECK_CELLS -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
counts: read_slang -D FORMAL -D CHECK_COUNTS -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
pause: read_slang -D FORMAL -D CHECK_PAUSE -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
report: read_slang -D FORMAL -D CHECK_REPORT -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
report_turnover: read_slang -D FORMAL -D CHECK_REPORT -D REPORT_PROOF -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
turnover: read_slang -D FORMAL -D COVER_TURNOVER -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
prep
cells: cutpoint w:u_dut.grant_bus.push w:u_dut.cfg_bus.settle w:u_dut.cfg_bus.enable w:u_dut.cfg_bus.class_ctrl
cells: cutpoint w:u_dut.cfg_bus.min_cells w:u_dut.cfg_bus.headroom w:u_dut.cfg_bus.shared_size w:u_dut.cfg_bus.xon_delta
cells: cutpoint w:u_dut.flush_bus.start w:u_dut.flush_bus.out_index w:u_dut.flush_bus.class_index w:u_dut.flush_bus.all
cells: cutpoint w:u_dut.u_admit.min_open w:u_dut.u_admit.shared_open w:u_dut.u_admit.headroom_open
cells: memory_map
counts: cutpoint w:u_dut.grant_bus.push w:u_dut.cfg_bus.settle w:u_dut.cfg_bus.enable w:u_dut.cfg_bus.class_ctrl
counts: cutpoint w:u_dut.cfg_bus.min_cells w:u_dut.cfg_bus.headroom w:u_dut.cfg_bus.shared_size w:u_dut.cfg_bus.xon_delta
counts: cutpoint w:u_dut.flush_bus.start w:u_dut.flush_bus.out_index w:u_dut.flush_bus.class_index w:u_dut.flush_bus.all
counts: cutpoint w:u_dut.u_admit.reserve_clear
counts: memory_map
report_turnover: cutpoint w:u_dut.cfg_bus.settle w:u_dut.cfg_bus.enable w:u_dut.cfg_bus.class_ctrl
report_turnover: cutpoint w:u_dut.cfg_bus.min_cells w:u_dut.cfg_bus.headroom w:u_dut.cfg_bus.shared_size w:u_dut.cfg_bus.xon_delta
report_turnover: cutpoint w:u_dut.flush_bus.start w:u_dut.flush_bus.out_index w:u_dut.flush_bus.class_index w:u_dut.flush_bus.all
report_turnover: cutpoint w:u_dut.u_admit.min_open w:u_dut.u_admit.shared_open w:u_dut.u_admit.headroom_open
report_turnover: cutpoint w:u_dut.qstat_bus.stamp_class
turnover: memory_map
opt_clean

[files]
rtl ../../rtl
rz_lc_top_formal.sv
