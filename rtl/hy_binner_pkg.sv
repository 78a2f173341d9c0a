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

  // A box that meets at most two tile columns and rows is under 2*256*T wide
  // and high, which bounds the differences and products of the window test
  localparam int WIN_DIFF_W = TILE_SH + 2;
  localparam int WIN_PROD_W = 2 * WIN_DIFF_W;

  typedef logic [CRD_W-1:0] hy_bin_crd_t;
  typedef logic signed [DIFF_W-1:0] hy_bin_diff_t;
  typedef logic signed [WIN_PROD_W-1:0] hy_bin_win_prod_t;
  typedef logic signed [EDGE_W-1:0] hy_bin_value_t;
  typedef logic signed [EDGE_STEP_W-1:0] hy_bin_step_t;

  // Steps are carried in tile units, four times the tile step at group level
  function automatic hy_bin_value_t hy_bin_step_value(hy_bin_step_t step);
    return EDGE_W'(step) <<< TILE_SH;
  endfunction

  // ==========================================================================
  // Sample window placement
  // ==========================================================================

  typedef struct packed {
    logic             narrow;
    logic             crosses;
    logic [PIX_W-1:0] origin;
  } hy_bin_axis_t;

  // One axis of the window from the box's first pixel and last tile. The box
  // is narrow when it meets at most two tiles, and the window is centered on
  // the tile boundary that it crosses or starts at the box.
  function automatic hy_bin_axis_t hy_bin_window_axis(logic [PIX_W-1:0] lo_px,
                                                      logic [PIX_W-TILE_LOG2-1:0] last);
    logic         [PIX_W-TILE_LOG2-1:0] first;
    hy_bin_axis_t                       axis;

    first        = lo_px[PIX_W-1:TILE_LOG2];
    axis.narrow  = (last - first <= (PIX_W - TILE_LOG2)'(1));
    axis.crosses = (last != first);
    axis.origin  = axis.crosses ? (PIX_W'({last, {TILE_LOG2{1'b0}}}) - PIX_W'(2)) : lo_px;
    return axis;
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
