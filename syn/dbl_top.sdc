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
set unit_delay_min     20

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
# Ports between units
# ------------------------------------------------------------------------------

# A unit laid out alone reads the budgets of its ports to the other units from
# budgets/NAME.sdc. A budget is the time after the clock edge at which the
# signal crosses the port, so the driving unit must deliver it by then and the
# loading unit has the rest of the period.
#
# These delays count from the clock at one register of the unit instead of the
# clock port, so that once the tree is built they follow its latency at each
# corner. The neighbours are taken to see their own trees alike, as in a slice
# whose top balances the latency of the unit trees. The minimum delay is then
# the same at both ends of a crossing, which keeps hold repair off paths that
# a neighbour's own tree already delays. PORT_BUDGETS=0 leaves them out for the
# runs that derive the budgets.

# The design is named by synthesis in SYN_TOP and by the layout flow in
# DESIGN_NAME, and a run with neither times the slice
if {[info exists ::env(SYN_TOP)]} {
  set design $::env(SYN_TOP)
} elseif {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design dbl_top
}
set use_budgets [expr {!([info exists ::env(PORT_BUDGETS)] && $::env(PORT_BUDGETS) == 0)}]

if {$design ne "dbl_top" && $use_budgets} {
  if {[info exists ::env(DESIGN_DIR)]} {
    set budget_file [file join $::env(DESIGN_DIR) budgets $design.sdc]
  } else {
    set budget_file [file join [file dirname [info script]] budgets $design.sdc]
  }
  if {![file exists $budget_file]} {
    error "dbl_top.sdc: no port budgets for $design in $budget_file"
  }
  source $budget_file

  # Clock pin of the first flop by name. Synthesis sees flops before mapping
  # as cells of the kind register.
  set candidates {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend candidates [list [get_full_name $pin] $pin]
  }
  set reference ""
  foreach candidate [lsort -index 0 $candidates] {
    set pin [lindex $candidate 1]
    set cell_name [get_property [get_cells -of_objects $pin] ref_name]
    if {[string match DFF* $cell_name] || $cell_name eq "register"} {
      set reference $pin
      break
    }
  }
  if {$reference eq ""} {
    error "dbl_top.sdc: $design has no register to time its ports from"
  }

  foreach {budget ports} $budget_inputs {
    set_input_delay -max $budget -clock i_clk -reference_pin $reference [get_ports $ports]
    set_input_delay -min $unit_delay_min -clock i_clk -reference_pin $reference [get_ports $ports]
  }
  foreach {budget ports} $budget_outputs {
    set_output_delay -max [expr {$clock_period - $budget}] -clock i_clk \
      -reference_pin $reference [get_ports $ports]
    set_output_delay -min [expr {-$unit_delay_min}] -clock i_clk \
      -reference_pin $reference [get_ports $ports]
  }
}

# ------------------------------------------------------------------------------
# Exceptions
# ------------------------------------------------------------------------------

# The reset net is unbuffered until placement, so synthesis times data pins
# only. The Makefile sets PRE_PLACEMENT for synthesis. Layout buffers the reset
# and times it as data.
if {[info exists ::env(PRE_PLACEMENT)] && $::env(PRE_PLACEMENT) == 1} {
  set_false_path -from [get_ports i_rst_n]
}
