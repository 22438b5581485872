# ============================================================================
# synth.tcl
# Synthesis of the processor at the slow corner
# ============================================================================

# argv: top, file list, sdc, output folder, libraries...
set top       [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc       [lindex $argv 2]
set out_dir   [lindex $argv 3]
set libraries [lrange $argv 4 end]

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
foreach library $libraries {
  read_liberty $library
}
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend sources $line
  }
}
close $list_file
read_rtl -top $top {*}$sources
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and report
# ----------------------------------------------------------------------------
synthesize
report_results > $out_dir/results.rpt
report_checks -path_count 1000000 -group_path_count 1000000 -format end -as_given \
  > $out_dir/endpoints.rpt
report_checks -path_count 5 > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
write_netlist $out_dir/$top.v
