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
	$(VERILATOR) $(COV_VFLAGS) $(TB_DIR)/tb_public.vlt -f rtl/hy_$(1).f $(COV_SV) \
	  -CFLAGS "$(TB_CXXFLAGS) $(if $(filter small,$(1)),-DHY_TB_SMALL)" \
	  --Mdir $(BUILD)/cov_$(1)/obj -o $$(abspath $$@) $(abspath $(COV_SRCS))
endef

$(foreach b,$(BUILDS),$(eval $(call COV_BUILD,$(b))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# Every run of the two lists writes its own counts, and a run that fails or
# writes no file fails the target. Known issues are left out, because their
# runs fail by definition.
$(foreach b,$(BUILDS),$(eval TB_cov_$(b) := $(TB_review_$(b)) $(TB_top_$(b))))
cov_file = $(BUILD)/cov_$(1)/logs/$$case.dat

$(BUILD)/cov_large/logs/%.result: $(BUILD)/cov_large/Vhy_tbr_top FORCE
	$(call tb_case,$(BUILD)/cov_large,cov_large,+verilator+coverage+file+$(call cov_file,large),&& [ -s $(call cov_file,large) ])

$(BUILD)/cov_small/logs/%.result: $(BUILD)/cov_small/Vhy_tbr_top FORCE
	$(call tb_case,$(BUILD)/cov_small,cov_small,+verilator+coverage+file+$(call cov_file,small),&& [ -s $(call cov_file,small) ])

# Merge and report of one build. Its exit status is kept, so that both builds
# are reported before the target fails.
define COV_REPORT
@rm -f $(BUILD)/cov_$(1)/report.rc
@cat $(patsubst %,$(BUILD)/cov_$(1)/logs/%.result,$(TB_cov_$(1))) \
  > $(BUILD)/cov_$(1)/runs.summary
@grep '^FAIL' $(BUILD)/cov_$(1)/runs.summary || true
@dat=$$(for case in $(TB_cov_$(1)); do \
  [ -s $(BUILD)/cov_$(1)/logs/$$case.dat ] && echo $(BUILD)/cov_$(1)/logs/$$case.dat; done); \
verilator_coverage --write $(BUILD)/cov_$(1)/merged.dat $$dat && \
python3 $(COV_DIR)/report.py --build $(1) --line $(COV_LINE) --branch $(COV_BRANCH) \
  --runs $(BUILD)/cov_$(1)/runs.summary --known $(COV_DIR)/known_cover.list --exclusions $(COV_DIR)/exclusions \
  --annotate $(BUILD)/cov_$(1)/annotate $(BUILD)/cov_$(1)/merged.dat; \
echo $$? > $(BUILD)/cov_$(1)/report.rc
endef

cov_status = @for b in $(1); do [ "$$(cat $(BUILD)/cov_$$b/report.rc)" = 0 ] || exit 1; done

cov-large: $(BUILD)/cov_large/Vhy_tbr_top
	$(call run_make,$(TB_JOBS),$(call tb_results,cov,cov,large))
	$(call COV_REPORT,large)
	$(call cov_status,large)

cov-small: $(BUILD)/cov_small/Vhy_tbr_top
	$(call run_make,$(TB_JOBS),$(call tb_results,cov,cov,small))
	$(call COV_REPORT,small)
	$(call cov_status,small)

coverage: $(BUILD)/cov_large/Vhy_tbr_top $(BUILD)/cov_small/Vhy_tbr_top
	$(call run_make,$(TB_JOBS),$(call tb_results,cov,cov,$(BUILDS)))
	$(call COV_REPORT,large)
	$(call COV_REPORT,small)
	$(call cov_status,$(BUILDS))
