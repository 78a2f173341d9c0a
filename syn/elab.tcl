# ============================================================================
# elab.tcl : structural checks of one build in Yosys
# ============================================================================

yosys -import

read_slang -f $::env(BUILD_F) --top hy_tbr_top
hierarchy -check -top hy_tbr_top
proc
flatten
opt_clean

# Latches, loops, conflicting drivers, undriven nets and initial values
check -assert -noinit -nolatches
