# ============================================================================
# pnr_clocks.tcl
# Virtual port clock follows the clock tree
# ============================================================================

align_virtual_clocks -follow
