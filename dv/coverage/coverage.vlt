// =============================================================================
// coverage.vlt : Verilator coverage scope for the test builds
// =============================================================================

`verilator_config

// Testbench and checker code is not taped out, so it gets no line or branch
// points. Cover properties in the checkers still count as user points.
coverage_off -file "dv/*"
coverage_off -file "rtl/assert/*"
