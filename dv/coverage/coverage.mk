# ============================================================================
# coverage.mk : line, branch and cover point coverage of both builds
# ============================================================================

COV_DIR    := dv/coverage
COV_LINE   := 90
COV_BRANCH := 90
COV_SRCS   := $(TB_SRCS) $(COV_DIR)/hy_cover_write.cpp
COV_SV     := $(COV_DIR)/hy_cover_points.sv
COV_VFLAGS := $(TB_VFLAGS) --coverage-line --coverage-user

.PHONY: coverage cov-large cov-small

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

define COV_BUILD
$(BUILD)/cov_$(1)/Vhy_tbr_top: $(COV_SRCS) $(TB_HDRS) $(TB_RTL) $(COV_SV) rtl/hy_$(1).f
	@mkdir -p $$(@D)/obj
	$(VERILATOR) $(COV_VFLAGS) -f rtl/hy_$(1).f $(COV_SV) \
	  -CFLAGS "$(TB_CXXFLAGS) $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(BUILD)/cov_$(1)/obj -o $$(abspath $$@) $(abspath $(COV_SRCS))
endef

$(foreach b,$(BUILDS),$(eval $(call COV_BUILD,$(b))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# Every run of the two lists writes its own counts, and a run that fails or
# writes no file fails the target
define COV_RUN
	@rm -rf $(BUILD)/cov_$(1)/dat $(BUILD)/cov_$(1)/logs
	@mkdir -p $(BUILD)/cov_$(1)/dat $(BUILD)/cov_$(1)/logs
	@cat $(TB_CASES)/review.list $(TB_CASES)/top.list | grep -v '^#' | awk 'NF == 2' | \
	  xargs -r -P $(TB_JOBS) -L 1 sh -c 'timeout 900 $(BUILD)/cov_$(1)/Vhy_tbr_top $(TB_RUN) \
	    +verilator+seed+$$1 +verilator+coverage+file+$(BUILD)/cov_$(1)/dat/$$0_$$1.dat \
	    +test=$$0 +seed=$$1 > $(BUILD)/cov_$(1)/logs/$$0_$$1.log 2>&1; \
	    tail -n 1 $(BUILD)/cov_$(1)/logs/$$0_$$1.log | grep -q "^PASS" && \
	    [ -s $(BUILD)/cov_$(1)/dat/$$0_$$1.dat ] && echo "PASS cov_$(1) $$0 $$1" || \
	    echo "FAIL cov_$(1) $$0 $$1 (see $(BUILD)/cov_$(1)/logs/$$0_$$1.log)"' \
	  > $(BUILD)/cov_$(1)/runs.summary || true
	@grep '^FAIL' $(BUILD)/cov_$(1)/runs.summary || true
	verilator_coverage --write $(BUILD)/cov_$(1)/merged.dat $(BUILD)/cov_$(1)/dat/*.dat
	python3 $(COV_DIR)/report.py --build $(1) --line $(COV_LINE) --branch $(COV_BRANCH) \
	  --runs $(BUILD)/cov_$(1)/runs.summary --known $(COV_DIR)/known_cover.list --exclusions $(COV_DIR)/exclusions \
	  --annotate $(BUILD)/cov_$(1)/annotate $(BUILD)/cov_$(1)/merged.dat
endef

cov-large: $(BUILD)/cov_large/Vhy_tbr_top
	$(call COV_RUN,large)

cov-small: $(BUILD)/cov_small/Vhy_tbr_top
	$(call COV_RUN,small)

# The two builds run side by side and both are reported before the target
# fails
coverage: $(BUILD)/cov_large/Vhy_tbr_top $(BUILD)/cov_small/Vhy_tbr_top
	@for build in $(BUILDS); do \
	  ( $(MAKE) --no-print-directory cov-$$build > $(BUILD)/cov_$$build/report.log 2>&1; \
	    echo $$? > $(BUILD)/cov_$$build/report.rc ) & \
	done; wait
	@status=0; \
	for build in $(BUILDS); do \
	  cat $(BUILD)/cov_$$build/report.log; \
	  [ "$$(cat $(BUILD)/cov_$$build/report.rc)" = 0 ] || status=1; \
	done; \
	exit $$status
