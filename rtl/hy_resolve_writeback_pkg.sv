// ============================================================================
// hy_resolve_writeback_pkg.sv : writeback engine internal types
// ============================================================================

package hy_resolve_writeback_pkg;

  import hy_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int BEAT_BYTES = AXI_STRBW;
  localparam int QUAD_BYTES = QUAD_SAMPLES * 4;
  localparam int QUAD_BEATS = QUAD_BYTES / BEAT_BYTES;
  localparam int TILE_BEATS = TILE_BYTES / BEAT_BYTES;
  localparam int TILE_BYTES_LOG2 = $clog2(TILE_BYTES);
  localparam int MAX_BEATS = 16;
  localparam int BEATS_W = 5;
  localparam int BLOCK_QUADS = BLOCK_PX / 2;
  localparam int QROW_BEATS = (BLOCK_QUADS * QUAD_BYTES) / BEAT_BYTES;
  localparam int FILL_BEATS = (TILE_PX * 4) / BEAT_BYTES;
  localparam int LIMIT_W = TILE_LOG2 + 1;

  // ==========================================================================
  // Writeback buffer
  // ==========================================================================

  // A square is the aligned 4x4 pixels of one 2x2-quad resolve read. Each
  // pixel row of a square is one RAM word, and a bank holds the words of one
  // row phase and one word position within a beat.
  localparam int SQUARE_PX = 4;
  localparam int SQUARES_SIDE = TILE_PX / SQUARE_PX;
  localparam int SQUARE_W = $clog2(SQUARES_SIDE);
  localparam int SQUARES = SQUARES_SIDE * SQUARES_SIDE;
  localparam int BEAT_PX = AXI_WORDS;
  localparam int WB_COLS = BEAT_PX / SQUARE_PX;
  localparam int WB_COL_W = $clog2(WB_COLS);
  localparam int WB_DEPTH = SQUARES / WB_COLS;
  localparam int WB_AW = $clog2(WB_DEPTH);
  localparam int WB_WORD_W = SQUARE_PX * 32;
  localparam int TILE_ROW_BEATS = TILE_PX / BEAT_PX;
  localparam int ROW_BEAT_W = $clog2(TILE_ROW_BEATS + 1);

  // Resolved tiles held at once, one or two. A 16x16 tile resolves in less
  // time than its 64 write beats take, so the small build keeps a second tile
  // to let the next resolve, and with it the tile buffer release, go ahead.
  localparam int WB_TILES = SMALL_BUILD ? 2 : 1;
  localparam int WB_RAM_DEPTH = WB_TILES * WB_DEPTH;
  localparam int WB_RAM_AW = $clog2(WB_RAM_DEPTH);

  // ==========================================================================
  // Write segments and bursts
  // ==========================================================================

  typedef enum logic [2:0] {
    SRC_COLOR      = 3'd0,
    SRC_DEPTH      = 3'd1,
    SRC_FILL_COLOR = 3'd2,
    SRC_FILL_DS    = 3'd3,
    SRC_BUFFER     = 3'd4
  } wb_src_e;

  // x0 and y locate the first word on the color surface (render target
  // checks and clear strobes), unused for the tiled surfaces
  typedef struct packed {
    logic                marker;
    wb_src_e             src;
    logic                to_color;
    logic [BEATS_W-1:0]  beats;
    logic [RT_DIM_W-1:0] x0;
    logic [RT_DIM_W-1:0] y;
  } wb_burst_t;

  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    wb_burst_t         burst;
  } wb_seg_t;

  typedef struct packed {
    logic [AXI_DW-1:0]    data;
    logic [AXI_STRBW-1:0] strb;
  } wb_beat_t;

  // Descriptor fields of the tile base addresses and render target limits
  typedef struct packed {
    logic [RT_DIM_W-1:0] width;
    logic [RT_DIM_W-1:0] height;
    logic [AXI_AW-1:0]   color_base;
    logic [31:0]         color_stride;
    logic [AXI_AW-1:0]   ds_base;
    logic [AXI_AW-1:0]   spill_base;
  } wb_surface_t;

  // Tile end token fields read by the walk
  typedef struct packed {
    hy_tile_t         tile;
    logic [BUF_W-1:0] buf_id;
    logic             spill;
    logic             store_ds;
  } wb_tile_end_t;

  // Walk segment, whose other burst fields are always zero
  typedef struct packed {
    logic [AXI_AW-1:0]  addr;
    logic               marker;
    wb_src_e            src;
    logic [BEATS_W-1:0] beats;
  } wb_walk_seg_t;

  // Resolved tile handed to the writeback buffer
  typedef struct packed {
    logic [AXI_AW-1:0]  color_addr;
    hy_tile_t           tile;
    logic [LIMIT_W-1:0] limit_x;
    logic [LIMIT_W-1:0] limit_y;
  } wb_job_t;

  typedef logic [SQUARE_PX-1:0][SQUARE_PX-1:0][31:0] wb_square_t;

  // Resolved pixels of one quad, [p] at (p[0], p[1])
  typedef logic [3:0][31:0] wb_quad_px_t;

  // One pixel row of a square, and one enable per bank, [phase][column]
  typedef logic [SQUARE_PX-1:0][31:0] wb_word_t;
  typedef logic [SQUARE_PX-1:0][WB_COLS-1:0] wb_banks_t;

  // Full bit of each writeback buffer square, [y][x]
  typedef logic [SQUARES_SIDE-1:0][SQUARES_SIDE-1:0] wb_full_t;
  typedef wb_full_t [WB_TILES-1:0] wb_full_tiles_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Box filter of one pixel's four samples, rounded to nearest
  function automatic logic [31:0] box(logic wide, logic [3:0][31:0] sample);
    logic [3:0][11:0] sum;
    logic [3:0][ 9:0] chan;
    sum = '0;
    for (int s = 0; s < 4; s++) begin
      if (wide) begin
        sum[0] += 12'(sample[s][9:0]);
        sum[1] += 12'(sample[s][19:10]);
        sum[2] += 12'(sample[s][29:20]);
        sum[3] += 12'(sample[s][31:30]);
      end else begin
        sum[0] += 12'(sample[s][7:0]);
        sum[1] += 12'(sample[s][15:8]);
        sum[2] += 12'(sample[s][23:16]);
        sum[3] += 12'(sample[s][31:24]);
      end
    end
    for (int c = 0; c < 4; c++) begin
      chan[c] = 10'((sum[c] + 12'd2) >> 2);
    end
    if (wide) begin
      return {chan[3][1:0], chan[2], chan[1], chan[0]};
    end
    return {chan[3][7:0], chan[2][7:0], chan[1][7:0], chan[0][7:0]};
  endfunction

  // Surface fields of a descriptor, which is taken whole and read in part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wb_surface_t surface_fields(hy_desc_t desc);
    wb_surface_t surface;
    surface.width        = desc.width;
    surface.height       = desc.height;
    surface.color_base   = desc.color_base;
    surface.color_stride = desc.color_stride;
    surface.ds_base      = desc.ds_base;
    surface.spill_base   = desc.spill_base;
    return surface;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats left before the next 4 KiB boundary, for a beat-aligned address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [12:0] beats_to_4k(logic [AXI_AW-1:0] addr);
    logic [12:0] bytes;
    bytes = 13'd4096 - {1'b0, addr[11:0]};
    return bytes >> AXI_SIZE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
