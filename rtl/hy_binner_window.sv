// ============================================================================
// hy_binner_window.sv : 4x4-pixel sample window test
// ============================================================================

module hy_binner_window
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    // Stage 2
    input logic                        i_valid,
    input logic         [   PIX_W-1:0] i_px0,
    input logic         [   PIX_W-1:0] i_px1,
    input logic         [   PIX_W-1:0] i_py0,
    input logic         [   PIX_W-1:0] i_py1,
    input hy_bin_crd_t  [         2:0] i_xs,
    input hy_bin_crd_t  [         2:0] i_ys,
    input hy_bin_diff_t [         2:0] i_dx,
    input hy_bin_diff_t [         2:0] i_dy,
    input logic         [RT_DIM_W-1:0] i_width,
    input logic         [RT_DIM_W-1:0] i_height,

    // Stage 5, edge e at the window origin is o_origin_x[e] - o_origin_y[e]
    output hy_bin_win_prod_t [2:0] o_origin_x,
    output hy_bin_win_prod_t [2:0] o_origin_y,

    // Stage 6
    input logic i_swap,

    // Stage 7, one bit per candidate tile of the box's first 2x2 tiles, set
    // on a covered sample inside the window or a part outside that passes
    input  logic [3:0] i_band_pass,
    output logic [3:0] o_pass
);

  localparam int NDIFF_W = WIN_DIFF_W;
  localparam int REL_W = WIN_DIFF_W;
  localparam int STEP_W = NDIFF_W + 3;
  localparam int WIN_W = 2 * TILE_SH + 5;
  localparam int LEVEL_W = WIN_W - 8;

  typedef logic signed [NDIFF_W-1:0] ndiff_t;
  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [WIN_W-1:0] win_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [PIX_W-1:0] pix_t;

  // ==========================================================================
  // Stage 2: window origin, pixel masks and relative vertices
  // ==========================================================================

  logic            eligible2;
  logic [1:0][3:0] colmask2;
  logic [1:0][3:0] rowmask2;
  rel_t [2:0]      rx2;
  rel_t [2:0]      ry2;

  // Window pixels of each of the axis's two tile columns or rows that lie
  // inside the render target
  function automatic logic [1:0][3:0] window_mask(pix_t origin, logic crosses,
                                                  logic [RT_DIM_W-1:0] dim);
    logic [1:0][3:0] mask;
    logic [RT_DIM_W:0] column;
    for (int i = 0; i < 4; i++) begin
      column     = (RT_DIM_W + 1)'(origin) + (RT_DIM_W + 1)'(i);
      mask[0][i] = (column < (RT_DIM_W + 1)'(dim)) && !(crosses && i >= 2);
      mask[1][i] = (column < (RT_DIM_W + 1)'(dim)) && crosses && i >= 2;
    end
    return mask;
  endfunction

  hy_bin_axis_t axis_x2;
  hy_bin_axis_t axis_y2;
  pix_t         wx2;
  pix_t         wy2;

  always_comb begin
    axis_x2   = hy_bin_window_axis(i_px0, i_px1[PIX_W-1:TILE_LOG2]);
    axis_y2   = hy_bin_window_axis(i_py0, i_py1[PIX_W-1:TILE_LOG2]);
    wx2       = axis_x2.origin;
    wy2       = axis_y2.origin;
    colmask2  = window_mask(wx2, axis_x2.crosses, i_width);
    rowmask2  = window_mask(wy2, axis_y2.crosses, i_height);
    eligible2 = axis_x2.narrow && axis_y2.narrow;

    for (int k = 0; k < 3; k++) begin
      rx2[k] = REL_W'(i_xs[k] - {wx2, 8'd0});
      ry2[k] = REL_W'(i_ys[k] - {wy2, 8'd0});
    end
  end

  // ==========================================================================
  // Stage 3: origin products start, edge bias
  // ==========================================================================

  logic              windowed3_r;
  logic   [1:0][3:0] colmask3_r;
  logic   [1:0][3:0] rowmask3_r;
  rel_t   [2:0]      rx3_r;
  rel_t   [2:0]      ry3_r;
  ndiff_t [2:0]      dx3_r;
  ndiff_t [2:0]      dy3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      windowed3_r <= eligible2;
      colmask3_r  <= colmask2;
      rowmask3_r  <= rowmask2;
      rx3_r       <= rx2;
      ry3_r       <= ry2;
      for (int e = 0; e < 3; e++) begin
        dx3_r[e] <= NDIFF_W'(i_dx[e]);
        dy3_r[e] <= NDIFF_W'(i_dy[e]);
      end
    end
  end

  localparam int PROD_W = NDIFF_W + REL_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  prod_t [2:0] pdy5;
  prod_t [2:0] pdx5;

  // Edge e at the window origin is dy*(xa - wx) - dx*(ya - wy)
  for (genvar e = 0; e < 3; e++) begin : g_origin
    hy_binner_mul #(
        .A_W(NDIFF_W),
        .B_W(REL_W)
    ) u_mul_x (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en),
        .i_a    (dy3_r[e]),
        .i_b    (rx3_r[e]),
        .o_p    (pdy5[e])
    );

    hy_binner_mul #(
        .A_W(NDIFF_W),
        .B_W(REL_W)
    ) u_mul_y (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en),
        .i_a    (dx3_r[e]),
        .i_b    (ry3_r[e]),
        .o_p    (pdx5[e])
    );
  end

  assign o_origin_x = pdy5;
  assign o_origin_y = pdx5;

  // Bias of the edge in stream order. After a swap the reversed edge has
  // the opposite bias, which the sign test below relies on.
  logic [2:0] bias3;

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      bias3[e] = !((dy3_r[e] == '0 && dx3_r[e] > 0) || dy3_r[e] < 0);
    end
  end

  // ==========================================================================
  // Stage 4: origin products complete
  // ==========================================================================

  logic              windowed4_r;
  logic   [1:0][3:0] colmask4_r;
  logic   [1:0][3:0] rowmask4_r;
  ndiff_t [2:0]      dx4_r;
  ndiff_t [2:0]      dy4_r;
  logic   [2:0]      bias4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      windowed4_r <= windowed3_r;
      colmask4_r  <= colmask3_r;
      rowmask4_r  <= rowmask3_r;
      dx4_r       <= dx3_r;
      dy4_r       <= dy3_r;
      bias4_r     <= bias3;
    end
  end

  // ==========================================================================
  // Stage 5: sample values at the window origin, pixel steps
  // ==========================================================================

  logic              windowed5_r;
  logic   [1:0][3:0] colmask5_r;
  logic   [1:0][3:0] rowmask5_r;
  ndiff_t [2:0]      dx5_r;
  ndiff_t [2:0]      dy5_r;
  logic   [2:0]      bias5_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      windowed5_r <= windowed4_r;
      colmask5_r  <= colmask4_r;
      rowmask5_r  <= rowmask4_r;
      dx5_r       <= dx4_r;
      dy5_r       <= dy4_r;
      bias5_r     <= bias4_r;
    end
  end

  step_t [2:0] dx3x5;
  step_t [2:0] dy3x5;

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      dx3x5[e] = STEP_W'(dx5_r[e]) + (STEP_W'(dx5_r[e]) <<< 1);
      dy3x5[e] = STEP_W'(dy5_r[e]) + (STEP_W'(dy5_r[e]) <<< 1);
    end
  end

  level_t [2:0][SAMPLES-1:0] origin5;

  // The sample offsets are summed with the origin products, so that no
  // offset per sample is registered. A sample value is the origin plus a
  // whole number of pixels, so the low eight bits of the origin never reach
  // its sign and are dropped.
  always_comb begin
    win_t xofs;
    win_t yofs;
    win_t origin;
    for (int e = 0; e < 3; e++) begin
      for (int k = 0; k < SAMPLES; k++) begin
        xofs          = WIN_W'(dy5_r[e]) * $signed({1'b0, 9'(16 * SAMPLE_X[k])});
        yofs          = WIN_W'(dx5_r[e]) * $signed({1'b0, 9'(16 * SAMPLE_Y[k])});
        origin        = WIN_W'(pdy5[e]) - WIN_W'(pdx5[e]) + yofs - xofs - WIN_W'(bias5_r[e]);
        origin5[e][k] = LEVEL_W'(origin >>> 8);
      end
    end
  end

  // ==========================================================================
  // Stage 6: sample signs and pixel coverage
  // ==========================================================================

  logic                      windowed6_r;
  logic   [1:0][        3:0] colmask6_r;
  logic   [1:0][        3:0] rowmask6_r;
  level_t [2:0][SAMPLES-1:0] origin6_r;
  step_t  [2:0][        3:0] xstep6_r;
  step_t  [2:0][        3:0] ystep6_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      windowed6_r <= windowed5_r;
      colmask6_r  <= colmask5_r;
      rowmask6_r  <= rowmask5_r;
      origin6_r   <= origin5;
      for (int e = 0; e < 3; e++) begin
        xstep6_r[e][0] <= '0;
        xstep6_r[e][1] <= STEP_W'(dy5_r[e]);
        xstep6_r[e][2] <= STEP_W'(dy5_r[e]) <<< 1;
        xstep6_r[e][3] <= dy3x5[e];
        ystep6_r[e][0] <= '0;
        ystep6_r[e][1] <= STEP_W'(dx5_r[e]);
        ystep6_r[e][2] <= STEP_W'(dx5_r[e]) <<< 1;
        ystep6_r[e][3] <= dx3x5[e];
      end
    end
  end

  // Pixels and steps are indexed [j][i], row j and column i of the window.
  // The pixel steps are formed here from the row and column steps, which
  // need far fewer flops than the sixteen steps of every edge.
  step_t [2:0][3:0][3:0] step6;
  logic  [3:0][3:0]      pixel6;

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          step6[e][j][i] = ystep6_r[e][j] - xstep6_r[e][i];
        end
      end
    end
  end

  always_comb begin
    level_t value;
    logic   sample_in;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) begin
        pixel6[j][i] = 1'b0;
        for (int k = 0; k < SAMPLES; k++) begin
          sample_in = 1'b1;
          for (int e = 0; e < 3; e++) begin
            value = origin6_r[e][k] + LEVEL_W'(step6[e][j][i]);
            sample_in = sample_in && (value[LEVEL_W-1] == i_swap);
          end
          pixel6[j][i] = pixel6[j][i] || sample_in;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 7: coverage per candidate tile
  // ==========================================================================

  logic            windowed7_r;
  logic [1:0][3:0] colmask7_r;
  logic [1:0][3:0] rowmask7_r;
  logic [3:0][3:0] pixel7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      windowed7_r <= windowed6_r;
      colmask7_r <= colmask6_r;
      rowmask7_r <= rowmask6_r;
      pixel7_r <= pixel6;
    end
  end

  always_comb begin
    logic covered;
    for (int q = 0; q < 4; q++) begin
      covered = 1'b0;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          covered = covered || (pixel7_r[j][i] && colmask7_r[q%2][i] && rowmask7_r[q/2][j]);
        end
      end
      o_pass[q] = !windowed7_r || covered || i_band_pass[q];
    end
  end

