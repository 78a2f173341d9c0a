[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 12
reach: mode cover
reach: depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DHY_SMALL -f files.f --top hy_list_manager_formal
prep -top hy_list_manager_formal
cutpoint w:u_dut.listed w:u_dut.map_clear_busy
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
rtl/hy_list_manager.sv
dv/formal/hy_list_manager_formal.sv
