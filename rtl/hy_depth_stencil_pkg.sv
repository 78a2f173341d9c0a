// ============================================================================
// hy_depth_stencil_pkg.sv : depth and stencil unit types
// ============================================================================

package hy_depth_stencil_pkg;

  import hy_pkg::*;

  // ==========================================================================
  // Tile buffer organisation
  // ==========================================================================

  localparam int BANKS = 4;
  localparam int BANK_ROWS = QUADS_PER_TILE / BANKS;
  localparam int ROW_W = QUAD_IDX_W - 2;
  localparam int BLOCK_QUADS = (BLOCK_PX / 2) * (BLOCK_PX / 2);
  localparam int BLOCK_CNT_W = $clog2(BLOCK_QUADS + 1);
  localparam int OUT_DEPTH = 5;

  // Pipelines that read the tile buffers, in port order
  localparam int PIPELINES = 2;
  localparam int PIPE_EARLY = 0;
  localparam int PIPE_LATE = 1;

  localparam logic [DEPTH_W-1:0] DEPTH_MAX = '1;

  // ==========================================================================
  // Test controls taken from the render state
  // ==========================================================================

  // The depth and stencil fields of a render state
  typedef struct packed {
    hy_stencil_face_t back;
    hy_stencil_face_t front;
    logic             shader_may_discard;
    logic             shader_writes_depth;
    logic             stencil_en;
    logic             depth_write;
    hy_func_e         depth_func;
    logic             depth_test;
  } hy_ds_state_t;

  typedef hy_ds_state_t [STATES-1:0] hy_ds_table_t;

  typedef struct packed {
    logic             depth_test;
    hy_func_e         depth_func;
    logic             depth_write;
    logic             stencil_en;
    logic             shader_depth;
    logic             discard_en;
    hy_stencil_face_t face;
  } hy_ds_ctl_t;

  // Bounds event of one quad leaving the early test
  typedef struct packed {
    logic [BUF_W-1:0]       buf_id;
    logic [BLOCK_IDX_W-1:0] blk;
    logic                   blk_first;
    logic                   blk_last;
    logic                   widen;
    logic                   tight;
    logic [DEPTH_W-1:0]     zmin;
    logic [DEPTH_W-1:0]     zmax;
  } hy_ds_bound_ev_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hy_ds_state_t ds_state(hy_state_t st);
    hy_ds_state_t ds;
    ds.back                = st.back;
    ds.front               = st.front;
    ds.shader_may_discard  = st.shader_may_discard;
    ds.shader_writes_depth = st.shader_writes_depth;
    ds.stencil_en          = st.stencil_en;
    ds.depth_write         = st.depth_write;
    ds.depth_func          = st.depth_func;
    ds.depth_test          = st.depth_test;
    return ds;
  endfunction

  function automatic hy_ds_ctl_t ds_ctl(hy_ds_state_t st, logic back);
    hy_ds_ctl_t ctl;
    ctl.depth_test   = st.depth_test;
    ctl.depth_func   = st.depth_func;
    ctl.depth_write  = st.depth_write;
    ctl.stencil_en   = st.stencil_en;
    ctl.shader_depth = st.shader_writes_depth;
    ctl.discard_en   = st.shader_may_discard;
    ctl.face         = back ? st.back : st.front;
    return ctl;
  endfunction

  function automatic logic [1:0] addr_bank(hy_tm_addr_t addr);
    return quad_bank(addr.quad[QUAD_W-1:0], addr.quad[QUAD_IDX_W-1:QUAD_W]);
  endfunction

  function automatic logic [ROW_W-1:0] addr_row(hy_tm_addr_t addr);
    return {addr.quad[QUAD_IDX_W-1:QUAD_W+1], addr.quad[QUAD_W-1:1]};
  endfunction

  function automatic logic [BLOCK_IDX_W-1:0] addr_block(hy_tm_addr_t addr);
    return block_index(addr.quad[QUAD_W-1:0], addr.quad[QUAD_IDX_W-1:QUAD_W]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hy_tm_addr_t make_addr(logic [BUF_W-1:0] buf_id, logic [QUAD_W-1:0] qx,
                                            logic [QUAD_W-1:0] qy);
    hy_tm_addr_t addr;
    addr.buf_id = buf_id;
    addr.quad   = quad_index(qx, qy);
    return addr;
  endfunction

  // Sample k of pixel p is coverage bit 4*p + k
  function automatic hy_cov_t pixel_to_samples(logic [3:0] pixels);
    hy_cov_t cov;
    for (int p = 0; p < 4; p++) begin
      cov[4*p+:4] = {4{pixels[p]}};
    end
    return cov;
  endfunction

endpackage
