# ============================================================================
# pnr_hold.tcl
# Hold repair with a larger buffer budget
# ============================================================================

# A virtual clock has one latency for both corners, so a unit with a deep
# clock tree sees its port paths early at one corner and late at the other.
# The repair of the flow stops at 20 % of the cells in new buffers, which such
# a unit needs more of. Where the flow met hold, this finds nothing to do.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
