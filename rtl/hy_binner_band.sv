// ============================================================================
// hy_binner_band.sv : corner tests of the parts outside the sample window
// ============================================================================

module hy_binner_band
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    // Stage 2
    input logic                        i_valid,
    input hy_bin_crd_t                 i_bx0,
    input hy_bin_crd_t                 i_bx1,
    input hy_bin_crd_t                 i_by0,
    input hy_bin_crd_t                 i_by1,
    input hy_bin_diff_t [         2:0] i_dx,
    input hy_bin_diff_t [         2:0] i_dy,
    input logic         [RT_DIM_W-1:0] i_width,
    input logic         [RT_DIM_W-1:0] i_height,

    // Stage 5, edge e at the window origin is i_origin_x[e] - i_origin_y[e]
    input hy_bin_win_prod_t [2:0] i_origin_x,
    input hy_bin_win_prod_t [2:0] i_origin_y,

    // Stage 6
    input logic i_swap,

    // Stage 7, one bit per candidate tile of the box's first 2x2 tiles
    output logic [3:0] o_pass
);

  // Positions are in sixteenths of a pixel from the window origin, where
  // every sample coordinate falls on a whole unit
  localparam int NDIFF_W = WIN_DIFF_W;
  localparam int U_W = TILE_LOG2 + 6;
  localparam int REL_W = PIX_W + 6;
  localparam int TERM_W = NDIFF_W + U_W;
  localparam int ORIGIN_W = WIN_PROD_W + 1;
  localparam int LEVEL_W = ORIGIN_W - 4;
  localparam int SUM_W = LEVEL_W + 2;

  // Window-relative positions of the sample coordinates that bound the parts
  localparam int LAST_BEFORE = -3;
  localparam int LAST_FIRST = 29;
  localparam int FIRST_SECOND = 35;
  localparam int LAST_WINDOW = 61;
  localparam int FIRST_AFTER = 67;
  localparam int FIRST_WINDOW = 3;

  typedef logic [PIX_W-1:0] pix_t;
  typedef logic signed [U_W-1:0] pos_t;
  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [NDIFF_W-1:0] ndiff_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Bounds of the parts that take a fixed position instead of the snapped
  // box: the first one after the window, the last one before it, the last
  // of the first tile, and those of the window's own rows
  typedef struct packed {
    logic lo_after;
    logic hi_before;
    logic hi_first;
  } x_fixed_t;

  typedef struct packed {
    logic crosses;
    logic lo_after;
    logic hi_before;
    logic lo_window;
    logic hi_first;
    logic hi_window;
  } y_fixed_t;

  // Terms of one edge, its direction times the bounds of the parts. X terms
  // bound the piece and the outside columns, y terms the outside and window
  // rows, each for the first and second tile column or row.
  typedef struct packed {
    term_t x_piece0_lo;
    term_t x_piece0_hi;
    term_t x_outside0_lo;
    term_t x_outside0_hi;
    term_t x_piece1_lo;
    term_t x_outside1_lo;
    term_t x_second_hi;
    term_t y_outside0_lo;
    term_t y_outside0_hi;
    term_t y_window0_lo;
    term_t y_window0_hi;
    term_t y_outside1_lo;
    term_t y_outside1_hi;
    term_t y_window1_lo;
    term_t y_window1_hi;
  } terms_t;

  // ==========================================================================
  // Stage 2: snapped box
  // ==========================================================================

  // First sample coordinate at or above a box edge, or last at or below it,
  // from the window origin
  function automatic rel_t snap(hy_bin_crd_t position, pix_t origin, logic up);
    logic        [7:0] frac;
    rel_t              pixel;
    logic signed [5:0] offset;

    frac  = position[7:0];
    pixel = rel_t'($signed({1'b0, position[CRD_W-1:8]})) - rel_t'($signed({1'b0, origin}));
    if (up) begin
      if (frac <= 8'd48) offset = 6'sd3;
      else if (frac <= 8'd80) offset = 6'sd5;
      else if (frac <= 8'd176) offset = 6'sd11;
      else if (frac <= 8'd208) offset = 6'sd13;
      else offset = 6'sd19;
    end else begin
      if (frac >= 8'd208) offset = 6'sd13;
      else if (frac >= 8'd176) offset = 6'sd11;
      else if (frac >= 8'd80) offset = 6'sd5;
      else if (frac >= 8'd48) offset = 6'sd3;
      else offset = -6'sd3;
    end
    return (pixel <<< 4) + rel_t'(offset);
  endfunction

  // Snapped box of one axis from the window origin, the upper bound clipped
  // to the last sample of the render target
  function automatic void snap_axis(input hy_bin_crd_t lo_crd, input hy_bin_crd_t hi_crd,
                                    input logic [RT_DIM_W-1:0] dim, output logic narrow,
                                    output logic crosses, output pix_t origin, output rel_t lo,
                                    output rel_t hi);
    hy_bin_axis_t axis;
    rel_t         limit;

    axis = hy_bin_window_axis(lo_crd[CRD_W-1:8], hi_crd[CRD_W-1:TILE_SH]);
    narrow = axis.narrow;
    crosses = axis.crosses;
    origin = axis.origin;
    lo = snap(lo_crd, axis.origin, 1'b1);
    hi = snap(hi_crd, axis.origin, 1'b0);
    limit = ((rel_t'($signed({1'b0, dim})) - rel_t'($signed({1'b0, axis.origin})) - rel_t'(1)) <<<
             4) + rel_t'(13);
    if (limit < hi) hi = limit;
  endfunction

  logic narrow_x2;
  logic narrow_y2;
  logic crosses_x2;
  logic crosses_y2;
  pix_t wx2;
  pix_t wy2;
  rel_t u0_2;
  rel_t u1_2;
  rel_t v0_2;
  rel_t v1_2;

  always_comb begin
    snap_axis(i_bx0, i_bx1, i_width, narrow_x2, crosses_x2, wx2, u0_2, u1_2);
    snap_axis(i_by0, i_by1, i_height, narrow_y2, crosses_y2, wy2, v0_2, v1_2);
  end

  // ==========================================================================
  // Stage 3: part bounds, edge bias
  // ==========================================================================

  logic         crosses_x3_r;
  logic         crosses_y3_r;
  pos_t         u0_3_r;
  pos_t         u1_3_r;
  pos_t         v0_3_r;
  pos_t         v1_3_r;
  ndiff_t [2:0] dx3_r;
  ndiff_t [2:0] dy3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      crosses_x3_r <= crosses_x2;
      crosses_y3_r <= crosses_y2;
      u0_3_r       <= pos_t'(u0_2);
      u1_3_r       <= pos_t'(u1_2);
      v0_3_r       <= pos_t'(v0_2);
      v1_3_r       <= pos_t'(v1_2);
      for (int e = 0; e < 3; e++) begin
        dx3_r[e] <= NDIFF_W'(i_dx[e]);
        dy3_r[e] <= NDIFF_W'(i_dy[e]);
      end
    end
  end

  x_fixed_t            x_fixed3;
  y_fixed_t            y_fixed3;
  logic     [3:0][1:0] part_ok3;

  // A tile column's parts are its piece and the columns outside the window,
  // and a tile row's parts the rows outside the window and the window's rows.
  // Part 0 of a tile takes the piece's columns and the rows outside, part 1
  // the columns outside and the window's rows.
  always_comb begin
    pos_t       u0;
    pos_t       u1;
    pos_t       v0;
    pos_t       v1;
    pos_t       low;
    logic [1:0] piece_ok;
    logic [1:0] columns_ok;
    logic [1:0] rows_ok;
    logic [1:0] window_ok;

    u0                 = u0_3_r;
    u1                 = u1_3_r;
    v0                 = v0_3_r;
    v1                 = v1_3_r;

    x_fixed3.lo_after  = !crosses_x3_r;
    x_fixed3.hi_before = crosses_x3_r && (u1 >= pos_t'(LAST_BEFORE));
    x_fixed3.hi_first  = crosses_x3_r && (u1 >= pos_t'(LAST_FIRST));
    piece_ok[0]        = u0 <= (x_fixed3.hi_first ? pos_t'(LAST_FIRST) : u1);
    piece_ok[1]        = crosses_x3_r && (u1 >= pos_t'(FIRST_SECOND));
    if (crosses_x3_r) begin
      columns_ok[0] = u0 <= (x_fixed3.hi_before ? pos_t'(LAST_BEFORE) : u1);
    end else begin
      columns_ok[0] = u1 >= pos_t'(FIRST_AFTER);
    end
    columns_ok[1]      = crosses_x3_r && (u1 >= pos_t'(FIRST_AFTER));

    y_fixed3.crosses   = crosses_y3_r;
    y_fixed3.lo_after  = !crosses_y3_r;
    y_fixed3.hi_before = crosses_y3_r && (v1 >= pos_t'(LAST_BEFORE));
    y_fixed3.lo_window = v0 < pos_t'(FIRST_WINDOW);
    y_fixed3.hi_first  = crosses_y3_r && (v1 >= pos_t'(LAST_FIRST));
    y_fixed3.hi_window = v1 >= pos_t'(LAST_WINDOW);
    low                = y_fixed3.lo_window ? pos_t'(FIRST_WINDOW) : v0;
    if (crosses_y3_r) begin
      rows_ok[0]   = v0 <= (y_fixed3.hi_before ? pos_t'(LAST_BEFORE) : v1);
      window_ok[0] = low <= (y_fixed3.hi_first ? pos_t'(LAST_FIRST) : v1);
    end else begin
      rows_ok[0]   = v1 >= pos_t'(FIRST_AFTER);
      window_ok[0] = low <= (y_fixed3.hi_window ? pos_t'(LAST_WINDOW) : v1);
    end
    rows_ok[1]   = crosses_y3_r && (v1 >= pos_t'(FIRST_AFTER));
    window_ok[1] = crosses_y3_r && (v1 >= pos_t'(FIRST_SECOND));

    for (int q = 0; q < 4; q++) begin
      part_ok3[q][0] = piece_ok[q%2] && rows_ok[q/2];
      part_ok3[q][1] = columns_ok[q%2] && window_ok[q/2];
    end
  end

  // Bias of the edge in stream order. After a swap the reversed edge has
  // the opposite bias, which the sign test below relies on.
  logic [2:0] bias3;

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      bias3[e] = !((dy3_r[e] == '0 && $signed(dx3_r[e]) > 0) || $signed(dy3_r[e]) < 0);
    end
  end

  // ==========================================================================
  // Stage 4: bound products, three times each step
  // ==========================================================================

  x_fixed_t            x_fixed4_r;
  y_fixed_t            y_fixed4_r;
  logic     [3:0][1:0] part_ok4_r;
  pos_t                u0_4_r;
  pos_t                u1_4_r;
  pos_t                v0_4_r;
  pos_t                v1_4_r;
  ndiff_t   [2:0]      dx4_r;
  ndiff_t   [2:0]      dy4_r;
  logic     [2:0]      bias4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      x_fixed4_r <= x_fixed3;
      y_fixed4_r <= y_fixed3;
      part_ok4_r <= part_ok3;
      u0_4_r     <= u0_3_r;
      u1_4_r     <= u1_3_r;
      v0_4_r     <= v0_3_r;
      v1_4_r     <= v1_3_r;
      dx4_r      <= dx3_r;
      dy4_r      <= dy3_r;
      bias4_r    <= bias3;
    end
  end

  // Edge e moves by -dy per unit of x and by dx per unit of y. The steps of
  // the three edges sum to zero, so the third edge's products are formed
  // from the other two in stage 5.
  term_t [1:0] x_lo4;
  term_t [1:0] x_hi4;
  term_t [1:0] y_lo4;
  term_t [1:0] y_hi4;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      x_lo4[e] = TERM_W'($signed(dy4_r[e])) * TERM_W'(u0_4_r);
      x_hi4[e] = TERM_W'($signed(dy4_r[e])) * TERM_W'(u1_4_r);
      y_lo4[e] = TERM_W'($signed(dx4_r[e])) * TERM_W'(v0_4_r);
      y_hi4[e] = TERM_W'($signed(dx4_r[e])) * TERM_W'(v1_4_r);
    end
  end

  // ==========================================================================
  // Stage 5: bound terms and origin level
  // ==========================================================================

  x_fixed_t            x_fixed5_r;
  y_fixed_t            y_fixed5_r;
  logic     [3:0][1:0] part_ok5_r;
  ndiff_t   [2:0]      dx5_r;
  ndiff_t   [2:0]      dy5_r;
  term_t    [2:0]      dx3x5_r;
  term_t    [2:0]      dy3x5_r;
  logic     [2:0]      bias5_r;
  term_t    [1:0]      x_lo5_r;
  term_t    [1:0]      x_hi5_r;
  term_t    [1:0]      y_lo5_r;
  term_t    [1:0]      y_hi5_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      x_fixed5_r <= x_fixed4_r;
      y_fixed5_r <= y_fixed4_r;
      part_ok5_r <= part_ok4_r;
      dx5_r      <= dx4_r;
      dy5_r      <= dy4_r;
      bias5_r    <= bias4_r;
      x_lo5_r    <= x_lo4;
      x_hi5_r    <= x_hi4;
      y_lo5_r    <= y_lo4;
      y_hi5_r    <= y_hi4;
      for (int e = 0; e < 3; e++) begin
        dx3x5_r[e] <= TERM_W'($signed(dx4_r[e])) + (TERM_W'($signed(dx4_r[e])) <<< 1);
        dy3x5_r[e] <= TERM_W'($signed(dy4_r[e])) + (TERM_W'($signed(dy4_r[e])) <<< 1);
      end
    end
  end

  term_t [2:0] x_lo5;
  term_t [2:0] x_hi5;
  term_t [2:0] y_lo5;
  term_t [2:0] y_hi5;

  always_comb begin
    x_lo5 = {-(x_lo5_r[0] + x_lo5_r[1]), x_lo5_r};
    x_hi5 = {-(x_hi5_r[0] + x_hi5_r[1]), x_hi5_r};
    y_lo5 = {-(y_lo5_r[0] + y_lo5_r[1]), y_lo5_r};
    y_hi5 = {-(y_hi5_r[0] + y_hi5_r[1]), y_hi5_r};
  end

  terms_t [2:0] terms5;
  level_t [2:0] level5;

  // Every fixed position is a multiple of 16 or 32 plus or minus 3
  always_comb begin
    term_t dx;
    term_t dy;
    for (int e = 0; e < 3; e++) begin
      dx = TERM_W'($signed(dx5_r[e]));
      dy = TERM_W'($signed(dy5_r[e]));

      terms5[e].x_piece0_lo = x_lo5[e];
      terms5[e].x_piece0_hi = x_fixed5_r.hi_first ? (dy <<< 5) - dy3x5_r[e] : x_hi5[e];
      terms5[e].x_outside0_lo = x_fixed5_r.lo_after ? (dy <<< 6) + dy3x5_r[e] : x_lo5[e];
      terms5[e].x_outside0_hi = x_fixed5_r.hi_before ? -dy3x5_r[e] : x_hi5[e];
      terms5[e].x_piece1_lo = (dy <<< 5) + dy3x5_r[e];
      terms5[e].x_outside1_lo = (dy <<< 6) + dy3x5_r[e];
      terms5[e].x_second_hi = x_hi5[e];

      terms5[e].y_outside0_lo = y_fixed5_r.lo_after ? (dx <<< 6) + dx3x5_r[e] : y_lo5[e];
      terms5[e].y_outside0_hi = y_fixed5_r.hi_before ? -dx3x5_r[e] : y_hi5[e];
      terms5[e].y_window0_lo = y_fixed5_r.lo_window ? dx3x5_r[e] : y_lo5[e];
      if (y_fixed5_r.crosses) begin
        terms5[e].y_window0_hi = y_fixed5_r.hi_first ? (dx <<< 5) - dx3x5_r[e] : y_hi5[e];
      end else begin
        terms5[e].y_window0_hi = y_fixed5_r.hi_window ? (dx <<< 6) - dx3x5_r[e] : y_hi5[e];
      end
      terms5[e].y_outside1_lo = (dx <<< 6) + dx3x5_r[e];
      terms5[e].y_outside1_hi = y_hi5[e];
      terms5[e].y_window1_lo = (dx <<< 5) + dx3x5_r[e];
      terms5[e].y_window1_hi = y_fixed5_r.hi_window ? (dx <<< 6) - dx3x5_r[e] : y_hi5[e];

      // A whole number of units separates every bound from the origin, so
      // the four bits below the unit never reach the sign and are dropped
      level5[e] = LEVEL_W'((ORIGIN_W'($signed(i_origin_x[e])) - ORIGIN_W'($signed(i_origin_y[e])) -
                            ORIGIN_W'($signed({1'b0, bias5_r[e]}))) >>> 4);
    end
  end

  // ==========================================================================
  // Stage 6: corner values and part results
  // ==========================================================================

  logic [3:0][1:0] part_ok6_r;
  logic [2:0] dx_right6_r;
  logic [2:0] dy_up6_r;
  terms_t [2:0] terms6_r;
  level_t [2:0] level6_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      part_ok6_r <= part_ok5_r;
      terms6_r   <= terms5;
      level6_r   <= level5;
      for (int e = 0; e < 3; e++) begin
        dx_right6_r[e] <= $signed(dx5_r[e]) > 0;
        dy_up6_r[e]    <= $signed(dy5_r[e]) < 0;
      end
    end
  end

  logic [3:0][1:0] part_in6;
  logic [3:0]      pass6;

  always_comb begin
    term_t  [1:0][1:0] x_lo;
    term_t  [1:0][1:0] x_hi;
    term_t  [1:0][1:0] y_lo;
    term_t  [1:0][1:0] y_hi;
    term_t             x_term;
    term_t             y_term;
    level_t            level;
    sum_t              value;
    logic              x_max;
    logic              y_max;
    int                col;
    int                row;

    part_in6 = '1;

    for (int e = 0; e < 3; e++) begin
      x_lo[0] = {terms6_r[e].x_outside0_lo, terms6_r[e].x_piece0_lo};
      x_hi[0] = {terms6_r[e].x_outside0_hi, terms6_r[e].x_piece0_hi};
      x_lo[1] = {terms6_r[e].x_outside1_lo, terms6_r[e].x_piece1_lo};
      x_hi[1] = {terms6_r[e].x_second_hi, terms6_r[e].x_second_hi};
      y_lo[0] = {terms6_r[e].y_window0_lo, terms6_r[e].y_outside0_lo};
      y_hi[0] = {terms6_r[e].y_window0_hi, terms6_r[e].y_outside0_hi};
      y_lo[1] = {terms6_r[e].y_window1_lo, terms6_r[e].y_outside1_lo};
      y_hi[1] = {terms6_r[e].y_window1_hi, terms6_r[e].y_outside1_hi};

      // The corner that maximizes the edge after the swap minimizes it in
      // stream order, where the inside test reads the sign the other way
      level   = level6_r[e];
      x_max   = dy_up6_r[e] ^ i_swap;
      y_max   = dx_right6_r[e] ^ i_swap;
      for (int q = 0; q < 4; q++) begin
        col = q % 2;
        row = q / 2;
        for (int p = 0; p < 2; p++) begin
          x_term = x_max ? x_hi[col][p] : x_lo[col][p];
          y_term = y_max ? y_hi[row][p] : y_lo[row][p];
          value = SUM_W'(level) + SUM_W'(y_term) - SUM_W'(x_term);
          part_in6[q][p] = part_in6[q][p] && (value[SUM_W-1] == i_swap);
        end
      end
    end

    for (int q = 0; q < 4; q++) begin
      pass6[q] = |(part_ok6_r[q] & part_in6[q]);
    end
  end

  // ==========================================================================
  // Stage 7: result
  // ==========================================================================

  logic [3:0] pass7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      pass7_r <= pass6;
    end
  end

  assign o_pass = pass7_r;

`ifndef SYNTHESIS
  // Positions fit for every narrow box that starts inside the render target,
  // which every box that is not culled does
  logic inside2;
  logic fits2;

  always_comb begin
    inside2 = (RT_DIM_W'(i_bx0[CRD_W-1:8]) < i_width) && (RT_DIM_W'(i_by0[CRD_W-1:8]) < i_height);
    fits2   = (rel_t'(pos_t'(u0_2)) == u0_2) && (rel_t'(pos_t'(u1_2)) == u1_2)
           && (rel_t'(pos_t'(v0_2)) == v0_2) && (rel_t'(pos_t'(v1_2)) == v1_2);
  end

  property p_band_widths;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && narrow_x2 && narrow_y2 && inside2 |-> fits2;
  endproperty
  assert property (p_band_widths);

  // A box that crosses no boundary starts its window at its first pixel
  property p_band_start;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && narrow_x2 && !crosses_x2 |-> (u0_2 >= rel_t'(3)) && (u0_2 <= rel_t'(19));
  endproperty
  assert property (p_band_start);

  // A box inside the window leaves no part outside it. Boxes that start
  // past the render target are culled and skipped, as above.
  logic valid3_r;
  logic inside_window3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else if (i_en) begin
      valid3_r <= i_valid && narrow_x2 && narrow_y2 && inside2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      inside_window3_r <= (i_bx0[CRD_W-1:8] >= wx2) && (i_by0[CRD_W-1:8] >= wy2)
                       && ((PIX_W + 1)'(i_bx1[CRD_W-1:8]) <= (PIX_W + 1)'(wx2) + 3)
                       && ((PIX_W + 1)'(i_by1[CRD_W-1:8]) <= (PIX_W + 1)'(wy2) + 3);
    end
  end

  property p_band_inside_window;
    @(posedge i_clk) disable iff (!i_rst_n) valid3_r && inside_window3_r |-> (part_ok3 == '0);
  endproperty
  assert property (p_band_inside_window);
`endif

endmodule
