# ==============================================================================
# Makefile
# Lint, test, synthesis and layout of the slice
# ==============================================================================

include tools/tools.mk
include formal/formal.mk

SHELL        := /bin/bash
TOP          := dbl_top
BUILD        := build
BUILDS       := full layout formal
SEED         ?= 1
UNIT_TIMEOUT ?= 300
TOP_TIMEOUT  ?= 2700
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= $(THREADS)
FLOW_HOME    ?= /opt/orfs/flow
FULL_LIST    ?= rtl/dbl_full.f
LAYOUT_LIST  ?= rtl/dbl_layout.f

# Modules that the elaboration check keeps as black boxes
BLACKBOX_MODULES :=

RTL_PKG      := rtl/dbl_pkg.sv
RTL_LIB      := $(sort $(wildcard rtl/lib/*.sv))
UNITS        := $(notdir $(patsubst %/,%,$(sort $(dir $(wildcard dv/unit/*/)))))
MODELS       := $(sort $(wildcard dv/murphi/*.m))

VERILATOR_LINT  := verilator --lint-only -Wall --top-module $(TOP) rtl/lint/dbl.vlt
SLANG_LINT      := slang --top $(TOP) -f rtl/lint/slang.f
VERILATOR_BUILD := verilator --binary --timing --assert -Wno-fatal \
                   --x-assign unique --x-initial unique --timescale 1ns/1ps \
                   --build-jobs $(THREADS)

# ASAP7 slow corner, RVT cells, then every macro view
ASAP7_LIB    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS    := $(addprefix $(ASAP7_LIB)/, \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS   := $(sort $(wildcard $(ASAP7_LIB)/fakeram7_*.lib)) \
                $(sort $(wildcard $(ASAP7_LIB)/fakeregfile_*.lib))
MACRO_CELLS  := $(basename $(notdir $(MACRO_LIBS)))
UNIT_INSTANCES := u_ingress u_idx u_tag u_repl u_mshr u_data u_csr

.PHONY: all lint test elab model synth synth-layout pnr formal coverage \
        mutants clean FORCE

all: lint test elab

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for build in $(BUILDS); do \
	  for tool in verilator slang; do \
	    log=$(BUILD)/lint/$$build.$$tool.log; \
	    if [ $$tool = verilator ]; then \
	      $(VERILATOR_LINT) -Mdir $(BUILD)/lint/$$build -f rtl/dbl_$$build.f > $$log 2>&1; \
	    else \
	      $(SLANG_LINT) -f rtl/dbl_$$build.f > $$log 2>&1; \
	    fi; \
	    rc=$$?; \
	    count=$$(grep -E '^%(Warning|Error)|(^|: )(warning|error):' $$log | grep -vc 'Exiting due to'); \
	    if [ $$rc -eq 0 ] && [ $$count -eq 0 ]; then \
	      echo "lint $$build $$tool: clean"; \
	    else \
	      echo "lint $$build $$tool: FAIL, $$count findings (exit $$rc), see $$log"; \
	      grep -E '^%(Warning|Error)|(^|: )(warning|error):' $$log | grep -v 'Exiting due to' | \
	        head -10 | sed 's/^/  /'; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------

# A unit test folder dv/unit/NAME tests module dbl_NAME (or NAME where it starts
# with dbl_). It holds exactly one testbench, *_tb.sv or tb_*.sv, whose first
# module is the top, and may hold one .f list with +define+ lines and
# extra sources. Submodules are found in rtl/ and rtl/lib/ by name. Simulations
# run from the top of the repository. Each result file holds "passed failed
# label".
UNIT_RESULTS := $(foreach unit,$(UNITS), \
                  $(BUILD)/test/unit/$(unit)/verilator.result \
                  $(BUILD)/test/unit/$(unit)/other.result)
TOP_RESULTS  := $(BUILD)/test/top/verilator.result $(BUILD)/test/top/other.result
TOP_LIST_verilator := dv/tests/tests.list
TOP_LIST_other     := dv/tests/tests_other.list

test: $(UNIT_RESULTS) $(TOP_RESULTS)
	@awk '{ passed += $$1; failed += $$2; count_p = $$1; count_f = $$2; \
	        $$1 = ""; $$2 = ""; sub(/^ +/, ""); \
	        printf "  %4d passed, %4d failed  %s\n", count_p, count_f, $$0 } \
	      END { printf "%d passed, %d failed\n", passed, failed; exit (failed > 0) }' \
	  $(filter %.result,$^)

unit_tb     = $(wildcard dv/unit/$(1)/*_tb.sv dv/unit/$(1)/tb_*.sv)
unit_list   = $(wildcard dv/unit/$(1)/*.f)
unit_module = $(if $(filter dbl_%,$(1)),$(1),dbl_$(1))

# Sources of one unit: defines, search paths, package, library, the unit,
# extras, testbench
$(BUILD)/test/unit/%/sources.f: FORCE
	@mkdir -p $(@D)
	@{ for list in $(call unit_list,$*); do grep -E '^\s*\+define\+' $$list; done; \
	   echo "-y rtl"; echo "-y rtl/lib"; \
	   echo $(RTL_PKG); \
	   for file in $(RTL_LIB); do echo $$file; done; \
	   [ -f rtl/$(call unit_module,$*).sv ] && echo rtl/$(call unit_module,$*).sv; \
	   for list in $(call unit_list,$*); do grep -vE '^\s*(\+define\+|//|#|$$)' $$list; done; \
	   for file in $(call unit_tb,$*); do echo $$file; done; \
	 } | sed 's/^\s*//; s/\s*$$//' | awk '!seen[$$0]++' > $@

$(BUILD)/test/unit/%/verilator.result: $(BUILD)/test/unit/%/sources.f FORCE
	@dir=$(@D); tb="$(call unit_tb,$*)"; \
	if [ $$(echo $$tb | wc -w) -ne 1 ] || [ $$(echo "$(call unit_list,$*)" | wc -w) -gt 1 ]; then \
	  echo "0 1 unit $* verilator: needs exactly one testbench and at most one .f" > $@; exit 0; fi; \
	top=$$(sed -nE 's/^\s*module\s+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' $$tb | head -1); \
	if ! $(VERILATOR_BUILD) $(COV_FLAGS) -Mdir $$dir/verilator --top-module $$top -o sim \
	     -f $$dir/sources.f > $$dir/verilator.build.log 2>&1; then \
	  echo "0 1 unit $* verilator: no build, see $$dir/verilator.build.log" > $@; exit 0; fi; \
	timeout $(UNIT_TIMEOUT) $$dir/verilator/sim +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 $(COV_RUN) > $$dir/verilator.log 2>&1; rc=$$?; \
	$(call unit_verdict,verilator)

$(BUILD)/test/unit/%/other.result: $(BUILD)/test/unit/%/sources.f FORCE
	@dir=$(@D); tb="$(call unit_tb,$*)"; \
	if [ $$(echo $$tb | wc -w) -ne 1 ] || [ $$(echo "$(call unit_list,$*)" | wc -w) -gt 1 ]; then \
	  echo "0 1 unit $* other: needs exactly one testbench and at most one .f" > $@; exit 0; fi; \
	top=$$(sed -nE 's/^\s*module\s+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' $$tb | head -1); \
	timeout $(UNIT_TIMEOUT) $(call UNIT_SIM_OTHER,$$dir/sources.f,$$top,$(SEED),$(call unit_module,$*)) \
	  > $$dir/other.log 2>&1; rc=$$?; \
	$(call unit_verdict,other)

# A unit passes on exit 0 with a line starting PASS and none starting FAIL
define unit_verdict
log=$$dir/$(1).log; \
if [ $$rc -eq 124 ]; then verdict="0 1 unit $* $(1): time-out"; \
elif [ $$rc -ne 0 ]; then verdict="0 1 unit $* $(1): exit $$rc"; \
elif grep -qE '^\s*FAIL' $$log; then verdict="0 1 unit $* $(1): FAIL printed"; \
elif ! grep -qE '^\s*PASS' $$log; then verdict="0 1 unit $* $(1): no PASS line"; \
else verdict="1 0 unit $* $(1)"; fi; \
case "$$verdict" in 0*) verdict="$$verdict, see $$log";; esac; \
echo "$$verdict" > $@
endef

# Top-level runner, one simulator after the other. Its closing line gives the
# counts; a run without it, or a non-zero exit beside zero failures, is a fail.
$(BUILD)/test/top/%.result: FORCE
	@mkdir -p $(@D); log=$(@D)/$*.log; \
	if [ ! -f dv/run_tests.py ]; then \
	  echo "0 1 top $*: dv/run_tests.py is missing" > $@; exit 0; fi; \
	timeout $(TOP_TIMEOUT) python3 dv/run_tests.py --sim $* --build-dir $(BUILD)/test/top/$* \
	  --tests $(TOP_LIST_$*) --list-known-issues dv/tests/known_issues.list > $$log 2>&1; rc=$$?; \
	line=$$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -1); \
	if [ -z "$$line" ]; then \
	  echo "0 1 top $*: no closing line (exit $$rc), see $$log" > $@; exit 0; fi; \
	passed=$$(echo "$$line" | sed -E 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/'); \
	failed=$$(echo "$$line" | sed -E 's/.* ([0-9]+) failed.*/\1/'); \
	note="top $*"; \
	if [ $$rc -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; note="$$note: exit $$rc"; fi; \
	if [ $$((passed + failed)) -eq 0 ]; then failed=1; note="$$note: ran no test"; fi; \
	if [ $$failed -ne 0 ]; then note="$$note, see $$log"; fi; \
	echo "$$passed $$failed $$note" > $@

$(BUILD)/test/top/other.result: | $(BUILD)/test/top/verilator.result

# ------------------------------------------------------------------------------
# Elaboration check
# ------------------------------------------------------------------------------

# The RAM wrappers instantiate macros under SYNTHESIS, so their ports are
# declared from the Liberty views.
elab:
	@mkdir -p $(BUILD)/elab
	@python3 tools/macro_stubs.py $(MACRO_LIBS) > $(BUILD)/elab/macros.sv
	@log=$(BUILD)/elab/elab.log; \
	$(ELAB_CMD) $(FULL_LIST) > $$log 2>&1; rc=$$?; \
	count=$$(grep -E '$(ELAB_FINDING)' $$log | grep -cvE '$(ELAB_WAIVED)'); \
	waived=$$(grep -E '$(ELAB_FINDING)' $$log | grep -cE '$(ELAB_WAIVED)'); \
	if [ $$rc -eq 0 ] && [ $$count -eq 0 ]; then echo "elab: clean, $$waived waived findings (see tools/tools.mk)"; exit 0; fi; \
	echo "elab: FAIL, $$count findings (exit $$rc), see $$log"; \
	grep -E '$(ELAB_FINDING)' $$log | grep -vE '$(ELAB_WAIVED)' | head -10 | sed 's/^/  /'; \
	exit 1

# ------------------------------------------------------------------------------
# Protocol models
# ------------------------------------------------------------------------------

model:
	@if [ -z "$(MODELS)" ]; then echo "model: FAIL, no Murphi models in dv/murphi"; exit 1; fi
	@command -v rumur > /dev/null || { echo "model: FAIL, rumur is not installed (apt package rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@status=0; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); out=$(BUILD)/model/$$name; \
	  if ! rumur --threads $(MODEL_THREADS) --output $$out.c $$model > $$out.rumur.log 2>&1 || \
	     ! gcc -std=c11 -O2 -mcx16 -o $$out $$out.c -lpthread > $$out.gcc.log 2>&1; then \
	    echo "model $$name: FAIL, no build, see $$out.rumur.log and $$out.gcc.log"; status=1; continue; fi; \
	  timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ]; then echo "model $$name: pass"; \
	  elif [ $$rc -eq 124 ]; then echo "model $$name: FAIL, over $(MODEL_TIMEOUT) s"; status=1; \
	  else echo "model $$name: FAIL (exit $$rc), see $$out.log"; status=1; fi; \
	done; \
	exit $$status

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------

# $(1) file list, $(2) output folder, $(3) top, $(4) unit instances, $(5) 1
# to fail on negative slack
define synthesize
@mkdir -p $(2)
@test -d $(ASAP7_LIB) || { echo "synth: FAIL, no ASAP7 libraries in $(ASAP7_LIB)"; exit 1; }
@rm -f $(2)/*.rpt $(2)/$(3).v
@set -o pipefail; \
SYN_TOP=$(3) SYN_FLIST=$(1) SYN_SDC=syn/dbl_top.sdc SYN_OUT=$(2) \
SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(SYNTH_DONT_USE)" \
SYN_UNITS="$(4)" SYN_THREADS=$(THREADS) PRE_PLACEMENT=1 \
$(SYNTH_CMD) 2>&1 | tee $(2)/synth.log | \
awk -v dir=$(2) '/^#### report /{ file = dir "/" $$3 ".rpt"; next } \
                 file { print > file; next } { print }' > $(2)/synth.out || \
  { tail -20 $(2)/synth.out; echo "synth $(3): FAIL, see $(2)/synth.log"; exit 1; }
@for report in summary cells memories timing $(addprefix timing_,$(4)); do \
  test -s $(2)/$$report.rpt || { echo "synth $(3): FAIL, report $$report missing"; exit 1; }; \
done
@test -s $(2)/$(3).v || { echo "synth $(3): FAIL, no netlist"; exit 1; }
@cat $(2)/summary.rpt
@awk -v gate=$(5) '/^worst slack/ { found = 1; if ($$3 < 0 && gate) { print "synth: FAIL, clock missed by " (-$$3) " ps"; exit 1 } } \
      END { if (!found) { print "synth: FAIL, no worst slack in the summary"; exit 1 } }' $(2)/summary.rpt
endef

synth:
	$(call synthesize,$(FULL_LIST),$(BUILD)/syn,$(TOP),$(UNIT_INSTANCES),1)

synth-layout:
	$(call synthesize,$(LAYOUT_LIST),$(BUILD)/syn-layout,$(TOP),$(UNIT_INSTANCES),1)

# ------------------------------------------------------------------------------
# Layout
# ------------------------------------------------------------------------------

# The 128 KB build is laid out unit by unit, each unit synthesized from the
# layout file list with itself as the top. make pnr runs every unit, and
# UNIT=name runs one. A unit fails on its own routed reports (syn/report.py),
# and its synthesis slack is only reported, because layout repairs it.
PNR_UNITS   := dbl_ingress dbl_idx dbl_tag dbl_repl dbl_mshr dbl_data dbl_csr

# Last commit that changed rtl/, marked -dirty with local changes
RTL_COMMIT   = commit=$$(git log -1 --format=%h --abbrev=7 -- rtl) && \
               if [ -n "$$(git status --porcelain -- rtl)" ]; then commit=$$commit-dirty; fi && \
               echo $$commit
UNIT        ?= $(PNR_UNITS)
PNR_BUILD   := $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_TABLE   ?= doc/synthesis.rst
FLOW_DIRS   := results logs reports objects
PLATFORM    := asap7

.PHONY: pnr-report

# The table of doc/synthesis.rst is rewritten when every unit has run, and
# by make pnr-report after a run of some units.
pnr: $(addprefix pnr-,$(UNIT))
	$(if $(filter-out $(UNIT),$(PNR_UNITS)),,@$(MAKE) --no-print-directory pnr-report)

pnr-report:
	@python3 syn/report.py table --doc $(PNR_TABLE) \
	  $(addprefix $(PNR_BUILD)/,$(PNR_UNITS))

pnr-%: FORCE
	@test -n "$(filter $*,$(PNR_UNITS))" || { echo "pnr $*: FAIL, not a unit"; exit 1; }
	@rm -rf $(addprefix $(PNR_BUILD)/$*/,$(FLOW_DIRS) flow.log rtl_commit)
	@mkdir -p $(PNR_BUILD)/$*
	@$(RTL_COMMIT) > $(PNR_BUILD)/$*/rtl_commit
	@budgets=$$(sed -n 's/^# RTL //p' syn/budgets/$*.sdc 2>/dev/null); \
	  test "$$budgets" = "$$(cat $(PNR_BUILD)/$*/rtl_commit)" || \
	  { echo "pnr $*: FAIL, port budgets of RTL '$$budgets', this RTL $$(cat $(PNR_BUILD)/$*/rtl_commit), run make budgets"; exit 1; }
	$(call synthesize,$(LAYOUT_LIST),$(PNR_BUILD)/$*/syn,$*,,0)
	@echo "pnr $*: layout, see $(PNR_BUILD)/$*/flow.log"
	@$(PNR_CMD) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
	  WORK_HOME=$(CURDIR)/$(PNR_BUILD)/$* PRE_PLACEMENT=1 \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_BUILD)/$*/syn/$*.v \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/$*/flow.log; echo "pnr $*: FAIL, the flow stopped"; \
	    python3 syn/report.py check $(PNR_BUILD)/$*; exit 1; }
	@python3 syn/report.py check $(PNR_BUILD)/$*
	@$(call keep_layout,$*)

