// ============================================================================
// hy_resolve_writeback.sv : tile resolve, writeback, spill, clear and reload
// ============================================================================

module hy_resolve_writeback
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input hy_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                        i_tile_start_valid,
    input  hy_tile_info_t               i_tile_start,
    output logic                        o_reload_done,
    input  logic                        i_tile_end_valid,
    // The walk needs no sequence number or reload flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_tile_info_t               i_tile_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hy_block_flags_t             i_blk_busy,
    output logic                        o_buf_free_valid,
    output logic            [BUF_W-1:0] o_buf_free_id,

    input  logic           i_clear_valid,
    output logic           o_clear_ready,
    input  hy_clear_tile_t i_clear,
    output logic           o_tile_done,
    output logic           o_idle,

    output logic                o_col_rd_valid,
    output hy_tm_addr_t         o_col_rd_addr,
    output logic                o_col_rd_square,
    output logic          [3:0] o_col_rd_members,
    input  logic          [3:0] i_col_rd_grant,
    input  logic          [3:0] i_col_rd_data_valid,
    input  hy_tm_square_t       i_col_rd_data,
    output logic                o_col_wr_valid,
    input  logic                i_col_wr_ready,
    output hy_tm_addr_t         o_col_wr_addr,
    output hy_tm_data_t         o_col_wr_data,
    output logic                o_ds_rd_valid,
    input  logic                i_ds_rd_ready,
    output hy_tm_addr_t         o_ds_rd_addr,
    input  logic                i_ds_rd_data_valid,
    input  hy_tm_data_t         i_ds_rd_data,
    output logic                o_ds_wr_valid,
    input  logic                i_ds_wr_ready,
    output hy_tm_addr_t         o_ds_wr_addr,
    output hy_tm_data_t         o_ds_wr_data,

    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output hy_axi_a_t o_ar,
    input  logic      i_r_valid,
    input  hy_axi_r_t i_r,
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output hy_axi_a_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output hy_axi_w_t o_w,
    input  logic      i_b_valid,
    input  hy_axi_b_t i_b,
    output logic      o_axi_err
);

  localparam int SOURCES = 3;
  localparam int SRC_WALK = 0;
  localparam int SRC_BUF = 1;
  localparam int SRC_FILL = 2;

  // ==========================================================================
  // Tile buffer readout
  // ==========================================================================

  wb_tile_end_t                  walk_tile_end;
  logic                          square_valid;
  logic                          square_set;
  logic           [SQUARE_W-1:0] square_x;
  logic           [SQUARE_W-1:0] square_y;
  wb_full_tiles_t                full;
  logic                          write_busy;
  logic                          job_valid;
  logic                          job_ready;
  wb_job_t                       job;
  logic                          tile_read_done;
  logic           [ SOURCES-1:0] seg_valid;
  logic           [ SOURCES-1:0] seg_ready;
  wb_seg_t        [ SOURCES-1:0] seg;
  wb_walk_seg_t                  walk_seg;
  logic                          color_valid;
  logic                          color_ready;
  logic           [  AXI_DW-1:0] color_data;
  wb_beat_t                      color;
  logic                          depth_valid;
  logic                          depth_ready;
  logic           [  AXI_DW-1:0] depth_data;
  wb_beat_t                      depth;
  logic                          buffer_valid;
  logic                          buffer_ready;
  wb_beat_t                      buffer;
  logic                          walk_idle;
  logic                          fill_idle;
  logic                          buf_empty;

  assign walk_tile_end.tile     = i_tile_end.tile;
  assign walk_tile_end.buf_id   = i_tile_end.buf_id;
  assign walk_tile_end.spill    = i_tile_end.op.spill;
  assign walk_tile_end.store_ds = i_tile_end.op.store_ds;

  hy_resolve_writeback_walk u_walk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_surface          (surface_fields(i_desc)),
      .i_tile_end_valid   (i_tile_end_valid),
      .i_tile_end         (walk_tile_end),
      .i_blk_busy         (i_blk_busy),
      .o_buf_free_valid   (o_buf_free_valid),
      .o_buf_free_id      (o_buf_free_id),
      .o_col_rd_valid     (o_col_rd_valid),
      .o_col_rd_addr      (o_col_rd_addr),
      .o_col_rd_square    (o_col_rd_square),
      .o_col_rd_members   (o_col_rd_members),
      .i_col_rd_grant     (i_col_rd_grant),
      .i_col_rd_data_valid(i_col_rd_data_valid),
      .i_col_rd_data      (i_col_rd_data[LANES-1:0]),
      .o_ds_rd_valid      (o_ds_rd_valid),
      .i_ds_rd_ready      (i_ds_rd_ready),
      .o_ds_rd_addr       (o_ds_rd_addr),
      .i_ds_rd_data_valid (i_ds_rd_data_valid),
      .i_ds_rd_data       (i_ds_rd_data),
      .o_square_valid     (square_valid),
      .o_square_set       (square_set),
      .o_square_x         (square_x),
      .o_square_y         (square_y),
      .i_full             (full),
      .i_write_busy       (write_busy),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .o_tile_read_done   (tile_read_done),
      .o_seg_valid        (seg_valid[SRC_WALK]),
      .i_seg_ready        (seg_ready[SRC_WALK]),
      .o_seg              (walk_seg),
      .o_color_valid      (color_valid),
      .i_color_ready      (color_ready),
      .o_color            (color_data),
      .o_depth_valid      (depth_valid),
      .i_depth_ready      (depth_ready),
      .o_depth            (depth_data),
      .o_idle             (walk_idle)
  );

  // Walk segments and beats in the writer's form
  assign seg[SRC_WALK].addr           = walk_seg.addr;
  assign seg[SRC_WALK].burst.marker   = walk_seg.marker;
  assign seg[SRC_WALK].burst.src      = walk_seg.src;
  assign seg[SRC_WALK].burst.to_color = 1'b0;
  assign seg[SRC_WALK].burst.beats    = walk_seg.beats;
  assign seg[SRC_WALK].burst.x0       = '0;
  assign seg[SRC_WALK].burst.y        = '0;
  assign color.data                   = color_data;
  assign color.strb                   = '1;
  assign depth.data                   = depth_data;
  assign depth.strb                   = '1;

  // ==========================================================================
  // Writeback buffer
  // ==========================================================================

  wb_banks_t                              bank_wr;
  logic      [WB_RAM_AW-1:0]              bank_wr_addr;
  wb_word_t  [SQUARE_PX-1:0]              bank_wr_data;
  wb_banks_t                              bank_rd;
  logic      [WB_RAM_AW-1:0]              bank_rd_addr;
  wb_word_t  [SQUARE_PX-1:0][WB_COLS-1:0] bank_rd_data;

  hy_resolve_writeback_buf u_buf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wide             (i_desc.fmt_rgb10a2),
      .i_stride           (i_desc.color_stride),
      .i_col_rd_data_valid(i_col_rd_data_valid),
      .i_col_rd_data      (i_col_rd_data),
      .i_square_valid     (square_valid),
      .i_square_set       (square_set),
      .i_square_x         (square_x),
      .i_square_y         (square_y),
      .o_full             (full),
      .o_write_busy       (write_busy),
      .i_job_valid        (job_valid),
      .o_job_ready        (job_ready),
      .i_job              (job),
      .i_tile_read_done   (tile_read_done),
      .o_seg_valid        (seg_valid[SRC_BUF]),
      .i_seg_ready        (seg_ready[SRC_BUF]),
      .o_seg              (seg[SRC_BUF]),
      .o_beat_valid       (buffer_valid),
      .i_beat_ready       (buffer_ready),
      .o_beat             (buffer),
      .o_bank_wr          (bank_wr),
      .o_bank_wr_addr     (bank_wr_addr),
      .o_bank_wr_data     (bank_wr_data),
      .o_bank_rd          (bank_rd),
      .o_bank_rd_addr     (bank_rd_addr),
      .i_bank_rd_data     (bank_rd_data),
      .o_empty            (buf_empty)
  );

  hy_resolve_writeback_banks u_banks (
      .i_clk    (i_clk),
      .i_wr_en  (bank_wr),
      .i_wr_addr(bank_wr_addr),
      .i_wr_data(bank_wr_data),
      .i_rd_en  (bank_rd),
      .i_rd_addr(bank_rd_addr),
      .o_rd_data(bank_rd_data)
  );

  // ==========================================================================
  // Clear tiles
  // ==========================================================================

  hy_resolve_writeback_fill u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (i_desc),
      .i_clear_valid(i_clear_valid),
      .o_clear_ready(o_clear_ready),
      .i_clear      (i_clear),
      .o_seg_valid  (seg_valid[SRC_FILL]),
      .i_seg_ready  (seg_ready[SRC_FILL]),
      .o_seg        (seg[SRC_FILL]),
      .o_idle       (fill_idle)
  );

  // ==========================================================================
  // Segment merge
  // ==========================================================================

  logic    merge_valid;
  logic    merge_ready;
  wb_seg_t merge_seg;

  hy_resolve_writeback_merge #(
      .SOURCES(SOURCES)
  ) u_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_seg_valid  (seg_valid),
      .o_seg_ready  (seg_ready),
      .i_seg        (seg),
      .o_merge_valid(merge_valid),
      .i_merge_ready(merge_ready),
      .o_merge_seg  (merge_seg)
  );

  // ==========================================================================
  // AXI writes and reloads
  // ==========================================================================

  logic wr_err;
  logic wr_idle;
  logic reload_err;
  logic reload_idle;

  hy_resolve_writeback_wr u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (i_desc),
      .i_seg_valid   (merge_valid),
      .o_seg_ready   (merge_ready),
      .i_seg         (merge_seg),
      .i_color_valid (color_valid),
      .o_color_ready (color_ready),
      .i_color       (color),
      .i_depth_valid (depth_valid),
      .o_depth_ready (depth_ready),
      .i_depth       (depth),
      .i_buffer_valid(buffer_valid),
      .o_buffer_ready(buffer_ready),
      .i_buffer      (buffer),
      .o_aw_valid    (o_aw_valid),
      .i_aw_ready    (i_aw_ready),
      .o_aw          (o_aw),
      .o_w_valid     (o_w_valid),
      .i_w_ready     (i_w_ready),
      .o_w           (o_w),
      .i_b_valid     (i_b_valid),
      .i_b           (i_b),
      .o_tile_done   (o_tile_done),
      .o_err         (wr_err),
      .o_idle        (wr_idle)
  );

  hy_resolve_writeback_reload u_reload (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc            (i_desc),
      .i_tile_start_valid(i_tile_start_valid),
      .i_tile_start      (i_tile_start),
      .o_reload_done     (o_reload_done),
      .o_ar_valid        (o_ar_valid),
      .i_ar_ready        (i_ar_ready),
      .o_ar              (o_ar),
      .i_r_valid         (i_r_valid),
      .i_r               (i_r),
      .o_col_wr_valid    (o_col_wr_valid),
      .i_col_wr_ready    (i_col_wr_ready),
      .o_col_wr_addr     (o_col_wr_addr),
      .o_col_wr_data     (o_col_wr_data),
      .o_ds_wr_valid     (o_ds_wr_valid),
      .i_ds_wr_ready     (i_ds_wr_ready),
      .o_ds_wr_addr      (o_ds_wr_addr),
      .o_ds_wr_data      (o_ds_wr_data),
      .o_err             (reload_err),
      .o_idle            (reload_idle)
  );

  assign o_axi_err = wr_err || reload_err;

  // The writeback buffer counts as busy until its last beat has left, and
  // the writer until every response has returned
  assign o_idle = walk_idle && fill_idle && buf_empty && wr_idle && reload_idle;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Released buffers, until a tile claims them again
  logic [TILE_BUFS-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '1;
    end else begin
      if (o_buf_free_valid) begin
        released_r[o_buf_free_id] <= 1'b1;
      end
      if (i_tile_start_valid) begin
        released_r[i_tile_start.buf_id] <= 1'b0;
      end
    end
  end

  property p_released_not_read;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_col_rd_valid && released_r[o_col_rd_addr.buf_id])
      && !(o_ds_rd_valid && released_r[o_ds_rd_addr.buf_id]);
  endproperty
  assert property (p_released_not_read);

  property p_release_claimed;
    @(posedge i_clk) disable iff (!i_rst_n) o_buf_free_valid |-> !released_r[o_buf_free_id];
  endproperty
  assert property (p_release_claimed);

  property p_idle_empty;
    @(posedge i_clk) disable iff (!i_rst_n) o_idle |-> buf_empty && full == '0;
  endproperty
  assert property (p_idle_empty);

  property p_tile_end_claimed;
    @(posedge i_clk) disable iff (!i_rst_n) i_tile_end_valid |-> !released_r[i_tile_end.buf_id];
  endproperty
  assert property (p_tile_end_claimed);

  // The buffer filters square members as they return, so the color format
  // must hold while the walk has reads out
  property p_format_stable;
    @(posedge i_clk) disable iff (!i_rst_n) !walk_idle |-> i_desc.fmt_rgb10a2 == $past(
        i_desc.fmt_rgb10a2
    );
  endproperty
  assert property (p_format_stable);
`endif

endmodule
