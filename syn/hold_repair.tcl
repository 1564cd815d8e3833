# ==============================================================================
# hold_repair.tcl
# Further hold repair after the clock tree
# ==============================================================================

# The hold repair of the flow stops at its default buffer count, and in
# dbl_data it reaches that count with hold still failing on paths from the
# input ports. This pass goes on with a larger budget under the same margins,
# and the new buffers are legalized before the database is written.
repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 40 \
  -verbose
detailed_placement
check_placement -verbose
