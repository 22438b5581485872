# ============================================================================
# vmt_reset.sdc
# Reset release timing of a unit after placement
# ============================================================================

# Read before clock tree synthesis. Until then the reset net is unbuffered, so
# rst_n carries no delay and only data pins are timed.

# The release leaves the synchronizer flop (DFFASRHQNx1) at the top, on the
# same clock tree as the unit. The delays are its clock to output time at the
# slow and the fast corner.
set_input_delay -max 100 -clock clk_virtual [get_ports rst_n]
set_input_delay -min 40  -clock clk_virtual [get_ports rst_n]
