# ============================================================================
# mutants.mk : mutant runs against the covering tests
# ============================================================================

ifndef HY_MUTANTS_MK
HY_MUTANTS_MK := 1

MUTANT_DIR   := dv/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv
MUTANT_JOBS  ?= $(NPROC)
MUTANT_UNITS := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" {print $$4}' $(MUTANT_TABLE) | sort -u)

.PHONY: mutants mutants-check mutant-build-test-list-manager mutant-build-test-quad-order \
        mutant-build-large mutant-build-small

# The baseline build takes the whole machine, then rows run MUTANT_JOBS at a
# time with one job each
mutants:
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) \
	  --make-jobs $(NPROC) --units $(MUTANT_UNITS)

# Every row still applies to the current RTL
mutants-check:
	python3 $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) --dry-run --units $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Build goals
# ----------------------------------------------------------------------------

# run.py builds a mutant before testing it, so a fault that does not compile
# is reported as a build error and never counted as a kill
mutant-build-test-list-manager: $(LM_BINS)

mutant-build-test-quad-order: $(QO_BINS) $(QO_FAULT_BINS)

mutant-build-large: $(BUILD)/tb_large/Vhy_tbr_top

mutant-build-small: $(BUILD)/tb_small/Vhy_tbr_top

# Top-level mutant builds go through ccache at -O0, because a mutant runs one
# short case. Modules are kept apart and the DFG pass is off, so that a
# one-line change rewrites only its own module's files and not the global
# temporaries of every other one. run.py sets MUTANT_CACHE.
ifdef MUTANT_CACHE
TB_VFLAGS += --output-groups 0 -fno-inline -fno-dfg \
             -MAKEFLAGS "OBJCACHE=ccache OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Unit rows share the Verilator runtime and testbench objects
LM_VFLAGS += -MAKEFLAGS "OBJCACHE=ccache"
QO_VFLAGS += -MAKEFLAGS "OBJCACHE=ccache"
export CCACHE_DIR     := $(MUTANT_CACHE)
export CCACHE_BASEDIR := $(abspath .)
export CCACHE_NOHASHDIR := 1
endif

endif
