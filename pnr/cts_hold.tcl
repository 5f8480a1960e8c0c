# =============================================================================
# cts_hold.tcl : hold repair behind the clock tree, with more room
# =============================================================================

# The clock tree stage's own repair stops once it has added a fifth more
# cells as buffers. Units with many short register-to-register paths need
# more than that to meet hold at the fast corner with the full clock
# uncertainty, so hold is repaired again here with a higher cap. Setup is
# never given up for it.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
