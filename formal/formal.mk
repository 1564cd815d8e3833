# ==============================================================================
# formal.mk
# Proof and bounded check runs of the slice
# ==============================================================================

FORMAL_DIR      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600

# sby file and task of every run. The first set is the CI set, the second
# holds the longer runs of formal-deep.
FORMAL_RUNS      := dbl_draw:formal dbl_draw:layout dbl_draw:full \
                    dbl_formal:safety dbl_bound:tag dbl_part:cut_induct \
                    dbl_quota:counts dbl_quota:starve \
                    dbl_wbb:order dbl_wbb:counts dbl_wbb:bmc
FORMAL_DEEP_RUNS := dbl_formal:reach_hit dbl_formal:reach_evict \
                    dbl_formal:reach_writeback dbl_formal:reach_release \
                    dbl_formal:reach_replay_hit dbl_formal:deep \
                    dbl_bound:reach dbl_bound:bound \
                    dbl_part:bmc dbl_part:quiet_bmc dbl_part:free_bitmap \
                    dbl_quota:induct dbl_quota:bmc

formal_name = $(patsubst dbl_%,%,$(firstword $(subst :, ,$(1))))_$(lastword $(subst :, ,$(1)))
formal_run  = $(strip $(foreach run,$(FORMAL_RUNS) $(FORMAL_DEEP_RUNS), \
                $(if $(filter $(1),$(call formal_name,$(run))),$(run))))

.PHONY: formal formal-deep

# Every run is a target of its own, so make -j runs them side by side
formal: $(foreach run,$(FORMAL_RUNS),formal-$(call formal_name,$(run)))

formal-deep: $(foreach run,$(FORMAL_DEEP_RUNS),formal-$(call formal_name,$(run)))

# A run passes only when sby meets the task's expectation: PASS, or FAIL for
# a task that expects the counterexample of a reach event. UNKNOWN, ERROR,
# TIMEOUT or a missing status file fail the target, so an undecided proof
# never passes. A reach or cover run whose step cannot be read from its log
# fails as well, because its figure would be lost.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@run='$(call formal_run,$*)'; name=$*; \
	if [ -z "$$run" ]; then echo "formal $$name: no such run"; exit 1; fi; \
	file=$${run%%:*}; task=$${run##*:}; \
	dir=$(CURDIR)/$(FORMAL_DIR)/$$name; log=$(CURDIR)/$(FORMAL_DIR)/$$name.log; \
	start=$$(date +%s); \
	( cd formal && timeout $(FORMAL_TIMEOUT) sby -f $$file.sby -d $$dir $$task ) > $$log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	code=$$(awk 'NR == 1 { print $$2 }' $$dir/status 2>/dev/null); \
	mode=$$(awk '$$1 == "mode" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	depth=$$(awk '$$1 == "depth" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	step=$$(grep -oE 'asserted in frame [0-9]+|failed assertion .* (in )?step [0-9]+' $$log | grep -oE '[0-9]+$$' | head -1); \
	last=$$(grep -oE 'reached cover statement .* step [0-9]+' $$log | grep -oE '[0-9]+$$' | sort -n | tail -1); \
	if [ "$$code" != 0 ]; then \
	  echo "formal $$name: FAIL, $${result:-no status} after $$seconds s, see $$log"; \
	  grep -E 'failed assertion|counterexample trace|asserted in frame' $$log | head -5 | sed 's/^/  /'; \
	  exit 1; \
	elif [ "$$result" = FAIL ] && [ -z "$$step" ]; then \
	  echo "formal $$name: FAIL, reach event found but no step in $$log ($$seconds s)"; \
	  exit 1; \
	elif [ "$$result" = FAIL ]; then \
	  echo "formal $$name: reached at step $$step ($$seconds s)"; \
	elif [ "$$mode" = cover ] && [ -z "$$last" ]; then \
	  echo "formal $$name: FAIL, covers passed but no step in $$log ($$seconds s)"; \
	  exit 1; \
	elif [ "$$mode" = cover ]; then \
	  echo "formal $$name: every cover reached, the last at step $$last ($$seconds s)"; \
	elif [ "$$mode" = prove ]; then \
	  echo "formal $$name: proved ($$seconds s)"; \
	else \
	  echo "formal $$name: bounded, depth $$depth, no counterexample ($$seconds s)"; \
	fi
