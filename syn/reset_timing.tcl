# ==============================================================================
# reset_timing.tcl
# Time the reset as data after placement
# ==============================================================================

# The SDC cuts the reset input while PRE_PLACEMENT is set, because the reset
# net has no buffer tree before placement. Placement has built the tree by the
# time the clock tree is built, so the cut is taken back here and every later
# stage times the reset like any other input.
unset_path_exceptions -from [get_ports i_rst_n]
