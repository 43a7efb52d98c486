# =============================================================================
# top_timing.tcl : top-level timing over the units' timing models
# =============================================================================

# Environment: RZ_LIBS (standard cells of the corner, then one model per
# unit), RZ_NETLIST, RZ_SDC, RZ_REPORT, RZ_UNITS (instance names) and RZ_TOP
# (top module, rz_top if unset).

set path_count 10
set summary    [open $::env(RZ_REPORT) w]

proc say {line} {
  puts $line
  puts $::summary $line
}

proc worst {paths} {
  set worst none
  foreach path_end $paths {
    set slack [get_property $path_end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq "none"} {
    return none
  }
  return [format %.1f $worst]
}

# Instance of a pin, or "port"
proc place_of {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  return [get_full_name [get_property $pin instance]]
}

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
foreach lib $::env(RZ_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RZ_NETLIST)
if {[info exists ::env(RZ_TOP)]} {
  link_design $::env(RZ_TOP)
} else {
  link_design rz_top
}
read_sdc $::env(RZ_SDC)

# The models hold the clock tree of their unit, and the top adds none
set_clock_latency -source 0 [all_clocks]

# -----------------------------------------------------------------------------
# Paths by their ends
# -----------------------------------------------------------------------------
set units   [get_cells $::env(RZ_UNITS)]
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

# A search frees the paths of the one before, so each result is read at once
set unit_paths [find_timing_paths -from $units -to $units -group_path_count $path_count \
                  -endpoint_path_count 1 -sort_by_slack]
set unit_worst [worst $unit_paths]
set unit_rows  {}
foreach path_end $unit_paths {
  set points [get_property $path_end points]
  set first  [get_full_name [get_property [lindex $points 0] pin]]
  set last   [get_full_name [get_property [lindex $points end] pin]]
  lappend unit_rows [format "  %8.1f  %s > %s" [get_property $path_end slack] $first $last]
}
set in_worst   [worst [find_timing_paths -from $inputs -to $units -group_path_count 1]]
set out_worst  [worst [find_timing_paths -from $units -to $outputs -group_path_count 1]]
set thru_worst [worst [find_timing_paths -from $inputs -to $outputs -group_path_count 1]]

say "Worst setup slack in ps at the corner of the models"
say [format "  %-28s %s" "unit to unit" $unit_worst]
say [format "  %-28s %s" "input port to unit" $in_worst]
say [format "  %-28s %s" "unit to output port" $out_worst]
say [format "  %-28s %s" "input port to output port" $thru_worst]

say ""
say "Worst unit-to-unit paths, from the launching unit's output pin to the capturing unit's input pin"
foreach row $unit_rows {
  say $row
}

close $summary
check_setup -verbose -unconstrained_endpoints > $::env(RZ_REPORT).checks
report_checks -path_delay max -group_path_count $path_count -format full_clock_expanded \
  -fields {capacitance slew fanout} -digits 1 > $::env(RZ_REPORT).paths
