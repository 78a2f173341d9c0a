// ============================================================================
// hy_setup_pkg.sv : setup to rasterizer transfer
// ============================================================================

package hy_setup_pkg;

  import hy_pkg::*;

  // Constants shared by setup and the rasterizer, each unit uses a subset
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int ZPLANE_W = 64;
  localparam int GRAD_W = 37;
  localparam int STEP_W = 26;
  localparam int CORNER_W = 33;
  localparam int ZOFF_W = 47;
  localparam int VTX_W = 21;
  localparam int DIFF_W = VTX_W + 1;
  localparam int RECIP_W = 25;

  // Sample span of a 4x4-pixel sub-block and smallest sample offset,
  // sixteenths
  localparam int SUB_SPAN = 61;
  localparam int SUB_BASE = 3;

  // ==========================================================================
  // Setup item
  // ==========================================================================

  // Edge values are E - bias at the tile origin, so a sample is inside when
  // the stepped value is not negative. Steps are per sixteenth of a pixel.
  // z_origin already holds the rounding term 2^15. corner_sub is the offset
  // of the sample corner that maximizes the edge over a sub-block.
  typedef struct packed {
    logic                     kind_end;
    logic                     tile_first;
    hy_tile_info_t            info;
    logic [STATE_IDX_W-1:0]   state;
    logic                     back;
    logic [REC_OFF_W-1:0]     rec_off;
    logic                     empty;
    logic [2:0][EDGE_W-1:0]   edge_origin;
    logic [2:0][STEP_W-1:0]   step_x;
    logic [2:0][STEP_W-1:0]   step_y;
    logic [2:0][CORNER_W-1:0] corner_sub;
    logic [ZPLANE_W-1:0]      z_origin;
    logic [GRAD_W-1:0]        grad_x;
    logic [GRAD_W-1:0]        grad_y;
    logic [DEPTH_W-1:0]       zmin;
    logic [DEPTH_W-1:0]       zmax;
    logic [TILE_LOG2-1:0]     px_min;
    logic [TILE_LOG2-1:0]     px_max;
    logic [TILE_LOG2-1:0]     py_min;
    logic [TILE_LOG2-1:0]     py_max;
  } hy_setup_t;

  // Work item fields carried down the setup pipeline
  typedef struct packed {
    logic                    kind_end;
    logic                    tile_first;
    hy_tile_info_t           info;
    logic [STATE_IDX_W-1:0]  state;
    logic [REC_OFF_W-1:0]    rec_off;
    logic [2:0][VTX_W-1:0]   x;
    logic [2:0][VTX_W-1:0]   y;
    logic [2:0][DEPTH_W-1:0] z;
  } hy_setup_carry_t;

  // ==========================================================================
  // Setup stage plan
  // ==========================================================================

  // Every stage moves together, so a value computed from stage n and
  // registered belongs to the item in stage n + 1. Multipliers take three.
  localparam int ST_DIFF = 1;
  localparam int ST_ABS = 5;
  localparam int ST_NORM = 6;
  localparam int ST_T1 = 9;
  localparam int ST_RT1 = 12;
  localparam int ST_R1 = 13;
  localparam int ST_T2 = 16;
  localparam int ST_NDIFF = 16;
  localparam int ST_RT2 = 19;
  localparam int ST_R2 = 20;
  localparam int ST_NR = 23;
  localparam int ST_GRAD = 24;
  localparam int ST_GPROD = 27;
  localparam int ST_OUT = 28;
  localparam int STAGES = ST_OUT + 1;

  // ==========================================================================
  // Rasterizer internals
  // ==========================================================================

  // A slot is held for about 15 clocks from the walk to the last quad's issue.
  // The small build's items often have one or two quads, so it needs 16 to
  // keep issuing one quad per clock.
  localparam int TRI_SLOTS = SMALL_BUILD ? 16 : 8;
  localparam int SLOT_W = $clog2(TRI_SLOTS);
  localparam int BLOCK_QUADS = (BLOCK_PX / 2) * (BLOCK_PX / 2);
  localparam int PIECE_QUADS = 2 * LANES;
  localparam int EDGE_SAT_W = 35;
  localparam int ZQ_W = 48;
  localparam int SOFF_W = STEP_W + 7;
  localparam int PEND_W = 8;
  localparam int FREE_W = 3;

  // Render state read by the coarse test, one per state ID
  typedef struct packed {
    logic     stencil_en;
    logic     shader_writes_depth;
    logic     depth_test;
    hy_func_e depth_func;
  } hy_coarse_state_t;

  // Slot fields read by the evaluator, by stage
  typedef struct packed {
    logic [GRAD_W-1:0]      grad_x;
    logic [GRAD_W-1:0]      grad_y;
    logic [2:0][STEP_W-1:0] step_x;
    logic [2:0][STEP_W-1:0] step_y;
  } hy_rslot_step_t;

  typedef struct packed {
    logic [2:0][EDGE_W-1:0] edge_origin;
    logic [ZPLANE_W-1:0]    z_origin;
  } hy_rslot_origin_t;

  typedef struct packed {
    logic [TILE_LOG2-1:0] px_min;
    logic [TILE_LOG2-1:0] px_max;
    logic [TILE_LOG2-1:0] py_min;
    logic [TILE_LOG2-1:0] py_max;
  } hy_rslot_box_t;

  typedef struct packed {
    logic             kind_end;
    logic [BUF_W-1:0] buf_id;
    logic [7:0]       seq;
  } hy_rslot_end_t;

  // Block handed from the walk to the evaluator, quad q of the block at
  // column q % 4 and row q / 4. An empty mask carries only the end of its
  // triangle. A rejected block is evaluated for the counters only.
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [BLOCK_W-1:0]     bx;
    logic [BLOCK_W-1:0]     by;
    logic [BLOCK_QUADS-1:0] quad_mask;
    logic                   reject;
    logic                   tri_end;
  } hy_rblock_t;

  typedef struct packed {
    logic [QUAD_W-1:0] qx;
    logic [QUAD_W-1:0] qy;
    hy_cov_t           cov;
    logic [ZQ_W-1:0]   zq;
  } hy_rquad_t;

  // Covered quads of one block. blk_end and tri_end belong to the quad of
  // the piece that is issued last. A piece without quads ends a triangle.
  // empty_after marks a triangle without quads right behind the piece,
  // which frees its slot with it.
  typedef struct packed {
    hy_rquad_t [PIECE_QUADS-1:0] quad;
    logic [PIECE_QUADS-1:0]      quad_mask;
    logic                        blk_end;
    logic                        tri_end;
    logic                        kind_end;
    logic                        empty_after;
  } hy_rpiece_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
