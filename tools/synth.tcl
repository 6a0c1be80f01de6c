# ============================================================================
# synth.tcl : synthesis and timing of the default build
# ============================================================================
# gatesyn tools/synth.tcl OUT SDC FILELIST THREADS LIB...

set out_dir   [lindex $argv 0]
set sdc_file  [lindex $argv 1]
set file_list [lindex $argv 2]
set threads   [lindex $argv 3]
set lib_files [lrange $argv 4 end]

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
set sources {}
set includes {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $handle

set_thread_count $threads
set_design_rules -same_polarity

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$lib_files
set include_args {}
foreach dir $includes {
  lappend include_args -include $dir
}
read_rtl -top vl_top {*}$include_args {*}$sources
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The netlist is built for 1,750 ps, 16 % inside the clock. At the clock
# itself the products are sized to the layout estimate, which buffers every
# wide net, and then miss by up to 284 ps before repair. Every report below is
# still timed against the SDC clock of 2,083 ps.
synthesize -goal speed -period 1750

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results
report_wns -max
report_tns -max
report_wns -min
report_checks -path_count 20 -format end
report_checks -path_count 3
report_estimate -path_count 4

# APB inputs, whose budget is the period less the input delay
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
report_checks -from $apb_inputs -path_count 10 -format end
report_checks -from $apb_inputs -path_count 1
report_cell_usage
write_netlist $out_dir/vl_top.v

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
set setup_slack [worst_slack -max]
set summary [open $out_dir/summary.txt w]
puts $summary "worst setup slack at the slow corner: $setup_slack ps"
close $summary
if {$setup_slack < 0} {
  error "negative setup slack at the slow corner"
}
