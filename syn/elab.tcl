# ============================================================================
# elab.tcl : structural checks of one build in Yosys
# ============================================================================

yosys -import

yosys read_slang -f $::env(BUILD_F) --top hy_tbr_top
yosys hierarchy -check -top hy_tbr_top
yosys proc
yosys flatten
yosys opt_clean

# Latches, loops, conflicting drivers, undriven nets and initial values
yosys check -assert -noinit -nolatches
