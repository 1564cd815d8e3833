# ==============================================================================
# config.mk
# Layout settings of the 128 KB slice units
# ==============================================================================

# The Makefile sets DESIGN_NAME to one unit and passes its synthesized netlist
# in SYNTH_NETLIST_FILES, so the sources are listed for reference only.
$(if $(DESIGN_NAME),,$(error DESIGN_NAME must name the unit to lay out))
export DESIGN_NAME
export DESIGN_NICKNAME    = $(DESIGN_NAME)
export PLATFORM           = asap7

export VERILOG_FILES      = $(sort $(wildcard $(DESIGN_DIR)/../rtl/*.sv $(DESIGN_DIR)/../rtl/lib/*.sv))
export SDC_FILE           = $(DESIGN_DIR)/dbl_top.sdc

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------

MACRO_VIEWS               = $(PLATFORM_DIR)
export ADDITIONAL_LEFS    = $(sort $(wildcard $(MACRO_VIEWS)/lef/fakeram7_*.lef)) \
                            $(sort $(wildcard $(MACRO_VIEWS)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS    = $(sort $(wildcard $(MACRO_VIEWS)/lib/NLDM/fakeram7_*.lib)) \
                            $(sort $(wildcard $(MACRO_VIEWS)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY    = fake.*

export MACRO_PLACE_HALO   = 2 2

# Every macro has all its pins on M4 along one side edge. fakeregfile_128x64
# has 212 of them on its 33.6 um edge, 0.024 um from the ends of its M4 supply
# rails. With a 2 um halo the macro placer set such pin edges 4 to 5 um apart,
# and the router left over 600 violations there in dbl_repl and dbl_data. A 6 um
# side halo halves them but does not clear them. dbl_repl keeps 6 um, and
# dbl_data takes 10 um. There 6 um and 8 um each left a few violations beside
# single pins of the response buffer, where the router found the pin hemmed in
# by the rail ends of the macro.
ifeq ($(DESIGN_NAME),dbl_repl)
export MACRO_PLACE_HALO   = 6 2
endif
ifeq ($(DESIGN_NAME),dbl_data)
export MACRO_PLACE_HALO   = 10 2
endif

# The violations were found only where an M5 track crosses the pin column,
# because the router then drops a via into each pin. These two units move each
# macro by up to 0.024 um after macro placement, to set the column midway
# between two M5 tracks.
ifneq ($(filter $(DESIGN_NAME),dbl_repl dbl_data),)
export POST_MACRO_PLACE_TCL = $(DESIGN_DIR)/macro_pin_grid.tcl
endif

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------

export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      = 0.50

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------

# Hold is repaired to 20 ps over the requirement, to cover the difference
# between the estimated wires of repair and the extracted ones of sign-off.
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0

# The early victim tag read of the install engine leaves dbl_repl a few ps
# short after routing, so its repair aims 50 ps over the requirement.
ifeq ($(DESIGN_NAME),dbl_repl)
export SETUP_SLACK_MARGIN = 50
endif

# ------------------------------------------------------------------------------
# Hooks
# ------------------------------------------------------------------------------

export PRE_CTS_TCL          = $(DESIGN_DIR)/reset_timing.tcl

# The hold repair of dbl_data reaches the flow's buffer limit with its input
# paths still failing, so a second pass with a larger budget follows the
# clock tree.
ifeq ($(DESIGN_NAME),dbl_data)
export POST_CTS_TCL         = $(DESIGN_DIR)/hold_repair.tcl
endif
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl
