# ============================================================================
# formal.mk : SymbiYosys proofs of the ordering, list and AXI units
# ============================================================================

FORMAL_DIR  := dv/formal
FORMAL_OUT  := $(BUILD)/formal
SBY         ?= sby

# Proof and task pairs, run side by side. The list manager's cover tasks
# belong here, because its bounded proofs count only where they reach. The
# arbiter's cover task checks that one client alone can fill each master
# limit.
FORMAL_RUNS := axi_arbiter:prove axi_arbiter:reach quad_order:order quad_order:bound list_manager:prove \
               list_manager:narrow list_manager:flush list_manager:reach \
               list_manager:reachlink list_manager:reachflush

# Cover runs at the proof depths, which show what the bounded proofs reach
FORMAL_REACH := quad_order:reach

.PHONY: formal formal-reach

formal-reach:
	$(MAKE) --no-print-directory formal FORMAL_RUNS="$(FORMAL_REACH)"

# A run is named proof_task, and a task name holds no underscore
$(FORMAL_OUT)/%.rc: FORCE
	@mkdir -p $(FORMAL_OUT); run=$*; \
	$(SBY) -f -d $(FORMAL_OUT)/$$run $(FORMAL_DIR)/$${run%_*}.sby $${run##*_} > $(FORMAL_OUT)/$$run.log 2>&1; \
	echo $$? > $@

formal:
	@rm -f $(patsubst %,$(FORMAL_OUT)/%.rc,$(subst :,_,$(FORMAL_RUNS)))
	$(call run_make,$(NPROC),$(patsubst %,$(FORMAL_OUT)/%.rc,$(subst :,_,$(FORMAL_RUNS))))
	@fail=0; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; log=$(FORMAL_OUT)/$${proof}_$${task}.log; \
	  rc=$$(cat $(FORMAL_OUT)/$${proof}_$${task}.rc 2>/dev/null || echo missing); \
	  status=$$(grep -o 'DONE ([A-Z]*' $$log | tail -1 | cut -c7-); \
	  time=$$(grep -o 'Elapsed clock time.*(\([0-9]*\))' $$log | tail -1 | grep -o '([0-9]*)' | tr -d '()'); \
	  if [ "$$rc" = 0 ] && [ "$$status" = PASS ]; then \
	    echo "PASS formal $$proof $$task ($${time} s)"; \
	  else \
	    echo "FAIL formal $$proof $$task: $${status:-no result}, rc $$rc (see $$log)"; \
	    grep -h 'failed assertion\|summary: .*FAIL\|TIMEOUT' $$log | head -5; fail=1; \
	  fi; \
	done; \
	exit $$fail
