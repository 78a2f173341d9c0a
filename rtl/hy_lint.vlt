// ============================================================================
// hy_lint.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Package constants serve both builds and the testbench, so each build
// leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/hy_pkg.sv"

// The count range check is constant for depths of 2^k - 1, and stays
// because other depths need it
lint_off -rule CMPCONST -file "*rtl/hy_fifo.sv"
