// ============================================================================
// hy_binner_desc.sv : edge steps, corner offsets and walk descriptor
// ============================================================================

module hy_binner_desc
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    // Stage 6, edges after the swap
    input hy_record_t                i_rec,
    input logic                      i_group,
    input logic          [POS_W-1:0] i_c0,
    input logic          [POS_W-1:0] i_c1,
    input logic          [POS_W-1:0] i_r0,
    input logic          [POS_W-1:0] i_r1,
    input logic          [POS_W-1:0] i_clast,
    input logic          [POS_W-1:0] i_rlast,
    input logic          [      2:0] i_cofs,
    input logic          [      2:0] i_rofs,
    input logic          [      1:0] i_shift,
    input hy_bin_diff_t  [      2:0] i_dx,
    input hy_bin_diff_t  [      2:0] i_dy,
    input hy_bin_value_t [      2:0] i_base,
    input logic          [      7:0] i_kx,
    input logic          [      7:0] i_ky,
    input logic          [      2:0] i_bias,

    // Stage 7
    input logic [3:0] i_pass,

    // Stage 8
    input  logic         i_valid,
    output hy_bin_desc_t o_desc
);

  localparam int CLIP_W = DIFF_W + 9;

  typedef hy_bin_value_t edge_t;
  typedef hy_bin_step_t step_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef hy_bin_diff_t diff_t;
  typedef logic signed [CLIP_W-1:0] clip_t;

  // ==========================================================================
  // Stage 7: steps and corner offsets
  // ==========================================================================

  hy_record_t       rec7_r;
  logic             group7_r;
  logic       [1:0] shift7_r;
  pos_t             lc0_7_r;
  pos_t             lc1_7_r;
  pos_t             lr0_7_r;
  pos_t             lr1_7_r;
  pos_t             clast_7_r;
  pos_t             rlast_7_r;
  logic       [2:0] cofs7_r;
  logic       [2:0] rofs7_r;
  diff_t      [2:0] sdx7_r;
  diff_t      [2:0] sdy7_r;
  edge_t      [2:0] sbase7_r;
  logic       [7:0] kx7_r;
  logic       [7:0] ky7_r;
  logic       [2:0] bias7_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rec7_r    <= i_rec;
      group7_r  <= i_group;
      shift7_r  <= i_shift;
      lc0_7_r   <= i_c0;
      lc1_7_r   <= i_c1;
      lr0_7_r   <= i_r0;
      lr1_7_r   <= i_r1;
      clast_7_r <= i_clast;
      rlast_7_r <= i_rlast;
      cofs7_r   <= i_cofs;
      rofs7_r   <= i_rofs;
      sdx7_r    <= i_dx;
      sdy7_r    <= i_dy;
      sbase7_r  <= i_base;
      kx7_r     <= i_kx;
      ky7_r     <= i_ky;
      bias7_r   <= i_bias;
    end
  end

  step_t [2:0] colstep7;
  step_t [2:0] rowstep7;
  edge_t [2:0] coff7;
  edge_t [2:0] roff7;
  clip_t [2:0] cdx7;
  clip_t [2:0] cdy7;

  logic  [3:0] window_mask7;

  // The window covers the first two tile columns and rows of the box, and
  // the walk starts after any of them that the tile range dropped
  always_comb begin
    logic [1:0] column;
    logic [1:0] row;
    for (int p = 0; p < 4; p++) begin
      column          = 2'(p % 2) + 2'(shift7_r[0]);
      row             = 2'(p / 2) + 2'(shift7_r[1]);
      window_mask7[p] = column[1] || row[1] || i_pass[{row[0], column[0]}];
    end
  end

  // The corner taken is X1 when the edge runs upward and Y1 when it runs
  // right. Offsets are measured from the column or row origin, 48 units
  // inside it, and the clipped offsets move by kx or ky pixels.
  always_comb begin
    edge_t dy;
    edge_t dx;
    clip_t dykx;
    clip_t dxky;
    for (int e = 0; e < 3; e++) begin
      dy          = EDGE_W'(sdy7_r[e]);
      dx          = EDGE_W'(sdx7_r[e]);
      dykx        = sdy7_r[e] * $signed({1'b0, kx7_r});
      dxky        = sdx7_r[e] * $signed({1'b0, ky7_r});
      colstep7[e] = group7_r ? -(EDGE_STEP_W'(sdy7_r[e]) <<< 2) : -EDGE_STEP_W'(sdy7_r[e]);
      rowstep7[e] = group7_r ? (EDGE_STEP_W'(sdx7_r[e]) <<< 2) : EDGE_STEP_W'(sdx7_r[e]);
      coff7[e]    = sdy7_r[e] < 0 ? hy_bin_step_value(colstep7[e]) + dy * 48 : dy * -48;
      roff7[e]    = sdx7_r[e] > 0 ? hy_bin_step_value(rowstep7[e]) - dx * 48 : dx * 48;
      cdx7[e]     = sdy7_r[e] < 0 ? dykx : '0;
      cdy7[e]     = sdx7_r[e] > 0 ? -dxky : '0;
    end
  end

  // ==========================================================================
  // Stage 8: clipped offsets, start values and descriptor
  // ==========================================================================

  hy_record_t       rec8_r;
  logic             group8_r;
  logic       [3:0] window_mask8_r;
  pos_t             lc0_8_r;
  pos_t             lc1_8_r;
  pos_t             lr0_8_r;
  pos_t             lr1_8_r;
  pos_t             clast_8_r;
  pos_t             rlast_8_r;
  logic       [2:0] cofs8_r;
  logic       [2:0] rofs8_r;
  step_t      [2:0] colstep8_r;
  step_t      [2:0] rowstep8_r;
  edge_t      [2:0] coff8_r;
  edge_t      [2:0] roff8_r;
  clip_t      [2:0] cdx8_r;
  clip_t      [2:0] cdy8_r;
  edge_t      [2:0] sbase8_r;
  logic       [2:0] bias8_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rec8_r         <= rec7_r;
      group8_r       <= group7_r;
      window_mask8_r <= window_mask7;
      lc0_8_r        <= lc0_7_r;
      lc1_8_r        <= lc1_7_r;
      lr0_8_r        <= lr0_7_r;
      lr1_8_r        <= lr1_7_r;
      clast_8_r      <= clast_7_r;
      rlast_8_r      <= rlast_7_r;
      cofs8_r        <= cofs7_r;
      rofs8_r        <= rofs7_r;
      colstep8_r     <= colstep7;
      rowstep8_r     <= rowstep7;
      coff8_r        <= coff7;
      roff8_r        <= roff7;
      cdx8_r         <= cdx7;
      cdy8_r         <= cdy7;
      sbase8_r       <= sbase7_r;
      bias8_r        <= bias7_r;
    end
  end

  function automatic edge_t step_times(step_t step, step_t step3, logic [2:0] n);
    case (n)
      3'd0:    return '0;
      3'd1:    return hy_bin_step_value(step);
      3'd2:    return hy_bin_step_value(step) <<< 1;
      3'd3:    return hy_bin_step_value(step3);
      default: return hy_bin_step_value(step) <<< 2;
    endcase
  endfunction

  // The walker registers the descriptor when it takes it
  always_comb begin
    edge_t ybase;
    step_t colstep3;
    step_t rowstep3;

    o_desc.rec         = rec8_r;
    o_desc.group       = group8_r;
    o_desc.c0          = lc0_8_r;
    o_desc.c1          = lc1_8_r;
    o_desc.r0          = lr0_8_r;
    o_desc.r1          = lr1_8_r;
    o_desc.clast       = clast_8_r;
    o_desc.rlast       = rlast_8_r;
    o_desc.window_mask = window_mask8_r;
    for (int e = 0; e < 3; e++) begin
      ybase                    = sbase8_r[e] - EDGE_W'(bias8_r[e]) + roff8_r[e];
      colstep3                 = colstep8_r[e] + (colstep8_r[e] <<< 1);
      rowstep3                 = rowstep8_r[e] + (rowstep8_r[e] <<< 1);
      o_desc.edges[e].colstep  = colstep8_r[e];
      o_desc.edges[e].colstep3 = colstep3;
      o_desc.edges[e].rowstep  = rowstep8_r[e];
      o_desc.edges[e].coff     = coff8_r[e];
      o_desc.edges[e].coffc    = coff8_r[e] + (EDGE_W'(cdx8_r[e]) <<< 8);
      o_desc.edges[e].ybase    = ybase;
      o_desc.edges[e].ybasec   = ybase + (EDGE_W'(cdy8_r[e]) <<< 8);
      o_desc.edges[e].colacc0  = step_times(colstep8_r[e], colstep3, cofs8_r);
      o_desc.edges[e].rowacc0  = step_times(rowstep8_r[e], rowstep3, rofs8_r);
    end
  end

`ifndef SYNTHESIS
  property p_group_no_window;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && o_desc.group |-> (o_desc.window_mask == '1);
  endproperty
  assert property (p_group_no_window);

  // A window decides tiles only for a box that takes a single walk window
  property p_window_single;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (o_desc.window_mask != '1) |-> (o_desc.c1 - o_desc.c0 <= POS_W'(1))
                                             && (o_desc.r1 - o_desc.r0 <= POS_W'(1));
  endproperty
  assert property (p_window_single);

  property p_step3;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (o_desc.edges[0].colstep3 == o_desc.edges[0].colstep * 3)
              && (o_desc.edges[1].colstep3 == o_desc.edges[1].colstep * 3)
              && (o_desc.edges[2].colstep3 == o_desc.edges[2].colstep * 3);
  endproperty
  assert property (p_step3);
`endif

endmodule
