# ==============================================================================
# formal.mk
# Proof and bounded check runs of the slice
# ==============================================================================

FORMAL_DIR      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600

# sby file and task of every run
FORMAL_RUNS    := dbl_draw:formal dbl_draw:layout dbl_draw:full \
                  dbl_formal:safety dbl_formal:bound dbl_part:cut_induct

# Longer partition runs, outside CI
FORMAL_PART_RUNS := dbl_part:bmc dbl_part:free_bitmap

.PHONY: formal formal-part

formal: RUNS = $(FORMAL_RUNS)
formal-part: RUNS = $(FORMAL_PART_RUNS)

# A run passes only when sby reports PASS. FAIL, UNKNOWN, ERROR, TIMEOUT or a
# missing status file fail the target, so an undecided proof never passes.
formal formal-part:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for run in $(RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; name=$${file#dbl_}_$$task; \
	  dir=$(CURDIR)/$(FORMAL_DIR)/$$name; log=$(CURDIR)/$(FORMAL_DIR)/$$name.log; \
	  start=$$(date +%s); \
	  ( cd formal && timeout $(FORMAL_TIMEOUT) sby -f $$file.sby -d $$dir $$task ) > $$log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  if [ "$$result" = PASS ] && [ "$$mode" = prove ]; then \
	    echo "formal $$name: proved ($$seconds s)"; \
	  elif [ "$$result" = PASS ]; then \
	    echo "formal $$name: bounded, depth $$depth, no counterexample ($$seconds s)"; \
	  else \
	    echo "formal $$name: FAIL, $${result:-no status} after $$seconds s, see $$log"; \
	    grep -E 'failed assertion|counterexample trace' $$log | head -5 | sed 's/^/  /'; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
