[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 70
timeout 240

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DHY_SMALL hy_pkg.sv hy_arb_rr.sv hy_fifo.sv hy_axi_arbiter.sv hy_axi_arbiter_formal.sv --top hy_axi_arbiter_formal
prep -top hy_axi_arbiter_formal

[files]
rtl/hy_pkg.sv
rtl/hy_arb_rr.sv
rtl/hy_fifo.sv
rtl/hy_axi_arbiter.sv
dv/formal/hy_axi_arbiter_formal.sv