# A unit that passes has its netlists copied to build/pnr/NAME/signoff, which a
# later run replaces only when it passes too.
define keep_layout
results=$(PNR_BUILD)/$(1)/results/$(PLATFORM)/$(1)/base; keep=$(PNR_BUILD)/$(1)/signoff; \
rm -rf $$keep && mkdir -p $$keep && \
cp $(PNR_BUILD)/$(1)/syn/$(1).v $$keep/$(1).synth.v && \
cp $(PNR_BUILD)/$(1)/syn/summary.rpt $$keep/synth_summary.rpt && \
cp $(PNR_BUILD)/$(1)/rtl_commit $$keep/ && \
for kind in v def sdc spef; do cp $$results/6_final.$$kind $$keep/$(1).routed.$$kind || exit 1; done && \
cp $(PNR_BUILD)/$(1)/reports/$(PLATFORM)/$(1)/base/6_signoff.rpt $$keep/
endef

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------

# The ports between units are budgeted from a timing run of the seven units,
# each synthesized alone without budgets, under a top that connects them as
# the slice does. syn/port_budgets.tcl writes syn/budgets/NAME.sdc, which
# dbl_top.sdc reads when NAME is the design.
BUDGET_BUILD := $(BUILD)/budgets

.PHONY: budgets

budgets: $(addprefix budget-syn-,$(PNR_UNITS)) budget-syn-top
	@echo "budgets: timing, see $(BUDGET_BUILD)/budgets.log"
	@BUDGET_BUILD=$(BUDGET_BUILD) BUDGET_UNITS="$(PNR_UNITS)" BUDGET_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" \
	  BUDGET_RTL=$$($(RTL_COMMIT)) \
	  $(TIMING_CMD) syn/port_budgets.tcl > $(BUDGET_BUILD)/budgets.log 2>&1 || \
	  { tail -20 $(BUDGET_BUILD)/budgets.log; echo "budgets: FAIL, see $(BUDGET_BUILD)/budgets.log"; exit 1; }
	@grep '^budgets:' $(BUDGET_BUILD)/budgets.log

