# ==============================================================================
# tools.mk
# Command lines of the team's EDA tools
# ==============================================================================

# Every invocation of gatesyn, laypnr, poppy and eqcheck lives here. The
# Makefile only uses the variables below.

THREADS       ?= $(shell nproc)

# ------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------

# Template read by dv/run_tests.py --sim other. Registers of dbl_top start from
# random two-state values drawn from the test seed.
SIM_OTHER_CMD ?= poppy sim --timescale 1ns/1ps -f {flist} --top dbl_tb \
                 --seed {seed} --two-state=random:{seed} \
                 --two-state-module dbl_top {plusargs}
export SIM_OTHER_CMD

# Unit testbench: $(1) file list, $(2) testbench top, $(3) seed, $(4) unit
UNIT_SIM_OTHER = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) \
                 --seed $(3) --two-state=random:$(3) --two-state-module $(4)

# ------------------------------------------------------------------------------
# Elaboration check
# ------------------------------------------------------------------------------

# SYNTHESIS is predefined by the reader. --rules chip refuses undriven and
# multiply driven nets and loops, --no-latches refuses latches.
ELAB_CMD      = gatesyn lint --top $(TOP) --rules chip --no-latches \
                --ours $(BUILD)/elab/macros.sv \
                $(addprefix --blackbox ,$(MACRO_CELLS) $(BLACKBOX_MODULES)) -f

# Lines of the log that count as findings even when the exit code is 0
ELAB_FINDING  = ^(Warning|ERROR)

# Waived: reads indexed by a miss-entry number. MISS_ENTRIES (40) is not a
# power of two, so a 6-bit index could address past the entry arrays, but
# every such index comes from an encoder over MISS_ENTRIES requests, from a
# decision, search or allocation record whose range dbl_mshr asserts
# (a_ent_range), or from a register loaded from one of these.
# The check prints the first twenty and counts the rest as more like these.
ELAB_WAIVED   = \[SV-276\] (rtl/dbl_mshr[a-z_]*\.sv:[0-9]+: this read of [a-z_]+ can pass the end of \[(39:0|0:39)\]|[0-9]+ more like these)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------

# The script reads SYN_* from the environment, see tools/synth.tcl
SYNTH_CMD     = gatesyn tools/synth.tcl
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ------------------------------------------------------------------------------
# Place and route
# ------------------------------------------------------------------------------

OPENROAD_EXE   = /usr/local/bin/laypnr
PNR_CMD        = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(OPENROAD_EXE) \
                 NUM_CORES=$(PNR_THREADS)

# ------------------------------------------------------------------------------
# Equivalence
# ------------------------------------------------------------------------------

# $(1) job file, written as the reference subcommand of the synthesis tool shows
EQ_CMD         = eqcheck --config $(1)

# One proof: reference, job file and eqcheck run, see tools/eqcheck_run.py
EQ_RUN         = python3 tools/eqcheck_run.py

# ------------------------------------------------------------------------------
# Gate-level simulation
# ------------------------------------------------------------------------------

# $(1) netlist, $(2) seed, $(3) plusargs. Four-state, so every register of the
# netlist starts unknown. Timing checks of the cell models are off.
GLS_CMD        = poppy sim --timescale 1ns/1ps -nospecify -f dv/gls/dbl_gls.f \
                 -f dv/macros/dbl_macros.f $(addprefix -v ,$(GLS_CELLS)) $(1) \
                 --top dbl_tb --seed $(2) $(3)

# ------------------------------------------------------------------------------
# Timing without layout
# ------------------------------------------------------------------------------

# Runs an OpenROAD Tcl script on netlists, for the port budgets
TIMING_CMD     = $(OPENROAD_EXE) -no_init -exit
