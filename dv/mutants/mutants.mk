# ============================================================================
# mutants.mk : mutant runs against the covering tests
# ============================================================================

ifndef HY_MUTANTS_MK
HY_MUTANTS_MK := 1

MUTANT_DIR   := dv/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv
MUTANT_JOBS  ?= 5

# Units whose own tests pass; their rows run in CI
MUTANT_UNITS := list_manager quad_order

.PHONY: mutants mutants-check mutant-build-test-list-manager mutant-build-test-quad-order \
        mutant-build-test-top mutant-build-measure

mutants:
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) \
	  --make-jobs $$(( $(NPROC) / $(MUTANT_JOBS) > 0 ? $(NPROC) / $(MUTANT_JOBS) : 1 )) \
	  --units $(MUTANT_UNITS)

# Every row still applies to the current RTL
mutants-check:
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --dry-run \
	  --units $$(awk -F'\t' '!/^#/ && $$1 != "id" {print $$4}' $(MUTANT_TABLE) | sort -u)

# ----------------------------------------------------------------------------
# Build goals
# ----------------------------------------------------------------------------

# run.py builds a mutant before testing it, so a fault that does not compile
# is reported as a build error and never counted as a kill
mutant-build-test-list-manager: $(LM_BINS)

mutant-build-test-quad-order: $(QO_BINS) $(QO_FAULT_BINS)

mutant-build-test-top: $(BUILD)/tb_unit/tb_unit $(BUILD)/tb_large/Vhy_tbr_top \
                       $(BUILD)/tb_small/Vhy_tbr_top

mutant-build-measure: $(BUILD)/tb_large/Vhy_tbr_top $(BUILD)/tb_small/Vhy_tbr_top

endif
