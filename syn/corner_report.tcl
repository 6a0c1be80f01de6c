# ============================================================================
# corner_report.tcl : per-corner slack and wiring of the routed unit
# ============================================================================
# Runs after the final report. The flow reports the worst slack over both
# corners together, while the unit's pass needs each corner on its own.

set corner_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete $corner_file

# Area and cells
puts "corner report to $corner_file"
report_design_area > $corner_file
report_cell_usage >> $corner_file

# Slack per corner
foreach corner $::env(CORNERS) {
  set setup [format %.1f [worst_slack -max -corner $corner]]
  set hold  [format %.1f [worst_slack -min -corner $corner]]
  set handle [open $corner_file a]
  puts $handle "corner $corner setup $setup"
  puts $handle "corner $corner hold $hold"
  close $handle
}

# Worst paths per corner
foreach corner $::env(CORNERS) {
  set handle [open $corner_file a]
  puts $handle "paths $corner max"
  close $handle
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 >> $corner_file
  set handle [open $corner_file a]
  puts $handle "paths $corner min"
  close $handle
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1 >> $corner_file
}

# Unrouted nets
# A net with two or more pins and no wire was never routed. Power nets are
# drawn by the grid and are left out.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set handle [open $corner_file a]
puts $handle "unrouted nets $unrouted"
puts $handle "end of corner report"
close $handle
