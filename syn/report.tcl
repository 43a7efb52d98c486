# =============================================================================
# report.tcl : unit sizes, timing and routing figures of one run
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage       $::env(RZ_STAGE)
set path_count  10
set corners     $::env(CORNERS)
set summary     [open $::env(REPORTS_DIR)/rz_${stage}.txt w]
set path_report $::env(REPORTS_DIR)/rz_${stage}_paths.txt
set failures    {}

proc say {line} {
  puts $line
  puts $::summary $line
}

proc unit_of {name} {
  if {[regexp {^(u_[a-z_]+)/} $name -> unit]} {
    return $unit
  }
  return $::env(DESIGN_NAME)
}

# Units a path passes through, in order, with ports shown as "port"
proc path_units {path_end} {
  set units {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if {[get_property $pin is_port]} {
      set unit port
    } else {
      set unit [unit_of $name]
    }
    if {$unit ne [lindex $units end]} {
      lappend units $unit
    }
  }
  return [join $units " > "]
}

# Worst slack over every path group, or "none" when nothing is constrained
proc worst_slack {args} {
  set worst none
  foreach path_end [find_timing_paths {*}$args -group_path_count 1] {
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

proc fail {message} {
  lappend ::failures $message
}

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} elseif {$stage eq "grt"} {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  global_route {*}$::env(GLOBAL_ROUTE_ARGS)
  estimate_parasitics -global_routing
} elseif {$stage eq "finish"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
} else {
  error "RZ_STAGE must be synth, grt or finish"
}

say "design $::env(DESIGN_NICKNAME) stage $stage"

# -----------------------------------------------------------------------------
# Cells and flip-flops per unit
# -----------------------------------------------------------------------------
set cell_count [dict create]
set flop_count [dict create]
if {$::env(DESIGN_NAME) eq "rz_top"} {
  foreach unit {u_voq_state u_weight_sorter u_greedy_matcher u_iter_matcher
                u_async_engine u_reconfig_seq u_regs} {
    dict set cell_count $unit 0
    dict set flop_count $unit 0
  }
}

set physical_masters [find_physical_only_masters]
set physical_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] in $physical_masters} {
    incr physical_cells
    continue
  }
  dict incr cell_count [unit_of [$inst getName]]
}

set registers [all_registers -cells]
foreach register $registers {
  dict incr flop_count [unit_of [get_full_name $register]]
}

say ""
say [format "%-18s %10s %10s" unit cells flops]
set total_cells 0
set total_flops 0
dict for {unit cells} $cell_count {
  set flops [expr {[dict exists $flop_count $unit] ? [dict get $flop_count $unit] : 0}]
  say [format "%-18s %10d %10d" $unit $cells $flops]
  incr total_cells $cells
  incr total_flops $flops
}
say [format "%-18s %10d %10d" total $total_cells $total_flops]
if {$total_cells + $physical_cells != [llength [[ord::get_db_block] getInsts]]} {
  fail "cells counted per unit do not add up to the instance count"
}
if {$physical_cells > 0} {
  say "physical-only cells (taps, fill, decap) $physical_cells"
}

# -----------------------------------------------------------------------------
# Inferred memories
# -----------------------------------------------------------------------------
# Every array is meant to stay in flip-flops, so any memory that synthesis
# inferred is named here.
if {$stage eq "synth"} {
  set netlist_channel [open $::env(RESULTS_DIR)/mem.json]
  set netlist_json [read $netlist_channel]
  close $netlist_channel
  set memories [regexp -all -inline \
    {"([^"]+)": \{\s*"hide_name": [01],\s*"type": "\$mem(?:_v2)?"} $netlist_json]
  say ""
  say "inferred memories [expr {[llength $memories] / 2}]"
  foreach {match name} $memories {
    say "  memory $name"
  }
}

