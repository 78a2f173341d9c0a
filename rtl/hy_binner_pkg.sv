// ============================================================================
// hy_binner_pkg.sv : binner internal types
// ============================================================================

package hy_binner_pkg;

  import hy_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int CRD_W = 21;
  localparam int DIFF_W = 22;
  localparam int POS_W = 10;
  localparam int PIX_W = CRD_W - 8;
  localparam int EDGE_STEP_W = DIFF_W + 4;
  localparam int TILE_SH = 8 + TILE_LOG2;

  typedef logic [CRD_W-1:0] hy_bin_crd_t;
  typedef logic signed [DIFF_W-1:0] hy_bin_diff_t;
  typedef logic signed [EDGE_W-1:0] hy_bin_value_t;
  typedef logic signed [EDGE_STEP_W-1:0] hy_bin_step_t;

  // Steps are carried in tile units, four times the tile step at group level
  function automatic hy_bin_value_t hy_bin_step_value(hy_bin_step_t step);
    return EDGE_W'(step) <<< TILE_SH;
  endfunction

  // ==========================================================================
  // Walk descriptor, one per surviving triangle
  // ==========================================================================

  // Edge terms of the corner test, relative to the group-aligned origin of
  // the bounding box. The c variants apply to the clipped last column or row.
  typedef struct packed {
    hy_bin_step_t             colstep;
    hy_bin_step_t             colstep3;
    hy_bin_step_t             rowstep;
    logic signed [EDGE_W-1:0] coff;
    logic signed [EDGE_W-1:0] coffc;
    logic signed [EDGE_W-1:0] ybase;
    logic signed [EDGE_W-1:0] ybasec;
    logic signed [EDGE_W-1:0] colacc0;
    logic signed [EDGE_W-1:0] rowacc0;
  } hy_bin_edge_t;

  typedef struct packed {
    hy_record_t         rec;
    logic               group;
    logic [POS_W-1:0]   c0;
    logic [POS_W-1:0]   c1;
    logic [POS_W-1:0]   r0;
    logic [POS_W-1:0]   r1;
    logic [POS_W-1:0]   clast;
    logic [POS_W-1:0]   rlast;
    logic [3:0]         window_mask;
    hy_bin_edge_t [2:0] edges;
  } hy_bin_desc_t;

  // ==========================================================================
  // Window result, walker to emitter
  // ==========================================================================

  // Positions are in row-major order. A window is the first or last of its
  // triangle when tri_first or tri_last is set.
  typedef struct packed {
    hy_record_t                 rec;
    logic                       tri_first;
    logic                       tri_last;
    logic                       group;
    logic [3:0]                 hit;
    logic [3:0][TILE_IDX_W-1:0] index;
  } hy_bin_win_t;

endpackage
