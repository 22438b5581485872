# ============================================================================
# vmt_top.sdc
# Clock and port timing of the processor
# ============================================================================

# Times in ps, the unit of the standard-cell libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set data_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot* \
                            sec_valid* sec_data* req_ready* rep_valid* rep_data*}]

set_input_delay  -max 500 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, so only its synchronized copy is timed.
set_false_path -from [get_ports rst_n]
