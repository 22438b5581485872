# ============================================================================
# signoff.tcl
# Corner slacks, reset timing, routed nets and DRC of the unit
# ============================================================================

set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ----------------------------------------------------------------------------
# Slack at each corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $report_file [format "setup %-2s %10.1f" $corner [worst_slack -max -corner $corner]]
  puts $report_file [format "hold  %-2s %10.1f" $corner [worst_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -format full -digits 1 \
    > $::env(REPORTS_DIR)/6_signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full -digits 1 \
    > $::env(REPORTS_DIR)/6_signoff_hold_$corner.rpt
}

# ----------------------------------------------------------------------------
# Reset release at each corner
# ----------------------------------------------------------------------------
# A unit without a reset path writes no figure, which the layout check refuses.
proc reset_slack {path_delay corner} {
  set paths [find_timing_paths -from [get_ports rst_n] -to [all_registers -async_pins] \
    -path_delay $path_delay -corner $corner -sort_by_slack]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%10.1f" [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
  puts $report_file [format "recovery %-2s %s" $corner [reset_slack max $corner]]
  puts $report_file [format "removal  %-2s %s" $corner [reset_slack min $corner]]
  report_checks -from [get_ports rst_n] -to [all_registers -async_pins] -path_delay min_max \
    -corner $corner -format full -digits 1 > $::env(REPORTS_DIR)/6_signoff_reset_$corner.rpt
}

# ----------------------------------------------------------------------------
# Routed and unrouted signal nets
# ----------------------------------------------------------------------------
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report_file "nets routed   $routed"
puts $report_file "nets unrouted $unrouted"

# ----------------------------------------------------------------------------
# Design rules of the final layout
# ----------------------------------------------------------------------------
drt::check_drc -output_file $::env(REPORTS_DIR)/6_signoff_drc.rpt

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report_file "cells         $cells"
puts $report_file [format "area          %.1f" [expr {[rsz::design_area] * 1e12}]]
close $report_file
