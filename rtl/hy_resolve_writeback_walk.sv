// ============================================================================
// hy_resolve_writeback_walk.sv : tile buffer readout for resolve and spill
// ============================================================================

// Buffer tiles are read one at a time, in the order their end tokens arrive.
// Blocks are taken in any order as their busy bits clear. A resolve reads
// one 2x2-quad square per clock into the writeback buffer. Spills and
// depth-stencil stores read quad rows at the AXI rate through their own
// landing FIFOs.
module hy_resolve_writeback_walk
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
#(
    parameter int LAND = 8
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input wb_surface_t i_surface,

    input  logic                        i_tile_end_valid,
    input  wb_tile_end_t                i_tile_end,
    input  hy_block_flags_t             i_blk_busy,
    output logic                        o_buf_free_valid,
    output logic            [BUF_W-1:0] o_buf_free_id,

    output logic                    o_col_rd_valid,
    output hy_tm_addr_t             o_col_rd_addr,
    output logic                    o_col_rd_square,
    output logic        [      3:0] o_col_rd_members,
    input  logic        [      3:0] i_col_rd_grant,
    input  logic        [      3:0] i_col_rd_data_valid,
    input  hy_tm_data_t [LANES-1:0] i_col_rd_data,
    output logic                    o_ds_rd_valid,
    input  logic                    i_ds_rd_ready,
    output hy_tm_addr_t             o_ds_rd_addr,
    input  logic                    i_ds_rd_data_valid,
    input  hy_tm_data_t             i_ds_rd_data,

    output logic                          o_square_valid,
    output logic                          o_square_set,
    output logic           [SQUARE_W-1:0] o_square_x,
    output logic           [SQUARE_W-1:0] o_square_y,
    input  wb_full_tiles_t                i_full,
    input  logic                          i_write_busy,

    output logic    o_job_valid,
    input  logic    i_job_ready,
    output wb_job_t o_job,
    output logic    o_tile_read_done,

    output logic    o_seg_valid,
    input  logic    i_seg_ready,
    output wb_walk_seg_t o_seg,

    output logic              o_color_valid,
    input  logic              i_color_ready,
    output logic [AXI_DW-1:0] o_color,
    output logic              o_depth_valid,
    input  logic              i_depth_ready,
    output logic [AXI_DW-1:0] o_depth,

    output logic o_idle
);

  localparam int QROW_W = $clog2(BLOCK_QUADS);
  localparam int COL_W = $clog2(BLOCK_QUADS + 1);
  localparam int META = 8;
  localparam logic [3:0] SQUARE_MEMBERS = 4'hF;
  localparam logic [3:0] ROW_MEMBERS = 4'((1 << LANES) - 1);

  typedef struct packed {
    logic                square;
    logic                set;
    logic [SQUARE_W-1:0] x;
    logic [SQUARE_W-1:0] y;
  } meta_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_JOB,
    ST_PICK,
    ST_BLOCK,
    ST_DRAIN,
    ST_MARK
  } state_e;

  // ==========================================================================
  // Tiles
  // ==========================================================================

  logic                                   end_valid;
  logic                                   end_pop;
  wb_tile_end_t                           end_info;
  logic         [$clog2(TILE_BUFS+1)-1:0] end_count;

  hy_fifo #(
      .WIDTH($bits(wb_tile_end_t)),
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
      spill_r    <= end_info.spill;
      store_ds_r <= end_info.store_ds;
    end
  end

  hy_resolve_writeback_tile_base u_tile_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_surface   (i_surface),
      .i_start     (end_pop),
      .i_tile      (end_info.tile),
      .o_done      (base_done),
      .o_color_addr(color_tile),
      .o_ds_addr   (ds_tile),
      .o_spill_addr(spill_tile),
      .o_limit_x   (limit_x),
      .o_limit_y   (limit_y)
  );

  // Resolved tiles go to the writeback buffer before their first block, and
  // take its slot sets in turn
  logic     set_r;
  wb_full_t full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= 1'b0;
    end else if (o_tile_read_done && WB_TILES > 1) begin
      set_r <= !set_r;
    end
  end

  assign full             = i_full[set_r];
  assign o_job_valid      = (state_r == ST_JOB) && !spill_r;
  assign o_job.color_addr = color_tile;
  assign o_job.tile       = tile_r;
  assign o_job.limit_x    = limit_x;
  assign o_job.limit_y    = limit_y;

  // ==========================================================================
  // Block choice
  // ==========================================================================

  logic [     BLOCKS-1:0] done_r;
  logic [     BLOCKS-1:0] in_target;
  logic [     BLOCKS-1:0] walk_mask;
  logic [     BLOCKS-1:0] avail;
  logic [     BLOCKS-1:0] slots_free;
  logic [     BLOCKS-1:0] avail_free;
  logic [BLOCK_IDX_W-1:0] pick;
  logic [BLOCK_IDX_W-1:0] block_r;
  logic                   block_start;
  logic                   pick_start;
  logic [BLOCK_IDX_W-1:0] start_block;
  logic                   start_in_target;
  logic                   next_valid_r;
  logic [BLOCK_IDX_W-1:0] next_block_r;
  logic                   next_in_target_r;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic [BLOCK_IDX_W-1:0] index;
      index = BLOCK_IDX_W'(b);
      in_target[b] = (LIMIT_W'({index[BLOCK_W-1:0], 3'd0}) < limit_x)
                     && (LIMIT_W'({index[BLOCK_IDX_W-1:BLOCK_W], 3'd0}) < limit_y);
    end
  end

  // The next block is chosen while the current one is walked, so blocks
  // follow each other without a gap. Busy bits only clear once the tile has
  // ended, so a block found free stays free. The choice is dropped for one
  // clock after a block starts, because it may still name that block.
  assign walk_mask = (state_r == ST_BLOCK) ? (BLOCKS'(1) << block_r) : '0;
  assign avail     = ~done_r & ~i_blk_busy[buf_r] & ~walk_mask;

  // Blocks whose writeback slots are already empty go first, so the resolve
  // does not wait behind the previous tile's drain while other blocks could
  // proceed
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic [BLOCK_IDX_W-1:0] index;
      index = BLOCK_IDX_W'(b);
      slots_free[b] = (full[{index[BLOCK_IDX_W-1:BLOCK_W], 1'b0}][{index[BLOCK_W-1:0], 1'b0}]
                       | full[{index[BLOCK_IDX_W-1:BLOCK_W], 1'b0}][{index[BLOCK_W-1:0], 1'b1}]
                       | full[{index[BLOCK_IDX_W-1:BLOCK_W], 1'b1}][{index[BLOCK_W-1:0], 1'b0}]
                       | full[{index[BLOCK_IDX_W-1:BLOCK_W], 1'b1}][{index[BLOCK_W-1:0], 1'b1}])
                      == 1'b0;
    end
  end

  assign avail_free = avail & slots_free;

  always_comb begin
    pick = '0;
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (avail[b]) begin
        pick = BLOCK_IDX_W'(b);
      end
    end
    for (int b = BLOCKS - 1; b >= 0; b--) begin
      if (avail_free[b]) begin
        pick = BLOCK_IDX_W'(b);
      end
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  logic                             phase_color_r;
  logic                             resolve_mode;
  logic        [        QROW_W-1:0] qrow_r;
  logic        [         COL_W-1:0] rd_col_r;
  logic        [         COL_W-1:0] rd_step;
  logic                             seg_sent_r;
  logic        [               1:0] square_r;
  logic        [       BLOCK_W-1:0] block_x;
  logic        [       BLOCK_W-1:0] block_y;
  logic        [      SQUARE_W-1:0] square_x;
  logic        [      SQUARE_W-1:0] square_y;
  logic                             square_in;
  logic                             square_go;
  logic        [        QUAD_W-1:0] quad_x;
  logic        [        QUAD_W-1:0] quad_y;
  logic                             rd_port_free;
  logic                             col_room;
  logic                             ds_room;
  logic                             col_none;
  logic                             ds_none;
  logic                             row_load;
  logic                             seg_fire;
  logic                             qrow_done;
  logic                             phase_done;
  logic                             last_phase;
  logic                             meta_ready;
  logic                             col_load;
  logic                             col_fire;
  logic                             read_done;
  logic        [               3:0] members_r;
  logic        [               3:0] members_used;
  hy_tm_data_t [         LANES-1:0] held_r;
  hy_tm_data_t [         LANES-1:0] assembled;
  logic                             meta_valid;
  logic                             meta_empty;
  meta_t                            meta_in;
  meta_t                            meta;
  logic        [$clog2(META+1)-1:0] meta_count;

  assign block_x = block_r[BLOCK_W-1:0];
  assign block_y = block_r[BLOCK_IDX_W-1:BLOCK_W];
  assign resolve_mode = phase_color_r && !spill_r;
  assign last_phase = !phase_color_r || !(spill_r || store_ds_r);

  // Resolve squares, skipping those wholly outside the render target
  assign square_x = {block_x, square_r[0]};
  assign square_y = {block_y, square_r[1]};
  assign square_in = (LIMIT_W'({square_x, 2'd0}) < limit_x)
                     && (LIMIT_W'({square_y, 2'd0}) < limit_y);
  assign square_go = (state_r == ST_BLOCK) && resolve_mode && square_in && rd_port_free
                     && !full[square_y][square_x] && meta_ready;

  // Spill and store quad rows, one segment each
  assign quad_x = {block_x, rd_col_r[QROW_W-1:0]};
  assign quad_y = {block_y, qrow_r};
  assign rd_step = phase_color_r ? COL_W'(LANES) : COL_W'(1);
  assign rd_port_free = phase_color_r ? (!o_col_rd_valid || col_fire)
                                      : (!o_ds_rd_valid || i_ds_rd_ready);
  assign row_load = (state_r == ST_BLOCK) && !resolve_mode
                    && (rd_col_r != COL_W'(BLOCK_QUADS)) && rd_port_free
                    && (phase_color_r ? (col_room && meta_ready) : ds_room);
  assign qrow_done = (seg_sent_r || seg_fire)
                     && (rd_col_r + (row_load ? rd_step : '0) == COL_W'(BLOCK_QUADS));

  always_comb begin
    phase_done = 1'b0;
    if (state_r == ST_BLOCK) begin
      if (resolve_mode) begin
        phase_done = (square_r == 2'd3) && (square_go || !square_in);
      end else begin
        phase_done = qrow_done && (qrow_r == QROW_W'(BLOCK_QUADS - 1));
      end
    end
  end

  // A walk waiting in ST_PICK starts on the current choice, because no block
  // is being walked that the choice could still name
  assign pick_start = (state_r == ST_PICK) && (done_r != '1) && (avail != '0);
  assign block_start = pick_start || (next_valid_r && phase_done && last_phase);
  assign start_block = pick_start ? pick : next_block_r;
  assign start_in_target = pick_start ? in_target[pick] : next_in_target_r;

  always_comb begin
    o_seg       = '0;
    o_seg_valid = 1'b0;
    if (state_r == ST_BLOCK && !resolve_mode) begin
      o_seg_valid = !seg_sent_r;
      o_seg.addr = (phase_color_r ? spill_tile : ds_tile) +
          (AXI_AW'(quad_index({block_x, 2'd0}, quad_y)) << $clog2(QUAD_BYTES));
      o_seg.src = phase_color_r ? SRC_COLOR : SRC_DEPTH;
      o_seg.beats = BEATS_W'(QROW_BEATS);
    end else if (state_r == ST_MARK) begin
      o_seg_valid  = 1'b1;
      o_seg.marker = 1'b1;
    end
  end

  assign seg_fire = o_seg_valid && i_seg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      done_r           <= '0;
      phase_color_r    <= 1'b0;
      qrow_r           <= '0;
      rd_col_r         <= '0;
      seg_sent_r       <= 1'b0;
      square_r         <= '0;
      o_buf_free_valid <= 1'b0;
      o_tile_read_done <= 1'b0;
    end else begin
      o_buf_free_valid <= 1'b0;
      o_tile_read_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (end_pop) begin
            state_r <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (base_done) begin
            state_r <= ST_JOB;
            done_r  <= (spill_r || store_ds_r) ? '0 : ~in_target;
          end
        end
        ST_JOB: begin
          if (spill_r || i_job_ready) begin
            state_r <= ST_PICK;
          end
        end
        ST_PICK: begin
          if (done_r == '1) begin
            state_r <= ST_DRAIN;
          end else if (block_start) begin
            state_r       <= ST_BLOCK;
            phase_color_r <= spill_r || start_in_target;
          end
        end
        ST_BLOCK: begin
          if (phase_done) begin
            qrow_r     <= '0;
            rd_col_r   <= '0;
            seg_sent_r <= 1'b0;
            square_r   <= '0;
            if (!last_phase) begin
              phase_color_r <= 1'b0;
            end else begin
              done_r <= done_r | walk_mask;
              if (block_start) begin
                phase_color_r <= spill_r || start_in_target;
              end else if ((done_r | walk_mask) == '1) begin
                state_r <= ST_DRAIN;
              end else begin
                state_r <= ST_PICK;
              end
            end
          end else if (resolve_mode) begin
            square_r <= square_r + 2'(square_go || !square_in);
          end else if (qrow_done) begin
            qrow_r     <= qrow_r + 1'b1;
            rd_col_r   <= '0;
            seg_sent_r <= 1'b0;
          end else begin
            rd_col_r   <= rd_col_r + (row_load ? rd_step : '0);
            seg_sent_r <= seg_sent_r || seg_fire;
          end
        end
        // A resolve read has left the tile buffer once it is granted, so the
        // buffer is released without waiting for its data
        ST_DRAIN: begin
          if ((!o_col_rd_valid || col_fire) && !o_ds_rd_valid && col_none && ds_none) begin
            state_r          <= spill_r ? ST_MARK : ST_IDLE;
            o_buf_free_valid <= 1'b1;
            o_tile_read_done <= !spill_r;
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
      next_valid_r <= (state_r == ST_PICK || state_r == ST_BLOCK) && !block_start && (avail != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    next_block_r     <= pick;
    next_in_target_r <= in_target[pick];
    if (block_start) begin
      block_r <= start_block;
    end
    if (state_r == ST_DRAIN) begin
      o_buf_free_id <= buf_r;
    end
  end

  // ==========================================================================
  // Side port reads
  // ==========================================================================

  // A read stays in the output register until every member has been granted
  assign col_load = square_go || (row_load && phase_color_r);
  assign col_fire = o_col_rd_valid && ((o_col_rd_members & ~i_col_rd_grant) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_rd_valid   <= 1'b0;
      o_col_rd_members <= '0;
      o_ds_rd_valid    <= 1'b0;
    end else begin
      if (col_load) begin
        o_col_rd_valid   <= 1'b1;
        o_col_rd_members <= square_go ? SQUARE_MEMBERS : ROW_MEMBERS;
      end else if (col_fire) begin
        o_col_rd_valid <= 1'b0;
      end else begin
        o_col_rd_members <= o_col_rd_members & ~i_col_rd_grant;
      end
      if (row_load && !phase_color_r) begin
        o_ds_rd_valid <= 1'b1;
      end else if (i_ds_rd_ready) begin
        o_ds_rd_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_load) begin
      o_col_rd_addr.buf_id <= buf_r;
      o_col_rd_square      <= square_go;
      if (square_go) begin
        o_col_rd_addr.quad <= quad_index({square_x, 1'b0}, {square_y, 1'b0});
      end else begin
        o_col_rd_addr.quad <= quad_index(quad_x, quad_y);
      end
    end
    if (row_load && !phase_color_r) begin
      o_ds_rd_addr.buf_id <= buf_r;
      o_ds_rd_addr.quad   <= quad_index(quad_x, quad_y);
    end
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================

  // Each read has its entry from the load on, so a member granted early
  // always finds it
  assign meta_in.square = square_go;
  assign meta_in.set    = set_r;
  assign meta_in.x      = square_x;
  assign meta_in.y      = square_y;
  assign meta_empty     = (meta_count == '0);
  assign meta_ready     = (meta_count < $bits(meta_count)'(META - 1));

  hy_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(META)
  ) u_meta_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(col_load),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (meta_in),
      .o_valid(meta_valid),
      .i_ready(read_done),
      .o_data (meta),
      .o_count(meta_count)
  );

  // Members of one read return in any number of clocks, but never mixed with
  // another read's, because the next read is presented only after the last
  // grant of this one
  assign members_used = meta.square ? SQUARE_MEMBERS : ROW_MEMBERS;
  assign read_done    = (i_col_rd_data_valid != '0)
                        && ((members_r | i_col_rd_data_valid) == members_used);

  // Only row members are held here. The writeback buffer takes the side port
  // data of a square itself and filters each member as it arrives.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      assembled[j] = i_col_rd_data_valid[j] ? i_col_rd_data[j] : held_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      members_r <= '0;
    end else if (read_done) begin
      members_r <= '0;
    end else begin
      members_r <= members_r | i_col_rd_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      if (i_col_rd_data_valid[j]) begin
        held_r[j] <= i_col_rd_data[j];
      end
    end
  end

  assign o_square_valid = read_done && meta.square;
  assign o_square_set   = meta.set;
  assign o_square_x     = meta.x;
  assign o_square_y     = meta.y;

  hy_resolve_writeback_pack #(
      .LAND (LAND),
      .GROUP(LANES)
  ) u_col_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reserve       (row_load && phase_color_r),
      .o_room          (col_room),
      .o_none_in_flight(col_none),
      .i_data_valid    (read_done && !meta.square),
      .i_data          (assembled),
      .o_beat_valid    (o_color_valid),
      .i_beat_ready    (i_color_ready),
      .o_beat          (o_color)
  );

  hy_resolve_writeback_pack #(
      .LAND (LAND),
      .GROUP(1)
  ) u_ds_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reserve       (row_load && !phase_color_r),
      .o_room          (ds_room),
      .o_none_in_flight(ds_none),
      .i_data_valid    (i_ds_rd_data_valid),
      .i_data          (i_ds_rd_data),
      .o_beat_valid    (o_depth_valid),
      .i_beat_ready    (i_depth_ready),
      .o_beat          (o_depth)
  );

  assign o_idle = (state_r == ST_IDLE) && (end_count == '0) && meta_empty && !i_write_busy;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_col_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_col_rd_valid && !col_fire) |=> o_col_rd_valid && (o_col_rd_addr == $past(
        o_col_rd_addr
    )) && (o_col_rd_square == $past(
        o_col_rd_square
    ));
  endproperty
  assert property (p_col_rd_hold);

  property p_grant_wanted;
    @(posedge i_clk) disable iff (!i_rst_n) (i_col_rd_grant & ~o_col_rd_members) == '0;
  endproperty
  assert property (p_grant_wanted);

  // Returned members belong to the read at the head and arrive once each
  property p_members_once;
    @(posedge i_clk) disable iff (!i_rst_n)
      (members_r & i_col_rd_data_valid) == '0
      && ((members_r | i_col_rd_data_valid) & ~members_used) == '0;
  endproperty
  assert property (p_members_once);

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

  property p_meta_room;
    @(posedge i_clk) disable iff (!i_rst_n) col_load |-> meta_count < $bits(
        meta_count
    )'(META);
  endproperty
  assert property (p_meta_room);

  property p_data_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_col_rd_data_valid != '0) |-> meta_valid;
  endproperty
  assert property (p_data_expected);

  // A block starts only when it is free and not yet read
  property p_start_free_block;
    @(posedge i_clk) disable iff (!i_rst_n)
      block_start |-> !done_r[start_block] && !i_blk_busy[buf_r][start_block]
                      && !(state_r == ST_BLOCK && start_block == block_r);
  endproperty
  assert property (p_start_free_block);

  // A block is read only once its busy bit has cleared
  property p_read_idle_block;
    @(posedge i_clk) disable iff (!i_rst_n) (col_load || row_load) |-> !i_blk_busy[buf_r][block_r];
  endproperty
  assert property (p_read_idle_block);

  property p_seg_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_seg_valid && !i_seg_ready) |=> o_seg_valid && (o_seg == $past(
        o_seg
    ));
  endproperty
  assert property (p_seg_hold);

  property p_job_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_job_valid && !i_job_ready) |=> o_job_valid && (o_job == $past(
        o_job
    ));
  endproperty
  assert property (p_job_hold);
`endif

endmodule
