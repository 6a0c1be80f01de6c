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

# Slack per corner and check
# The worst path of each group is sorted by its check, so that the reset
# checks are reported apart from the data checks. A check with no timed path
# is reported as none.
if { !$::sta_recovery_removal_checks_enabled } {
  error "recovery and removal checks are off"
}

proc worst_check_slack { corner delay reset } {
  set worst none
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
    set is_reset [expr { [$path check_role] in {recovery removal} }]
    if { $is_reset != $reset } {
      continue
    }
    set slack [get_property $path slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst ne "none" } {
    set worst [format %.1f $worst]
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  set handle [open $corner_file a]
  puts $handle "corner $corner setup [worst_check_slack $corner max 0]"
  puts $handle "corner $corner hold [worst_check_slack $corner min 0]"
  puts $handle "corner $corner recovery [worst_check_slack $corner max 1]"
  puts $handle "corner $corner removal [worst_check_slack $corner min 1]"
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
