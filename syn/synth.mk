# ============================================================================
# synth.mk : synthesis and pre-placement timing in the OpenROAD flow
# ============================================================================

SYN_COMMA      := ,
SYN_BUILD      := $(BUILD)/synth
SYN_BUILDS     := large small
SYN_CORES      := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
SYN_UNIT_BUILD ?= large
SYN_ALL_UNITS  := hy_control hy_axi_arbiter hy_binner hy_list_manager hy_tile_scheduler \
                  hy_setup hy_raster hy_quad_order hy_depth_stencil hy_blend \
                  hy_resolve_writeback
SYN_NOTE       := $(if $(HY_MEMORY_MAX_BITS),$(SYN_COMMA) array limit raised to $(HY_MEMORY_MAX_BITS) bits)
SYN_UNITS      ?= $(foreach u,$(SYN_ALL_UNITS),$(if $(wildcard rtl/$(u).sv),$(u)))

.PHONY: synth synth-units synth-unit $(addprefix synth-,$(SYN_BUILDS))

# ----------------------------------------------------------------------------
# Flow run
# ----------------------------------------------------------------------------

# $(1) top module, $(2) build, $(3) output folder. Synthesis always starts
# from a clean folder, because the flow does not track changes to the
# configuration.
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk BUILD=$(2) HY_TOP=$(1) \
  WORK_HOME=$(CURDIR)/$(3)/flow NUM_CORES=$(SYN_CORES)

syn_run = test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }; \
  rm -rf $(3) && mkdir -p $(3) && echo "synth: $(1) $(2) in $(3)" && \
  { $(SYN_FLOW) synth > $(3)/synth.log 2>&1 || { tail -40 $(3)/synth.log; false; }; } && \
  { $(SYN_FLOW) RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=hy_report \
      HY_REPORT_DIR=$(CURDIR)/$(3) HY_LABEL="$(1) $(2)$(SYN_NOTE)" run > $(3)/report.log 2>&1 || \
      { tail -40 $(3)/report.log; false; }; } && \
  { test -s $(3)/summary.txt || { echo "synth: no summary for $(1) $(2)" >&2; false; }; }

# ----------------------------------------------------------------------------
# Full design
# ----------------------------------------------------------------------------

# The builds run one after the other to keep within the shared machine
synth:
	@$(foreach b,$(SYN_BUILDS),( $(call syn_run,hy_tbr_top,$(b),$(SYN_BUILD)/$(b)) ) && ) true
	@for b in $(SYN_BUILDS); do echo; cat $(SYN_BUILD)/$$b/summary.txt; done

$(addprefix synth-,$(SYN_BUILDS)): synth-%:
	@$(call syn_run,hy_tbr_top,$*,$(SYN_BUILD)/$*)
	@cat $(SYN_BUILD)/$*/summary.txt

# ----------------------------------------------------------------------------
# Single units
# ----------------------------------------------------------------------------

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT" >&2; exit 1; }
	@$(call syn_run,$(UNIT),$(SYN_UNIT_BUILD),$(SYN_BUILD)/unit/$(UNIT)_$(SYN_UNIT_BUILD))
	@cat $(SYN_BUILD)/unit/$(UNIT)_$(SYN_UNIT_BUILD)/summary.txt

# Every unit is tried, and the target fails at the end if any of them did
synth-units:
	@echo "synth-units: $(SYN_UNITS)"
	@failed=""; \
	$(foreach u,$(SYN_UNITS),( $(call syn_run,$(u),$(SYN_UNIT_BUILD),$(SYN_BUILD)/unit/$(u)_$(SYN_UNIT_BUILD)) ) || failed="$$failed $(u)";) \
	for u in $(SYN_UNITS); do \
	  f=$(SYN_BUILD)/unit/$${u}_$(SYN_UNIT_BUILD)/summary.txt; \
	  if [ -s $$f ]; then echo; head -16 $$f; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed" >&2; exit 1; fi