# -----------------------------------------------------------------------------
# Synthesis timing at the slow corner
# -----------------------------------------------------------------------------
# The reset net is unbuffered before placement, so its worst slack is given on
# its own line and its paths are then cut for the rest of this report only. The
# SDC keeps them, and layout times them like any other input.
if {$stage eq "synth"} {
  set reset_port [get_ports rst_ni]
  set reset_slack [worst_slack -path_delay max -scenes WC -from $reset_port]
  set_false_path -from $reset_port

  group_path -name reg2reg -from [all_registers] -to [all_registers]
  group_path -name in2reg -from [all_inputs] -to [all_registers]
  group_path -name reg2out -from [all_registers] -to [all_outputs]
  group_path -name in2out -from [all_inputs] -to [all_outputs]

  set violators [find_timing_paths -path_delay max -scenes WC -slack_max 0 \
                   -group_path_count 100000 -endpoint_path_count 1]
  set total_negative 0.0
  foreach path_end $violators {
    set total_negative [expr {$total_negative + [get_property $path_end slack]}]
  }

  say ""
  say "setup WC worst slack [worst_slack -path_delay max -scenes WC] ps"
  say "setup WC failing endpoints [llength $violators] total negative slack [format %.1f $total_negative] ps"
  say "setup WC from rst_ni (unbuffered) $reset_slack ps"

  # Worst path into each unit's flip-flops
  set unit_pins [dict create]
  foreach pin [all_registers -data_pins] {
    dict lappend unit_pins [unit_of [get_full_name $pin]] $pin
  }
  say ""
  say [format "%-18s %12s" unit "worst to flops"]
  dict for {unit pins} $unit_pins {
    say [format "%-18s %12s" $unit [worst_slack -path_delay max -scenes WC -to $pins]]
  }

  file delete $path_report
  foreach group {reg2reg in2reg reg2out in2out} {
    say ""
    say "worst $group setup paths at WC, one per endpoint"
    say [format "%8s  %-60s  %-60s  %s" slack start end units]
    set worst_paths [find_timing_paths -path_delay max -scenes WC -path_group $group \
                       -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $worst_paths {
      say [format "%8.1f  %-60s  %-60s  %s" \
        [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]] \
        [path_units $path_end]]
    }
    report_checks -path_delay max -scenes WC -path_group $group \
      -group_path_count $path_count -endpoint_path_count 1 \
      -fields {fanout} -digits 1 >> $path_report
  }

  if {[llength $violators] > 0} {
    fail "setup not met at WC after synthesis"
  }
}

# -----------------------------------------------------------------------------
# Layout: routing and timing at both corners
# -----------------------------------------------------------------------------
if {$stage eq "finish"} {
  set routed 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] ne "NULL"} {
      incr routed
    } else {
      incr unrouted
    }
  }

  set metrics_file $::env(LOG_DIR)/5_2_route.json
  set drc_count unknown
  if {[file exists $metrics_file]} {
    set metrics_channel [open $metrics_file]
    set metrics [read $metrics_channel]
    close $metrics_channel
    regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $metrics -> drc_count
  }

  say ""
  say "routed nets $routed unrouted nets $unrouted"
  say "router DRC violations $drc_count"
  if {$unrouted > 0} {
    fail "$unrouted nets are not routed"
  }
  if {![string is integer -strict $drc_count]} {
    fail "router DRC count not found in $metrics_file"
  } elseif {$drc_count > 0} {
    fail "router DRC violations remain"
  }
}

if {$stage eq "grt"} {
  fail "stopped after global routing, so routed nets and router DRC are not checked"
}

if {$stage in {grt finish}} {
  say ""
  file delete $path_report
  foreach corner $corners {
    set setup [worst_slack -path_delay max -scenes $corner]
    set hold [worst_slack -path_delay min -scenes $corner]
    say "$corner worst setup slack $setup ps, worst hold slack $hold ps"
    foreach {check slack} [list setup $setup hold $hold] {
      if {![string is double -strict $slack]} {
        fail "no constrained $check path at $corner"
      } elseif {$slack < 0} {
        fail "$check not met at $corner"
      }
    }
    report_checks -path_delay max -scenes $corner -fields {fanout} -digits 1 >> $path_report
    report_checks -path_delay min -scenes $corner -fields {fanout} -digits 1 >> $path_report
  }
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
say ""
foreach message $failures {
  say "FAIL: $message"
}
if {[llength $failures] == 0} {
  say "PASS: $stage checks met"
}
close $summary

if {[llength $failures] > 0} {
  exit 1
}
