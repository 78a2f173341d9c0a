# ============================================================================
# unit.mk : quad ordering unit testbench
# ============================================================================

QO_DIR    := dv/unit/quad_order
QO_OUT    := $(BUILD)/quad_order
QO_RTL    := rtl/hy_pkg.sv rtl/hy_fifo.sv rtl/hy_ram_1r1w.sv $(wildcard rtl/macros/*.sv) \
             rtl/hy_quad_order_reserve.sv rtl/hy_quad_order_link.sv \
             rtl/hy_quad_order_pick.sv rtl/hy_quad_order_valid.sv \
             rtl/hy_quad_order_count.sv rtl/hy_quad_order_core.sv rtl/hy_quad_order.sv
QO_SRCS   := $(QO_DIR)/tb_quad_order.cpp
QO_VFLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
             -j $(NPROC) --top-module hy_quad_order -Wno-fatal -Wno-lint -Wno-style
QO_RUN    := +verilator+rand+reset+2
QO_SEEDS  ?= 1 2 3 4 5 6

# Requests per clock in the rate run (no back pressure, no early kills,
# shader latency 40 to 120 clocks, tiles long enough to hide the buffer turn)
QO_MIN_RATE_large := 1.8
QO_MIN_RATE_small := 0.9

# Fault builds: each drops one rule from a copy of one file and is built
# without the RTL assertions, so the testbench's own checks must fail.
# compare: a predecessor retiring in the link clock is still linked.
# forward: the scoreboard word written one clock earlier is not forwarded.
# owner: quads are picked before their tile buffer owns its RAM buffer.
# claim: a tile claims ahead of the RAM buffer's owner without waiting for it.
QO_FAULTS      := compare forward owner claim
QO_FILE_compare := hy_quad_order_link
QO_FILE_forward := hy_quad_order_link
QO_FILE_owner   := hy_quad_order_core
QO_FILE_claim   := hy_quad_order_reserve
QO_SED_compare := s/if (ret_valid_r\[r\] && (ret_tag_r\[r\] == reg_pred\[l\]\[p\])) begin/if (0) begin/
QO_SED_forward := s/if (fwd_valid_r\[reg_bank\[l\]\] && (fwd_addr_r\[reg_bank\[l\]\] == reg_addr\[l\])) begin/if (0) begin/
QO_SED_owner   := s/assign owned_tags = owned_tags_r;/assign owned_tags = owned_tags_r | ~owned_tags_r;/
QO_SED_claim   := s/ds_done\[b\] = claim_owned\[b\] ||/ds_done[b] = 1 ||/

.PHONY: test-quad-order test-quad-order-reduced

define QO_BUILD
$(QO_OUT)/$(1)/tb_quad_order: $(QO_RTL) $(QO_SRCS)
	@mkdir -p $(QO_OUT)/$(1)/obj
	$(VERILATOR) $(QO_VFLAGS) $(if $(filter small,$(1)),-DHY_SMALL) \
	  -CFLAGS "-O2 -std=c++17 $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(QO_OUT)/$(1)/obj -o $$(abspath $$@) $(QO_RTL) $(abspath $(QO_SRCS))
endef

$(foreach b,$(BUILDS),$(eval $(call QO_BUILD,$(b))))

define QO_FAULT_BUILD
$(QO_OUT)/fault_$(1)/$(QO_FILE_$(1)).sv: rtl/$(QO_FILE_$(1)).sv
	@mkdir -p $$(@D)
	sed '$(QO_SED_$(1))' $$< > $$@
	@! cmp -s $$< $$@ || { echo "quad order fault $(1) not applied"; rm -f $$@; exit 1; }

$(QO_OUT)/fault_$(1)/tb_quad_order: $(QO_RTL) $(QO_SRCS) $(QO_OUT)/fault_$(1)/$(QO_FILE_$(1)).sv
	@mkdir -p $(QO_OUT)/fault_$(1)/obj
	$(VERILATOR) $(QO_VFLAGS) -DSYNTHESIS -CFLAGS "-O2 -std=c++17" \
	  --Mdir $(QO_OUT)/fault_$(1)/obj -o $$(abspath $$@) \
	  $$(subst rtl/$(QO_FILE_$(1)).sv,$(QO_OUT)/fault_$(1)/$(QO_FILE_$(1)).sv,$(QO_RTL)) \
	  $(abspath $(QO_SRCS))
endef

$(foreach f,$(QO_FAULTS),$(eval $(call QO_FAULT_BUILD,$(f))))

QO_BINS := $(foreach b,$(BUILDS),$(QO_OUT)/$(b)/tb_quad_order)

QO_FAULT_BINS := $(foreach f,$(QO_FAULTS),$(QO_OUT)/fault_$(f)/tb_quad_order)

# Shell steps on the testbench named by bin, which set fail on a failure
QO_SEED_RUNS = for seed in $(QO_SEEDS); do for mode in fast slow race; do \
  flag=""; [ $$mode != fast ] && flag="--$$mode"; log=$$bin.seed$$seed.$$mode.log; \
  if $$bin --seed=$$seed $$flag $(QO_RUN) > $$log 2>&1; then \
    echo "PASS $$bin seed $$seed $$mode: $$(tail -1 $$log)"; \
  else echo "FAIL $$bin seed $$seed $$mode (log $$log)"; tail -5 $$log; fail=1; fi; \
  done; done

QO_FAIR_RUN = log=$$bin.fair.log; \
  if $$bin --seed=1 --fair $(QO_RUN) > $$log 2>&1; then \
    echo "PASS $$bin fair: $$(tail -1 $$log)"; \
  else echo "FAIL $$bin fair (log $$log)"; tail -5 $$log; fail=1; fi

# Every seed runs a fast, a slow and a race environment, each build runs the
# rate and fairness checks, and each fault build must fail on at least one of
# the seeds.
test-quad-order: $(QO_BINS) $(QO_FAULT_BINS)
	@fail=0; \
	for bin in $(QO_BINS); do \
	  $(QO_SEED_RUNS); \
	done; \
	for b in $(BUILDS); do \
	  bin=$(QO_OUT)/$$b/tb_quad_order; log=$$bin.rate.log; \
	  min=$(QO_MIN_RATE_large); [ $$b = small ] && min=$(QO_MIN_RATE_small); \
	  if $$bin --seed=1 --rate --tiles=20 --triangles=200 --min-rate=$$min $(QO_RUN) \
	       > $$log 2>&1; then \
	    echo "PASS $$bin rate: $$(tail -1 $$log)"; \
	  else \
	    echo "FAIL $$bin rate (log $$log)"; tail -5 $$log; fail=1; \
	  fi; \
	  $(QO_FAIR_RUN); \
	done; \
	for bin in $(QO_FAULT_BINS); do \
	  caught=0; \
	  for seed in $(QO_SEEDS); do \
	    for flag in "" --race; do \
	      if ! $$bin --seed=$$seed $$flag $(QO_RUN) > $$bin.seed$$seed$$flag.log 2>&1; then \
	        caught=$$((caught + 1)); \
	      fi; \
	    done; \
	  done; \
	  if [ $$caught -gt 0 ]; then echo "PASS $$bin fails as expected ($$caught of 12 runs)"; \
	  else echo "FAIL $$bin passed every seed"; fail=1; fi; \
	done; \
	exit $$fail

# ----------------------------------------------------------------------------
# Reduced tag count
# ----------------------------------------------------------------------------

# The whole unit at the tag count of the hy_quad_order_core layout blocks in
# syn/pnr.mk. The rate check is left out, because fewer tags than the shader
# latency covers cannot sustain the full rate. Not part of test.
QO_REDUCED_TAGS_large := 32
QO_REDUCED_TAGS_small := 64

define QO_REDUCED_BUILD
$(QO_OUT)/reduced_$(1)/tb_quad_order: $(QO_RTL) $(QO_SRCS) $(QO_DIR)/unit.mk
	@mkdir -p $(QO_OUT)/reduced_$(1)/obj
	$(VERILATOR) $(QO_VFLAGS) $(if $(filter small,$(1)),-DHY_SMALL) -GTAG_COUNT=$(QO_REDUCED_TAGS_$(1)) \
	  -CFLAGS "-O2 -std=c++17 -DHY_TB_TAGS=$(QO_REDUCED_TAGS_$(1)) $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(QO_OUT)/reduced_$(1)/obj -o $$(abspath $$@) $(QO_RTL) $(abspath $(QO_SRCS))
endef

$(foreach b,$(BUILDS),$(eval $(call QO_REDUCED_BUILD,$(b))))

test-quad-order-reduced: $(foreach b,$(BUILDS),$(QO_OUT)/reduced_$(b)/tb_quad_order)
	@fail=0; \
	for b in $(BUILDS); do \
	  bin=$(QO_OUT)/reduced_$$b/tb_quad_order; \
	  $(QO_SEED_RUNS); \
	  $(QO_FAIR_RUN); \
	done; \
	exit $$fail
