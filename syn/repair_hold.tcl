# ============================================================================
# repair_hold.tcl : Hold repair after the clock tree, with more buffers
# ============================================================================

# Units whose ports drive many macro pins (aw_kvbuf) need more hold buffers
# than the flow's default share of the instance count. Hold is repaired
# again here with a larger allowance, and the new cells are legalized
# before routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
