# ============================================================================
# join.tcl : link the top and unit netlists of one build
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Library cells and netlists
# ----------------------------------------------------------------------------

foreach lib $::env(HY_JOIN_LIBS) {
  read_liberty -lib -setattr liberty_cell $lib
}

foreach netlist $::env(HY_JOIN_FILES) {
  read_verilog $netlist
}

# ----------------------------------------------------------------------------
# Link
# ----------------------------------------------------------------------------

# Every cell must be a library cell or a module read above. A unit that was
# not joined would be left as an empty box and drop out of the timing.
hierarchy -check -top hy_tbr_top

set boxes [tee -q -s result.string select -list-mod =A:blackbox =A:liberty_cell %d]
if { [string trim $boxes] ne "" } {
  error "join: modules without a netlist: $boxes"
}

write_verilog -noattr $::env(HY_JOIN_OUT)
