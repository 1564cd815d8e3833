# ==============================================================================
# dbl_top.sdc
# Timing constraints of the slice
# ==============================================================================

# ASAP7 libraries are in picoseconds

set clock_period     2500
set input_delay_max   500
set input_delay_min    50
set output_delay_max  500
set output_delay_min  -20

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# ------------------------------------------------------------------------------
# Ports
# ------------------------------------------------------------------------------

set_input_delay  -max $input_delay_max  -clock i_clk [all_inputs -no_clocks]
set_input_delay  -min $input_delay_min  -clock i_clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ------------------------------------------------------------------------------
# Exceptions
# ------------------------------------------------------------------------------

# The reset net is unbuffered until placement, so synthesis times data pins
# only. The Makefile sets PRE_PLACEMENT for synthesis. Layout buffers the reset
# and times it as data.
if {[info exists ::env(PRE_PLACEMENT)] && $::env(PRE_PLACEMENT) == 1} {
  set_false_path -from [get_ports i_rst_n]
}