budget-syn-%: export PORT_BUDGETS = 0
budget-syn-%: FORCE
	$(call synthesize,$(LAYOUT_LIST),$(BUDGET_BUILD)/$*,$*,,0)

# The top alone, with every unit a black box
budget-syn-top: export PORT_BUDGETS = 0
budget-syn-top: export SYN_BLACKBOXES = $(PNR_UNITS)
budget-syn-top: FORCE
	@rm -rf $(BUDGET_BUILD)/$(TOP) && mkdir -p $(BUDGET_BUILD)/$(TOP)
	@SYN_TOP=$(TOP) SYN_FLIST=$(LAYOUT_LIST) SYN_SDC=syn/dbl_top.sdc SYN_OUT=$(BUDGET_BUILD)/$(TOP) \
	  SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYN_UNITS="" SYN_THREADS=$(THREADS) PRE_PLACEMENT=1 \
	  $(SYNTH_CMD) > $(BUDGET_BUILD)/$(TOP)/synth.log 2>&1 || \
	  { tail -20 $(BUDGET_BUILD)/$(TOP)/synth.log; echo "budgets: FAIL, top synthesis stopped"; exit 1; }
	@test -s $(BUDGET_BUILD)/$(TOP)/$(TOP).v || { echo "budgets: FAIL, no top netlist"; exit 1; }

