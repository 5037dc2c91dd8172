# ============================================================================
# timing.tcl : setup timing of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are left out because the reset net is not buffered
# before placement. Only data pins and outputs are timed here.
set sta_recovery_removal_checks_enabled 0

set report  $::env(REPORTS_DIR)/synth_timing.rpt
set summary $::env(REPORTS_DIR)/synth_paths.txt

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
# Summary
# ============================================================================

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]

set out [open $summary w]
puts $out [format "design      %s" $::env(DESIGN_NAME)]
puts $out [format "corner      %s" $::env(CORNER)]
puts $out [format "wns_ps      %.1f" $wns]
puts $out [format "tns_ps      %.1f" $tns]
puts $out ""

# Worst path of every pair of start and end registers
set seen [dict create]
set ends [find_timing_paths -path_delay max -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]
set listed 0
foreach end $ends {
  set path [$end path]
  set start [register_name [get_property $end startpoint]]
  set finish [register_name [get_property $end endpoint]]
  set key "$start $finish"
  if { [dict exists $seen $key] } {
    continue
  }
  dict set seen $key 1
  set cells [path_cells $path]
  puts $out [format "%9.1f  %s -> %s" [expr {[$end slack] * 1e12}] $start $finish]
  puts $out [format "           %d cells: %s" [llength $cells] [join $cells " "]]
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

puts [format "%s: worst setup slack %.1f ps, total %.1f ps at %s" \
  $::env(DESIGN_NAME) $wns $tns $::env(CORNER)]
puts "reports: $summary $report"

if { $wns < 0 } {
  puts "Error: $::env(DESIGN_NAME) misses the clock at $::env(CORNER)"
  exit 1
}
