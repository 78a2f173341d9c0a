// ============================================================================
// hy_raster_walk.sv : block walk, coarse depth test, pending counts
// ============================================================================

module hy_raster_walk
  import hy_pkg::*;
  import hy_setup_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  hy_state_table_t                                     i_state_table,
    input  logic                                                i_setup_valid,
    output logic                                                o_setup_ready,
    // The walk keeps the edge, box and depth range fields of the item
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_setup_t                                           i_setup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [     SLOT_W-1:0]                  i_slot,
    input  logic                                                i_slot_free,
    output logic                                                o_blk_push,
    input  logic                                                i_blk_room,
    output hy_rblock_t                                          o_blk,
    input  hy_bounds_array_t                                    i_bounds,
    input  logic             [  TILE_BUFS-1:0][            7:0] i_bounds_seq,
    input  logic             [  TILE_BUFS-1:0]                  i_bounds_live,
    input  hy_block_flags_t                                     i_late_busy,
    input  logic             [      LANES-1:0]                  i_pend_dec_valid,
    input  logic             [      LANES-1:0][      BUF_W-1:0] i_pend_dec_buf,
    input  logic             [      LANES-1:0][BLOCK_IDX_W-1:0] i_pend_dec_blk,
    input  logic                                                i_int_dec_valid,
    input  logic             [      BUF_W-1:0]                  i_int_dec_buf,
    input  logic             [BLOCK_IDX_W-1:0]                  i_int_dec_blk
);

  localparam int BASE_W = EDGE_W + 1;
  localparam int TB_W = STEP_W + BLOCK_W + 2;

  // ==========================================================================
  // Current triangle
  // ==========================================================================

  typedef struct packed {
    logic                     empty;
    hy_tile_info_t            info;
    logic [STATE_IDX_W-1:0]   state;
    logic [2:0][EDGE_W-1:0]   edge_origin;
    logic [2:0][STEP_W-1:0]   step_x;
    logic [2:0][STEP_W-1:0]   step_y;
    logic [2:0][CORNER_W-1:0] corner_sub;
    logic [DEPTH_W-1:0]       zmin;
    logic [DEPTH_W-1:0]       zmax;
    logic [TILE_LOG2-1:0]     px_min;
    logic [TILE_LOG2-1:0]     px_max;
    logic [TILE_LOG2-1:0]     py_min;
    logic [TILE_LOG2-1:0]     py_max;
  } walk_tri_t;

  logic                    adv;
  logic                    cur_valid_r;
  walk_tri_t               cur_r;
  logic      [ SLOT_W-1:0] cur_slot_r;
  logic      [BLOCK_W-1:0] bx_r;
  logic      [BLOCK_W-1:0] by_r;
  logic      [BLOCK_W-1:0] bx_lo;
  logic      [BLOCK_W-1:0] bx_hi;
  logic      [BLOCK_W-1:0] by_hi;
  logic                    row_end;
  logic                    walk_last;
  logic                    take;

  assign bx_lo         = cur_r.px_min[TILE_LOG2-1-:BLOCK_W];
  assign bx_hi         = cur_r.px_max[TILE_LOG2-1-:BLOCK_W];
  assign by_hi         = cur_r.py_max[TILE_LOG2-1-:BLOCK_W];
  assign row_end       = (bx_r == bx_hi);
  assign walk_last     = cur_r.empty || (row_end && by_r == by_hi);

  assign o_setup_ready = i_rst_n && i_slot_free && (!cur_valid_r || (adv && walk_last));
  assign take          = i_setup_valid && o_setup_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (take) begin
      cur_valid_r <= 1'b1;
    end else if (adv && walk_last) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cur_r.empty       <= i_setup.empty;
      cur_r.info        <= i_setup.info;
      cur_r.state       <= i_setup.state;
      cur_r.edge_origin <= i_setup.edge_origin;
      cur_r.step_x      <= i_setup.step_x;
      cur_r.step_y      <= i_setup.step_y;
      cur_r.corner_sub  <= i_setup.corner_sub;
      cur_r.zmin        <= i_setup.zmin;
      cur_r.zmax        <= i_setup.zmax;
      cur_r.px_min      <= i_setup.px_min;
      cur_r.px_max      <= i_setup.px_max;
      cur_r.py_min      <= i_setup.py_min;
      cur_r.py_max      <= i_setup.py_max;
      cur_slot_r        <= i_slot;
      bx_r              <= i_setup.px_min[TILE_LOG2-1-:BLOCK_W];
      by_r              <= i_setup.py_min[TILE_LOG2-1-:BLOCK_W];
    end else if (adv && cur_valid_r && !walk_last) begin
      bx_r <= row_end ? bx_lo : bx_r + 1'b1;
      by_r <= row_end ? by_r + 1'b1 : by_r;
    end
  end

  // ==========================================================================
  // Stage 1, sub-block corner terms
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic                   empty;
    logic                   last;
    logic [BLOCK_W-1:0]     bx;
    logic [BLOCK_W-1:0]     by;
    hy_tile_info_t          info;
    logic [STATE_IDX_W-1:0] state;
    logic [DEPTH_W-1:0]     zmin;
    logic [DEPTH_W-1:0]     zmax;
    logic [3:0]             box_hit;
  } walk_blk_t;

  logic                          s1_valid_r;
  walk_blk_t                     s1_r;
  logic signed [2:0][BASE_W-1:0] s1_base_r;
  logic signed [2:0][  TB_W-1:0] s1_tb_r;
  logic signed [2:0][STEP_W-1:0] s1_sx_r;
  logic signed [2:0][STEP_W-1:0] s1_sy_r;
  logic        [3:0]             box_hit;

  // A sub-block is walked only where its pixels meet the clipped box
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      for (int i = 0; i < 2; i++) begin
        logic [TILE_LOG2-1:0] sx0;
        logic [TILE_LOG2-1:0] sy0;
        sx0 = {bx_r, i[0], 2'b00};
        sy0 = {by_r, j[0], 2'b00};
        box_hit[2*j+i] = (sx0 <= cur_r.px_max) && (sx0 + TILE_LOG2'(3) >= cur_r.px_min) &&
                         (sy0 <= cur_r.py_max) && (sy0 + TILE_LOG2'(3) >= cur_r.py_min);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (adv) begin
      s1_valid_r <= cur_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s1_r.slot    <= cur_slot_r;
      s1_r.empty   <= cur_r.empty;
      s1_r.last    <= walk_last;
      s1_r.bx      <= bx_r;
      s1_r.by      <= by_r;
      s1_r.info    <= cur_r.info;
      s1_r.state   <= cur_r.state;
      s1_r.zmin    <= cur_r.zmin;
      s1_r.zmax    <= cur_r.zmax;
      s1_r.box_hit <= box_hit;
      for (int k = 0; k < 3; k++) begin
        s1_base_r[k] <= BASE_W'($signed(
            cur_r.edge_origin[k]
        )) + BASE_W'($signed(
            cur_r.corner_sub[k]
        ));
        s1_tb_r[k] <= TB_W'($signed(
            cur_r.step_x[k]
        )) * TB_W'($signed(
            {1'b0, bx_r}
        )) + TB_W'($signed(
            cur_r.step_y[k]
        )) * TB_W'($signed(
            {1'b0, by_r}
        ));
        s1_sx_r[k] <= cur_r.step_x[k];
        s1_sy_r[k] <= cur_r.step_y[k];
      end
    end
  end

  // ==========================================================================
  // Stage 2, sub-block edge tests
  // ==========================================================================

  logic            s2_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  walk_blk_t       s2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [3:0] s2_mask_r;
  logic      [3:0] sub_inside;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      sub_inside[q] = s1_r.box_hit[q] && !s1_r.empty;
      for (int k = 0; k < 3; k++) begin
        logic signed [BASE_W-1:0] corner;
        corner = s1_base_r[k] + (BASE_W'(s1_tb_r[k]) <<< 7);
        if (q % 2 == 1) begin
          corner = corner + (BASE_W'(s1_sx_r[k]) <<< 6);
        end
        if (q / 2 == 1) begin
          corner = corner + (BASE_W'(s1_sy_r[k]) <<< 6);
        end
        if (corner[BASE_W-1]) begin
          sub_inside[q] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (adv) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s2_r      <= s1_r;
      s2_mask_r <= sub_inside;
    end
  end

  // ==========================================================================
  // Coarse depth test
  // ==========================================================================

  logic       [  TILE_BUFS-1:0][BLOCKS-1:0][PEND_W-1:0] pend_r;
  logic       [BLOCK_IDX_W-1:0]                         s2_blk;
  logic       [      BUF_W-1:0]                         s2_buf;
  /* verilator lint_off UNUSEDSIGNAL */
  hy_state_t                                            s2_state;
  /* verilator lint_on UNUSEDSIGNAL */
  hy_bounds_t                                           s2_bounds;
  logic                                                 s2_live;
  logic                                                 coarse_skip;
  logic                                                 coarse_reject;
  logic                                                 accept;
  logic                                                 pend_full;

  assign s2_blk = {s2_r.by, s2_r.bx};
  assign s2_buf = s2_r.info.buf_id;
  assign s2_state = i_state_table[s2_r.state];
  assign s2_bounds = i_bounds[s2_buf][s2_blk];
  assign s2_live = i_bounds_live[s2_buf] && (i_bounds_seq[s2_buf] == s2_r.info.seq);

  assign coarse_skip = (pend_r[s2_buf][s2_blk] != '0) || i_late_busy[s2_buf][s2_blk] ||
                       s2_state.stencil_en || s2_state.shader_writes_depth ||
                       !s2_state.depth_test || !s2_live;

  always_comb begin
    unique case (s2_state.depth_func)
      FUNC_NEVER: coarse_reject = 1'b1;
      FUNC_LESS: coarse_reject = (s2_r.zmin >= s2_bounds.zmax);
      FUNC_LEQUAL: coarse_reject = (s2_r.zmin > s2_bounds.zmax);
      FUNC_GREATER: coarse_reject = (s2_r.zmax <= s2_bounds.zmin);
      FUNC_GEQUAL: coarse_reject = (s2_r.zmax < s2_bounds.zmin);
      FUNC_EQUAL: coarse_reject = (s2_r.zmax < s2_bounds.zmin) || (s2_r.zmin > s2_bounds.zmax);
      FUNC_NOTEQUAL:
      coarse_reject = (s2_r.zmin == s2_r.zmax) && (s2_bounds.zmin == s2_r.zmin) &&
                                     (s2_bounds.zmax == s2_r.zmin);
      default: coarse_reject = 1'b0;
    endcase
    if (coarse_skip) begin
      coarse_reject = 1'b0;
    end
  end

  assign accept         = s2_valid_r && (s2_mask_r != '0) && !coarse_reject;
  assign pend_full      = (pend_r[s2_buf][s2_blk] == {PEND_W{1'b1}});

  // A full count holds the walk rather than wrap. The block is pushed only
  // when it moves on, because the decision may change while the walk waits.
  assign adv            = i_blk_room && !(accept && pend_full);

  assign o_blk_push     = adv && s2_valid_r && (accept || s2_r.last);
  assign o_blk.slot     = s2_r.slot;
  assign o_blk.bx       = s2_r.bx;
  assign o_blk.by       = s2_r.by;
  assign o_blk.sub_mask = accept ? s2_mask_r : 4'b0000;
  assign o_blk.tri_end  = s2_r.last;

  // ==========================================================================
  // Pending counts
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < TILE_BUFS; b++) begin
        for (int k = 0; k < BLOCKS; k++) begin
          pend_r[b][k] <= '0;
        end
      end
    end else begin
      for (int b = 0; b < TILE_BUFS; b++) begin
        for (int k = 0; k < BLOCKS; k++) begin
          logic [PEND_W-1:0] count;
          count = pend_r[b][k];
          if (adv && accept && s2_buf == BUF_W'(b) && s2_blk == BLOCK_IDX_W'(k)) begin
            count = count + 1'b1;
          end
          for (int l = 0; l < LANES; l++) begin
            if (i_pend_dec_valid[l] && i_pend_dec_buf[l] == BUF_W'(b) &&
                i_pend_dec_blk[l] == BLOCK_IDX_W'(k)) begin
              count = count - 1'b1;
            end
          end
          if (i_int_dec_valid && i_int_dec_buf == BUF_W'(b) && i_int_dec_blk == BLOCK_IDX_W'(k)) begin
            count = count - 1'b1;
          end
          pend_r[b][k] <= count;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_dec_check
    property p_pend_no_underflow;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_pend_dec_valid[l] |-> (pend_r[i_pend_dec_buf[l]][i_pend_dec_blk[l]] != '0);
    endproperty
    assert property (p_pend_no_underflow)
    else
      $error("pending count underflow, buffer %0d block %0d", i_pend_dec_buf[l], i_pend_dec_blk[l]);
  end

  property p_int_dec_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_int_dec_valid |-> (pend_r[i_int_dec_buf][i_int_dec_blk] != '0);
  endproperty
  assert property (p_int_dec_no_underflow);

  property p_accept_has_sub_blocks;
    @(posedge i_clk) disable iff (!i_rst_n) (o_blk_push && o_blk.sub_mask != '0) |-> !coarse_reject;
  endproperty
  assert property (p_accept_has_sub_blocks);
`endif

endmodule
