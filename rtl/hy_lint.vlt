// ============================================================================
// hy_lint.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Package constants serve both builds and the testbench, so each build
// leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/hy_pkg.sv"
