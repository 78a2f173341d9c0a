// ============================================================================
// hy_binner_front.sv : binner setup stages, products and culling
// ============================================================================

module hy_binner_front
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [RT_DIM_W-1:0]      i_width,
    input logic [RT_DIM_W-1:0]      i_height,
    input logic [  STATES-1:0][1:0] i_cull,

    input  logic       i_valid,
    output logic       o_ready,
    input  hy_record_t i_rec,

    output logic o_valid,
    input  logic i_ready,
    output logic o_advance,

    output logic o_busy,
    output logic o_culled,
    output logic o_malformed,

    // Sample window inputs, stages 2 and 6
    output logic               o_win_valid,
    output hy_bin_crd_t        o_win_bx0,
    output hy_bin_crd_t        o_win_bx1,
    output hy_bin_crd_t        o_win_by0,
    output hy_bin_crd_t        o_win_by1,
    output hy_bin_crd_t  [2:0] o_win_xs,
    output hy_bin_crd_t  [2:0] o_win_ys,
    output hy_bin_diff_t [2:0] o_win_dx,
    output hy_bin_diff_t [2:0] o_win_dy,
    output logic               o_swap,

    // Descriptor inputs, stage 6
    output hy_record_t                o_rec,
    output logic                      o_group,
    output logic          [POS_W-1:0] o_c0,
    output logic          [POS_W-1:0] o_c1,
    output logic          [POS_W-1:0] o_r0,
    output logic          [POS_W-1:0] o_r1,
    output logic          [POS_W-1:0] o_clast,
    output logic          [POS_W-1:0] o_rlast,
    output logic          [      2:0] o_cofs,
    output logic          [      2:0] o_rofs,
    output logic          [      1:0] o_shift,
    output hy_bin_diff_t  [      2:0] o_dx,
    output hy_bin_diff_t  [      2:0] o_dy,
    output hy_bin_value_t [      2:0] o_base,
    output logic          [      7:0] o_kx,
    output logic          [      7:0] o_ky,
    output logic          [      2:0] o_bias
);

  localparam int TL = TILE_LOG2;
  localparam int GROUP_SH = 10 + TL;
  localparam int STAGES = 8;
  localparam int WIDE_W = 24;

  typedef hy_bin_diff_t diff_t;
  typedef hy_bin_value_t edge_t;
  typedef hy_bin_crd_t crd_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [STAGES:1] valid_r;
  logic            advance;
  logic            drop6;
  logic            cull6;

  assign advance = !valid_r[STAGES] || i_ready;
  assign o_ready = advance;
  assign o_valid = valid_r[STAGES];
  assign o_busy  = |valid_r;

  logic [TILE_COORD_W:0] tiles_x;
  logic [TILE_COORD_W:0] tiles_y;
  logic [TILE_COORD_W:0] groups_x;
  logic [TILE_COORD_W:0] groups_y;

  assign tiles_x  = (TILE_COORD_W + 1)'((i_width + RT_DIM_W'(TILE_PX - 1)) >> TL);
  assign tiles_y  = (TILE_COORD_W + 1)'((i_height + RT_DIM_W'(TILE_PX - 1)) >> TL);
  assign groups_x = (tiles_x + 9'd3) >> 2;
  assign groups_y = (tiles_y + 9'd3) >> 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-1:7], valid_r[6] && !drop6, valid_r[5:1], i_valid};
    end
  end

  // ==========================================================================
  // Stage 1: input, malformed check and box
  // ==========================================================================

  hy_record_t rec1_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec1_r <= i_rec;
    end
  end

  logic       malformed1;
  crd_t [2:0] xs1;
  crd_t [2:0] ys1;
  crd_t       bx0_1;
  crd_t       bx1_1;
  crd_t       by0_1;
  crd_t       by1_1;

  always_comb begin
    malformed1 = (rec1_r.triangle.state_id >= STATE_ID_W'(STATES));
    for (int k = 0; k < 3; k++) begin
      malformed1 = malformed1 || (rec1_r.triangle.v[k].x[COORD_W-1:CRD_W] != '0)
                              || (rec1_r.triangle.v[k].y[COORD_W-1:CRD_W] != '0);
      xs1[k] = rec1_r.triangle.v[k].x[CRD_W-1:0];
      ys1[k] = rec1_r.triangle.v[k].y[CRD_W-1:0];
    end

    bx0_1 = xs1[0];
    bx1_1 = xs1[0];
    by0_1 = ys1[0];
    by1_1 = ys1[0];
    for (int k = 1; k < 3; k++) begin
      if (xs1[k] < bx0_1) bx0_1 = xs1[k];
      if (xs1[k] > bx1_1) bx1_1 = xs1[k];
      if (ys1[k] < by0_1) by0_1 = ys1[k];
      if (ys1[k] > by1_1) by1_1 = ys1[k];
    end
  end

  // ==========================================================================
  // Stage 2: differences, tile range, level, origin and sample box
  // ==========================================================================

  hy_record_t       rec2_r;
  logic             malformed2_r;
  logic       [1:0] cull2_r;
  crd_t       [2:0] xs2_r;
  crd_t       [2:0] ys2_r;
  crd_t             bx0_2_r;
  crd_t             bx1_2_r;
  crd_t             by0_2_r;
  crd_t             by1_2_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec2_r       <= rec1_r;
      malformed2_r <= malformed1;
      cull2_r      <= i_cull[rec1_r.triangle.state_id[STATE_IDX_W-1:0]];
      xs2_r        <= xs1;
      ys2_r        <= ys1;
      bx0_2_r      <= bx0_1;
      bx1_2_r      <= bx1_1;
      by0_2_r      <= by0_1;
      by1_2_r      <= by1_1;
    end
  end

  diff_t [2:0] dx2;
  diff_t [2:0] dy2;
  pos_t        c0_2;
  pos_t        c1_2;
  pos_t        r0_2;
  pos_t        r1_2;
  logic        group2;
  crd_t        ox2;
  crd_t        oy2;
  crd_t  [1:0] rx2;
  crd_t  [1:0] ry2;
  logic  [3:0] sample_x2;
  logic  [3:0] sample_y2;

  // The differences are formed again from the record where they are needed
  // after the multiplier inputs, because the record is carried anyway
  function automatic diff_t edge_diff(crd_t head, crd_t tail);
    return $signed({1'b0, head}) - $signed({1'b0, tail});
  endfunction

  // Sample box of one sample offset on one axis holds a sample column or
  // row inside the render target. The ceiling is folded into the lower bound.
  function automatic logic sample_span(crd_t lo, crd_t hi, logic [3:0] offset,
                                       logic [RT_DIM_W-1:0] dim);
    wide_t        first;
    wide_t        last;
    logic  [13:0] first_px;
    logic  [13:0] last_px;

    first    = $signed(WIDE_W'(lo)) - $signed(WIDE_W'(16 * offset)) + WIDE_W'(255);
    last     = $signed(WIDE_W'(hi)) - $signed(WIDE_W'(16 * offset));
    first_px = (first < WIDE_W'(256)) ? 14'd0 : 14'(first >>> 8);
    last_px  = 14'(last >>> 8);
    return !last[WIDE_W-1] && (first_px <= last_px) && (first_px < 14'(dim));
  endfunction

  always_comb begin
    pos_t c1_raw;
    pos_t r1_raw;
    pos_t width;
    pos_t height;
    logic [7:0] area;

    // Edges v0->v1, v1->v2, v2->v0
    for (int e = 0; e < 3; e++) begin
      dx2[e] = edge_diff(xs2_r[(e+1)%3], xs2_r[e]);
      dy2[e] = edge_diff(ys2_r[(e+1)%3], ys2_r[e]);
    end

    c0_2 = POS_W'(bx0_2_r >> TILE_SH);
    r0_2 = POS_W'(by0_2_r >> TILE_SH);
    c1_raw = POS_W'(bx1_2_r >> TILE_SH);
    r1_raw = POS_W'(by1_2_r >> TILE_SH);
    c1_2 = (c1_raw > POS_W'(tiles_x - 1'b1)) ? POS_W'(tiles_x - 1'b1) : c1_raw;
    r1_2 = (r1_raw > POS_W'(tiles_y - 1'b1)) ? POS_W'(tiles_y - 1'b1) : r1_raw;

    // More than eight candidate tiles goes to group level
    width = c1_2 - c0_2 + 1'b1;
    height = r1_2 - r0_2 + 1'b1;
    area = width[3:0] * height[3:0];
    group2 = (c0_2 <= c1_2) && (r0_2 <= r1_2)
          && ((width > POS_W'(8)) || (height > POS_W'(8)) || (area > 8'd8));

    ox2 = CRD_W'(c0_2[POS_W-1:2]) << GROUP_SH;
    oy2 = CRD_W'(r0_2[POS_W-1:2]) << GROUP_SH;
    for (int k = 0; k < 2; k++) begin
      rx2[k] = xs2_r[k] - ox2;
      ry2[k] = ys2_r[k] - oy2;
    end

    for (int k = 0; k < SAMPLES; k++) begin
      sample_x2[k] = sample_span(bx0_2_r, bx1_2_r, SAMPLE_X[k], i_width);
      sample_y2[k] = sample_span(by0_2_r, by1_2_r, SAMPLE_Y[k], i_height);
    end
  end

  // ==========================================================================
  // Stage 3: level ranges, overlap flags, multiplier inputs
  // ==========================================================================

  hy_record_t       rec3_r;
  logic             malformed3_r;
  logic       [1:0] cull3_r;
  diff_t      [2:0] dx3_r;
  diff_t      [2:0] dy3_r;
  crd_t       [1:0] rx3_r;
  crd_t       [1:0] ry3_r;
  crd_t             bx0_3_r;
  crd_t             bx1_3_r;
  crd_t             by0_3_r;
  crd_t             by1_3_r;
  pos_t             c0_3_r;
  pos_t             c1_3_r;
  pos_t             r0_3_r;
  pos_t             r1_3_r;
  logic             group3_r;
  logic       [3:0] sample_x3_r;
  logic       [3:0] sample_y3_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec3_r       <= rec2_r;
      malformed3_r <= malformed2_r;
      cull3_r      <= cull2_r;
      dx3_r        <= dx2;
      dy3_r        <= dy2;
      rx3_r        <= rx2;
      ry3_r        <= ry2;
      bx0_3_r      <= bx0_2_r;
      bx1_3_r      <= bx1_2_r;
      by0_3_r      <= by0_2_r;
      by1_3_r      <= by1_2_r;
      c0_3_r       <= c0_2;
      c1_3_r       <= c1_2;
      r0_3_r       <= r0_2;
      r1_3_r       <= r1_2;
      group3_r     <= group2;
      sample_x3_r  <= sample_x2;
      sample_y3_r  <= sample_y2;
    end
  end

  pos_t lc0_3;
  pos_t lc1_3;
  pos_t lr0_3;
  pos_t lr1_3;
  pos_t clast_3;
  pos_t rlast_3;
  logic [7:0] kx3;
  logic [7:0] ky3;
  logic first_col_ok3;
  logic last_col_ok3;
  logic first_row_ok3;
  logic last_row_ok3;
  logic none3;
  logic sbox_ok3;

  // Rectangle spanned by the outermost samples of one tile or group column
  function automatic logic [WIDE_W-1:0] rect_hi(pos_t c, pos_t last, logic grp,
                                                logic [RT_DIM_W-1:0] dim);
    logic [WIDE_W-1:0] unclipped;
    unclipped = grp ? ((WIDE_W'(c) + 1'b1) << GROUP_SH) : ((WIDE_W'(c) + 1'b1) << TILE_SH);
    return (c == last) ? ((WIDE_W'(dim) << 8) - WIDE_W'(48)) : (unclipped - WIDE_W'(48));
  endfunction

  function automatic logic [WIDE_W-1:0] rect_lo(pos_t c, logic grp);
    return (grp ? (WIDE_W'(c) << GROUP_SH) : (WIDE_W'(c) << TILE_SH)) + WIDE_W'(48);
  endfunction

  always_comb begin
    lc0_3 = group3_r ? (c0_3_r >> 2) : c0_3_r;
    lc1_3 = group3_r ? (c1_3_r >> 2) : c1_3_r;
    lr0_3 = group3_r ? (r0_3_r >> 2) : r0_3_r;
    lr1_3 = group3_r ? (r1_3_r >> 2) : r1_3_r;
    clast_3 = group3_r ? POS_W'(groups_x - 1'b1) : POS_W'(tiles_x - 1'b1);
    rlast_3 = group3_r ? POS_W'(groups_y - 1'b1) : POS_W'(tiles_y - 1'b1);

    // Pixels between the last column or row edge and the render target edge
    kx3 = group3_r ? 8'((16'({groups_x, 2'b00}) << TL) - 16'(i_width))
                   : 8'((16'(tiles_x) << TL) - 16'(i_width));
    ky3 = group3_r ? 8'((16'({groups_y, 2'b00}) << TL) - 16'(i_height))
                   : 8'((16'(tiles_y) << TL) - 16'(i_height));

    first_col_ok3 = WIDE_W'(bx0_3_r) <= rect_hi(lc0_3, clast_3, group3_r, i_width);
    last_col_ok3 = rect_lo(lc1_3, group3_r) <= WIDE_W'(bx1_3_r);
    first_row_ok3 = WIDE_W'(by0_3_r) <= rect_hi(lr0_3, rlast_3, group3_r, i_height);
    last_row_ok3 = rect_lo(lr1_3, group3_r) <= WIDE_W'(by1_3_r);

    // Only the outer columns and rows can miss the box, so dropping them
    // leaves exactly the candidates whose sample rectangles overlap it
    none3 = ((lc0_3 == lc1_3) && !(first_col_ok3 && last_col_ok3))
         || ((lc0_3 + 1'b1 == lc1_3) && !first_col_ok3 && !last_col_ok3)
         || ((lr0_3 == lr1_3) && !(first_row_ok3 && last_row_ok3))
         || ((lr0_3 + 1'b1 == lr1_3) && !first_row_ok3 && !last_row_ok3);

    // Sample box holds a sample when some sample has a column and a row
    sbox_ok3 = |(sample_x3_r & sample_y3_r);
  end

  // --------------------------------------------------------------------------
  // Area and edge products, stages 3 to 5
  // --------------------------------------------------------------------------

  localparam int PROD_W = 2 * DIFF_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  prod_t area_p0_5;
  prod_t area_p1_5;
  prod_t [1:0] base_p0_5;
  prod_t [1:0] base_p1_5;

  // A = dx2*dy0 - dx0*dy2 with the stream's vertex order
  hy_binner_mul u_area_mul0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (advance),
      .i_a    (dx3_r[2]),
      .i_b    (dy3_r[0]),
      .o_p    (area_p0_5)
  );

  hy_binner_mul u_area_mul1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (advance),
      .i_a    (dx3_r[0]),
      .i_b    (dy3_r[2]),
      .o_p    (area_p1_5)
  );

  // Edge e at the origin is dy*(xa - ox) - dx*(ya - oy)
  // The three edge functions sum to A at every point, so the third one
  // at the origin is taken from the other two in stage 6.
  for (genvar e = 0; e < 2; e++) begin : g_base
    hy_binner_mul u_base_mul0 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (advance),
        .i_a    (dy3_r[e]),
        .i_b    ($signed({1'b0, rx3_r[e]})),
        .o_p    (base_p0_5[e])
    );

    hy_binner_mul u_base_mul1 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (advance),
        .i_a    (dx3_r[e]),
        .i_b    ($signed({1'b0, ry3_r[e]})),
        .o_p    (base_p1_5[e])
    );
  end

  // ==========================================================================
  // Stage 4: candidate ranges
  // ==========================================================================

  hy_record_t       rec4_r;
  logic             malformed4_r;
  logic       [1:0] cull4_r;
  logic             group4_r;
  pos_t             lc0_4_r;
  pos_t             lc1_4_r;
  pos_t             lr0_4_r;
  pos_t             lr1_4_r;
  pos_t             clast_4_r;
  pos_t             rlast_4_r;
  logic       [2:0] cofs4_r;
  logic       [2:0] rofs4_r;
  logic             none4_r;
  logic       [1:0] shift4_r;
  logic       [7:0] kx4_r;
  logic       [7:0] ky4_r;
  logic             sbox_ok4_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec4_r       <= rec3_r;
      malformed4_r <= malformed3_r;
      cull4_r      <= cull3_r;
      group4_r     <= group3_r;
      lc0_4_r      <= lc0_3 + POS_W'(!first_col_ok3);
      lc1_4_r      <= lc1_3 - POS_W'(!last_col_ok3);
      lr0_4_r      <= lr0_3 + POS_W'(!first_row_ok3);
      lr1_4_r      <= lr1_3 - POS_W'(!last_row_ok3);
      none4_r      <= none3;
      shift4_r     <= {!first_row_ok3, !first_col_ok3};
      clast_4_r    <= clast_3;
      rlast_4_r    <= rlast_3;
      cofs4_r      <= (group3_r ? 3'd0 : {1'b0, c0_3_r[1:0]}) + 3'(!first_col_ok3);
      rofs4_r      <= (group3_r ? 3'd0 : {1'b0, r0_3_r[1:0]}) + 3'(!first_row_ok3);
      kx4_r        <= kx3;
      ky4_r        <= ky3;
      sbox_ok4_r   <= sbox_ok3;
    end
  end

  // ==========================================================================
  // Stage 5: products complete, edge and area differences
  // ==========================================================================

  hy_record_t       rec5_r;
  logic             malformed5_r;
  logic       [1:0] cull5_r;
  logic             group5_r;
  pos_t             lc0_5_r;
  pos_t             lc1_5_r;
  pos_t             lr0_5_r;
  pos_t             lr1_5_r;
  pos_t             clast_5_r;
  pos_t             rlast_5_r;
  logic       [2:0] cofs5_r;
  logic       [2:0] rofs5_r;
  logic             none5_r;
  logic       [1:0] shift5_r;
  logic             sbox_ok5_r;
  logic       [7:0] kx5_r;
  logic       [7:0] ky5_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec5_r       <= rec4_r;
      malformed5_r <= malformed4_r;
      cull5_r      <= cull4_r;
      group5_r     <= group4_r;
      lc0_5_r      <= lc0_4_r;
      lc1_5_r      <= lc1_4_r;
      lr0_5_r      <= lr0_4_r;
      lr1_5_r      <= lr1_4_r;
      clast_5_r    <= clast_4_r;
      rlast_5_r    <= rlast_4_r;
      cofs5_r      <= cofs4_r;
      none5_r      <= none4_r;
      shift5_r     <= shift4_r;
      rofs5_r      <= rofs4_r;
      sbox_ok5_r   <= sbox_ok4_r;
      kx5_r        <= kx4_r;
      ky5_r        <= ky4_r;
    end
  end

  edge_t       area5;
  edge_t [1:0] base5;

  always_comb begin
    area5 = EDGE_W'(area_p0_5) - EDGE_W'(area_p1_5);
    for (int e = 0; e < 2; e++) begin
      base5[e] = EDGE_W'(base_p0_5[e]) - EDGE_W'(base_p1_5[e]);
    end
  end

  // ==========================================================================
  // Stage 6: culling and vertex swap
  // ==========================================================================

  hy_record_t       rec6_r;
  logic             malformed6_r;
  logic       [1:0] cull6_r;
  logic             group6_r;
  pos_t             lc0_6_r;
  pos_t             lc1_6_r;
  pos_t             lr0_6_r;
  pos_t             lr1_6_r;
  pos_t             clast_6_r;
  pos_t             rlast_6_r;
  logic       [2:0] cofs6_r;
  logic       [2:0] rofs6_r;
  logic             none6_r;
  logic       [1:0] shift6_r;
  logic             sbox_ok6_r;
  logic       [7:0] kx6_r;
  logic       [7:0] ky6_r;
  edge_t            area6_r;
  edge_t      [1:0] base6_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rec6_r       <= rec5_r;
      malformed6_r <= malformed5_r;
      cull6_r      <= cull5_r;
      group6_r     <= group5_r;
      lc0_6_r      <= lc0_5_r;
      lc1_6_r      <= lc1_5_r;
      lr0_6_r      <= lr0_5_r;
      lr1_6_r      <= lr1_5_r;
      clast_6_r    <= clast_5_r;
      rlast_6_r    <= rlast_5_r;
      cofs6_r      <= cofs5_r;
      none6_r      <= none5_r;
      shift6_r     <= shift5_r;
      rofs6_r      <= rofs5_r;
      sbox_ok6_r   <= sbox_ok5_r;
      kx6_r        <= kx5_r;
      ky6_r        <= ky5_r;
      area6_r      <= area5;
      base6_r      <= base5;
    end
  end

  logic        swap6;
  diff_t [2:0] sdx6;
  diff_t [2:0] sdy6;
  edge_t [2:0] sbase6;
  logic  [2:0] bias6;

  always_comb begin
    crd_t [2:0] xs6;
    crd_t [2:0] ys6;
    logic       zero_area;
    logic       face_cull;
    int         head;
    int         tail;

    for (int k = 0; k < 3; k++) begin
      xs6[k] = rec6_r.triangle.v[k].x[CRD_W-1:0];
      ys6[k] = rec6_r.triangle.v[k].y[CRD_W-1:0];
    end

    // Negative area winds counter-clockwise, which is front-facing
    swap6     = area6_r[EDGE_W-1];
    zero_area = (area6_r == '0);
    face_cull = swap6 ? cull6_r[CULL_FRONT] : cull6_r[CULL_BACK];
    cull6     = zero_area || face_cull || !sbox_ok6_r;
    drop6     = malformed6_r || cull6 || none6_r;

    // Swapping v1 and v2 reverses every edge, which negates its function
    for (int e = 0; e < 3; e++) begin
      head     = swap6 ? e : (e + 1) % 3;
      tail     = swap6 ? (e + 1) % 3 : e;
      sdx6[e]  = edge_diff(xs6[head], xs6[tail]);
      sdy6[e]  = edge_diff(ys6[head], ys6[tail]);
      bias6[e] = !((sdy6[e] == '0 && sdx6[e] > 0) || sdy6[e] < 0);
    end

    for (int e = 0; e < 2; e++) begin
      sbase6[e] = swap6 ? -base6_r[e] : base6_r[e];
    end
    sbase6[2] = swap6 ? (base6_r[0] + base6_r[1] - area6_r) : (area6_r - base6_r[0] - base6_r[1]);
  end

  // Drop events
  assign o_malformed = advance && valid_r[6] && malformed6_r;
  assign o_culled    = advance && valid_r[6] && !malformed6_r && cull6;

  // ==========================================================================
  // Window and descriptor inputs
  // ==========================================================================

  assign o_advance   = advance;

  assign o_win_valid = valid_r[2];
  assign o_win_bx0   = bx0_2_r;
  assign o_win_bx1   = bx1_2_r;
  assign o_win_by0   = by0_2_r;
  assign o_win_by1   = by1_2_r;
  assign o_win_xs    = xs2_r;
  assign o_win_ys    = ys2_r;
  assign o_win_dx    = dx2;
  assign o_win_dy    = dy2;
  assign o_swap      = swap6;

  assign o_rec       = rec6_r;
  assign o_group     = group6_r;
  assign o_c0        = lc0_6_r;
  assign o_c1        = lc1_6_r;
  assign o_r0        = lr0_6_r;
  assign o_r1        = lr1_6_r;
  assign o_clast     = clast_6_r;
  assign o_rlast     = rlast_6_r;
  assign o_cofs      = cofs6_r;
  assign o_rofs      = rofs6_r;
  assign o_shift     = shift6_r;
  assign o_dx        = sdx6;
  assign o_dy        = sdy6;
  assign o_base      = sbase6;
  assign o_kx        = kx6_r;
  assign o_ky        = ky6_r;
  assign o_bias      = bias6;

`ifndef SYNTHESIS
  property p_drop_event_once;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_culled && o_malformed);
  endproperty
  assert property (p_drop_event_once);

  property p_drop_event_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) (o_culled || o_malformed) |-> drop6;
  endproperty
  assert property (p_drop_event_dropped);
`endif

endmodule
