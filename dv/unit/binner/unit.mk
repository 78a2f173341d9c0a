# ============================================================================
# unit.mk : binner unit testbench
# ============================================================================

BN_DIR    := dv/unit/binner
BN_OUT    := $(BUILD)/binner
BN_RTL    := rtl/hy_pkg.sv rtl/hy_fifo.sv rtl/hy_binner_pkg.sv $(filter-out rtl/hy_binner_pkg.sv,$(wildcard rtl/hy_binner*.sv)) \
             $(BN_DIR)/tb_binner_top.sv
BN_SRCS   := $(BN_DIR)/tb_binner.cpp dv/ref/hy_ref.cpp dv/tb/tb_util.cpp
BN_VFLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
             -j $(NPROC) --top-module tb_binner_top -Wno-fatal -Wno-lint -Wno-style
BN_RUN    := +verilator+rand+reset+2
BN_SEEDS  ?= 1 2 3

.PHONY: test-binner

define BN_BUILD
$(BN_OUT)/$(1)/tb_binner: $(BN_RTL) $(BN_SRCS) dv/ref/hy_ref.h
	@mkdir -p $(BN_OUT)/$(1)/obj
	$(VERILATOR) $(BN_VFLAGS) $(if $(filter small,$(1)),-DHY_SMALL) \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/ref) -I$(abspath dv/tb) $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(BN_OUT)/$(1)/obj -o $$(abspath $$@) $(BN_RTL) $(abspath $(BN_SRCS))
endef

$(foreach b,$(BUILDS),$(eval $(call BN_BUILD,$(b))))

BN_BINS := $(foreach b,$(BUILDS),$(BN_OUT)/$(b)/tb_binner)

# Random frames with the stream and the list manager side never stalling,
# then with random stalls on both, the rate run by triangle shape, and the
# share of entries that cover no sample. A run named in the known-issue list
# is reported but does not fail the target.
test-binner: $(BN_BINS)
	@fail=0; \
	for b in $(BUILDS); do \
	  bin=$(BN_OUT)/$$b/tb_binner; \
	  for run in $(foreach s,$(BN_SEEDS),seed$(s):--seed=$(s) bp$(s):--seed=$(s)+--backpressure) rate:--rate empty:--empty; do \
	    name=$${run%%:*}; args=$$(echo $${run#*:} | tr + ' '); \
	    if $$bin $$args $(BN_RUN) > $$bin.$$name.log 2>&1; then \
	      echo "PASS $$b binner $$name"; \
	    elif grep -qx "$$b $$name" $(BN_DIR)/known.list; then \
	      echo "FAIL $$b binner $$name, known issue (log $$bin.$$name.log)"; \
	    else \
	      echo "FAIL $$b binner $$name (log $$bin.$$name.log)"; grep -m 5 '^ERROR' $$bin.$$name.log; fail=1; \
	    fi; \
	    grep '^MEASURE' $$bin.$$name.log || true; \
	  done; \
	done; \
	exit $$fail