# Timing of the routed units together at each corner, from the netlists and
# extracted wires kept in build/pnr/NAME/signoff and the top of make budgets.
# The top adds no wires, and its clock tree is taken to balance the unit
# trees. The target fails on negative slack at the inputs that one unit takes
# from another, and gives the worst slack of the whole slice as well. Outside
# CI.
ASSEMBLY    := $(BUILD)/assembly
FAST_LIBS   := $(subst _SS_,_FF_,$(SLOW_LIBS))

.PHONY: pnr-assembly

pnr-assembly:
	@mkdir -p $(ASSEMBLY)
	@test -s $(BUDGET_BUILD)/$(TOP)/$(TOP).v || \
	  { echo "pnr-assembly: FAIL, no top netlist in $(BUDGET_BUILD)/$(TOP), run make budgets"; exit 1; }
	@status=0; \
	for corner in WC BC; do \
	  if [ $$corner = WC ]; then libs="$(SLOW_LIBS) $(MACRO_LIBS)"; else libs="$(FAST_LIBS) $(MACRO_LIBS)"; fi; \
	  log=$(ASSEMBLY)/$$corner.log; start=$$(date +%s); \
	  ASSEMBLY_CORNER=$$corner ASSEMBLY_UNITS="$(PNR_UNITS)" ASSEMBLY_LAYOUTS=$(PNR_BUILD) \
	  ASSEMBLY_TOP=$(BUDGET_BUILD)/$(TOP)/$(TOP).v ASSEMBLY_LIBS="$$libs" \
	    $(TIMING_CMD) syn/assembled_timing.tcl > $$log 2>&1 || \
	    { tail -5 $$log; echo "pnr-assembly $$corner: FAIL, see $$log"; status=1; continue; }; \
	  grep -E '^(setup|hold) worst|^crossing' $$log | sed "s/^/pnr-assembly $$corner: /"; \
	  if grep -qE '^crossing .* worst [A-Z]+ -' $$log; then \
	    echo "pnr-assembly $$corner: FAIL, negative slack between units, see $$log"; status=1; \
	  elif [ $$(grep -cE '^(setup|hold) worst|^crossing' $$log) -ne 4 ]; then \
	    echo "pnr-assembly $$corner: FAIL, figures missing in $$log"; status=1; \
	  else echo "pnr-assembly $$corner: pass in $$(( $$(date +%s) - start )) s"; fi; \
	done; exit $$status