`ifndef SYNTHESIS
  // Widths hold for every box that gets a window
  logic [2:0] rel_fits2;
  logic [2:0] diff_fits2;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      rel_fits2[k] = ($signed(CRD_W'(i_xs[k] - {wx2, 8'd0})) == CRD_W'(rx2[k])) &&
          ($signed(CRD_W'(i_ys[k] - {wy2, 8'd0})) == CRD_W'(ry2[k]));
      diff_fits2[k] = (i_dx[k] == DIFF_W'(NDIFF_W'(i_dx[k])))
                   && (i_dy[k] == DIFF_W'(NDIFF_W'(i_dy[k])));
    end
  end

  property p_window_widths;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && eligible2 |-> (&rel_fits2) && (&diff_fits2);
  endproperty
  assert property (p_window_widths);

  // The window meets the box in both axes
  property p_window_on_box;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && eligible2 |-> (wx2 <= i_px1) && (wy2 <= i_py1)
                             && ((PIX_W + 1)'(wx2) + 3 >= (PIX_W + 1)'(i_px0))
                             && ((PIX_W + 1)'(wy2) + 3 >= (PIX_W + 1)'(i_py0));
  endproperty
  assert property (p_window_on_box);

  property p_pass_unwindowed;
    @(posedge i_clk) disable iff (!i_rst_n) !windowed7_r |-> (o_pass == 4'hF);
  endproperty
  assert property (p_pass_unwindowed);
`endif

endmodule
