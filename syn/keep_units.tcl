# =============================================================================
# keep_units.tcl : keep every scheduler unit as its own module
# =============================================================================

# Units below the flow's keep size would be flattened into rz_top, and their
# cells could then no longer be counted per unit.
if {$::env(DESIGN_NAME) eq "rz_top"} {
  foreach unit {
    rz_voq_state
    rz_weight_sorter
    rz_greedy_matcher
    rz_iter_matcher
    rz_async_engine
    rz_reconfig_seq
    rz_regs
  } {
    setattr -mod -set keep_hierarchy 1 "${unit}\$*"
  }
}