# ------------------------------------------------------------------------------
# Equivalence and gate-level simulation
# ------------------------------------------------------------------------------

# Outside CI. The 128 KB build is synthesized once more by the same script,
# with the stage files that guide the equivalence check, and its clock is not
# judged here. Each routed unit netlist is proved against the unit's RTL.
SIGNOFF       := $(BUILD)/signoff
SIGNOFF_SYN   := $(SIGNOFF)/syn
EQ_UNITS      ?= dbl_ingress dbl_idx dbl_tag dbl_repl dbl_mshr dbl_data dbl_csr
EQ_PNR_DIR    ?= $(BUILD)/pnr
EQ_BUDGET     ?= 3600
EQ_ARGS        = $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) --rtl-list $(LAYOUT_LIST) \
                 --budget $(EQ_BUDGET) --threads $(THREADS)
GLS_TEST      ?= backpressure
GLS_SEED      ?= 3
GLS_TIMEOUT   ?= 3600
CELL_MODELS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     := $(sort $(wildcard $(CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v)) $(CELL_MODELS)/empty.v

.PHONY: eqcheck eqcheck-slice eqcheck-units gls

$(SIGNOFF_SYN)/$(TOP).v: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@test -d $(ASAP7_LIB) || { echo "signoff synthesis: FAIL, no ASAP7 libraries in $(ASAP7_LIB)"; exit 1; }
	@echo "signoff synthesis: 128 KB build, see $(@D)/synth.log"
	@SYN_TOP=$(TOP) SYN_FLIST=$(LAYOUT_LIST) SYN_SDC=syn/dbl_top.sdc SYN_OUT=$(@D) \
	  SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYN_UNITS="$(UNIT_INSTANCES)" SYN_THREADS=$(THREADS) PRE_PLACEMENT=1 \
	  SYN_STAGES=$(CURDIR)/$(@D)/stages \
	  $(SYNTH_CMD) > $(@D)/synth.log 2>&1 || \
	  { tail -20 $(@D)/synth.log; echo "signoff synthesis: FAIL, see $(@D)/synth.log"; exit 1; }
	@test -s $@ || { echo "signoff synthesis: FAIL, no netlist"; exit 1; }

eqcheck:
	@status=0; \
	$(MAKE) --no-print-directory eqcheck-slice || status=1; \
	$(MAKE) --no-print-directory eqcheck-units || status=1; \
	exit $$status

eqcheck-slice: $(SIGNOFF_SYN)/$(TOP).v
	@$(EQ_RUN) --name slice --work $(SIGNOFF)/eq/slice --top $(TOP) --netlist $< \
	  --stages $(SIGNOFF_SYN)/stages $(EQ_ARGS)

# Each unit is proved in two steps: its RTL against a synthesis of the unit
# with stage files, and that netlist against the routed one. The synthesis
# repeats the one that layout started from, which must be byte for byte the
# netlist kept beside the routed one. A unit without these netlists fails, so
# layout must have run first.
eqcheck-units:
	@status=0; \
	for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory eqcheck-unit-$$unit || status=1; \
	done; \
	exit $$status

eqcheck-unit-%: FORCE
	@dir=$(SIGNOFF)/units/$*; layout=$(EQ_PNR_DIR)/$*/signoff; \
	for file in $$layout/$*.synth.v $$layout/$*.routed.v; do \
	  test -s $$file || { echo "eqcheck $*: FAIL, no $$file"; exit 1; }; \
	done; \
	rm -rf $$dir && mkdir -p $$dir; \
	echo "eqcheck $*: layout of RTL $$(cat $$layout/rtl_commit 2>/dev/null || echo unknown)," \
	  "this tree's RTL $$(git log -1 --format=%h --abbrev=7 -- rtl)"; \
	echo "eqcheck $*: synthesis, see $$dir/synth.log"; \
	SYN_TOP=$* SYN_FLIST=$(LAYOUT_LIST) SYN_SDC=syn/dbl_top.sdc SYN_OUT=$$dir \
	  SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYN_UNITS="" SYN_THREADS=$(THREADS) PRE_PLACEMENT=1 \
	  SYN_STAGES=$(CURDIR)/$$dir/stages \
	  $(SYNTH_CMD) > $$dir/synth.log 2>&1 || \
	  { echo "eqcheck $*: FAIL, synthesis stopped, see $$dir/synth.log"; exit 1; }; \
	cmp -s $$dir/$*.v $$layout/$*.synth.v || \
	  { echo "eqcheck $*: FAIL, layout started from another netlist than $$dir/$*.v"; exit 1; }; \
	status=0; \
	$(EQ_RUN) --name $*.synth --work $(SIGNOFF)/eq/$*.synth --top $* --netlist $$dir/$*.v \
	  --stages $$dir/stages $(EQ_ARGS) || status=1; \
	$(EQ_RUN) --name $*.routed --work $(SIGNOFF)/eq/$*.routed --top $* \
	  --golden-netlist $$dir/$*.v --netlist $$layout/$*.routed.v $(EQ_ARGS) || status=1; \
	exit $$status

# The synthesized netlist from unknown values with the cell and macro models.
# A pass needs exit 0, the test's pass line and known control outputs from
# the release of reset on.
gls: $(SIGNOFF_SYN)/$(TOP).v
	@mkdir -p $(SIGNOFF)/gls
	@log=$(SIGNOFF)/gls/$(GLS_TEST).log; start=$$(date +%s); \
	echo "gls $(GLS_TEST): running, see $$log"; \
	timeout $(GLS_TIMEOUT) $(call GLS_CMD,$<,$(GLS_SEED),+TEST=$(GLS_TEST) +SEED=$(GLS_SEED)) \
	  > $$log 2>&1; rc=$$?; elapsed=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ]; then echo "gls $(GLS_TEST): FAIL, over $(GLS_TIMEOUT) s"; exit 1; \
	elif [ $$rc -ne 0 ]; then echo "gls $(GLS_TEST): FAIL (exit $$rc), see $$log"; exit 1; \
	elif grep -qE '^(ERROR|FATAL)|%(Error|Fatal)|: error: ' $$log; then \
	  echo "gls $(GLS_TEST): FAIL, error lines in $$log"; exit 1; \
	elif ! grep -q 'TEST PASSED' $$log; then echo "gls $(GLS_TEST): FAIL, no pass line"; exit 1; \
	elif ! grep -q '^GLS released 1, unknown control cycles 0$$' $$log; then \
	  echo "gls $(GLS_TEST): FAIL, unknown control outputs after reset"; exit 1; \
	fi; \
	echo "gls $(GLS_TEST): pass in $$elapsed s, $$(grep -m1 'TEST PASSED' $$log)"

