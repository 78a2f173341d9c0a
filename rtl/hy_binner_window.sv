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

    // Stage 6
    input logic i_swap,

    // Stage 7, one bit per candidate tile of the box's first 2x2 tiles
    output logic [3:0] o_pass
);

  localparam int TL = TILE_LOG2;
  localparam int SPAN_W = CRD_W - TILE_SH;

  // A box that meets at most two tile columns and rows is under 2*256*T
  // wide and high, which bounds every width below.
  localparam int NDIFF_W = TILE_SH + 2;
  localparam int REL_W = TILE_SH + 2;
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
  // Stage 2: window origin, pieces and relative vertices
  // ==========================================================================

  logic            eligible2;
  logic [3:0]      decided2;
  logic [1:0][3:0] colmask2;
  logic [1:0][3:0] rowmask2;
  rel_t [2:0]      rx2;
  rel_t [2:0]      ry2;

  // One axis of the window: origin, which of its two pieces lie inside, and
  // which window pixels belong to each piece inside the render target
  function automatic void window_axis(
      input pix_t lo_px, input pix_t last_px, input logic [RT_DIM_W-1:0] dim, output logic near,
      output pix_t origin, output logic [1:0] piece_in, output logic [1:0][3:0] mask);
    logic [SPAN_W-1:0] first;
    logic [SPAN_W-1:0] last;
    logic              two;
    logic [RT_DIM_W:0] hi_px;
    logic [RT_DIM_W:0] end_px;
    logic [RT_DIM_W:0] column;

    first  = lo_px[PIX_W-1:TL];
    last   = last_px[PIX_W-1:TL];
    two    = (last != first);
    near   = (last - first <= SPAN_W'(1));
    origin = two ? (PIX_W'({last, {TL{1'b0}}}) - PIX_W'(2)) : lo_px;

    hi_px  = (RT_DIM_W + 1)'(last_px);
    if (hi_px >= (RT_DIM_W + 1)'(dim)) hi_px = (RT_DIM_W + 1)'(dim) - 1'b1;
    end_px    = (RT_DIM_W + 1)'(origin) + (RT_DIM_W + 1)'(3);
    piece_in[1] = two && (hi_px <= end_px);
    piece_in[0] = (lo_px >= origin) && (two || (hi_px <= end_px));

    for (int i = 0; i < 4; i++) begin
      column     = (RT_DIM_W + 1)'(origin) + (RT_DIM_W + 1)'(i);
      mask[0][i] = (column < (RT_DIM_W + 1)'(dim)) && !(two && i >= 2);
      mask[1][i] = (column < (RT_DIM_W + 1)'(dim)) && two && i >= 2;
    end
  endfunction

  pix_t wx2;
  pix_t wy2;

  always_comb begin
    logic       near_x;
    logic       near_y;
    logic [1:0] in_x;
    logic [1:0] in_y;

    window_axis(i_px0, i_px1, i_width, near_x, wx2, in_x, colmask2);
    window_axis(i_py0, i_py1, i_height, near_y, wy2, in_y, rowmask2);
    eligible2 = near_x && near_y;
    for (int q = 0; q < 4; q++) begin
      decided2[q] = eligible2 && in_x[q%2] && in_y[q/2];
    end

    for (int k = 0; k < 3; k++) begin
      rx2[k] = REL_W'(i_xs[k] - {wx2, 8'd0});
      ry2[k] = REL_W'(i_ys[k] - {wy2, 8'd0});
    end
  end

  // ==========================================================================
  // Stage 3: origin products start, edge bias
  // ==========================================================================

  logic   [3:0]      decided3_r;
  logic   [1:0][3:0] colmask3_r;
  logic   [1:0][3:0] rowmask3_r;
  rel_t   [2:0]      rx3_r;
  rel_t   [2:0]      ry3_r;
  ndiff_t [2:0]      dx3_r;
  ndiff_t [2:0]      dy3_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      decided3_r <= decided2;
      colmask3_r <= colmask2;
      rowmask3_r <= rowmask2;
      rx3_r      <= rx2;
      ry3_r      <= ry2;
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

  logic   [3:0]      decided4_r;
  logic   [1:0][3:0] colmask4_r;
  logic   [1:0][3:0] rowmask4_r;
  ndiff_t [2:0]      dx4_r;
  ndiff_t [2:0]      dy4_r;
  logic   [2:0]      bias4_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      decided4_r <= decided3_r;
      colmask4_r <= colmask3_r;
      rowmask4_r <= rowmask3_r;
      dx4_r      <= dx3_r;
      dy4_r      <= dy3_r;
      bias4_r    <= bias3;
    end
  end

  // ==========================================================================
  // Stage 5: sample values at the window origin, pixel steps
  // ==========================================================================

  logic   [3:0]      decided5_r;
  logic   [1:0][3:0] colmask5_r;
  logic   [1:0][3:0] rowmask5_r;
  ndiff_t [2:0]      dx5_r;
  ndiff_t [2:0]      dy5_r;
  logic   [2:0]      bias5_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      decided5_r <= decided4_r;
      colmask5_r <= colmask4_r;
      rowmask5_r <= rowmask4_r;
      dx5_r      <= dx4_r;
      dy5_r      <= dy4_r;
      bias5_r    <= bias4_r;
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

  logic   [3:0]              decided6_r;
  logic   [1:0][        3:0] colmask6_r;
  logic   [1:0][        3:0] rowmask6_r;
  level_t [2:0][SAMPLES-1:0] origin6_r;
  step_t  [2:0][        3:0] xstep6_r;
  step_t  [2:0][        3:0] ystep6_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      decided6_r <= decided5_r;
      colmask6_r <= colmask5_r;
      rowmask6_r <= rowmask5_r;
      origin6_r  <= origin5;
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

  logic [3:0]      decided7_r;
  logic [1:0][3:0] colmask7_r;
  logic [1:0][3:0] rowmask7_r;
  logic [3:0][3:0] pixel7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      decided7_r <= decided6_r;
      colmask7_r <= colmask6_r;
      rowmask7_r <= rowmask6_r;
      pixel7_r   <= pixel6;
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
      o_pass[q] = !decided7_r[q] || covered;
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

  // Every piece inside the window starts at or after its origin
  property p_window_on_box;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && eligible2 |-> (wx2 <= i_px1) && (wy2 <= i_py1)
                             && ((PIX_W + 1)'(wx2) + 3 >= (PIX_W + 1)'(i_px0))
                             && ((PIX_W + 1)'(wy2) + 3 >= (PIX_W + 1)'(i_py0));
  endproperty
  assert property (p_window_on_box);

  property p_pass_undecided;
    @(posedge i_clk) disable iff (!i_rst_n) ((o_pass | decided7_r) == 4'hF);
  endproperty
  assert property (p_pass_undecided);
`endif

endmodule
