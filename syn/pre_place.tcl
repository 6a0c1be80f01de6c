# ============================================================================
# pre_place.tcl : floorplan timing on data pins only
# ============================================================================
# The reset nets leave synthesis unbuffered, so their recovery and removal
# checks are meaningless until placement has built their trees.
set ::sta_recovery_removal_checks_enabled 0
