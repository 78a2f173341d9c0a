rtl/hy_pkg.sv
rtl/hy_setup_pkg.sv
rtl/hy_binner_pkg.sv
rtl/hy_list_manager_pkg.sv
rtl/hy_tile_scheduler_pkg.sv
rtl/hy_depth_stencil_pkg.sv
rtl/hy_blend_pkg.sv
rtl/hy_resolve_writeback_pkg.sv
rtl/macros/hy_fakeram_model.sv
rtl/macros/hy_fakeregfile_model.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/hy_ram_1rw.sv
rtl/hy_ram_1r1w.sv
rtl/hy_fifo.sv
rtl/hy_arb_rr.sv
rtl/hy_control_queue.sv
rtl/hy_control_counters.sv
rtl/hy_control_stage.sv
rtl/hy_control_seq.sv
rtl/hy_control.sv
rtl/hy_axi_arbiter.sv
rtl/hy_binner_mul.sv
rtl/hy_binner_window.sv
rtl/hy_binner_band.sv
rtl/hy_binner_desc.sv
rtl/hy_binner_front.sv
rtl/hy_binner_setup.sv
rtl/hy_binner_walk.sv
rtl/hy_binner_emit.sv
rtl/hy_binner_stream.sv
rtl/hy_binner.sv
rtl/hy_list_manager_append.sv
rtl/hy_list_manager_map.sv
rtl/hy_list_manager_tags.sv
rtl/hy_list_manager_wr.sv
rtl/hy_list_manager_queue.sv
rtl/hy_list_manager_control.sv
rtl/hy_list_manager.sv
rtl/hy_tile_scheduler_walk.sv
rtl/hy_tile_scheduler_lists.sv
rtl/hy_tile_scheduler_reads.sv
rtl/hy_tile_scheduler.sv
rtl/hy_setup_seed.sv
rtl/hy_setup_mul.sv
rtl/hy_setup_recip.sv
rtl/hy_setup_carry.sv
rtl/hy_setup_out.sv
rtl/hy_setup_flags.sv
rtl/hy_setup_terms.sv
rtl/hy_setup.sv
rtl/hy_raster_walk.sv
rtl/hy_raster_slots.sv
rtl/hy_raster_soff.sv
rtl/hy_raster_lane.sv
rtl/hy_raster_eval.sv
rtl/hy_raster_depth.sv
rtl/hy_raster_issue.sv
rtl/hy_raster.sv
rtl/hy_quad_order_reserve.sv
rtl/hy_quad_order_link.sv
rtl/hy_quad_order_pick.sv
rtl/hy_quad_order_valid.sv
rtl/hy_quad_order_count.sv
rtl/hy_quad_order_core.sv
rtl/hy_quad_order.sv
rtl/hy_depth_stencil_mem.sv
rtl/hy_depth_stencil_fetch.sv
rtl/hy_depth_stencil_test.sv
rtl/hy_depth_stencil_bounds.sv
rtl/hy_depth_stencil_early.sv
rtl/hy_depth_stencil_late.sv
rtl/hy_depth_stencil_issue.sv
rtl/hy_depth_stencil.sv
rtl/hy_blend_sample.sv
rtl/hy_blend_pixel.sv
rtl/hy_blend_quad.sv
rtl/hy_blend_lane.sv
rtl/hy_blend_clear.sv
rtl/hy_blend_mem.sv
rtl/hy_blend.sv
rtl/hy_resolve_writeback_tile_base.sv
rtl/hy_resolve_writeback_pack.sv
rtl/hy_resolve_writeback_fill.sv
rtl/hy_resolve_writeback_banks.sv
rtl/hy_resolve_writeback_buf.sv
rtl/hy_resolve_writeback_walk.sv
rtl/hy_resolve_writeback_reload.sv
rtl/hy_resolve_writeback_wr.sv
rtl/hy_resolve_writeback_merge.sv
rtl/hy_resolve_writeback.sv
rtl/hy_tbr_top.sv
