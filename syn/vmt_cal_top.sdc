# ============================================================================
# vmt_cal_top.sdc
# Clock and port timing of the calorimeter trigger
# ============================================================================

# Times in ps, the unit of the standard-cell libraries. The same file serves
# the top and every unit top laid out alone.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk         -period 2500 [get_ports clk]
create_clock -name clk_virtual -period 2500
set_clock_uncertainty -setup 50 [get_clocks {clk clk_virtual}]
set_clock_uncertainty -hold  20 [get_clocks {clk clk_virtual}]

# The virtual clock is kept for the reset release of syn/vmt_reset.sdc, which
# the layout flow shares with the muon processor.

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# In a unit layout the port delays count from the clock as it arrives at one
# register of the unit, so that they follow the propagated tree at each corner
# apart. A virtual clock takes one latency for both corners, which left the
# port paths of a deep tree short at one corner and long at the other.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set registers   [all_registers -edge_triggered -cells]
set port_timing [list -clock clk]

# Before mapping the registers have no library cell and the clock is ideal,
# so the clock itself serves as the reference.
if {[llength $registers] > 0 && [llength [get_lib_cells -quiet -of_objects [lindex $registers 0]]] > 0} {
  set reference_register [lindex $registers 0]
  lappend port_timing -reference_pin [get_pins -of_objects $reference_register -filter "direction == input && is_clock"]
}

set_input_delay  -max 500 {*}$port_timing $data_inputs
set_input_delay  -min 50  {*}$port_timing $data_inputs
set_output_delay -max 500 {*}$port_timing [all_outputs]
set_output_delay -min 50  {*}$port_timing [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# At the top, rst_n enters only the reset synchronizer, whose assertion is
# asynchronous. A unit top receives the synchronized release on rst_n instead,
# which syn/vmt_reset.sdc times once the reset tree has been buffered.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
