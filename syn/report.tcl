# Timing summary of a synthesized netlist, or sign-off checks of a routed block
source $::env(SCRIPTS_DIR)/load.tcl

set routed [file exists $::env(RESULTS_DIR)/6_final.odb]
if { $routed } {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
} else {
  load_design 1_synth.odb 1_synth.sdc
  # rst_ni also gates ready outputs and next-state logic, and its net stays
  # unbuffered until placement, so paths from it are left out of synthesis
  # timing. The routed checks include them.
  set_false_path -from [get_ports rst_ni]
}

set report [open $::env(REPORT_FILE) w]
proc say { {text ""} } {
  puts $::report $text
  puts $text
}

# Flattened submodules keep their path with dots, kept ones with slashes
proc unit_of_instance { name } {
  set path [split $name /.]
  if { $::env(DESIGN_NAME) == "mvu_top" && $::env(SYNTH_HIERARCHICAL) && [llength $path] > 1 } {
    return [lindex $path 0]
  }
  return $::env(DESIGN_NAME)
}

# Part of a unit an instance belongs to: the kept submodule below the
# unit, or the unit's own logic
proc part_of_instance { name } {
  set path [split $name /]
  if { $::env(DESIGN_NAME) == "mvu_top" } {
    set path [lrange $path 1 end]
  }
  if { [llength $path] < 2 } {
    return "(own logic)"
  }
  set part [lindex $path 0]
  regsub -all {\\?\[[0-9]+\\?\]} $part {[*]} part
  return $part
}

proc unit_of { pin } {
  set name [get_full_name $pin]
  if { [string first / $name] < 0 } {
    return port
  }
  return [unit_of_instance [file dirname $name]]
}

# Register name without bit indices or the flop suffix
proc register_of { pin } {
  set name [get_full_name $pin]
  regsub {/[A-Z]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc ps { seconds } {
  return [format %.0f [expr { $seconds * 1e12 }]]
}

set state [expr { $routed ? "routed" : "synthesized" }]
say "$::env(DESIGN_NAME) $state, core_clock period [format %.0f [get_property [get_clocks core_clock] period]] ps"
say

# Cells and area per unit
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells [dict create]
set part_cells [dict create]
set area [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  set unit [unit_of_instance [$inst getName]]
  set size [expr { double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
  dict incr cells $unit
  dict incr part_cells [list $unit [part_of_instance [$inst getName]]]
  if { ![dict exists $area $unit] } {
    dict set area $unit 0.0
  }
  dict set area $unit [expr { [dict get $area $unit] + $size }]
}

say [format "%-14s %8s %11s" unit cells "area (um2)"]
set total_cells 0
set total_area 0.0
foreach unit [lsort [dict keys $cells]] {
  say [format "%-14s %8d %11.1f" $unit [dict get $cells $unit] [dict get $area $unit]]
  incr total_cells [dict get $cells $unit]
  set total_area [expr { $total_area + [dict get $area $unit] }]
}
say [format "%-14s %8d %11.1f" total $total_cells $total_area]
say

# What dominates each unit: its eight largest parts
say "Largest parts of each unit (cells)"
say
foreach unit [lsort [dict keys $cells]] {
  set parts {}
  dict for {key count} $part_cells {
    if { [lindex $key 0] == $unit } {
      lappend parts [list [lindex $key 1] $count]
    }
  }
  foreach entry [lrange [lsort -integer -decreasing -index 1 $parts] 0 7] {
    say [format "%-14s %8d  %s" $unit [lindex $entry 1] [lindex $entry 0]]
  }
}
say

# Setup at the slow corner, worst path to every endpoint. A corner is a scene
# in this OpenSTA, and -corner is only kept as an alias of -scenes.
set ends [find_timing_paths -path_delay max -scenes WC \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
set unit_worst [dict create]
set unit_failing [dict create]
set seen [dict create]
set worst_paths {}
foreach path_end $ends {
  set slack [$path_end slack]
  set end_pin [$path_end pin]
  set end_unit [unit_of $end_pin]
  if { ![dict exists $unit_worst $end_unit] } {
    dict set unit_worst $end_unit $path_end
    dict set unit_failing $end_unit 0
  }
  if { $slack < 0 } {
    dict incr unit_failing $end_unit
  }
  if { [llength $worst_paths] < 10 } {
    set start_pin [[[$path_end path] start_path] pin]
    set key "[register_of $start_pin] [register_of $end_pin]"
    if { ![dict exists $seen $key] } {
      dict set seen $key 1
      lappend worst_paths [list $slack $start_pin $end_pin]
    }
  }
}

say "Setup at WC ([llength $ends] endpoints)"
say
say [format "%-12s %8s %8s  %s" unit "slack" failing "worst path"]
foreach unit [lsort [dict keys $unit_worst]] {
  set path_end [dict get $unit_worst $unit]
  set start_pin [[[$path_end path] start_path] pin]
  say [format "%-12s %8s %8d  %s -> %s" $unit [ps [$path_end slack]] \
    [dict get $unit_failing $unit] [get_full_name $start_pin] \
    [get_full_name [$path_end pin]]]
}
say

say "Ten worst paths, one per pair of registers"
say
say [format "%8s  %-12s %-12s %s" "slack" "from unit" "to unit" "path"]
foreach entry $worst_paths {
  lassign $entry slack start_pin end_pin
  say [format "%8s  %-12s %-12s %s -> %s" [ps $slack] [unit_of $start_pin] \
    [unit_of $end_pin] [get_full_name $start_pin] [get_full_name $end_pin]]
}
say

# Sign-off checks of a routed block
set failed 0
if { $routed } {
  set drc_file [open $::env(REPORTS_DIR)/5_route_drc.rpt]
  set drc_text [read $drc_file]
  close $drc_file
  set drc_count [regexp -all {violation type} $drc_text]
  say "Router DRC violations: $drc_count"
  if { $drc_count > 0 } {
    set failed 1
  }

  # A report with text but no violation entry is in a format we do not read
  if { $drc_count == 0 && [string trim $drc_text] != "" } {
    say "Router DRC report unparsed"
    set failed 1
  }

  # Signal nets with two or more pins and no wire
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  say "Unrouted nets: $unrouted"
  if { $unrouted > 0 } {
    set failed 1
  }
  foreach corner $::env(CORNERS) {
    set setup [worst_slack -scene $corner -max]
    set hold [worst_slack -scene $corner -min]
    say [format "Corner %s: worst setup slack %.1f ps, worst hold slack %.1f ps" \
      $corner $setup $hold]
    if { $setup < 0 || $hold < 0 } {
      set failed 1
    }
  }
  say [expr { $failed ? "FAILED" : "PASSED" }]
  say
}

# Worst paths in full: setup at the slow corner, and hold at the fast one
# once the clock tree is there
close $report
report_checks -path_delay max -scenes WC -fields {fanout} -digits 0 >> $::env(REPORT_FILE)
if { $routed } {
  report_checks -path_delay min -scenes BC -fields {fanout} -digits 0 >> $::env(REPORT_FILE)
}

exit $failed
