// ============================================================================
// hy_resolve_writeback.sv : tile resolve, spill, clear and reload engine
// ============================================================================

// Buffer tiles are written back one at a time, in the order their end
// tokens arrive. Blocks are taken in any order as their busy bits clear, so
// the rendering of the next tile overlaps the writeback of this one. Clear
// tiles have their own engine and never wait for a buffer tile.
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

    output logic         o_col_rd_valid,
    input  logic         i_col_rd_ready,
    output hy_tm_addr_t  o_col_rd_addr,
    input  logic         i_col_rd_data_valid,
    input  hy_tm_group_t i_col_rd_data,
    output logic         o_col_wr_valid,
    input  logic         i_col_wr_ready,
    output hy_tm_addr_t  o_col_wr_addr,
    output hy_tm_data_t  o_col_wr_data,
    output logic         o_ds_rd_valid,
    input  logic         i_ds_rd_ready,
    output hy_tm_addr_t  o_ds_rd_addr,
    input  logic         i_ds_rd_data_valid,
    input  hy_tm_data_t  i_ds_rd_data,
    output logic         o_ds_wr_valid,
    input  logic         i_ds_wr_ready,
    output hy_tm_addr_t  o_ds_wr_addr,
    output hy_tm_data_t  o_ds_wr_data,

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

  localparam int QROWS = BLOCK_QUADS;
  localparam int QROW_W = $clog2(QROWS);
  localparam int FILL_DS_N = TILE_BEATS / MAX_BEATS;
  localparam int FILL_DS_W = $clog2(FILL_DS_N + 1);
  localparam int BLK_W = (BLOCK_W > 0) ? BLOCK_W : 1;
  localparam int POS_W = LIMIT_W + 4;

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PICK,
    ST_QROW,
    ST_DRAIN,
    ST_MARK
  } state_e;

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_SETUP,
    FILL_COLOR,
    FILL_DS,
    FILL_MARK
  } fill_state_e;

  // ==========================================================================
  // Jobs
  // ==========================================================================

  logic                                    end_valid;
  logic                                    end_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  hy_tile_info_t                           end_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [$clog2(TILE_BUFS+1)-1:0] end_count;

  hy_fifo #(
      .WIDTH($bits(hy_tile_info_t)),
      .DEPTH(TILE_BUFS)
  ) u_end_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tile_end_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (i_tile_end),
      .o_valid(end_valid),
      .i_ready(end_pop),
      .o_data (end_info),
      .o_count(end_count)
  );

  state_e                 state_r;
  hy_tile_t               tile_r;
  logic     [  BUF_W-1:0] buf_r;
  logic                   spill_r;
  logic                   store_ds_r;
  logic                   base_done;
  logic     [ AXI_AW-1:0] color_tile;
  logic     [ AXI_AW-1:0] ds_tile;
  logic     [ AXI_AW-1:0] spill_tile;
  logic     [LIMIT_W-1:0] limit_x;
  logic     [LIMIT_W-1:0] limit_y;

  assign end_pop = (state_r == ST_IDLE) && end_valid;

  always_ff @(posedge i_clk) begin
    if (end_pop) begin
      tile_r     <= end_info.tile;
      buf_r      <= end_info.buf_id;
      spill_r    <= end_info.op.spill;
      store_ds_r <= end_info.op.store_ds;
    end
  end

  hy_resolve_writeback_tile_base u_tile_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (i_desc),
      .i_start     (end_pop),
      .i_tile      (end_info.tile),
      .o_done      (base_done),
      .o_color_addr(color_tile),
      .o_ds_addr   (ds_tile),
      .o_spill_addr(spill_tile),
      .o_limit_x   (limit_x),
      .o_limit_y   (limit_y)
  );

  // ==========================================================================
  // Block choice
  // ==========================================================================

  function automatic logic [BLK_W-1:0] block_x(int b);
    return BLK_W'(b % BLOCKS_SIDE);
  endfunction

  function automatic logic [BLK_W-1:0] block_y(int b);
    return BLK_W'(b / BLOCKS_SIDE);
  endfunction

  logic [     BLOCKS-1:0] done_r;
  logic [     BLOCKS-1:0] in_target;
  logic [     BLOCKS-1:0] walk_mask;
  logic [     BLOCKS-1:0] avail;
  logic [BLOCK_IDX_W-1:0] pick;
  logic [      BLK_W-1:0] bx_r;
  logic [      BLK_W-1:0] by_r;
  logic [     AXI_AW-1:0] blk_offset;
  logic                   block_start;
  logic                   next_valid_r;
  logic [      BLK_W-1:0] next_bx_r;
  logic [      BLK_W-1:0] next_by_r;
  logic                   next_in_target_r;
  logic                   next_pair_r;
  logic                   pair_r;
  logic                   pair_ok;
  logic [     AXI_AW-1:0] next_offset_r;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      in_target[b] = (pos_t'(block_x(b)) * pos_t'(BLOCK_PX) < pos_t'(limit_x)) &&
          (pos_t'(block_y(b)) * pos_t'(BLOCK_PX) < pos_t'(limit_y));
    end
  end

  // The next block is chosen while the current one is walked, so blocks
  // follow each other without a gap. Busy bits only clear once the tile has
  // ended, so a block found free stays free. The choice is dropped for one
  // clock after a block starts, because it may still name that block.
  assign walk_mask = (state_r == ST_QROW) ? (BLOCKS'({pair_r, 1'b1}) << {by_r, bx_r}) : '0;
  assign avail     = ~done_r & ~i_blk_busy[buf_r] & ~walk_mask;

  // Two free blocks side by side in a resolve-only tile are walked as one,
  // so each pixel row leaves as one burst twice as long
  assign pair_ok   = !spill_r && !store_ds_r && !pick[0] && avail[BLOCK_IDX_W'(pick+1'b1)];

  always_comb begin
    pick = '0;
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (avail[b]) begin
        pick = BLOCK_IDX_W'(b);
      end
    end
  end

  // Offset of the block's top-left pixel from the tile's on the color surface
  always_comb begin
    logic [BLK_W-1:0] bx;
    logic [BLK_W-1:0] by;
    bx         = block_x(int'(pick));
    by         = block_y(int'(pick));
    blk_offset = AXI_AW'(bx) << $clog2(BLOCK_PX * 4);
    for (int i = 0; i < BLK_W; i++) begin
      if (by[i]) begin
        blk_offset = blk_offset + (AXI_AW'(i_desc.color_stride) << ($clog2(BLOCK_PX) + i));
      end
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  logic                         phase_color_r;
  logic        [    QROW_W-1:0] qrow_r;
  logic        [           1:0] seg_done_r;
  logic        [           3:0] rd_col_r;
  logic        [           3:0] cols_needed;
  logic        [           3:0] rd_step;
  logic        [    AXI_AW-1:0] row_addr_r;

  logic                         resolve_mode;
  logic        [   TILE_LOG2:0] top_row;
  logic                         keep_top;
  logic                         keep_bottom;
  logic        [           1:0] segs_needed;
  logic                         qrow_active;
  logic                         qrow_last;
  logic                         qrow_done;
  logic                         phase_done;
  logic        [    QUAD_W-1:0] quad_x;
  logic        [    QUAD_W-1:0] quad_y;
  logic        [2*BLOCK_PX-1:0] px_valid;

  logic                         seg_valid;
  logic                         seg_ready;
  wb_seg_t                      seg;
  logic                         seg_fire;

  logic                         col_room;
  logic                         ds_room;
  logic                         col_none;
  logic                         ds_none;
  logic                         rd_load;
  logic                         rd_port_free;
  wb_meta_t                     rd_meta;
  hy_tm_addr_t                  rd_addr;

  assign resolve_mode = phase_color_r && !spill_r;
  assign top_row = (TILE_LOG2 + 1)'({by_r, QROW_W'(0), 1'b0}) + (TILE_LOG2 + 1)'({qrow_r, 1'b0});
  assign keep_top = (LIMIT_W'(top_row) < limit_y);
  assign keep_bottom = (LIMIT_W'(top_row) + 1'b1 < limit_y);
  assign segs_needed = (resolve_mode && keep_bottom) ? 2'd2 : 2'd1;
  assign qrow_active = (state_r == ST_QROW) && (!resolve_mode || keep_top);
  assign qrow_last = (qrow_r == QROW_W'(QROWS - 1));
  assign quad_x = QUAD_W'({bx_r, 2'd0}) + QUAD_W'(rd_col_r);
  assign cols_needed = pair_r ? 4'd8 : 4'd4;
  assign rd_step = phase_color_r ? 4'(LANES) : 4'd1;
  assign quad_y = {by_r, qrow_r};

  always_comb begin
    for (int c = 0; c < 2 * BLOCK_PX; c++) begin
      px_valid[c] = (pos_t'(bx_r) * pos_t'(BLOCK_PX) + pos_t'(c) < pos_t'(limit_x));
    end
  end

  // Segment of the current step
  always_comb begin
    seg       = '0;
    seg_valid = 1'b0;
    case (state_r)
      ST_QROW: begin
        seg_valid = qrow_active && (seg_done_r < segs_needed);
        if (resolve_mode) begin
          seg.addr = (seg_done_r == 2'd0) ? row_addr_r : row_addr_r + AXI_AW'(i_desc.color_stride);
          seg.burst.src = SRC_COLOR;
          seg.burst.to_color = 1'b1;
          seg.burst.beats = pair_r ? BEATS_W'(2 * ROW_BEATS) : BEATS_W'(ROW_BEATS);
          seg.burst.x0 = RT_DIM_W'({tile_r.x, bx_r, 3'd0});
          seg.burst.y = RT_DIM_W'({tile_r.y, top_row[TILE_LOG2-1:0]}) + RT_DIM_W'(seg_done_r);
        end else begin
          seg.addr = (phase_color_r ? spill_tile : ds_tile) +
              (AXI_AW'(quad_index({bx_r, 2'd0}, quad_y)) << $clog2(QUAD_BYTES));
          seg.burst.src = phase_color_r ? SRC_COLOR : SRC_DEPTH;
          seg.burst.beats = BEATS_W'(QROW_BEATS);
        end
      end
      ST_MARK: begin
        seg_valid        = 1'b1;
        seg.burst.marker = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign seg_fire = seg_valid && seg_ready;

  // Reads of the current quad row
  assign rd_port_free = phase_color_r ? (!o_col_rd_valid || i_col_rd_ready)
                                      : (!o_ds_rd_valid || i_ds_rd_ready);
  assign rd_load      = qrow_active && (rd_col_r != cols_needed) && rd_port_free
                        && (phase_color_r ? col_room : ds_room);

  assign rd_meta.resolve = resolve_mode;
  assign rd_meta.pair = pair_r;
  assign rd_meta.column = rd_col_r[2:0];
  assign rd_meta.keep_bottom = keep_bottom;
  assign rd_meta.px_valid = px_valid;
  assign rd_addr.buf_id = buf_r;
  assign rd_addr.quad = quad_index(quad_x, quad_y);

  assign qrow_done  = qrow_active
                      && (seg_done_r + 2'(seg_fire) == segs_needed)
                      && (rd_col_r + (rd_load ? rd_step : 4'd0) == cols_needed);
  assign phase_done = (state_r == ST_QROW) && ((qrow_done && qrow_last) || !qrow_active);

  assign block_start = next_valid_r
                       && ((state_r == ST_PICK && done_r != '1)
                           || (phase_done && !(phase_color_r && (spill_r || store_ds_r))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      done_r           <= '0;
      phase_color_r    <= 1'b0;
      qrow_r           <= '0;
      seg_done_r       <= '0;
      rd_col_r         <= '0;
      o_buf_free_valid <= 1'b0;
    end else begin
      o_buf_free_valid <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (end_pop) begin
            state_r <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (base_done) begin
            state_r <= ST_PICK;
            done_r  <= (spill_r || store_ds_r) ? '0 : ~in_target;
          end
        end
        ST_PICK: begin
          if (done_r == '1) begin
            state_r <= ST_DRAIN;
          end else if (block_start) begin
            state_r       <= ST_QROW;
            phase_color_r <= spill_r || next_in_target_r;
          end
        end
        ST_QROW: begin
          if (phase_done) begin
            qrow_r     <= '0;
            seg_done_r <= '0;
            rd_col_r   <= '0;
            if (phase_color_r && (spill_r || store_ds_r)) begin
              phase_color_r <= 1'b0;
            end else begin
              done_r <= done_r | walk_mask;
              if (block_start) begin
                phase_color_r <= spill_r || next_in_target_r;
              end else begin
                state_r <= ST_PICK;
              end
            end
          end else if (qrow_done) begin
            qrow_r     <= qrow_r + 1'b1;
            seg_done_r <= '0;
            rd_col_r   <= '0;
          end else begin
            seg_done_r <= seg_done_r + 2'(seg_fire);
            rd_col_r   <= rd_col_r + (rd_load ? rd_step : 4'd0);
          end
        end
        ST_DRAIN: begin
          if (!o_col_rd_valid && !o_ds_rd_valid && col_none && ds_none) begin
            state_r          <= ST_MARK;
            o_buf_free_valid <= 1'b1;
          end
        end
        default: begin
          if (seg_fire) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= (state_r == ST_PICK || state_r == ST_QROW) && !block_start && (avail != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    next_bx_r        <= block_x(int'(pick));
    next_by_r        <= block_y(int'(pick));
    next_in_target_r <= in_target[pick];
    next_pair_r      <= pair_ok;
    next_offset_r    <= blk_offset;
    if (block_start) begin
      bx_r   <= next_bx_r;
      pair_r <= next_pair_r;
      by_r   <= next_by_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_start) begin
      row_addr_r <= color_tile + next_offset_r;
    end else if (state_r == ST_QROW && qrow_done) begin
      row_addr_r <= row_addr_r + (AXI_AW'(i_desc.color_stride) << 1);
    end
  end

  // ==========================================================================
  // Clear tiles
  // ==========================================================================

  fill_state_e                 fill_state_r;
  hy_tile_t                    fill_tile_r;
  logic                        fill_store_ds_r;
  logic                        fill_job;
  logic                        fill_base_done;
  logic        [   AXI_AW-1:0] fill_color_tile;
  logic        [   AXI_AW-1:0] fill_ds_tile;
  logic        [  LIMIT_W-1:0] fill_limit_y;
  logic        [   AXI_AW-1:0] fill_addr_r;
  logic        [  TILE_LOG2:0] fill_row_r;
  logic        [FILL_DS_W-1:0] fill_ds_r;
  logic                        fill_seg_valid;
  logic                        fill_seg_ready;
  wb_seg_t                     fill_seg;
  logic                        fill_seg_fire;

  assign o_clear_ready = (fill_state_r == FILL_IDLE);
  assign fill_job      = i_clear_valid && o_clear_ready;

  always_ff @(posedge i_clk) begin
    if (fill_job) begin
      fill_tile_r     <= i_clear.tile;
      fill_store_ds_r <= i_clear.store_ds;
    end
  end

  hy_resolve_writeback_tile_base u_fill_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (i_desc),
      .i_start     (fill_job),
      .i_tile      (i_clear.tile),
      .o_done      (fill_base_done),
      .o_color_addr(fill_color_tile),
      .o_ds_addr   (fill_ds_tile),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_spill_addr(),
      .o_limit_x   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_limit_y   (fill_limit_y)
  );

  always_comb begin
    fill_seg       = '0;
    fill_seg_valid = 1'b0;
    case (fill_state_r)
      FILL_COLOR: begin
        fill_seg_valid          = (LIMIT_W'(fill_row_r) < fill_limit_y);
        fill_seg.addr           = fill_addr_r;
        fill_seg.burst.src      = SRC_FILL_COLOR;
        fill_seg.burst.to_color = 1'b1;
        fill_seg.burst.beats    = BEATS_W'(FILL_BEATS);
        fill_seg.burst.x0       = RT_DIM_W'({fill_tile_r.x, TILE_LOG2'(0)});
        fill_seg.burst.y        = RT_DIM_W'({fill_tile_r.y, TILE_LOG2'(0)}) + RT_DIM_W'(fill_row_r);
      end
      FILL_DS: begin
        fill_seg_valid       = (fill_ds_r != FILL_DS_W'(FILL_DS_N));
        fill_seg.addr        = fill_addr_r;
        fill_seg.burst.src   = SRC_FILL_DS;
        fill_seg.burst.beats = BEATS_W'(MAX_BEATS);
      end
      FILL_MARK: begin
        fill_seg_valid        = 1'b1;
        fill_seg.burst.marker = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign fill_seg_fire = fill_seg_valid && fill_seg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
      fill_row_r   <= '0;
      fill_ds_r    <= '0;
    end else begin
      case (fill_state_r)
        FILL_IDLE: begin
          if (fill_job) begin
            fill_state_r <= FILL_SETUP;
          end
        end
        FILL_SETUP: begin
          fill_row_r <= '0;
          fill_ds_r  <= '0;
          if (fill_base_done) begin
            fill_state_r <= FILL_COLOR;
          end
        end
        FILL_COLOR: begin
          if (fill_seg_fire) begin
            fill_row_r <= fill_row_r + 1'b1;
          end else if (!fill_seg_valid) begin
            fill_state_r <= fill_store_ds_r ? FILL_DS : FILL_MARK;
          end
        end
        FILL_DS: begin
          if (fill_seg_fire) begin
            fill_ds_r <= fill_ds_r + 1'b1;
          end else if (!fill_seg_valid) begin
            fill_state_r <= FILL_MARK;
          end
        end
        default: begin
          if (fill_seg_fire) begin
            fill_state_r <= FILL_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_state_r == FILL_SETUP) begin
      fill_addr_r <= fill_color_tile;
    end else if (fill_state_r == FILL_COLOR) begin
      if (fill_seg_fire) begin
        fill_addr_r <= fill_addr_r + AXI_AW'(i_desc.color_stride);
      end else if (!fill_seg_valid) begin
        fill_addr_r <= fill_ds_tile;
      end
    end else if (fill_state_r == FILL_DS && fill_seg_fire) begin
      fill_addr_r <= fill_addr_r + AXI_AW'(MAX_BEATS * BEAT_BYTES);
    end
  end

  // ==========================================================================
  // Segment merge
  // ==========================================================================

  // Segments of the two engines take turns when both wait. Each engine's
  // marker follows its own segments, so o_tile_done still means that every
  // write of that tile has been issued.
  logic    merge_valid;
  logic    merge_ready;
  wb_seg_t merge_seg;
  logic    fill_turn_r;
  logic    fill_grant;

  assign fill_grant     = fill_seg_valid && (!seg_valid || fill_turn_r);
  assign merge_valid    = seg_valid || fill_seg_valid;
  assign merge_seg      = fill_grant ? fill_seg : seg;
  assign fill_seg_ready = merge_ready && fill_grant;
  assign seg_ready      = merge_ready && !fill_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_turn_r <= 1'b0;
    end else if (merge_ready && seg_valid && fill_seg_valid) begin
      fill_turn_r <= !fill_grant;
    end
  end

  // ==========================================================================
  // Side port reads
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_rd_valid <= 1'b0;
      o_ds_rd_valid  <= 1'b0;
    end else begin
      if (rd_load && phase_color_r) begin
        o_col_rd_valid <= 1'b1;
      end else if (i_col_rd_ready) begin
        o_col_rd_valid <= 1'b0;
      end
      if (rd_load && !phase_color_r) begin
        o_ds_rd_valid <= 1'b1;
      end else if (i_ds_rd_ready) begin
        o_ds_rd_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_load && phase_color_r) begin
      o_col_rd_addr <= rd_addr;
    end
    if (rd_load && !phase_color_r) begin
      o_ds_rd_addr <= rd_addr;
    end
  end

  logic     col_beat_valid;
  logic     col_beat_ready;
  wb_beat_t col_beat;
  logic     ds_beat_valid;
  logic     ds_beat_ready;
  wb_beat_t ds_beat;

  hy_resolve_writeback_pack #(
      .RESOLVE(1'b1),
      .GROUP  (LANES)
  ) u_col_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wide          (i_desc.fmt_rgb10a2),
      .i_reserve       (rd_load && phase_color_r),
      .i_meta          (rd_meta),
      .o_room          (col_room),
      .o_none_in_flight(col_none),
      .i_data_valid    (i_col_rd_data_valid),
      .i_data          (i_col_rd_data),
      .o_beat_valid    (col_beat_valid),
      .i_beat_ready    (col_beat_ready),
      .o_beat          (col_beat)
  );

  hy_resolve_writeback_pack #(
      .RESOLVE(1'b0),
      .GROUP  (1)
  ) u_ds_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wide          (1'b0),
      .i_reserve       (rd_load && !phase_color_r),
      .i_meta          (rd_meta),
      .o_room          (ds_room),
      .o_none_in_flight(ds_none),
      .i_data_valid    (i_ds_rd_data_valid),
      .i_data          (i_ds_rd_data),
      .o_beat_valid    (ds_beat_valid),
      .i_beat_ready    (ds_beat_ready),
      .o_beat          (ds_beat)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DRAIN) begin
      o_buf_free_id <= buf_r;
    end
  end

  // ==========================================================================
  // AXI writes and reloads
  // ==========================================================================

  logic wr_err;
  logic wr_idle;
  logic reload_err;
  logic reload_idle;

  hy_resolve_writeback_wr u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (i_desc),
      .i_seg_valid  (merge_valid),
      .o_seg_ready  (merge_ready),
      .i_seg        (merge_seg),
      .i_color_valid(col_beat_valid),
      .o_color_ready(col_beat_ready),
      .i_color      (col_beat),
      .i_depth_valid(ds_beat_valid),
      .o_depth_ready(ds_beat_ready),
      .i_depth      (ds_beat),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w),
      .i_b_valid    (i_b_valid),
      .i_b          (i_b),
      .o_tile_done  (o_tile_done),
      .o_err        (wr_err),
      .o_idle       (wr_idle)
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
  assign o_idle    = (state_r == ST_IDLE) && (end_count == '0) && (fill_state_r == FILL_IDLE)
                     && wr_idle && reload_idle;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_col_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_col_rd_valid && !i_col_rd_ready) |=> o_col_rd_valid
                                             && (o_col_rd_addr == $past(
        o_col_rd_addr
    ));
  endproperty
  assert property (p_col_rd_hold);

  property p_ds_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_ds_rd_valid && !i_ds_rd_ready) |=> o_ds_rd_valid && (o_ds_rd_addr == $past(
        o_ds_rd_addr
    ));
  endproperty
  assert property (p_ds_rd_hold);

  property p_end_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_tile_end_valid |-> end_count < $bits(
        end_count
    )'(TILE_BUFS);
  endproperty
  assert property (p_end_room);

  // A block starts only when it is free and not yet written back
  property p_start_free_block;
    @(posedge i_clk) disable iff (!i_rst_n)
      block_start |-> !done_r[{next_by_r, next_bx_r}] && !i_blk_busy[buf_r][{next_by_r, next_bx_r}]
                      && !(state_r == ST_QROW && {next_by_r, next_bx_r} == {by_r, bx_r})
                      && !(next_pair_r && (done_r[{next_by_r, next_bx_r}+1'b1]
                                           || i_blk_busy[buf_r][{next_by_r, next_bx_r}+1'b1]));
  endproperty
  assert property (p_start_free_block);

  // Color reads move a whole group and stay inside the block's quad row
  property p_col_rd_group;
    @(posedge i_clk) disable iff (!i_rst_n)
      (rd_load && phase_color_r) |-> (int'(rd_col_r) % LANES) == 0 && rd_col_r < cols_needed;
  endproperty
  assert property (p_col_rd_group);

  // A block is read only once its busy bit has cleared
  property p_read_idle_block;
    @(posedge i_clk) disable iff (!i_rst_n) rd_load |-> !i_blk_busy[buf_r][{
      by_r, quad_x[QUAD_W-1-:BLOCK_W]
    }];
  endproperty
  assert property (p_read_idle_block);

  // One segment enters the write queue per clock
  property p_merge_one;
    @(posedge i_clk) disable iff (!i_rst_n) !(seg_fire && fill_seg_fire);
  endproperty
  assert property (p_merge_one);

  property p_clear_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid && !o_clear_ready) |=> i_clear_valid && (i_clear == $past(
        i_clear
    ));
  endproperty
  assert property (p_clear_hold);
`endif

endmodule
