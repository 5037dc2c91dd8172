# ============================================================================
# signoff.tcl : routed layout checks at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The reset net is buffered by now, so recovery and removal are timed
set sta_recovery_removal_checks_enabled 1

set report  $::env(REPORTS_DIR)/signoff.rpt
set summary $::env(REPORTS_DIR)/signoff.txt
set block   [ord::get_db_block]
set errors  {}

# OpenSTA returns about 1e30 for a figure it could not compute
proc figure { name value } {
  if { ![string is double -strict $value] || abs($value) > 1e20 } {
    lappend ::errors "$name has no value ($value)"
    return 0.0
  }
  return $value
}

set out [open $summary w]
puts $out [format "%-22s %s" design $::env(DESIGN_NICKNAME)]

# ============================================================================
# Size
# ============================================================================

# Fill, tap and end cells are left out so that the count matches synthesis
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type] ||
    [string match "ENDCAP*" $type] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
if { $cells == 0 } {
  lappend errors "the layout holds no cells"
}
puts $out [format "%-22s %d" cells $cells]
puts $out [format "%-22s %.1f" area_um2 $area]
puts $out [format "%-22s %d" macros $macros]

# ============================================================================
# Slack per corner
# ============================================================================

if { [llength $::env(CORNERS)] < 2 } {
  lappend errors "only the corners $::env(CORNERS) are defined"
}
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [figure "$corner $check slack" [sta::worst_slack $min_max -corner $corner]]
    puts $out [format "%-22s %.1f" "${check}_ps_$corner" $slack]
    if { $slack < 0 } {
      lappend errors "$check slack $slack ps at $corner"
    }
  }
}

# ============================================================================
# Reset release per corner
# ============================================================================

# OpenSTA times the reset release as recovery (max) and removal (min) checks
# at the asynchronous pins of the flops, in the path group asynchronous. A
# set or reset pin held by a tie cell carries no check, so every flop is
# counted once and must have at least one pin timed.
set reset_flops [dict create]
foreach pin [all_registers -async_pins] {
  dict set reset_flops [get_full_name [$pin instance]] 1
}
puts $out [format "%-22s %d" reset_flops [dict size $reset_flops]]

set async_group [sta::is_path_group_name asynchronous]
set path_limit [expr {[sta::endpoint_count] + 1}]
foreach corner $::env(CORNERS) {
  set pins {}
  foreach {check min_max} {recovery max removal min} {
    set ends {}
    if { $async_group } {
      foreach end [find_timing_paths -path_group asynchronous -path_delay $min_max \
        -corner $corner -sort_by_slack -endpoint_path_count 1 -group_path_count $path_limit] {
        if { [$end check_role] == $check } {
          lappend ends $end
        }
      }
    }
    if { [llength $ends] == 0 } {
      if { [dict size $reset_flops] > 0 } {
        lappend errors "no $check path at $corner"
      }
      puts $out [format "%-22s %s" "${check}_ps_$corner" none]
      continue
    }

    set timed [dict create]
    foreach end $ends {
      dict set timed [get_full_name [[$end pin] instance]] 1
      lappend pins [get_full_name [$end pin]]
    }
    set untimed {}
    foreach flop [dict keys $reset_flops] {
      if { ![dict exists $timed $flop] } {
        lappend untimed $flop
      }
    }
    if { [llength $untimed] > 0 } {
      lappend errors "[llength $untimed] flops have no $check check at $corner,\
        first [lindex $untimed 0]"
    }

    set slack [figure "$corner $check slack" [expr {[[lindex $ends 0] slack] * 1e12}]]
    puts $out [format "%-22s %.1f" "${check}_ps_$corner" $slack]
    if { $slack < 0 } {
      lappend errors "$check slack $slack ps at $corner"
    }
  }
  puts $out [format "%-22s %d" "reset_pins_$corner" [llength [lsort -unique $pins]]]
}

# ============================================================================
# Port delays
# ============================================================================

# Every port but the clock must carry an input or output delay. The check
# lists each port without one on its own indented line.
set ports_report $::env(REPORTS_DIR)/signoff_ports.txt
set ports_clean [check_setup -verbose -no_input_delay -no_output_delay > $ports_report]
set ports_missing 0
set file [open $ports_report r]
foreach line [split [read $file] "\n"] {
  if { [string match "  *" $line] } {
    incr ports_missing
  }
}
close $file
puts $out [format "%-22s %d" ports_without_delay $ports_missing]
if { $ports_missing > 0 || !$ports_clean } {
  lappend errors "$ports_missing ports have no input or output delay, see $ports_report"
}

# ============================================================================
# Routing
# ============================================================================

# Nets with two or more pins must carry a wire. Only supply nets are left
# out, because clock tree synthesis marks the nets it builds as clock nets.
set unrouted 0
foreach net [$block getNets] {
  if { [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out [format "%-22s %d" unrouted_nets $unrouted]
if { $unrouted > 0 } {
  lappend errors "$unrouted nets are not routed"
}

# The router's own count is the figure. Its report, where written, must
# agree, so a violation is not lost between the two.
set metrics $::env(LOG_DIR)/5_2_route.json
set metric detailedroute__route__drc_errors
set violations -1
if { [file exists $metrics] } {
  package require json
  set file [open $metrics r]
  set values [json::json2dict [read $file]]
  close $file
  if { [dict exists $values $metric] } {
    set violations [dict get $values $metric]
  }
}
if { ![string is integer -strict $violations] || $violations < 0 } {
  lappend errors "$metric is missing from $metrics"
  set violations 0
}

set drc $::env(REPORTS_DIR)/5_route_drc.rpt
set listed 0
if { [file exists $drc] } {
  set file [open $drc r]
  foreach line [split [read $file] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr listed
    }
  }
  close $file
}
puts $out [format "%-22s %d" drc_violations [expr {max($violations, $listed)}]]
if { $violations > 0 || $listed > 0 } {
  lappend errors "router DRC violations: $violations counted, $listed listed in $drc"
}

foreach error $errors {
  puts $out "error $error"
}
close $out

# ============================================================================
# Full paths
# ============================================================================

set rpt [open $report w]
close $rpt
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format full >> $report
  report_checks -path_delay min -corner $corner -group_path_count 5 -format full >> $report
}

puts "signoff: $summary $report"
foreach error $errors {
  puts "Error: $error"
}
if { [llength $errors] > 0 } {
  exit 1
}
