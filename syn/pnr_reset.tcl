# ============================================================================
# pnr_reset.tcl : time the buffered reset nets
# ============================================================================

# The SDC cuts the reset ports (RESET_PORTS of the block's config) from the
# asynchronous pins while their nets have no buffer tree. From clock tree
# synthesis on the nets are buffered, so the cut is taken back here and
# recovery, removal and the clear-to-output arcs are timed. The stage writes
# its SDC without the cut, and later stages read that SDC, but the arc setting
# lives only in the session and is made again in each stage. The flow sources
# this file inside a procedure, so the variable is named with its namespace.
set ::sta_preset_clear_arcs_enabled 1

unset_path_exceptions -from [get_ports $::env(RESET_PORTS)] -to [all_registers -async_pins]
