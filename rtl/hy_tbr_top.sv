// ============================================================================
// hy_tbr_top.sv : Hylia-TBR top level
// ============================================================================

module hy_tbr_top
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Triangle stream
    input  logic         i_tri_tvalid,
    output logic         o_tri_tready,
    input  logic [255:0] i_tri_tdata,
    input  logic [  0:0] i_tri_tuser,
    input  logic         i_tri_tlast,

    // Shader cluster
    output logic        [LANES-1:0] o_shd_req_valid,
    input  logic        [LANES-1:0] i_shd_req_ready,
    output hy_shd_req_t [LANES-1:0] o_shd_req,
    input  logic        [LANES-1:0] i_shd_rsp_valid,
    output logic        [LANES-1:0] o_shd_rsp_ready,
    input  hy_shd_rsp_t [LANES-1:0] i_shd_rsp,

    // AXI4 master
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic [  AXI_IDW-1:0] o_axi_awid,
    output logic [   AXI_AW-1:0] o_axi_awaddr,
    output logic [          7:0] o_axi_awlen,
    output logic [          2:0] o_axi_awsize,
    output logic [          1:0] o_axi_awburst,
    output logic                 o_axi_wvalid,
    input  logic                 i_axi_wready,
    output logic [   AXI_DW-1:0] o_axi_wdata,
    output logic [AXI_STRBW-1:0] o_axi_wstrb,
    output logic                 o_axi_wlast,
    input  logic                 i_axi_bvalid,
    output logic                 o_axi_bready,
    input  logic [  AXI_IDW-1:0] i_axi_bid,
    input  logic [          1:0] i_axi_bresp,
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic [  AXI_IDW-1:0] o_axi_arid,
    output logic [   AXI_AW-1:0] o_axi_araddr,
    output logic [          7:0] o_axi_arlen,
    output logic [          2:0] o_axi_arsize,
    output logic [          1:0] o_axi_arburst,
    input  logic                 i_axi_rvalid,
    output logic                 o_axi_rready,
    input  logic [  AXI_IDW-1:0] i_axi_rid,
    input  logic [   AXI_DW-1:0] i_axi_rdata,
    input  logic [          1:0] i_axi_rresp,
    input  logic                 i_axi_rlast,

    // APB4 registers
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [15:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,

    output logic o_irq
);

  // ==========================================================================
  // Control
  // ==========================================================================

  hy_desc_t                            desc;
  hy_state_table_t                     state_table;
  logic                                frame_start;
  logic                                bin_en;
  logic                                bin_done;
  logic                                bin_resume;
  logic                                lm_exhausted;
  logic                                flush_req;
  logic                                flush_done;
  logic                                pass_reset;
  logic                                pass_reset_done;
  logic                                pass_start;
  logic                                pass_final;
  logic                                pass_done;
  logic                                shd_rsp_err;
  hy_bin_events_t                      bin_events;
  hy_lm_events_t                       lm_events;
  hy_raster_events_t                   raster_events;
  hy_axi_events_t                      axi_events;
  logic                                chain_err;

  // The arbiter reports bus errors from RRESP and BRESP, so the per-client
  // error pulses are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [AXI_CLIENTS-1:0] axi_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline wires, declared here because control taps them
  logic              [      LANES-1:0] early_valid;
  logic                                early_ready;
  hy_tquad_t         [      LANES-1:0] early;
  logic              [      LANES-1:0] rdy_valid;
  logic                                rdy_ready;
  hy_ready_t         [      LANES-1:0] rdy;
  logic              [      LANES-1:0] retire_valid;
  logic                                tile_done;

  // Control counts from a few fields of each lane
  hy_early_tap_t     [      LANES-1:0] counter_early;
  hy_late_tap_t      [      LANES-1:0] counter_late;

  for (genvar l = 0; l < LANES; l++) begin : g_counter_tap
    assign counter_early[l] = early_tap(early[l]);
    assign counter_late[l]  = late_tap(rdy[l]);
  end

  hy_control u_control (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pready     (o_apb_pready),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_irq            (o_irq),
      .o_desc           (desc),
      .o_state_table    (state_table),
      .o_frame_start    (frame_start),
      .o_bin_en         (bin_en),
      .i_bin_done       (bin_done),
      .o_bin_resume     (bin_resume),
      .i_lm_exhausted   (lm_exhausted),
      .o_flush_req      (flush_req),
      .i_flush_done     (flush_done),
      .o_pass_reset     (pass_reset),
      .i_pass_reset_done(pass_reset_done),
      .o_pass_start     (pass_start),
      .o_pass_final     (pass_final),
      .i_pass_done      (pass_done),
      .i_bin_events     (bin_events),
      .i_lm_events      (lm_events),
      .i_raster_events  (raster_events),
      .i_axi_events     (axi_events),
      .i_chain_err      (chain_err),
      .i_shd_rsp_err    (shd_rsp_err),
      .i_early_valid    (early_valid),
      .i_early_ready    (early_ready),
      .i_early          (counter_early),
      .i_late_valid     (rdy_valid),
      .i_late_ready     (rdy_ready),
      .i_late           (counter_late),
      .i_shd_req_valid  (o_shd_req_valid),
      .i_shd_req_ready  (i_shd_req_ready),
      .i_retire_valid   (retire_valid),
      .i_tile_done      (tile_done)
  );

  // ==========================================================================
  // AXI clients and arbiter
  // ==========================================================================

  logic      [AXI_CLIENTS-1:0] cl_ar_valid;
  logic      [AXI_CLIENTS-1:0] cl_ar_ready;
  hy_axi_a_t [AXI_CLIENTS-1:0] cl_ar;
  logic      [AXI_CLIENTS-1:0] cl_r_valid;
  hy_axi_r_t [AXI_CLIENTS-1:0] cl_r;
  logic      [AXI_CLIENTS-1:0] cl_aw_valid;
  logic      [AXI_CLIENTS-1:0] cl_aw_ready;
  hy_axi_a_t [AXI_CLIENTS-1:0] cl_aw;
  logic      [AXI_CLIENTS-1:0] cl_w_valid;
  logic      [AXI_CLIENTS-1:0] cl_w_ready;
  hy_axi_w_t [AXI_CLIENTS-1:0] cl_w;
  logic      [AXI_CLIENTS-1:0] cl_b_valid;
  hy_axi_b_t [AXI_CLIENTS-1:0] cl_b;

  localparam int CL_LIST = 0;
  localparam int CL_SCHED = 1;
  localparam int CL_WB = 2;

  // The scheduler only reads
  assign cl_aw_valid[CL_SCHED] = 1'b0;
  assign cl_aw[CL_SCHED]       = '0;
  assign cl_w_valid[CL_SCHED]  = 1'b0;
  assign cl_w[CL_SCHED]        = '0;

  hy_axi_arbiter u_axi_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (cl_ar_valid),
      .o_ar_ready   (cl_ar_ready),
      .i_ar         (cl_ar),
      .o_r_valid    (cl_r_valid),
      .o_r          (cl_r),
      .i_aw_valid   (cl_aw_valid),
      .o_aw_ready   (cl_aw_ready),
      .i_aw         (cl_aw),
      .i_w_valid    (cl_w_valid),
      .o_w_ready    (cl_w_ready),
      .i_w          (cl_w),
      .o_b_valid    (cl_b_valid),
      .o_b          (cl_b),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_events     (axi_events)
  );

  // ==========================================================================
  // Binner and list manager
  // ==========================================================================

  logic    bin_valid;
  logic    bin_ready;
  hy_bin_t bin;

  hy_binner u_binner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tvalid     (i_tri_tvalid),
      .o_tready     (o_tri_tready),
      .i_tdata      (i_tri_tdata),
      .i_tuser      (i_tri_tuser),
      .i_tlast      (i_tri_tlast),
      .i_desc       (desc),
      .i_state_table(state_table),
      .i_frame_start(frame_start),
      .i_bin_en     (bin_en),
      .i_resume     (bin_resume),
      .o_bin_done   (bin_done),
      .o_bin_valid  (bin_valid),
      .i_bin_ready  (bin_ready),
      .o_bin        (bin),
      .o_events     (bin_events)
  );

  logic        map_rd;
  logic        map_group;
  logic [ 9:0] map_addr;
  logic [63:0] map_data;

  hy_list_manager u_list_manager (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc           (desc),
      .i_frame_start    (frame_start),
      .i_bin_valid      (bin_valid),
      .o_bin_ready      (bin_ready),
      .i_bin            (bin),
      .i_pass_reset     (pass_reset),
      .o_pass_reset_done(pass_reset_done),
      .i_flush_req      (flush_req),
      .o_flush_done     (flush_done),
      .o_exhausted      (lm_exhausted),
      .i_map_rd         (map_rd),
      .i_map_group      (map_group),
      .i_map_addr       (map_addr),
      .o_map_data       (map_data),
      .o_ar_valid       (cl_ar_valid[CL_LIST]),
      .i_ar_ready       (cl_ar_ready[CL_LIST]),
      .o_ar             (cl_ar[CL_LIST]),
      .i_r_valid        (cl_r_valid[CL_LIST]),
      .i_r              (cl_r[CL_LIST]),
      .o_aw_valid       (cl_aw_valid[CL_LIST]),
      .i_aw_ready       (cl_aw_ready[CL_LIST]),
      .o_aw             (cl_aw[CL_LIST]),
      .o_w_valid        (cl_w_valid[CL_LIST]),
      .i_w_ready        (cl_w_ready[CL_LIST]),
      .o_w              (cl_w[CL_LIST]),
      .i_b_valid        (cl_b_valid[CL_LIST]),
      .i_b              (cl_b[CL_LIST]),
      .o_axi_err        (axi_err[CL_LIST]),
      .o_events         (lm_events)
  );

  // ==========================================================================
  // Tile scheduler
  // ==========================================================================

  logic           work_valid;
  logic           work_ready;
  hy_work_t       work;
  logic           clear_valid;
  logic           clear_ready;
  hy_clear_tile_t clear_tile;
  logic           wb_idle;

  hy_tile_scheduler u_tile_scheduler (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (desc),
      .i_frame_start(frame_start),
      .i_pass_start (pass_start),
      .i_pass_final (pass_final),
      .o_pass_done  (pass_done),
      .o_map_rd     (map_rd),
      .o_map_group  (map_group),
      .o_map_addr   (map_addr),
      .i_map_data   (map_data),
      .o_ar_valid   (cl_ar_valid[CL_SCHED]),
      .i_ar_ready   (cl_ar_ready[CL_SCHED]),
      .o_ar         (cl_ar[CL_SCHED]),
      .i_r_valid    (cl_r_valid[CL_SCHED]),
      .i_r          (cl_r[CL_SCHED]),
      .o_work_valid (work_valid),
      .i_work_ready (work_ready),
      .o_work       (work),
      .o_clear_valid(clear_valid),
      .i_clear_ready(clear_ready),
      .o_clear      (clear_tile),
      .i_tile_done  (tile_done),
      .i_wb_idle    (wb_idle),
      .o_axi_err    (axi_err[CL_SCHED]),
      .o_chain_err  (chain_err)
  );

  // ==========================================================================
  // Setup and rasterizer
  // ==========================================================================

  logic                    setup_valid;
  logic                    setup_ready;
  hy_setup_pkg::hy_setup_t setup;

  hy_setup u_setup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (desc),
      .i_state_table(state_table),
      .i_work_valid (work_valid),
      .o_work_ready (work_ready),
      .i_work       (work),
      .o_setup_valid(setup_valid),
      .i_setup_ready(setup_ready),
      .o_setup      (setup)
  );

  logic             [    LANES-1:0]                  quad_valid;
  logic                                              quad_ready;
  hy_quad_t         [    LANES-1:0]                  quad;
  hy_bounds_array_t                                  bounds;
  logic             [TILE_BUFS-1:0][            7:0] bounds_seq;
  logic             [TILE_BUFS-1:0]                  bounds_live;
  hy_block_flags_t                                   late_busy;
  hy_block_flags_t                                   blk_busy;
  logic             [    LANES-1:0]                  pend_dec_valid;
  logic             [    LANES-1:0][      BUF_W-1:0] pend_dec_buf;
  logic             [    LANES-1:0][BLOCK_IDX_W-1:0] pend_dec_blk;

  logic             [TILE_BUFS-1:0][            7:0] raster_pend_seq;
  logic             [TILE_BUFS-1:0]                  raster_pend_busy;

  hy_raster u_raster (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_desc          (desc),
      .i_state_table   (state_table),
      .i_setup_valid   (setup_valid),
      .o_setup_ready   (setup_ready),
      .i_setup         (setup),
      .o_quad_valid    (quad_valid),
      .i_quad_ready    (quad_ready),
      .o_quad          (quad),
      .i_bounds        (bounds),
      .i_bounds_seq    (bounds_seq),
      .i_bounds_live   (bounds_live),
      .i_late_busy     (late_busy),
      .i_pend_dec_valid(pend_dec_valid),
      .i_pend_dec_buf  (pend_dec_buf),
      .i_pend_dec_blk  (pend_dec_blk),
      .o_pend_seq      (raster_pend_seq),
      .o_pend_busy     (raster_pend_busy),
      .o_events        (raster_events)
  );

  // ==========================================================================
  // Quad ordering
  // ==========================================================================

  logic          [LANES-1:0]            tquad_valid;
  logic                                 tquad_ready;
  hy_tquad_t     [LANES-1:0]            tquad;
  logic          [LANES-1:0]            blend_valid;
  logic                                 blend_ready;
  hy_blend_in_t  [LANES-1:0]            blend;
  logic          [LANES-1:0][TAG_W-1:0] retire_tag;
  logic                                 tile_start_valid;
  hy_tile_info_t                        tile_start;
  logic                                 reload_done;
  logic                                 tile_end_valid;
  hy_tile_info_t                        tile_end;
  logic                                 buf_free_valid;
  logic          [BUF_W-1:0]            buf_free_id;

  hy_quad_order u_quad_order (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_table     (state_table),
      .i_quad_valid      (quad_valid),
      .o_quad_ready      (quad_ready),
      .i_quad            (quad),
      .o_tquad_valid     (tquad_valid),
      .i_tquad_ready     (tquad_ready),
      .o_tquad           (tquad),
      .o_tile_start_valid(tile_start_valid),
      .o_tile_start      (tile_start),
      .i_reload_done     (reload_done),
      .i_early_valid     (early_valid),
      .o_early_ready     (early_ready),
      .i_early           (early),
      .o_shd_req_valid   (o_shd_req_valid),
      .i_shd_req_ready   (i_shd_req_ready),
      .o_shd_req         (o_shd_req),
      .i_shd_rsp_valid   (i_shd_rsp_valid),
      .o_shd_rsp_ready   (o_shd_rsp_ready),
      .i_shd_rsp         (i_shd_rsp),
      .o_ready_valid     (rdy_valid),
      .i_ready_ready     (rdy_ready),
      .o_ready           (rdy),
      .i_retire_valid    (retire_valid),
      .i_retire_tag      (retire_tag),
      .o_late_busy       (late_busy),
      .o_blk_busy        (blk_busy),
      .o_tile_end_valid  (tile_end_valid),
      .o_tile_end        (tile_end),
      .i_buf_free_valid  (buf_free_valid),
      .i_buf_free_id     (buf_free_id),
      .o_rsp_err         (shd_rsp_err)
  );

  // ==========================================================================
  // Depth and stencil
  // ==========================================================================

  logic        ds_rd_valid;
  logic        ds_rd_ready;
  hy_tm_addr_t ds_rd_addr;
  logic        ds_rd_data_valid;
  hy_tm_data_t ds_rd_data;
  logic        ds_wr_valid;
  logic        ds_wr_ready;
  hy_tm_addr_t ds_wr_addr;
  hy_tm_data_t ds_wr_data;

  hy_depth_stencil u_depth_stencil (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc            (desc),
      .i_state_table     (state_table),
      .i_tile_start_valid(tile_start_valid),
      .i_tile_start      (tile_start),
      .i_tquad_valid     (tquad_valid),
      .o_tquad_ready     (tquad_ready),
      .i_tquad           (tquad),
      .o_early_valid     (early_valid),
      .i_early_ready     (early_ready),
      .o_early           (early),
      .i_ready_valid     (rdy_valid),
      .o_ready_ready     (rdy_ready),
      .i_ready           (rdy),
      .o_blend_valid     (blend_valid),
      .i_blend_ready     (blend_ready),
      .o_blend           (blend),
      .o_bounds          (bounds),
      .o_bounds_seq      (bounds_seq),
      .o_bounds_live     (bounds_live),
      .o_pend_dec_valid  (pend_dec_valid),
      .o_pend_dec_buf    (pend_dec_buf),
      .o_pend_dec_blk    (pend_dec_blk),
      .i_ds_rd_valid     (ds_rd_valid),
      .o_ds_rd_ready     (ds_rd_ready),
      .i_ds_rd_addr      (ds_rd_addr),
      .o_ds_rd_data_valid(ds_rd_data_valid),
      .o_ds_rd_data      (ds_rd_data),
      .i_ds_wr_valid     (ds_wr_valid),
      .o_ds_wr_ready     (ds_wr_ready),
      .i_ds_wr_addr      (ds_wr_addr),
      .i_ds_wr_data      (ds_wr_data)
  );

  // ==========================================================================
  // Blend, resolve and writeback
  // ==========================================================================

  logic                col_rd_valid;
  hy_tm_addr_t         col_rd_addr;
  logic                col_rd_square;
  logic          [3:0] col_rd_members;
  logic          [3:0] col_rd_grant;
  logic          [3:0] col_rd_data_valid;
  hy_tm_square_t       col_rd_data;
  logic                col_wr_valid;
  logic                col_wr_ready;
  hy_tm_addr_t         col_wr_addr;
  hy_tm_data_t         col_wr_data;

  hy_blend u_blend (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_desc             (desc),
      .i_state_table      (state_table),
      .i_tile_start_valid (tile_start_valid),
      .i_tile_start       (tile_start),
      .i_blend_valid      (blend_valid),
      .o_blend_ready      (blend_ready),
      .i_blend            (blend),
      .o_retire_valid     (retire_valid),
      .o_retire_tag       (retire_tag),
      .i_col_rd_valid     (col_rd_valid),
      .i_col_rd_addr      (col_rd_addr),
      .i_col_rd_square    (col_rd_square),
      .i_col_rd_members   (col_rd_members),
      .o_col_rd_grant     (col_rd_grant),
      .o_col_rd_data_valid(col_rd_data_valid),
      .o_col_rd_data      (col_rd_data),
      .i_col_wr_valid     (col_wr_valid),
      .o_col_wr_ready     (col_wr_ready),
      .i_col_wr_addr      (col_wr_addr),
      .i_col_wr_data      (col_wr_data)
  );

  hy_resolve_writeback u_resolve_writeback (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_desc             (desc),
      .i_tile_start_valid (tile_start_valid),
      .i_tile_start       (tile_start),
      .o_reload_done      (reload_done),
      .i_tile_end_valid   (tile_end_valid),
      .i_tile_end         (tile_end),
      .i_blk_busy         (blk_busy),
      .o_buf_free_valid   (buf_free_valid),
      .o_buf_free_id      (buf_free_id),
      .i_clear_valid      (clear_valid),
      .o_clear_ready      (clear_ready),
      .i_clear            (clear_tile),
      .o_tile_done        (tile_done),
      .o_idle             (wb_idle),
      .o_col_rd_valid     (col_rd_valid),
      .o_col_rd_addr      (col_rd_addr),
      .o_col_rd_square    (col_rd_square),
      .o_col_rd_members   (col_rd_members),
      .i_col_rd_grant     (col_rd_grant),
      .i_col_rd_data_valid(col_rd_data_valid),
      .i_col_rd_data      (col_rd_data),
      .o_col_wr_valid     (col_wr_valid),
      .i_col_wr_ready     (col_wr_ready),
      .o_col_wr_addr      (col_wr_addr),
      .o_col_wr_data      (col_wr_data),
      .o_ds_rd_valid      (ds_rd_valid),
      .i_ds_rd_ready      (ds_rd_ready),
      .o_ds_rd_addr       (ds_rd_addr),
      .i_ds_rd_data_valid (ds_rd_data_valid),
      .i_ds_rd_data       (ds_rd_data),
      .o_ds_wr_valid      (ds_wr_valid),
      .i_ds_wr_ready      (ds_wr_ready),
      .o_ds_wr_addr       (ds_wr_addr),
      .o_ds_wr_data       (ds_wr_data),
      .o_ar_valid         (cl_ar_valid[CL_WB]),
      .i_ar_ready         (cl_ar_ready[CL_WB]),
      .o_ar               (cl_ar[CL_WB]),
      .i_r_valid          (cl_r_valid[CL_WB]),
      .i_r                (cl_r[CL_WB]),
      .o_aw_valid         (cl_aw_valid[CL_WB]),
      .i_aw_ready         (cl_aw_ready[CL_WB]),
      .o_aw               (cl_aw[CL_WB]),
      .o_w_valid          (cl_w_valid[CL_WB]),
      .i_w_ready          (cl_w_ready[CL_WB]),
      .o_w                (cl_w[CL_WB]),
      .i_b_valid          (cl_b_valid[CL_WB]),
      .i_b                (cl_b[CL_WB]),
      .o_axi_err          (axi_err[CL_WB])
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Strobes without a ready, always taken, so there is nothing to hold:
  //   map_rd                   scheduler to list manager
  //   cl_r_valid, cl_b_valid   arbiter to its clients
  //   retire_valid             blend to quad ordering
  //   tile_start_valid         quad ordering to depth, blend and writeback
  //   tile_end_valid           quad ordering to writeback
  //   reload_done              writeback to quad ordering
  //   buf_free_valid           writeback to quad ordering
  //   pend_dec_valid           depth to rasterizer
  //   ds_rd_data_valid         depth to writeback
  //   col_rd_data_valid        blend to writeback
  //   col_rd_grant             blend to writeback, per-quad grants held
  //                            and checked in the writeback walk
  //   frame_start to pass_done control pulses and their replies

  // --------------------------------------------------------------------------
  // Handshakes one clock back
  // --------------------------------------------------------------------------

  // A beat refused by the list manager is held through the partial pass
  // and may come back with its record flag raised
  hy_bin_t bin_held;

  always_comb begin
    bin_held           = bin;
    bin_held.rec_valid = 1'b0;
  end

  logic                                      bin_wait_r;
  logic                                      work_wait_r;
  logic                                      clear_wait_r;
  logic                                      setup_wait_r;
  logic                                      ds_rd_wait_r;
  logic                                      ds_wr_wait_r;
  logic                                      col_wr_wait_r;
  logic                    [      LANES-1:0] quad_wait_r;
  logic                    [      LANES-1:0] tquad_wait_r;
  logic                    [      LANES-1:0] early_wait_r;
  logic                    [      LANES-1:0] rdy_wait_r;
  logic                    [      LANES-1:0] blend_wait_r;
  logic                    [      LANES-1:0] shd_req_wait_r;
  logic                    [AXI_CLIENTS-1:0] ar_wait_r;
  logic                    [AXI_CLIENTS-1:0] aw_wait_r;
  logic                    [AXI_CLIENTS-1:0] w_wait_r;
  hy_bin_t                                   bin_last_r;
  logic                                      bin_rec_last_r;
  hy_work_t                                  work_last_r;
  hy_clear_tile_t                            clear_last_r;
  hy_setup_pkg::hy_setup_t                   setup_last_r;
  hy_tm_addr_t                               ds_rd_last_r;
  hy_tm_addr_t                               ds_wr_addr_last_r;
  hy_tm_data_t                               ds_wr_data_last_r;
  hy_tm_addr_t                               col_wr_addr_last_r;
  hy_tm_data_t                               col_wr_data_last_r;
  hy_quad_t                [      LANES-1:0] quad_last_r;
  hy_tquad_t               [      LANES-1:0] tquad_last_r;
  hy_tquad_t               [      LANES-1:0] early_last_r;
  hy_ready_t               [      LANES-1:0] rdy_last_r;
  hy_blend_in_t            [      LANES-1:0] blend_last_r;
  hy_shd_req_t             [      LANES-1:0] shd_req_last_r;
  hy_axi_a_t               [AXI_CLIENTS-1:0] ar_last_r;
  hy_axi_a_t               [AXI_CLIENTS-1:0] aw_last_r;
  hy_axi_w_t               [AXI_CLIENTS-1:0] w_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_wait_r     <= 1'b0;
      work_wait_r    <= 1'b0;
      clear_wait_r   <= 1'b0;
      setup_wait_r   <= 1'b0;
      ds_rd_wait_r   <= 1'b0;
      ds_wr_wait_r   <= 1'b0;
      col_wr_wait_r  <= 1'b0;
      quad_wait_r    <= '0;
      tquad_wait_r   <= '0;
      early_wait_r   <= '0;
      rdy_wait_r     <= '0;
      blend_wait_r   <= '0;
      shd_req_wait_r <= '0;
      ar_wait_r      <= '0;
      aw_wait_r      <= '0;
      w_wait_r       <= '0;
    end else begin
      bin_wait_r     <= bin_valid && !bin_ready && !lm_exhausted;
      work_wait_r    <= work_valid && !work_ready;
      clear_wait_r   <= clear_valid && !clear_ready;
      setup_wait_r   <= setup_valid && !setup_ready;
      ds_rd_wait_r   <= ds_rd_valid && !ds_rd_ready;
      ds_wr_wait_r   <= ds_wr_valid && !ds_wr_ready;
      col_wr_wait_r  <= col_wr_valid && !col_wr_ready;
      quad_wait_r    <= quad_valid & ~{LANES{quad_ready}};
      tquad_wait_r   <= tquad_valid & ~{LANES{tquad_ready}};
      early_wait_r   <= early_valid & ~{LANES{early_ready}};
      rdy_wait_r     <= rdy_valid & ~{LANES{rdy_ready}};
      blend_wait_r   <= blend_valid & ~{LANES{blend_ready}};
      shd_req_wait_r <= o_shd_req_valid & ~i_shd_req_ready;
      ar_wait_r      <= cl_ar_valid & ~cl_ar_ready;
      aw_wait_r      <= cl_aw_valid & ~cl_aw_ready;
      w_wait_r       <= cl_w_valid & ~cl_w_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_last_r         <= bin_held;
    bin_rec_last_r     <= bin.rec_valid;
    work_last_r        <= work;
    clear_last_r       <= clear_tile;
    setup_last_r       <= setup;
    ds_rd_last_r       <= ds_rd_addr;
    ds_wr_addr_last_r  <= ds_wr_addr;
    ds_wr_data_last_r  <= ds_wr_data;
    col_wr_addr_last_r <= col_wr_addr;
    col_wr_data_last_r <= col_wr_data;
    quad_last_r        <= quad;
    tquad_last_r       <= tquad;
    early_last_r       <= early;
    rdy_last_r         <= rdy;
    blend_last_r       <= blend;
    shd_req_last_r     <= o_shd_req;
    ar_last_r          <= cl_ar;
    aw_last_r          <= cl_aw;
    w_last_r           <= cl_w;
  end

  // --------------------------------------------------------------------------
  // Valid and payload hold until ready
  // --------------------------------------------------------------------------

  property p_bin_hold;
    @(posedge i_clk) disable iff (!i_rst_n) bin_wait_r |-> bin_valid && bin_held == bin_last_r;
  endproperty
  assert property (p_bin_hold);

  property p_bin_rec_hold;
    @(posedge i_clk) disable iff (!i_rst_n) bin_wait_r && bin_rec_last_r |-> bin.rec_valid;
  endproperty
  assert property (p_bin_rec_hold);

  property p_work_hold;
    @(posedge i_clk) disable iff (!i_rst_n) work_wait_r |-> work_valid && work == work_last_r;
  endproperty
  assert property (p_work_hold);

  property p_clear_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      clear_wait_r |-> clear_valid && clear_tile == clear_last_r;
  endproperty
  assert property (p_clear_hold);

  property p_setup_hold;
    @(posedge i_clk) disable iff (!i_rst_n) setup_wait_r |-> setup_valid && setup == setup_last_r;
  endproperty
  assert property (p_setup_hold);

  property p_ds_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      ds_rd_wait_r |-> ds_rd_valid && ds_rd_addr == ds_rd_last_r;
  endproperty
  assert property (p_ds_rd_hold);

  property p_ds_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      ds_wr_wait_r |-> ds_wr_valid && ds_wr_addr == ds_wr_addr_last_r
                       && ds_wr_data == ds_wr_data_last_r;
  endproperty
  assert property (p_ds_wr_hold);

  property p_col_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      col_wr_wait_r |-> col_wr_valid && col_wr_addr == col_wr_addr_last_r
                        && col_wr_data == col_wr_data_last_r;
  endproperty
  assert property (p_col_wr_hold);

  // One ready for both lanes of the quad pipeline, one per shader lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane_hold
    property p_quad_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        quad_wait_r[l] |-> quad_valid[l] && quad[l] == quad_last_r[l];
    endproperty
    assert property (p_quad_hold);

    property p_tquad_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        tquad_wait_r[l] |-> tquad_valid[l] && tquad[l] == tquad_last_r[l];
    endproperty
    assert property (p_tquad_hold);

    property p_early_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        early_wait_r[l] |-> early_valid[l] && early[l] == early_last_r[l];
    endproperty
    assert property (p_early_hold);

    property p_ready_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        rdy_wait_r[l] |-> rdy_valid[l] && rdy[l] == rdy_last_r[l];
    endproperty
    assert property (p_ready_hold);

    property p_blend_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        blend_wait_r[l] |-> blend_valid[l] && blend[l] == blend_last_r[l];
    endproperty
    assert property (p_blend_hold);

    property p_shd_req_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        shd_req_wait_r[l] |-> o_shd_req_valid[l] && o_shd_req[l] == shd_req_last_r[l];
    endproperty
    assert property (p_shd_req_hold);
  end

  // AXI clients to the arbiter
  for (genvar c = 0; c < AXI_CLIENTS; c++) begin : g_client_hold
    property p_ar_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        ar_wait_r[c] |-> cl_ar_valid[c] && cl_ar[c] == ar_last_r[c];
    endproperty
    assert property (p_ar_hold);

    property p_aw_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        aw_wait_r[c] |-> cl_aw_valid[c] && cl_aw[c] == aw_last_r[c];
    endproperty
    assert property (p_aw_hold);

    property p_w_hold;
      @(posedge i_clk) disable iff (!i_rst_n) w_wait_r[c] |-> cl_w_valid[c] && cl_w[c] == w_last_r[c];
    endproperty
    assert property (p_w_hold);
  end

  // --------------------------------------------------------------------------
  // Tile buffer claim
  // --------------------------------------------------------------------------

  // Every quad of the buffer's previous tile has retired or been killed,
  // and no triangle of an earlier tile is pending in the rasterizer. The
  // rasterizer reports the oldest tile with pending triangles in each
  // buffer, which may be the claiming tile or a later one. The state is
  // taken from the claim clock, one before the start pulse, because the
  // tile's first beat may enter with the claim.
  hy_block_flags_t blk_busy_r;
  hy_block_flags_t late_busy_r;
  logic [TILE_BUFS-1:0][7:0] pend_seq_r;
  logic [TILE_BUFS-1:0] pend_busy_r;
  logic [BLOCKS-1:0] claim_blk_busy;
  logic [BLOCKS-1:0] claim_late_busy;
  logic [7:0] claim_pend_lag;
  logic claim_pend_idle;

  always_ff @(posedge i_clk) begin
    blk_busy_r  <= blk_busy;
    late_busy_r <= late_busy;
    pend_seq_r  <= raster_pend_seq;
    pend_busy_r <= raster_pend_busy;
  end

  assign claim_blk_busy = blk_busy_r[tile_start.buf_id];
  assign claim_late_busy = late_busy_r[tile_start.buf_id];
  assign claim_pend_lag = tile_start.seq - pend_seq_r[tile_start.buf_id];
  assign claim_pend_idle = !pend_busy_r[tile_start.buf_id] || claim_pend_lag == '0 ||
      claim_pend_lag[7];

  property p_claim_blocks_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      tile_start_valid |-> claim_blk_busy == '0 && claim_late_busy == '0 && claim_pend_idle;
  endproperty
  assert property (p_claim_blocks_idle);

  // A pass ends only with the writeback buffer empty and every write answered
  property p_pass_end_written;
    @(posedge i_clk) disable iff (!i_rst_n) pass_done |-> wb_idle;
  endproperty
  assert property (p_pass_end_written);
`endif

endmodule
