# =============================================================================
# keep_units.tcl : keep units and map each per-port module once
# =============================================================================

# -----------------------------------------------------------------------------
# Units of rz_top
# -----------------------------------------------------------------------------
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

# -----------------------------------------------------------------------------
# Per-port modules
# -----------------------------------------------------------------------------
# The slang front end elaborates one module for every instance, so the N
# instances of a per-port module would each be mapped on their own. Instances
# whose elaborated bodies are identical are pointed at one of them, and that
# module is kept as hierarchy, so it is mapped once. Bodies are compared as
# whole RTLIL text, with private names numbered within each module and the
# module name line removed. A module is listed after the modules it holds,
# so that their instances already point at one representative when its
# bodies are compared.
proc module_body {module} {
  set text [yosys tee -q -s result.string dump $module]
  regsub -line {^module .*$} $text {} text
  return $text
}

foreach base {
  rz_voq_row
  rz_sort_lane
  rz_greedy_lane
  rz_iter_tree
  rz_iter_select
  rz_rr_arbiter
} {
  set listing [yosys tee -q -s result.string select -list-mod "${base}\$*"]
  set modules {}
  foreach line [split $listing "\n"] {
    if {[string match "${base}\$*" $line]} {
      lappend modules $line
    }
  }
  if {[llength $modules] == 0} {
    continue
  }
  yosys rename -enumerate "${base}\$*"
  set modules [lsort -dictionary $modules]
  set kept {}
  foreach module $modules {
    set body [module_body $module]
    set match ""
    foreach {representative representative_body} $kept {
      if {$representative_body eq $body} {
        set match $representative
        break
      }
    }
    if {$match eq ""} {
      lappend kept $module $body
    } else {
      chtype -map $module $match
    }
  }
  foreach {representative representative_body} $kept {
    setattr -mod -set keep_hierarchy 1 $representative
  }
  puts "keep_units: $base, [llength $modules] instances, [expr {[llength $kept] / 2}] mapped"
}

hierarchy -top $::env(DESIGN_NAME)
