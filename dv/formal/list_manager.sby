[tasks]
prove
narrow
flush
reach
reachlink
reachflush

[options]
prove: mode bmc
prove: depth 12
narrow: mode bmc
narrow: depth 15
flush: mode bmc
flush: depth 19
flush: skip 15
reach: mode cover
reach: depth 12
reachlink: mode cover
reachlink: depth 15
reachlink: skip 12
reachflush: mode cover
reachflush: depth 19
reachflush: skip 16
timeout 900

[engines]
flush: smtbmc yices
~flush: smtbmc boolector

[script]
prove: read_slang -DSYNTHESIS -DHY_SMALL -f files.f --top hy_list_manager_formal
reach: read_slang -DSYNTHESIS -DHY_SMALL -f files.f --top hy_list_manager_formal
narrow: read_slang -DSYNTHESIS -DHY_SMALL -DHY_NARROW -f files.f --top hy_list_manager_formal
reachlink: read_slang -DSYNTHESIS -DHY_SMALL -DHY_NARROW -DHY_REACH_LINK -f files.f --top hy_list_manager_formal
flush: read_slang -DSYNTHESIS -DHY_SMALL -DHY_NARROW -DHY_SHORT -f files.f --top hy_list_manager_formal
reachflush: read_slang -DSYNTHESIS -DHY_SMALL -DHY_NARROW -DHY_SHORT -DHY_REACH_FLUSH -f files.f --top hy_list_manager_formal
prep -top hy_list_manager_formal
cutpoint w:u_dut.listed w:u_dut.map_clear_busy w:u_dut.u_wr.rec_w_data w:u_dut.u_append.ram_rd_data
memory_map
narrow: setundef -zero -init
flush: setundef -zero -init
reachlink: setundef -zero -init
reachflush: setundef -zero -init
opt_clean

[file files.f]
hy_pkg.sv
hy_list_manager_pkg.sv
hy_fakeregfile_model.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
hy_fifo.sv
hy_arb_rr.sv
hy_ram_1r1w.sv
hy_list_manager_map.sv
hy_list_manager_tags.sv
hy_list_manager_append.sv
hy_list_manager_wr.sv
hy_list_manager_queue.sv
hy_list_manager_control.sv
hy_list_manager.sv
hy_list_manager_formal.sv

[files]
rtl/hy_pkg.sv
rtl/hy_list_manager_pkg.sv
rtl/macros/hy_fakeregfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/hy_fifo.sv
rtl/hy_arb_rr.sv
rtl/hy_ram_1r1w.sv
rtl/hy_list_manager_map.sv
rtl/hy_list_manager_tags.sv
rtl/hy_list_manager_append.sv
rtl/hy_list_manager_wr.sv
rtl/hy_list_manager_queue.sv
rtl/hy_list_manager_control.sv
rtl/hy_list_manager.sv
dv/formal/hy_list_manager_formal.sv
