# ============================================================================
# tb.mk : top-level Verilator testbench builds, tests and measurements
# ============================================================================

TB_DIR      := dv/tb
TB_CASES    := dv/tests/cases
TB_SRCS     := $(addprefix $(TB_DIR)/,tb_main.cpp tb_tests.cpp tb_measure.cpp tb_frame.cpp \
               tb_harness.cpp tb_axi_mem.cpp tb_shader.cpp tb_stream.cpp tb_util.cpp tb_review.cpp \
               tb_random.cpp tb_directed.cpp) \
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

# Each line of a list is one process; a log per run is kept next to the build
define tb_run_list
	@mkdir -p $(BUILD)/tb_$(1)/logs
	@grep -v '^#' $(2) | awk 'NF == 2' | \
	  awk 'NR == FNR { if ($$0 !~ /^#/ && NF == 2) known[$$1 " " $$2] = 1; next } \
	       !(($$1 " " $$2) in known) || "$(3)" == "known"' $(TB_CASES)/known_$(1).list - | \
	  xargs -r -P $(TB_JOBS) -L 1 sh -c 'timeout 900 $(BUILD)/tb_$(1)/Vhy_tbr_top $(TB_RUN) \
	    +verilator+seed+$$1 +test=$$0 +seed=$$1 > $(BUILD)/tb_$(1)/logs/$$0_$$1.log 2>&1; \
	    status=$$?; tail -n 1 $(BUILD)/tb_$(1)/logs/$$0_$$1.log | grep -q "^PASS" || status=1; \
	    [ $$status -eq 0 ] && echo "PASS $(1) $$0 $$1" || echo "FAIL $(1) $$0 $$1 (see $(BUILD)/tb_$(1)/logs/$$0_$$1.log)"' \
	  > $(BUILD)/tb_$(1)/logs/$(3).summary || true
	@cat $(BUILD)/tb_$(1)/logs/$(3).summary
endef

# Known-issue runs are reported but do not fail the target; each one is
# listed with its reason in the README
test-top: tb-unit tb-large tb-small
	$(call tb_run_list,large,$(TB_CASES)/top.list,top)
	$(call tb_run_list,small,$(TB_CASES)/top.list,top)
	$(call tb_run_list,large,$(TB_CASES)/review.list,review)
	$(call tb_run_list,small,$(TB_CASES)/review.list,review)
	$(call tb_run_list,large,$(TB_CASES)/known_large.list,known)
	$(call tb_run_list,small,$(TB_CASES)/known_small.list,known)
	@! grep -q '^FAIL' $(BUILD)/tb_large/logs/top.summary $(BUILD)/tb_small/logs/top.summary \
	  $(BUILD)/tb_large/logs/review.summary $(BUILD)/tb_small/logs/review.summary

measure: tb-large tb-small
	$(call tb_run_list,large,$(TB_CASES)/measure.list,measure)
	$(call tb_run_list,small,$(TB_CASES)/measure.list,measure)
	@grep -h '^MEASURE' $(BUILD)/tb_large/logs/*.log $(BUILD)/tb_small/logs/*.log | sort
	@! grep -q '^FAIL' $(BUILD)/tb_large/logs/measure.summary $(BUILD)/tb_small/logs/measure.summary
