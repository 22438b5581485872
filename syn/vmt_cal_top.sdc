# ============================================================================
# vmt_cal_top.sdc
# Clock and port timing of the calorimeter trigger
# ============================================================================

# Times in ps, the unit of the standard-cell libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk         -period 2500 [get_ports clk]
create_clock -name clk_virtual -period 2500
set_clock_uncertainty -setup 50 [get_clocks {clk clk_virtual}]
set_clock_uncertainty -hold  20 [get_clocks {clk clk_virtual}]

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

# rst_n enters the reset synchronizer of the top, whose assertion is
# asynchronous by design. Its synchronized release is timed inside.
set_false_path -from [get_ports rst_n]
