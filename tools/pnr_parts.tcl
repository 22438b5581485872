# ============================================================================
# pnr_parts.tcl
# Shared module copies for units proved in parts
# ============================================================================

# Every copy of a kept module gets the same cells and is written once, so that
# one proof of the module covers all its places.
set_opt_config -keep_module_ports 1 -share_modules 1

source [file join [file dirname [info script]] pnr_clocks.tcl]
