# ============================================================================
# hold_repair.tcl : hold repair after the clock tree
# ============================================================================
# With 50 ps of uncertainty on hold, nearly every short register-to-register
# path misses at the fast corner, which needs more buffers than the flow's
# repair allows by default. This pass lifts that cap and then legalizes.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
