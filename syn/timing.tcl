# ============================================================================
# timing.tcl : size and setup timing of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are left out because the reset net is not buffered
# before placement. Only data pins and outputs are timed here.
set sta_recovery_removal_checks_enabled 0

set report  $::env(REPORTS_DIR)/synth_timing.rpt
set summary $::env(REPORTS_DIR)/synth_paths.txt
set top     $::env(DESIGN_NAME)
set errors  {}

# OpenSTA returns about 1e30 for a figure it could not compute
proc figure { name value } {
  if { ![string is double -strict $value] || abs($value) > 1e20 } {
    lappend ::errors "$name has no value ($value)"
    return 0.0
  }
  return $value
}

# ============================================================================
# Path helpers
# ============================================================================

# Register bit to register name: drop the cell suffix and the bit index
proc register_name { pin } {
  set name [get_full_name $pin]
  regsub {/[^/]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

# Cells along a path in launch order, one entry per instance
proc path_cells { path } {
  set cells {}
  set last ""
  foreach pin [lreverse [$path pins]] {
    set cell [$pin instance]
    if { $cell == "NULL" || [get_full_name $cell] == "" } {
      continue
    }
    set name [get_full_name $cell]
    if { $name == $last } {
      continue
    }
    set last $name
    regsub {_ASAP7_75t_[A-Z]+$} [get_property $cell ref_name] {} kind
    lappend cells $kind
  }
  return $cells
}

# ============================================================================
# Units
# ============================================================================

# A unit is an instance of the top named u_<unit>, as chf_top names them.
# Its cells keep the instance as the first part of their path, also where
# the keep size dissolves the unit module itself. Logic outside the units
# and the ports count as the top, and a unit run counts as one unit.
set block    [ord::get_db_block]
set expected $::env(CHF_UNITS)
set unit_of  [dict create]
if { [lsearch -exact $expected $top] < 0 } {
  foreach unit $expected {
    regsub {^chf_} $unit {u_} instance
    dict set unit_of $instance $unit
  }
}

proc unit_of_name { name } {
  set first [lindex [split $name /.] 0]
  if { [dict exists $::unit_of $first] } {
    return [dict get $::unit_of $first]
  }
  return $::top
}

set units [lsort -unique [concat $top [dict values $unit_of]]]
foreach unit $units {
  dict set unit_cells $unit 0
  dict set unit_area $unit 0.0
}

# ============================================================================
# Size
# ============================================================================

set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set unit [unit_of_name [$inst getName]]
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr {$area + $inst_area}]
  dict incr unit_cells $unit
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $inst_area}]
}
if { $cells == 0 } {
  lappend errors "the netlist holds no cells"
}

# ============================================================================
# Slack
# ============================================================================

set period [figure "clock period" [get_property [get_clocks clk] period]]
set wns [figure "worst slack" [sta::worst_slack -max]]
set tns [figure "total negative slack" [sta::total_negative_slack -max]]

# One path per endpoint, worst first, so the first path of a unit is its worst
set ends [find_timing_paths -path_delay max -sort_by_slack -endpoint_path_count 1 \
  -group_path_count [expr {[sta::endpoint_count] + 1}]]

set worst [dict create]
foreach end $ends {
  set unit [unit_of_name [get_full_name [get_property $end endpoint]]]
  if { ![dict exists $worst $unit] } {
    dict set worst $unit $end
  }
}

# ============================================================================
# Summary
# ============================================================================

set out [open $summary w]
puts $out [format "design      %s" $top]
puts $out [format "corner      %s" $::env(CORNER)]
puts $out [format "clock_ps    %.1f" $period]
puts $out [format "cells       %d" $cells]
puts $out [format "area_um2    %.1f" $area]
puts $out [format "macros      %d" $macros]
puts $out [format "wns_ps      %.1f" $wns]
puts $out [format "tns_ps      %.1f" $tns]
puts $out ""

# Worst path of every unit
puts $out [format "%-12s %9s %9s %12s  %s" unit slack_ps cells area_um2 "worst path"]
foreach unit $units {
  if { ![dict exists $worst $unit] } {
    puts $out [format "%-12s %9s %9d %12.1f  no timed path" $unit - \
      [dict get $unit_cells $unit] [dict get $unit_area $unit]]
    continue
  }
  set end [dict get $worst $unit]
  set slack [figure "$unit slack" [expr {[$end slack] * 1e12}]]
  set start [register_name [get_property $end startpoint]]
  set finish [register_name [get_property $end endpoint]]
  set path_list [path_cells [$end path]]
  puts $out [format "%-12s %9.1f %9d %12.1f  %s -> %s" $unit $slack \
    [dict get $unit_cells $unit] [dict get $unit_area $unit] $start $finish]
  puts $out [format "%-12s %9s %9s %12s  %d cells: %s" "" "" "" "" \
    [llength $path_list] [join $path_list " "]]
}
puts $out ""

# Expected units, so that a lost hierarchy level fails the run
foreach unit $expected {
  if { ![dict exists $worst $unit] } {
    lappend errors "$unit is missing from the unit table"
  }
}

# Worst path of every pair of start and end registers
set seen [dict create]
set listed 0
foreach end $ends {
  set start [register_name [get_property $end startpoint]]
  set finish [register_name [get_property $end endpoint]]
  set key "$start $finish"
  if { [dict exists $seen $key] } {
    continue
  }
  dict set seen $key 1
  set path_list [path_cells [$end path]]
  puts $out [format "%9.1f  %s -> %s" [expr {[$end slack] * 1e12}] $start $finish]
  puts $out [format "           %d cells: %s" [llength $path_list] [join $path_list " "]]
  incr listed
  if { $listed >= 30 } {
    break
  }
}
close $out

# ============================================================================
# Full paths
# ============================================================================

report_worst_slack -max > $report
report_tns >> $report
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -format full >> $report

puts [format "%s: %d cells, %.1f um2, %d macros, worst setup slack %.1f ps, total %.1f ps at %s" \
  $top $cells $area $macros $wns $tns $::env(CORNER)]
puts "reports: $summary $report"

# ============================================================================
# Checks
# ============================================================================

if { $wns < 0 } {
  lappend errors "$top misses the clock at $::env(CORNER)"
}
foreach error $errors {
  puts "Error: $error"
}
if { [llength $errors] > 0 } {
  exit 1
}
