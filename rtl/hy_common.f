rtl/hy_pkg.sv
rtl/hy_setup_pkg.sv
rtl/hy_ram_1rw.sv
rtl/hy_ram_1r1w.sv
rtl/hy_fifo.sv
rtl/hy_arb_rr.sv
