// ============================================================================
// hy_binner_setup.sv : triangle setup, culling and walk descriptor
// ============================================================================

module hy_binner_setup
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    // Only the render target size and the cull bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hy_desc_t        i_desc,
    input hy_state_table_t i_state_table,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       i_valid,
    output logic       o_ready,
    input  hy_record_t i_rec,

    output logic         o_valid,
    input  logic         i_ready,
    output hy_bin_desc_t o_desc,

    output logic o_busy,
    output logic o_culled,
    output logic o_malformed
);

  // ==========================================================================
  // Stages 1 to 6
  // ==========================================================================

  logic [STATES-1:0][1:0] cull;

  always_comb begin
    for (int st = 0; st < STATES; st++) begin
      cull[st] = i_state_table[st].cull;
    end
  end

  logic                      advance;
  logic                      win_valid;
  hy_bin_crd_t               win_bx0;
  hy_bin_crd_t               win_bx1;
  hy_bin_crd_t               win_by0;
  hy_bin_crd_t               win_by1;
  hy_bin_crd_t   [      2:0] win_xs;
  hy_bin_crd_t   [      2:0] win_ys;
  hy_bin_diff_t  [      2:0] win_dx;
  hy_bin_diff_t  [      2:0] win_dy;
  logic                      swap;
  hy_record_t                rec;
  logic                      group;
  logic          [POS_W-1:0] c0;
  logic          [POS_W-1:0] c1;
  logic          [POS_W-1:0] r0;
  logic          [POS_W-1:0] r1;
  logic          [POS_W-1:0] clast;
  logic          [POS_W-1:0] rlast;
  logic          [      2:0] cofs;
  logic          [      2:0] rofs;
  logic          [      1:0] shift;
  hy_bin_diff_t  [      2:0] sdx;
  hy_bin_diff_t  [      2:0] sdy;
  hy_bin_value_t [      2:0] sbase;
  logic          [      7:0] kx;
  logic          [      7:0] ky;
  logic          [      2:0] bias;

  hy_binner_front u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_width    (i_desc.width),
      .i_height   (i_desc.height),
      .i_cull     (cull),
      .i_valid    (i_valid),
      .o_ready    (o_ready),
      .i_rec      (i_rec),
      .o_valid    (o_valid),
      .i_ready    (i_ready),
      .o_advance  (advance),
      .o_busy     (o_busy),
      .o_culled   (o_culled),
      .o_malformed(o_malformed),
      .o_win_valid(win_valid),
      .o_win_bx0  (win_bx0),
      .o_win_bx1  (win_bx1),
      .o_win_by0  (win_by0),
      .o_win_by1  (win_by1),
      .o_win_xs   (win_xs),
      .o_win_ys   (win_ys),
      .o_win_dx   (win_dx),
      .o_win_dy   (win_dy),
      .o_swap     (swap),
      .o_rec      (rec),
      .o_group    (group),
      .o_c0       (c0),
      .o_c1       (c1),
      .o_r0       (r0),
      .o_r1       (r1),
      .o_clast    (clast),
      .o_rlast    (rlast),
      .o_cofs     (cofs),
      .o_rofs     (rofs),
      .o_shift    (shift),
      .o_dx       (sdx),
      .o_dy       (sdy),
      .o_base     (sbase),
      .o_kx       (kx),
      .o_ky       (ky),
      .o_bias     (bias)
  );

  // ==========================================================================
  // Sample window and the parts outside it, stages 2 to 7
  // ==========================================================================

  hy_bin_win_prod_t [2:0] origin_x;
  hy_bin_win_prod_t [2:0] origin_y;
  logic             [3:0] band_pass7;
  logic             [3:0] window_pass7;

  hy_binner_window u_window (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (advance),
      .i_valid    (win_valid),
      .i_px0      (win_bx0[CRD_W-1:8]),
      .i_px1      (win_bx1[CRD_W-1:8]),
      .i_py0      (win_by0[CRD_W-1:8]),
      .i_py1      (win_by1[CRD_W-1:8]),
      .i_xs       (win_xs),
      .i_ys       (win_ys),
      .i_dx       (win_dx),
      .i_dy       (win_dy),
      .i_width    (i_desc.width),
      .i_height   (i_desc.height),
      .o_origin_x (origin_x),
      .o_origin_y (origin_y),
      .i_swap     (swap),
      .i_band_pass(band_pass7),
      .o_pass     (window_pass7)
  );

  hy_binner_band u_band (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (advance),
      .i_valid   (win_valid),
      .i_bx0     (win_bx0),
      .i_bx1     (win_bx1),
      .i_by0     (win_by0),
      .i_by1     (win_by1),
      .i_dx      (win_dx),
      .i_dy      (win_dy),
      .i_width   (i_desc.width),
      .i_height  (i_desc.height),
      .i_origin_x(origin_x),
      .i_origin_y(origin_y),
      .i_swap    (swap),
      .o_pass    (band_pass7)
  );

  // ==========================================================================
  // Stages 7 and 8: steps and descriptor
  // ==========================================================================

  hy_binner_desc u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (advance),
      .i_rec  (rec),
      .i_group(group),
      .i_c0   (c0),
      .i_c1   (c1),
      .i_r0   (r0),
      .i_r1   (r1),
      .i_clast(clast),
      .i_rlast(rlast),
      .i_cofs (cofs),
      .i_rofs (rofs),
      .i_shift(shift),
      .i_dx   (sdx),
      .i_dy   (sdy),
      .i_base (sbase),
      .i_kx   (kx),
      .i_ky   (ky),
      .i_bias (bias),
      .i_pass (window_pass7),
      .i_valid(o_valid),
      .o_desc (o_desc)
  );

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> $stable(
        o_desc
    );
  endproperty
  assert property (p_out_stable);

  property p_range_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_desc.c0 <= o_desc.c1) && (o_desc.r0 <= o_desc.r1)
                  && (o_desc.c1 <= o_desc.clast) && (o_desc.r1 <= o_desc.rlast);
  endproperty
  assert property (p_range_order);
`endif

endmodule
