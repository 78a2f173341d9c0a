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
  localparam int ROW_BEATS = (BLOCK_PX * 4) / BEAT_BYTES;
  localparam int QROW_BEATS = (BLOCK_QUADS * QUAD_BYTES) / BEAT_BYTES;
  localparam int FILL_BEATS = (TILE_PX * 4) / BEAT_BYTES;
  localparam int LIMIT_W = TILE_LOG2 + 1;

  // ==========================================================================
  // Write segments and bursts
  // ==========================================================================

  typedef enum logic [1:0] {
    SRC_COLOR      = 2'd0,
    SRC_DEPTH      = 2'd1,
    SRC_FILL_COLOR = 2'd2,
    SRC_FILL_DS    = 2'd3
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

  // One side port read, in request order. A pair walk reads two blocks
  // side by side, so its pixel rows are twice as long.
  typedef struct packed {
    logic                  resolve;
    logic                  pair;
    logic [2:0]            column;
    logic                  keep_bottom;
    logic [2*BLOCK_PX-1:0] px_valid;
  } wb_meta_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Beats left before the next 4 KiB boundary, for a beat-aligned address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [12:0] beats_to_4k(logic [AXI_AW-1:0] addr);
    logic [12:0] bytes;
    bytes = 13'd4096 - {1'b0, addr[11:0]};
    return bytes >> AXI_SIZE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
