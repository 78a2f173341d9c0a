# ============================================================================
# model.mk  Murphi models of the quad ordering protocol
# ============================================================================

MODEL_DIR      := dv/model
MODEL_BUILD    := build/model
RUMUR          ?= rumur
MODEL_CC       ?= cc
MODEL_CFLAGS   := -O2 -mcx16
MODEL_TIMEOUT  ?= 600

MODEL_NAMES    := hy_order_msg hy_order_pipe

# Fault runs: one design rule turned off, each must give a counterexample
MODEL_FAULTS   := hy_order_msg.RULE_DEMOTE \
                  hy_order_msg.RULE_CLAIM_WAITS \
                  hy_order_msg.RULE_RAM_CLAIM \
                  hy_order_msg.RULE_OWNER_PICK \
                  hy_order_pipe.RULE_FORWARD_TAG \
                  hy_order_pipe.RULE_VALID_AT_REG1 \
                  hy_order_pipe.RULE_RETIRE_COMPARE \
                  hy_order_pipe.RULE_SET_BEATS_CLEAR

.PHONY: model model-check model-faults

model: model-check model-faults

model-check: $(MODEL_NAMES:%=$(MODEL_BUILD)/%)
	@set -e; for name in $(MODEL_NAMES); do \
	  echo "model: $$name"; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name --color=off \
	    > $(MODEL_BUILD)/$$name.log 2>&1 || status=$$?; \
	  grep -a -E "^[[:space:]]+[0-9]+ states," $(MODEL_BUILD)/$$name.log || true; \
	  if [ $$status -ne 0 ] || ! grep -a -q "No error found" $(MODEL_BUILD)/$$name.log; then \
	    echo "model: $$name FAILED (exit $$status), see $(MODEL_BUILD)/$$name.log"; \
	    exit 1; \
	  fi; \
	done

model-faults: $(MODEL_FAULTS:%=$(MODEL_BUILD)/fault/%)
	@set -e; for fault in $(MODEL_FAULTS); do \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/fault/$$fault --color=off \
	    > $(MODEL_BUILD)/fault/$$fault.log 2>&1 || status=$$?; \
	  if [ $$status -ne 1 ] || ! grep -a -q "error trace" $(MODEL_BUILD)/fault/$$fault.log; then \
	    echo "model fault: $$fault gave no counterexample (exit $$status)"; \
	    exit 1; \
	  fi; \
	  echo "model fault: $$fault caught:" \
	    "$$(grep -a -A2 'error trace for' $(MODEL_BUILD)/fault/$$fault.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	done

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(@D)
	$(RUMUR) --output $@ $<

$(MODEL_BUILD)/fault/%.c: $(MODEL_BUILD)/fault/%.m
	$(RUMUR) --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A fault variant sets one rule constant to false
$(MODEL_BUILD)/fault/%.m: $(MODEL_DIR)/hy_order_msg.m $(MODEL_DIR)/hy_order_pipe.m
	@mkdir -p $(@D)
	sed 's/^\(  $(subst .,,$(suffix $*)) *: \)true;/\1false;/' \
	  $(MODEL_DIR)/$(basename $*).m > $@
	@! cmp -s $@ $(MODEL_DIR)/$(basename $*).m || \
	  { echo "model fault: $* not applied"; rm -f $@; exit 1; }
.PRECIOUS: $(MODEL_BUILD)/%.c $(MODEL_BUILD)/fault/%.m $(MODEL_BUILD)/fault/%.c
