# ==============================================================================
# config.mk
# Layout settings of the 128 KB slice
# ==============================================================================

export DESIGN_NAME       = dbl_top
export DESIGN_NICKNAME   = dbl_layout
export PLATFORM          = asap7

# The netlist comes from synthesis through SYNTH_NETLIST_FILES on the command
# line, so the sources are listed for reference only.
export VERILOG_FILES     = $(sort $(wildcard $(DESIGN_DIR)/../rtl/*.sv $(DESIGN_DIR)/../rtl/lib/*.sv))
export SDC_FILE          = $(DESIGN_DIR)/dbl_top.sdc

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------

MACRO_VIEWS              = $(PLATFORM_DIR)
export ADDITIONAL_LEFS   = $(sort $(wildcard $(MACRO_VIEWS)/lef/fakeram7_*.lef)) \
                           $(sort $(wildcard $(MACRO_VIEWS)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS   = $(sort $(wildcard $(MACRO_VIEWS)/lib/NLDM/fakeram7_*.lib)) \
                           $(sort $(wildcard $(MACRO_VIEWS)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.50
