# ============================================================================
# unit.mk : RAM wrapper mapping test
# ============================================================================

RAM_BUILD := $(BUILD)/ram
RAM_SEED  ?= 1
RAM_JOBS  ?= 4
RAM_SRCS  := $(sort $(wildcard rtl/macros/*.sv)) rtl/hy_ram_1rw.sv rtl/hy_ram_1r1w.sv \
             dv/unit/ram/tb_ram_1rw_check.sv dv/unit/ram/tb_ram_1r1w_check.sv dv/unit/ram/tb_ram.sv

.PHONY: test-ram

# Unknown values become random, so a wrapper that leans on undefined macro
# output or on initial contents shows up as a mismatch
test-ram:
	@mkdir -p $(RAM_BUILD)
	$(VERILATOR) --binary --timing -Wall --assert --x-assign unique --x-initial unique \
	  -j $(RAM_JOBS) --top-module tb_ram -Mdir $(RAM_BUILD) -o tb_ram $(RAM_SRCS)
	$(RAM_BUILD)/tb_ram +verilator+seed+$(RAM_SEED) +verilator+rand+reset+2
