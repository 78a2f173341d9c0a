# ============================================================================
# unit.mk : list manager unit testbench
# ============================================================================

LM_DIR    := dv/unit/list_manager
LM_OUT    := $(BUILD)/list_manager
LM_RTL    := rtl/hy_pkg.sv rtl/hy_fifo.sv rtl/hy_arb_rr.sv rtl/hy_ram_1r1w.sv \
             $(wildcard rtl/macros/*.sv) rtl/hy_list_manager_pkg.sv \
             rtl/hy_list_manager_map.sv rtl/hy_list_manager_tags.sv \
             rtl/hy_list_manager_append.sv rtl/hy_list_manager_wr.sv \
             rtl/hy_list_manager_queue.sv rtl/hy_list_manager_control.sv \
             rtl/hy_list_manager.sv $(LM_DIR)/tb_list_manager_top.sv
LM_SRCS   := $(LM_DIR)/tb_list_manager.cpp
LM_VFLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
             -j $(NPROC) --top-module tb_list_manager_top -Wno-fatal -Wno-lint -Wno-style
LM_RUN    := +verilator+rand+reset+2

# Cache configurations: the smallest one thrashes on every frame, the
# default one is the size built into the top level
LM_CONFIGS := s2w1 s4w2 s16w2
LM_SETS_s2w1  := 2
LM_WAYS_s2w1  := 1
LM_SETS_s4w2  := 4
LM_WAYS_s4w2  := 2
LM_SETS_s16w2 := 16
LM_WAYS_s16w2 := 2

# Sets and ways that slang must elaborate, from one set to the largest
# cache a bank can address
LM_ELAB   := 1:2 2:1 2:2 4:1 4:2 16:2 64:4 256:1

LM_SEEDS  ?= 1 2 3 4 5 6
LM_SHARED_SEEDS ?= 1 2 3
LM_ERROR_SEEDS ?= 1 2 3 4 5 6

.PHONY: test-list-manager

define LM_BUILD
$(LM_OUT)/$(1)_$(2)/tb_list_manager: $(LM_RTL) $(LM_SRCS)
	@mkdir -p $(LM_OUT)/$(1)_$(2)/obj
	$(VERILATOR) $(LM_VFLAGS) $(if $(filter small,$(1)),-DHY_SMALL) \
	  -GSETS=$(LM_SETS_$(2)) -GWAYS=$(LM_WAYS_$(2)) \
	  -CFLAGS "-O2 -std=c++17 $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(LM_OUT)/$(1)_$(2)/obj -o $$(abspath $$@) $(LM_RTL) $(abspath $(LM_SRCS))
endef

$(foreach b,$(BUILDS),$(foreach c,$(LM_CONFIGS),$(eval $(call LM_BUILD,$(b),$(c)))))

LM_BINS := $(foreach b,$(BUILDS),$(foreach c,$(LM_CONFIGS),$(LM_OUT)/$(b)_$(c)/tb_list_manager))

# Every seed runs three frames with random heap sizes, so partial passes,
# refills, evictions and flushes all occur. The smallest cache must write
# beats again after a refill, the case where write strobes matter. The
# rate run must take a two-entry beat every clock once the tiles hit.
# The shared runs draw neighbouring tiles, so header refills read beats
# whose other headers are still being written, and must see that case.
# The error runs drop a fifth of the writes, and each must touch a tile
# again after its header write was dropped. Every write must still fall
# inside the heap or the header tables, and no byte may be written while an
# earlier write to it is outstanding.
test-list-manager: $(LM_BINS)
	@fail=0; \
	for b in $(BUILDS); do \
	  for c in $(LM_ELAB); do \
	    define=""; [ $$b = small ] && define=-DHY_SMALL; \
	    if $(SLANG) -q $$define --top hy_list_manager \
	         -G SETS=$${c%%:*} -G WAYS=$${c##*:} $(filter rtl/%,$(LM_RTL)); then \
	      echo "PASS slang $$b sets $${c%%:*} ways $${c##*:}"; \
	    else \
	      echo "FAIL slang $$b sets $${c%%:*} ways $${c##*:}"; fail=1; \
	    fi; \
	  done; \
	done; \
	for bin in $(LM_BINS); do \
	  extra=""; \
	  case $$bin in *_s2w1/*) extra="--min-rewrites=1";; esac; \
	  for seed in $(LM_SEEDS); do \
	    if $$bin --seed=$$seed --frames=3 --triangles=1500 $$extra $(LM_RUN) > $$bin.seed$$seed.log 2>&1; then \
	      echo "PASS $$bin seed $$seed: $$(tail -1 $$bin.seed$$seed.log)"; \
	    else \
	      echo "FAIL $$bin seed $$seed (log $$bin.seed$$seed.log)"; tail -5 $$bin.seed$$seed.log; fail=1; \
	    fi; \
	  done; \
	done; \
	for bin in $(filter %_s2w1/tb_list_manager %_s4w2/tb_list_manager,$(LM_BINS)); do \
	  for seed in $(LM_SHARED_SEEDS); do \
	    log=$$bin.shared$$seed.log; \
	    if $$bin --seed=$$seed --frames=3 --triangles=1500 --tile-span=48 --min-shared-reads=1 \
	         $(LM_RUN) > $$log 2>&1; then \
	      echo "PASS $$bin shared seed $$seed: $$(tail -1 $$log)"; \
	    else \
	      echo "FAIL $$bin shared seed $$seed (log $$log)"; tail -5 $$log; fail=1; \
	    fi; \
	  done; \
	done; \
	for bin in $(filter %_s2w1/tb_list_manager %_s4w2/tb_list_manager,$(LM_BINS)); do \
	  for seed in $(LM_ERROR_SEEDS); do \
	    log=$$bin.errors$$seed.log; \
	    if $$bin --seed=$$seed --frames=3 --triangles=1500 --write-errors=20 --min-stale-touches=1 \
	         $(LM_RUN) > $$log 2>&1; then \
	      echo "PASS $$bin errors seed $$seed: $$(tail -1 $$log)"; \
	    else \
	      echo "FAIL $$bin errors seed $$seed (log $$log)"; tail -5 $$log; fail=1; \
	    fi; \
	  done; \
	done; \
	for b in $(BUILDS); do \
	  bin=$(LM_OUT)/$${b}_s16w2/tb_list_manager; \
	  if $$bin --rate --min-rate=2.0 --frames=1 --triangles=200 --chunks=1000000 $(LM_RUN) > $$bin.rate.log 2>&1; then \
	    echo "PASS $$bin rate: $$(grep '^rate' $$bin.rate.log)"; \
	  else \
	    echo "FAIL $$bin rate (log $$bin.rate.log)"; tail -3 $$bin.rate.log; fail=1; \
	  fi; \
	done; \
	exit $$fail
