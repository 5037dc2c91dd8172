# ============================================================================
# signoff.tcl : routed layout checks at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/signoff.rpt
set out [open $report w]
set failures 0

# ============================================================================
# Slack per corner
# ============================================================================

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -corner $corner]
    puts $out [format "%-4s %-6s worst slack %10.1f ps" $corner $check $slack]
    if { $slack < 0 } {
      incr failures
    }
  }
}

# ============================================================================
# Routing
# ============================================================================

# Signal nets with two or more pins must carry a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out [format "unrouted nets %d" $unrouted]
if { $unrouted > 0 } {
  incr failures
}

set violations 0
set drc $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc] } {
  set file [open $drc r]
  foreach line [split [read $file] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr violations
    }
  }
  close $file
}
puts $out [format "router drc violations %d" $violations]
if { $violations > 0 } {
  incr failures
}

close $out
report_checks -path_delay min_max -group_path_count 5 -format full >> $report

puts "signoff: $report"
if { $failures > 0 } {
  puts "Error: $failures layout check(s) failed"
  exit 1
}