# ------------------------------------------------------------------------------
# Conflict rate at full size
# ------------------------------------------------------------------------------

# Installs per conflict at 10 and 9 usable ways against the buckets-and-balls
# model, too long for make test (outside CI)
.PHONY: conflict-rate
conflict-rate:
	@python3 dv/run_tests.py --sim verilator --build-dir $(BUILD)/conflict-rate --jobs 2 \
	  --tests dv/tests/conflict_rate.list

# ------------------------------------------------------------------------------
# Coverage
# ------------------------------------------------------------------------------

# Line, branch and cover-point coverage in Verilator, because the team's
# simulator counts neither lines nor branches. The top-level list runs at its
# three sizes beside the unit testbenches, and dv/coverage/check.py merges the
# data of rtl/ and checks it. A run that fails leaves no data, so it fails the
# target too.
COV_BUILD        := $(BUILD)/coverage
COV_JOBS         ?= $(THREADS)
COV_UNIT_THREADS ?= $(THREADS)
COV_FLAGS         = $(if $(COVERAGE),--coverage-line --coverage-user)
COV_RUN           = $(if $(COVERAGE),+verilator+coverage+file+$$dir/coverage.dat)
COV_UNITS        := $(foreach unit,$(UNITS),$(COV_BUILD)/test/unit/$(unit)/verilator.result)

