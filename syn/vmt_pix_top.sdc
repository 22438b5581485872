# ============================================================================
# vmt_pix_top.sdc
# Clock and port timing of the pixel readout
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

# Port delays are given against the clock of the neighbouring registers. The
# router aligns this virtual clock with the tree of the unit, because at the
# top those registers hang on the same tree.

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay  -max 500 -clock clk_virtual $data_inputs
set_input_delay  -min 50  -clock clk_virtual $data_inputs
set_output_delay -max 500 -clock clk_virtual [all_outputs]
set_output_delay -min 50  -clock clk_virtual [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# At the top, rst_n enters only the reset synchronizer, whose assertion is
# asynchronous. A unit top receives the synchronized release on rst_n instead,
# which syn/vmt_reset.sdc times once the reset tree has been buffered.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
