# ============================================================================
# reset_checks.tcl : recovery and removal timing on
# ============================================================================
set ::sta_recovery_removal_checks_enabled 1