coverage:
	@mkdir -p $(COV_BUILD)
	@rm -rf $(COV_BUILD)/top/coverage $(COV_BUILD)/report $(COV_BUILD)/test/unit/*/coverage.dat
	@status=0; \
	$(MAKE) --no-print-directory -j$(COV_JOBS) BUILD=$(COV_BUILD) THREADS=$(COV_UNIT_THREADS) COVERAGE=1 \
	  $(COV_UNITS) > $(COV_BUILD)/unit.log 2>&1 & units=$$!; \
	timeout $(TOP_TIMEOUT) python3 dv/run_tests.py --sim verilator --coverage --jobs $(COV_JOBS) \
	  --build-dir $(COV_BUILD)/top --tests $(TOP_LIST_verilator) \
	  --list-known-issues dv/tests/known_issues.list > $(COV_BUILD)/top.log 2>&1 || status=1; \
	echo "coverage top: $$(tail -1 $(COV_BUILD)/top.log), see $(COV_BUILD)/top.log"; \
	wait $$units || status=1; \
	for result in $(COV_UNITS); do \
	  if ! grep -q '^1 0 ' $$result; then echo "coverage: FAIL, $$(cat $$result)"; status=1; \
	  elif [ ! -s $$(dirname $$result)/coverage.dat ]; then \
	    echo "coverage: FAIL, no data from $$(dirname $$result)"; status=1; fi; \
	done; \
	python3 dv/coverage/check.py --out $(COV_BUILD)/report \
	  --exclusions dv/coverage/exclusions.txt --covers dv/tb/dbl_cov.sv \
	  --runner-log $(COV_BUILD)/top.log \
	  $(COV_BUILD)/top/coverage/*.dat $(COV_BUILD)/test/unit/*/coverage.dat \
	  || status=1; \
	exit $$status

# ------------------------------------------------------------------------------
# Checks not built yet
# ------------------------------------------------------------------------------

mutants:
ifeq ($(UNIT),)
	@echo "mutants: FAIL, not built yet (the campaign runs per unit: make mutants UNIT=name)"; exit 1
else
	@python3 dv/mutants/run.py --unit $(UNIT) --build $(BUILD)/mutants
endif

# ------------------------------------------------------------------------------
# Housekeeping
# ------------------------------------------------------------------------------

clean:
	rm -rf $(BUILD)

FORCE:

.SECONDARY:
