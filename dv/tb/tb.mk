# ============================================================================
# tb.mk : top-level Verilator testbench builds, tests and measurements
# ============================================================================

TB_DIR      := dv/tb
TB_CASES    := dv/tests/cases
TB_SRCS     := $(addprefix $(TB_DIR)/,tb_main.cpp tb_tests.cpp tb_measure.cpp tb_frame.cpp \
               tb_harness.cpp tb_axi_mem.cpp tb_shader.cpp tb_stream.cpp tb_util.cpp tb_review.cpp \
               tb_random.cpp tb_directed.cpp tb_rules.cpp tb_passes.cpp) \
               dv/ref/hy_ref.cpp
TB_HDRS     := $(wildcard $(TB_DIR)/*.h) dv/ref/hy_ref.h $(TB_DIR)/tb_public.vlt
TB_RTL      := $(shell grep "\.sv$$" rtl/hy_files.f 2>/dev/null)
TB_CXXFLAGS := -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath dv/ref)

# The generated model compiles in a fraction of the time at -O1 and -O0 and
# simulates as fast as at -O2
TB_VFLAGS   := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
               -j $(NPROC) --top-module hy_tbr_top -Wno-fatal -Wno-lint -Wno-style \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
TB_RUN      := +verilator+rand+reset+2
TB_JOBS     ?= $(NPROC)
TB_TIMEOUT  := 900

.PHONY: tb-large tb-small tb-unit test-top measure tb-large-trace tb-small-trace

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

tb-large: $(BUILD)/tb_large/Vhy_tbr_top
tb-small: $(BUILD)/tb_small/Vhy_tbr_top
tb-large-trace: $(BUILD)/tb_large/trace/Vhy_tbr_top
tb-small-trace: $(BUILD)/tb_small/trace/Vhy_tbr_top

$(BUILD)/tb_large/Vhy_tbr_top: $(TB_SRCS) $(TB_HDRS) $(TB_RTL) rtl/hy_large.f
	@mkdir -p $(dir $@)obj
	$(VERILATOR) $(TB_VFLAGS) $(TB_DIR)/tb_public.vlt -f rtl/hy_large.f -CFLAGS "$(TB_CXXFLAGS)" \
	  --Mdir $(BUILD)/tb_large/obj -o $(abspath $@) $(abspath $(TB_SRCS))

$(BUILD)/tb_small/Vhy_tbr_top: $(TB_SRCS) $(TB_HDRS) $(TB_RTL) rtl/hy_small.f
	@mkdir -p $(dir $@)obj
	$(VERILATOR) $(TB_VFLAGS) $(TB_DIR)/tb_public.vlt -f rtl/hy_small.f -CFLAGS "$(TB_CXXFLAGS) -DHY_TB_SMALL" \
	  --Mdir $(BUILD)/tb_small/obj -o $(abspath $@) $(abspath $(TB_SRCS))

# Waveform builds for triage of one failing case
$(BUILD)/tb_large/trace/Vhy_tbr_top: $(TB_SRCS) $(TB_HDRS) $(TB_RTL) rtl/hy_large.f
	@mkdir -p $(dir $@)obj
	$(VERILATOR) $(TB_VFLAGS) --trace $(TB_DIR)/tb_public.vlt -f rtl/hy_large.f -CFLAGS "$(TB_CXXFLAGS)" \
	  --Mdir $(BUILD)/tb_large/trace/obj -o $(abspath $@) $(abspath $(TB_SRCS))

$(BUILD)/tb_small/trace/Vhy_tbr_top: $(TB_SRCS) $(TB_HDRS) $(TB_RTL) rtl/hy_small.f
	@mkdir -p $(dir $@)obj
	$(VERILATOR) $(TB_VFLAGS) --trace $(TB_DIR)/tb_public.vlt -f rtl/hy_small.f -CFLAGS "$(TB_CXXFLAGS) -DHY_TB_SMALL" \
	  --Mdir $(BUILD)/tb_small/trace/obj -o $(abspath $@) $(abspath $(TB_SRCS))

# Bus models against their own masters
TB_UNIT_SRCS := $(addprefix $(TB_DIR)/,tb_unit.cpp tb_axi_mem.cpp tb_shader.cpp tb_stream.cpp \
                tb_util.cpp)

$(BUILD)/tb_unit/tb_unit: $(TB_UNIT_SRCS) $(TB_HDRS)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O2 -Wall -Wextra -o $@ $(TB_UNIT_SRCS)

tb-unit: $(BUILD)/tb_unit/tb_unit
	$(BUILD)/tb_unit/tb_unit

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# A case is the word name_seed, and a list's known issues leave its other
# lists
tb_cases     = $(shell awk '!/^\#/ && NF == 2 {print $$1 "_" $$2}' $(1))

define TB_LISTS
TB_known_$(1)   := $$(call tb_cases,$(TB_CASES)/known_$(1).list)
TB_top_$(1)     := $$(filter-out $$(TB_known_$(1)),$$(call tb_cases,$(TB_CASES)/top.list))
TB_review_$(1)  := $$(filter-out $$(TB_known_$(1)),$$(call tb_cases,$(TB_CASES)/review.list))
TB_measure_$(1) := $$(filter-out $$(TB_known_$(1)),$$(call tb_cases,$(TB_CASES)/measure.list))
endef

$(foreach b,$(BUILDS),$(eval $(call TB_LISTS,$(b))))

# Result files of lists $(2) in folders $(1)_ of builds $(3). Cases that take
# minutes come first, so that short ones fill the tail of a parallel run.
TB_LONG     := random_large review_dr7 partial_reload axi_errors exhaustion axi_error_clients \
               random_edges random degenerate review_dr16 backpressure
tb_results   = $(call uniq,$(foreach name,$(TB_LONG) all,$(foreach b,$(3),$(patsubst %,$(BUILD)/$(1)_$(b)/logs/%.result, \
               $(filter $(if $(filter all,$(name)),%,$(name)_%),$(foreach list,$(2),$(TB_$(list)_$(b))))))))

# One case of binary folder $(1) and build $(2). It passes when the model
# exits cleanly with a PASS line last, and $(3) adds plus-arguments and $(4)
# a further check. A failing case still makes its result file. A case killed
# at the time limit can leave an empty log, because its output is buffered,
# so its result line names the limit.
define tb_case
@mkdir -p $(1)/logs; case=$*; rm -f $(1)/logs/$$case.*; name=$${case%_*}; seed=$${case##*_}; log=$(1)/logs/$$case.log; \
timeout $(TB_TIMEOUT) $(1)/Vhy_tbr_top $(TB_RUN) +verilator+seed+$$seed $(3) +test=$$name +seed=$$seed \
  > $$log 2>&1; status=$$?; \
[ $$status -eq 124 ] && limit="ran past $(TB_TIMEOUT) s, " || limit=""; \
tail -n 1 $$log | grep -q "^PASS" $(4) || status=1; \
if [ $$status -eq 0 ]; then echo "PASS $(2) $$name $$seed"; \
else echo "FAIL $(2) $$name $$seed ($${limit}see $$log)"; fi > $@
endef

# The results of one list in list order, printed and kept as its summary
define tb_summary
@cat $(foreach case,$(TB_$(3)_$(2)),$(BUILD)/$(1)_$(2)/logs/$(case).result) /dev/null \
  > $(BUILD)/$(1)_$(2)/logs/$(3).summary
@cat $(BUILD)/$(1)_$(2)/logs/$(3).summary
endef

$(BUILD)/tb_large/logs/%.result: $(BUILD)/tb_large/Vhy_tbr_top FORCE
	$(call tb_case,$(BUILD)/tb_large,large)

$(BUILD)/tb_small/logs/%.result: $(BUILD)/tb_small/Vhy_tbr_top FORCE
	$(call tb_case,$(BUILD)/tb_small,small)

# Known-issue runs are reported but do not fail the target; each one is
# listed with its reason in the README
test-top: tb-unit tb-large tb-small
	$(call run_make,$(TB_JOBS),$(call tb_results,tb,top review known,$(BUILDS)))
	$(call tb_summary,tb,large,top)
	$(call tb_summary,tb,small,top)
	$(call tb_summary,tb,large,review)
	$(call tb_summary,tb,small,review)
	$(call tb_summary,tb,large,known)
	$(call tb_summary,tb,small,known)
	@! grep -q '^FAIL' $(foreach b,$(BUILDS),$(BUILD)/tb_$(b)/logs/top.summary $(BUILD)/tb_$(b)/logs/review.summary)

measure: tb-large tb-small
	$(call run_make,$(TB_JOBS),$(call tb_results,tb,measure,$(BUILDS)))
	$(call tb_summary,tb,large,measure)
	$(call tb_summary,tb,small,measure)
	@grep -h '^MEASURE' $(foreach b,$(BUILDS),$(patsubst %,$(BUILD)/tb_$(b)/logs/%.log,$(TB_measure_$(b)))) | sort
	@! grep -h '^MEASURE.*MISSED' $(foreach b,$(BUILDS),$(patsubst %,$(BUILD)/tb_$(b)/logs/%.log,$(TB_measure_$(b))))
	@! grep -q '^FAIL' $(foreach b,$(BUILDS),$(BUILD)/tb_$(b)/logs/measure.summary)
