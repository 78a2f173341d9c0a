// ============================================================================
// hy_setup_pkg.sv : setup to rasterizer transfer
// ============================================================================

package hy_setup_pkg;

  import hy_pkg::*;

  localparam int ZPLANE_W = 64;
  localparam int GRAD_W   = 37;

  // Edge values at the tile origin with the top-left bias applied,
  // steps per sixteenth of a pixel
  typedef struct packed {
    logic                    kind_end;
    logic                    tile_first;
    hy_tile_info_t           info;
    logic [STATE_IDX_W-1:0]  state;
    logic                    back;
    logic [REC_OFF_W-1:0]    rec_off;
    logic [2:0][EDGE_W-1:0]  edge_origin;
    logic [2:0][25:0]        step_x;
    logic [2:0][25:0]        step_y;
    logic [ZPLANE_W-1:0]     z_origin;
    logic [GRAD_W-1:0]       grad_x;
    logic [GRAD_W-1:0]       grad_y;
    logic [DEPTH_W-1:0]      zmin;
    logic [DEPTH_W-1:0]      zmax;
    logic [TILE_LOG2-1:0]    px_min;
    logic [TILE_LOG2-1:0]    px_max;
    logic [TILE_LOG2-1:0]    py_min;
    logic [TILE_LOG2-1:0]    py_max;
  } hy_setup_t;

endpackage
