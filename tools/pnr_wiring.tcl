# ============================================================================
# pnr_wiring.tcl
# Open and dead-end check of the routed wires
# ============================================================================

set report_file [open $::env(REPORTS_DIR)/5_route_wiring.rpt w]
puts $report_file "wiring faults [check_wiring]"
close $report_file
