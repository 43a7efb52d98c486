# =============================================================================
# lc_top.sby : line-card manager cells, counts, pause and reports
# =============================================================================
# pause is a full proof by k-induction, whose depth is the induction length in
# cycles. cells, counts and report are bounded checks from reset, whose depth
# is the trace length in cycles.

[tasks]
cells
counts
pause
report

[options]
cells: mode bmc
counts: mode bmc
pause: mode prove
report: mode bmc
timeout 480
cells: depth 20
counts: depth 20
pause: depth 2
report: depth 20

[engines]
cells: abc bmc3
counts: abc bmc3
pause: smtbmc yices
report: smtbmc yices

[script]
cells: read_slang -D FORMAL -D CHECK_CELLS -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
counts: read_slang -D FORMAL -D CHECK_COUNTS -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
pause: read_slang -D FORMAL -D CHECK_PAUSE -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
report: read_slang -D FORMAL -D CHECK_REPORT -f rtl/rz_lc_formal.f rz_lc_top_formal.sv --top rz_lc_top_formal
prep

[files]
rtl ../../rtl
rz_lc_top_formal.sv
