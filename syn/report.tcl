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
set cell_area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_masters} {
    incr physical_cells
    continue
  }
  dict incr cell_count [unit_of [$inst getName]]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set cell_area [expr {$cell_area / pow([[ord::get_db_block] getDbUnitsPerMicron], 2)}]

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
# OpenSTA gives each input delay a tag of its own, and seeding the tags of one
# clock takes time that grows with the square of their number. A unit run can
# have 90,000 input ports, so the inputs are timed in batches. The first pass
# removes every input delay and times the paths from flip-flops. The second
# pass cuts every path launched by core_clock and applies the SDC's own delays
# to one batch at a time, each batch on a virtual clock of its own with the
# period and edges of core_clock.
set input_batch 1000

# Worst slack per endpoint over both passes, and the worst paths of each kind
set endpoint_slack [dict create]
set path_rows [dict create reg2reg {} to_port {} from_port {}]

proc collect_violators {} {
  foreach path_end [find_timing_paths -path_delay max -scenes WC -slack_max 0 \
                      -group_path_count 100000 -endpoint_path_count 1] {
    set endpoint [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    if {![dict exists $::endpoint_slack $endpoint] || $slack < [dict get $::endpoint_slack $endpoint]} {
      dict set ::endpoint_slack $endpoint $slack
    }
  }
}

proc collect_paths {kind group} {
  set worst none
  foreach path_end [find_timing_paths -path_delay max -scenes WC -path_group $group \
                      -group_path_count $::path_count -endpoint_path_count 1 -sort_by_slack] {
    set slack [get_property $path_end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
    dict lappend ::path_rows $kind [list $slack \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] \
      [path_units $path_end]]
  }
  return $worst
}

proc min_slack {first second} {
  if {$first eq "none"} {
    return $second
  }
  if {$second eq "none" || $first < $second} {
    return $first
  }
  return $second
}

proc slack_text {slack} {
  if {$slack eq "none"} {
    return none
  }
  return [format %.1f $slack]
}

# Input delays as applied by the SDC, which must be the same on every data port
proc sdc_input_delay {sdc_file edge} {
  set channel [open $sdc_file]
  set text [read $channel]
  close $channel
  set delays {}
  foreach {line value} [regexp -all -inline -line \
      "^set_input_delay (\[0-9.\]+) -clock \\\[get_clocks \\{core_clock\\}\\\] -$edge " $text] {
    lappend delays $value
  }
  set delays [lsort -unique -real $delays]
  if {[llength $delays] != 1} {
    error "expected one -$edge input delay on core_clock in $sdc_file, found [llength $delays]"
  }
  return [lindex $delays 0]
}

# Period and edges of core_clock as the SDC creates it
proc sdc_clock_edges {sdc_file} {
  set channel [open $sdc_file]
  set text [read $channel]
  close $channel
  if {![regexp -line {^create_clock -name core_clock -period ([0-9.]+)(?: -waveform \{([0-9. ]+)\})? } \
          $text -> period waveform]} {
    error "no create_clock for core_clock in $sdc_file"
  }
  if {$waveform eq ""} {
    set waveform [list 0 [expr {$period / 2.0}]]
  }
  return [list -period $period -waveform $waveform]
}

# -----------------------------------------------------------------------------
# Reset at the slow corner
# -----------------------------------------------------------------------------
# Before placement the port net of rst_ni has no wire and no buffer, and the
# port drives it ideally. Its paths are timed with an extra input delay that
# stands for the buffered net of layout: a tree of the buffer and fanout that
# reset_tree.py derives from the slow-corner Liberty, with as many stages as
# reaching every load of the port net takes, and a wire repeated with the same
# buffer. The port's slew is that of a tree stage. The logic after the port
# net, with the buffers that synthesis put in, is timed as synthesized.
#
# The wire runs 1.5 sides of a square core at the flow's utilization. The port
# is taken at the middle of one edge, so the farthest corner is one side across
# and half a side along.
set script_dir      [file dirname [file normalize [info script]]]
set reset_wire_span 1.5

proc reset_tree {} {
  if {[info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne ""} {
    set rc_file $::env(LAYER_PARASITICS_FILE)
  } else {
    set rc_file $::env(PLATFORM_DIR)/setRC.tcl
  }
  set figures [dict create]
  foreach line [split [exec python3 $::script_dir/reset_tree.py --rc $rc_file \
                         --dont-use $::env(DONT_USE_CELLS) {*}$::env(WC_LIB_FILES)] "\n"] {
    if {[llength $line] != 2} {
      error "reset_tree.py: unparsed line '$line'"
    }
    dict set figures {*}$line
  }
  foreach key {buffer fanout stage_delay stage_slew segment wire_delay} {
    if {![dict exists $figures $key]} {
      error "reset_tree.py gave no $key"
    }
  }
  return $figures
}

proc time_reset {input_max_delay path_report} {
  set tree [reset_tree]
  set fanout [dict get $tree fanout]
  set reset_port [get_ports rst_ni]
  set loads [llength [[[[ord::get_db_block] findBTerm rst_ni] getNet] getITerms]]

  set stages 0
  for {set reach 1} {$reach < $loads} {set reach [expr {$reach * $fanout}]} {
    incr stages
  }
  set core_side [expr {sqrt($::cell_area / ($::env(CORE_UTILIZATION) / 100.0))}]
  set wire [expr {$::reset_wire_span * $core_side}]
  set estimate [expr {$stages * [dict get $tree stage_delay] + $wire * [dict get $tree wire_delay]}]

  say ""
  say [format "reset tree %s, fanout %d per stage at %.1f ps and %.1f ps slew, wire at %.3f ps/um (repeated every %d um)" \
         [dict get $tree buffer] $fanout [dict get $tree stage_delay] [dict get $tree stage_slew] \
         [dict get $tree wire_delay] [dict get $tree segment]]
  say [format "reset wire %.1f sides of a %.0f um core (%.0f um^2 of cells at %s %% utilization)" \
         $::reset_wire_span $core_side $::cell_area $::env(CORE_UTILIZATION)]

  set_input_delay -clock core_clock -max [expr {$input_max_delay + $estimate}] $reset_port
  set_input_transition [dict get $tree stage_slew] $reset_port

  file delete $path_report
  set rows {}
  foreach {class targets} [list "into flip-flops" [all_registers -data_pins] "to outputs" [all_outputs]] {
    set slack [worst_slack -path_delay max -scenes WC -from $reset_port -to $targets]
    lappend rows [list $class $loads $stages [expr {$stages * [dict get $tree stage_delay]}] \
                    $wire [expr {$wire * [dict get $tree wire_delay]}] $estimate $slack]
    if {$slack eq "none"} {
      if {$class eq "into flip-flops"} {
        fail "no path from rst_ni into a flip-flop"
      }
      continue
    }
    if {$slack < 0} {
      fail "rst_ni $class misses setup at WC by [format %.1f [expr {-$slack}]] ps with the reset tree estimate"
    }
    report_checks -path_delay max -scenes WC -from $reset_port -to $targets \
      -fields {fanout slew cap} -digits 1 >> $path_report
  }

  say ""
  say [format "%-16s %7s %7s %8s %8s %8s %9s %9s" "rst_ni at WC" loads stages "tree ps" "wire um" "wire ps" \
         "estimate" "slack ps"]
  foreach row $rows {
    say [format "%-16s %7d %7d %8.1f %8.0f %8.1f %9.1f %9s" {*}$row]
  }
  flush stdout
  flush $::summary
}

if {$stage eq "synth"} {
  set sdc_file $::env(RESULTS_DIR)/1_synth.sdc
  set input_max_delay [sdc_input_delay $sdc_file max]
  set input_min_delay [sdc_input_delay $sdc_file min]

  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne "rst_ni"} {
      lappend data_inputs $port
    }
  }
  unset_input_delay -clock core_clock $data_inputs
  puts "timing paths from flip-flops"

  time_reset $input_max_delay $path_report

  # rst_ni has been judged against its estimate above. Its paths are cut for
  # the rest of this report to keep them out of the path tables and the
  # failing endpoints, which hold the other launches only.
  set_false_path -from [get_ports rst_ni]

  # Paths from flip-flops
  group_path -name reg2reg -from [all_registers] -to [all_registers]
  collect_violators
  set worst_reg2reg [collect_paths reg2reg reg2reg]
  set worst_to_port [collect_paths to_port core_clock]
  report_checks -path_delay max -scenes WC -path_group reg2reg \
    -group_path_count $path_count -endpoint_path_count 1 \
    -fields {fanout} -digits 1 >> $path_report
  report_checks -path_delay max -scenes WC -path_group core_clock \
    -group_path_count $path_count -endpoint_path_count 1 \
    -fields {fanout} -digits 1 >> $path_report

  # Worst path from flip-flops into each unit's flip-flops
  set unit_pins [dict create]
  foreach pin [all_registers -data_pins] {
    dict lappend unit_pins [unit_of [get_full_name $pin]] $pin
  }
  set unit_slack [dict create]
  dict for {unit pins} $unit_pins {
    dict set unit_slack $unit [worst_slack -path_delay max -scenes WC -to $pins]
  }

  # Paths from inputs, a batch at a time
  set clock_edges [sdc_clock_edges $sdc_file]
  set input_clocks {}
  for {set first 0} {$first < [llength $data_inputs]} {incr first $input_batch} {
    set input_clock input_clock_[llength $input_clocks]
    create_clock -name $input_clock {*}$clock_edges
    lappend input_clocks $input_clock
  }
  set_false_path -from [get_clocks core_clock]
  set worst_from_port none
  set input_path_file ${path_report}.inputs
  set batches 0
  puts "timing paths from [llength $data_inputs] inputs in batches of $input_batch"
  foreach input_clock $input_clocks {
    set first [expr {$batches * $input_batch}]
    set batch [lrange $data_inputs $first [expr {$first + $input_batch - 1}]]
    set_input_delay -clock $input_clock -max $input_max_delay $batch
    set_input_delay -clock $input_clock -min $input_min_delay $batch
    collect_violators
    set batch_worst [collect_paths from_port core_clock]
    if {$batch_worst ne "none" && ($worst_from_port eq "none" || $batch_worst < $worst_from_port)} {
      set worst_from_port $batch_worst
      report_checks -path_delay max -scenes WC -path_group core_clock \
        -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 1 > $input_path_file
    }
    unset_input_delay -clock $input_clock $batch
    incr batches
    puts "input batch $batches of [llength $input_clocks], worst so far [slack_text $worst_from_port] ps"
  }
  if {[file exists $input_path_file]} {
    set channel [open $input_path_file]
    set input_report [read $channel]
    close $channel
    file delete $input_path_file
    set channel [open $path_report a]
    puts -nonewline $channel $input_report
    close $channel
  }

  set total_negative 0.0
  dict for {endpoint slack} $endpoint_slack {
    set total_negative [expr {$total_negative + $slack}]
  }
  set worst_all [min_slack [min_slack $worst_reg2reg $worst_to_port] $worst_from_port]

  say ""
  say "setup WC worst slack [slack_text $worst_all] ps"
  say "setup WC failing endpoints [dict size $endpoint_slack] total negative slack [format %.1f $total_negative] ps"
  say "setup WC register to register [slack_text $worst_reg2reg] ps"
  say "setup WC register to output [slack_text $worst_to_port] ps"
  say "setup WC from input [slack_text $worst_from_port] ps ([llength $data_inputs] inputs in $batches batches)"

  say ""
  say [format "%-18s %12s" unit "worst flop to flop"]
  dict for {unit slack} $unit_slack {
    say [format "%-18s %12s" $unit $slack]
  }

  foreach {kind title} {
    reg2reg   "register to register"
    to_port   "register to output"
    from_port "from an input"
  } {
    say ""
    say "worst setup paths $title at WC, one per endpoint"
    say [format "%8s  %-60s  %-60s  %s" slack start end units]
    set shown [dict create]
    foreach row [lsort -real -index 0 [dict get $path_rows $kind]] {
      lassign $row slack start end units
      if {[dict exists $shown $end] || [dict size $shown] >= $path_count} {
        continue
      }
      dict set shown $end 1
      say [format "%8.1f  %-60s  %-60s  %s" $slack $start $end $units]
    }
  }

  if {$worst_reg2reg eq "none" || $worst_from_port eq "none" || $worst_to_port eq "none"} {
    fail "a path kind has no constrained path after synthesis"
  }
  if {[dict size $endpoint_slack] > 0} {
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
