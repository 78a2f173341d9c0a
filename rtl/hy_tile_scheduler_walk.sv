// ============================================================================
// hy_tile_scheduler_walk.sv : row-major tile walk over the listed bitmaps
// ============================================================================

module hy_tile_scheduler_walk
  import hy_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [RT_DIM_W-1:0] i_width,
    input logic [RT_DIM_W-1:0] i_height,
    input logic                i_frame_start,
    input logic                i_pass_start,
    input logic                i_pass_final,

    // Listed bitmaps
    output logic        o_map_rd,
    output logic        o_map_group,
    output logic [ 9:0] o_map_addr,
    input  logic [63:0] i_map_data,

    // Tiles to render, with their listed and spilled bits
    output logic     o_work_valid,
    input  logic     i_work_ready,
    output hy_tile_t o_work_tile,
    output logic     o_work_tile_listed,
    output logic     o_work_group_listed,
    output logic     o_work_spilled,

    // Tiles to clear
    output logic     o_clear_valid,
    input  logic     i_clear_ready,
    output hy_tile_t o_clear_tile,

    output logic o_busy
);

  localparam int WORD_BITS = 64;
  localparam int WORD_W = $clog2(WORD_BITS);
  localparam int SEG_W = TILE_COORD_W - WORD_W;
  localparam int SEGS = 1 << SEG_W;
  localparam int ROWS = TILES_MAX_SIDE * SEGS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int GSEG_BITS = WORD_BITS / GROUP_TILES;

  typedef enum logic [2:0] {
    WALK_IDLE  = 3'd0,
    WALK_CLEAR = 3'd1,
    WALK_GROUP = 3'd2,
    WALK_TILE  = 3'd3,
    WALK_MASK  = 3'd4,
    WALK_SCAN  = 3'd5
  } walk_state_e;

  walk_state_e                    state_r;
  logic                           pass_pending_r;
  logic                           final_r;
  logic        [  TILE_COORD_W:0] tiles_x_r;
  logic        [  TILE_COORD_W:0] tiles_y_r;
  logic        [TILE_COORD_W-1:0] ty_r;
  logic        [       SEG_W-1:0] seg_r;
  logic        [       ROW_W-1:0] clear_row_r;
  logic        [       ROW_W-1:0] clear_last_r;
  logic        [   WORD_BITS-1:0] group_word_r;
  logic        [   WORD_BITS-1:0] tile_listed_r;
  logic        [   WORD_BITS-1:0] group_listed_r;
  logic        [   WORD_BITS-1:0] spilled_r;
  logic        [   WORD_BITS-1:0] visit_r;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  logic        [  TILE_COORD_W:0] tiles_x;
  logic        [  TILE_COORD_W:0] tiles_y;

  assign tiles_x = (TILE_COORD_W + 1)'((i_width + RT_DIM_W'(TILE_PX - 1)) >> TILE_LOG2);
  assign tiles_y = (TILE_COORD_W + 1)'((i_height + RT_DIM_W'(TILE_PX - 1)) >> TILE_LOG2);

  // Tiles of this segment inside the render target
  logic [TILE_COORD_W:0] seg_first;
  logic [TILE_COORD_W:0] seg_left;
  logic [ WORD_BITS-1:0] range_mask;
  logic                  last_seg;
  logic                  last_row;

  assign seg_first = {1'b0, seg_r, {WORD_W{1'b0}}};
  assign seg_left  = tiles_x_r - seg_first;
  assign last_seg  = (seg_left <= (TILE_COORD_W + 1)'(WORD_BITS));
  assign last_row  = ({1'b0, ty_r} == tiles_y_r - 1'b1);

  always_comb begin
    for (int b = 0; b < WORD_BITS; b++) begin
      range_mask[b] = ((TILE_COORD_W + 1)'(b) < seg_left);
    end
  end

  // ==========================================================================
  // Spilled bitmap
  // ==========================================================================

  // Cleared row by row at the frame start. A pass that arrives before the
  // clear ends waits for it.
  logic                 spill_rd;
  logic                 spill_wr;
  logic [    ROW_W-1:0] spill_wr_row;
  logic [WORD_BITS-1:0] spill_wr_data;
  logic [WORD_BITS-1:0] spill_rd_data;
  logic [WORD_BITS-1:0] group_spread;
  logic [WORD_BITS-1:0] listed;
  logic [WORD_BITS-1:0] visit;

  always_comb begin
    for (int b = 0; b < WORD_BITS; b++) begin
      group_spread[b] = group_word_r[GSEG_BITS*seg_r+b/GROUP_TILES];
    end
  end

  assign listed        = (i_map_data | group_spread) & range_mask;
  assign visit         = final_r ? range_mask : listed;
  assign spill_rd      = (state_r == WALK_TILE);
  assign spill_wr      = (state_r == WALK_CLEAR) || (state_r == WALK_MASK && !final_r);
  assign spill_wr_row  = (state_r == WALK_CLEAR) ? clear_row_r : {ty_r, seg_r};
  assign spill_wr_data = (state_r == WALK_CLEAR) ? '0 : (spill_rd_data | listed);

  hy_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(ROWS)
  ) u_spilled (
      .i_clk    (i_clk),
      .i_rd_en  (spill_rd),
      .i_rd_addr({ty_r, seg_r}),
      .o_rd_data(spill_rd_data),
      .i_wr_en  (spill_wr),
      .i_wr_addr(spill_wr_row),
      .i_wr_data(spill_wr_data)
  );

  // ==========================================================================
  // Bitmap reads
  // ==========================================================================

  assign o_map_rd    = (state_r == WALK_GROUP) || (state_r == WALK_TILE);
  assign o_map_group = (state_r == WALK_GROUP);
  assign o_map_addr  = (state_r == WALK_GROUP) ? 10'(ty_r[TILE_COORD_W-1:2]) : {ty_r, seg_r};

  // ==========================================================================
  // Scan
  // ==========================================================================

  logic [   WORD_W-1:0] pick;
  logic                 pick_listed;
  logic                 pick_spilled;
  logic                 pick_work;
  logic                 pick_taken;
  logic [WORD_BITS-1:0] visit_left;

  always_comb begin
    pick = '0;
    for (int b = WORD_BITS - 1; b >= 0; b--) begin
      if (visit_r[b]) begin
        pick = WORD_W'(b);
      end
    end
  end

  assign pick_listed  = tile_listed_r[pick] || group_listed_r[pick];
  assign pick_spilled = spilled_r[pick];
  assign pick_work    = pick_listed || pick_spilled;

  assign o_work_valid   = (state_r == WALK_SCAN) && pick_work;
  assign o_work_tile    = '{y: ty_r, x: {seg_r, pick}};
  assign o_work_spilled = pick_spilled;
  assign o_work_tile_listed  = tile_listed_r[pick];
  assign o_work_group_listed = group_listed_r[pick];
  assign o_clear_valid  = (state_r == WALK_SCAN) && !pick_work;
  assign o_clear_tile   = '{y: ty_r, x: {seg_r, pick}};

  assign pick_taken = (o_work_valid && i_work_ready) || (o_clear_valid && i_clear_ready);
  assign visit_left = visit_r & ~(WORD_BITS'(1) << pick);

  // ==========================================================================
  // Walk sequence
  // ==========================================================================

  walk_state_e next_word_state;

  always_comb begin
    if (!last_seg) begin
      next_word_state = WALK_TILE;
    end else if (last_row) begin
      next_word_state = WALK_IDLE;
    end else begin
      next_word_state = WALK_GROUP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= WALK_IDLE;
      pass_pending_r <= 1'b0;
      final_r        <= 1'b0;
      ty_r           <= '0;
      seg_r          <= '0;
      clear_row_r    <= '0;
      clear_last_r   <= '0;
      tiles_x_r      <= '0;
      tiles_y_r      <= '0;
    end else begin
      if (i_pass_start) begin
        pass_pending_r <= 1'b1;
        final_r        <= i_pass_final;
        tiles_x_r      <= tiles_x;
        tiles_y_r      <= tiles_y;
      end

      if (i_frame_start) begin
        state_r      <= WALK_CLEAR;
        clear_row_r  <= '0;
        clear_last_r <= ROW_W'({tiles_y - 1'b1, {SEG_W{1'b1}}});
      end else begin
        case (state_r)
          WALK_IDLE: begin
            if (pass_pending_r) begin
              pass_pending_r <= 1'b0;
              state_r        <= WALK_GROUP;
              ty_r           <= '0;
              seg_r          <= '0;
            end
          end
          WALK_CLEAR: begin
            clear_row_r <= clear_row_r + 1'b1;
            if (clear_row_r == clear_last_r) begin
              state_r <= WALK_IDLE;
            end
          end
          WALK_GROUP: begin
            state_r <= WALK_TILE;
          end
          WALK_TILE: begin
            state_r <= WALK_MASK;
          end
          WALK_MASK: begin
            if (visit != '0) begin
              state_r <= WALK_SCAN;
            end else begin
              state_r <= next_word_state;
              if (!last_seg) begin
                seg_r <= seg_r + 1'b1;
              end else begin
                seg_r <= '0;
                ty_r  <= ty_r + 1'b1;
              end
            end
          end
          WALK_SCAN: begin
            if (pick_taken && visit_left == '0) begin
              state_r <= next_word_state;
              if (!last_seg) begin
                seg_r <= seg_r + 1'b1;
              end else begin
                seg_r <= '0;
                ty_r  <= ty_r + 1'b1;
              end
            end
          end
          default: state_r <= WALK_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WALK_TILE) begin
      if (seg_r == '0) begin
        group_word_r <= i_map_data;
      end
    end
    if (state_r == WALK_MASK) begin
      tile_listed_r <= i_map_data & range_mask;
      group_listed_r <= group_spread & range_mask;
      spilled_r <= spill_rd_data & range_mask;
      visit_r <= visit;
    end else if (state_r == WALK_SCAN && pick_taken) begin
      visit_r <= visit_left;
    end
  end

  assign o_busy = (state_r != WALK_IDLE) || pass_pending_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_one_output;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_work_valid && o_clear_valid);
  endproperty
  assert property (p_one_output);

  property p_clear_final_only;
    @(posedge i_clk) disable iff (!i_rst_n) o_clear_valid |-> final_r;
  endproperty
  assert property (p_clear_final_only);

  property p_tile_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_work_valid || o_clear_valid) |-> ({1'b0, o_work_tile.x} < tiles_x_r)
                                          && ({1'b0, o_work_tile.y} < tiles_y_r);
  endproperty
  assert property (p_tile_in_range);

  logic     work_wait_r;
  logic     clear_wait_r;
  hy_tile_t work_tile_last_r;
  hy_tile_t clear_tile_last_r;

  always_ff @(posedge i_clk) begin
    work_wait_r <= i_rst_n && o_work_valid && !i_work_ready;
    clear_wait_r <= i_rst_n && o_clear_valid && !i_clear_ready;
    work_tile_last_r <= o_work_tile;
    clear_tile_last_r <= o_clear_tile;
  end

  property p_work_hold;
    @(posedge i_clk) disable iff (!i_rst_n) work_wait_r |-> o_work_valid && o_work_tile == work_tile_last_r;
  endproperty
  assert property (p_work_hold);

  property p_clear_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      clear_wait_r |-> o_clear_valid && o_clear_tile == clear_tile_last_r;
  endproperty
  assert property (p_clear_hold);

  property p_no_pass_overlap;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start |-> !pass_pending_r && (state_r inside {WALK_IDLE, WALK_CLEAR});
  endproperty
  assert property (p_no_pass_overlap);
`endif

endmodule
