// ============================================================================
// hy_setup.sv : triangle setup per tile work item
// ============================================================================

module hy_setup
  import hy_pkg::*;
  import hy_setup_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Setup reads only the render target size, and culling was done by the
    // binner, so most of the frame state is left unread here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_desc_t                i_desc,
    input  hy_state_table_t         i_state_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_work_valid,
    output logic                    o_work_ready,
    input  hy_work_t                i_work,
    output logic                    o_setup_valid,
    input  logic                    i_setup_ready,
    output hy_setup_pkg::hy_setup_t o_setup
);

  localparam int DZ_W = DEPTH_W + 1;
  localparam int N_W = DZ_W + DIFF_W + 1;
  localparam int NR_P_W = N_W + RECIP_W + 1;

  // ==========================================================================
  // Carried item and pipeline flags
  // ==========================================================================

  logic            adv;
  logic            skid_valid;
  logic            out_valid;
  hy_setup_carry_t carry_in;
  // Each stage reads only part of its tap
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_carry_t carry_diff;
  hy_setup_carry_t carry_normal;
  hy_setup_carry_t carry_grad;
  hy_setup_carry_t carry_box;
  hy_setup_carry_t carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    carry_in.kind_end   = i_work.kind_end;
    carry_in.tile_first = i_work.tile_first;
    carry_in.info       = i_work.info;
    carry_in.state      = i_work.rec.triangle.state_id[STATE_IDX_W-1:0];
    carry_in.rec_off    = i_work.rec_off;
    for (int v = 0; v < 3; v++) begin
      carry_in.x[v] = i_work.rec.triangle.v[v].x[VTX_W-1:0];
      carry_in.y[v] = i_work.rec.triangle.v[v].y[VTX_W-1:0];
      carry_in.z[v] = i_work.rec.triangle.v[v].z;
    end
  end

  hy_setup_carry u_carry (
      .i_clk   (i_clk),
      .i_en    (adv),
      .i_carry (carry_in),
      .o_diff  (carry_diff),
      .o_normal(carry_normal),
      .o_grad  (carry_grad),
      .o_box   (carry_box),
      .o_out   (carry_out)
  );

  logic               area_swap;
  logic               area_zero;
  logic [        5:0] area_lead;
  logic [RECIP_W-1:0] recip2_r;
  logic               normal_swap;
  logic [        5:0] grad_lead;
  logic               box_swap;
  logic               out_swap;
  logic               out_zero;

  hy_setup_flags u_flags (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_work_valid (i_work_valid),
      .o_work_ready (o_work_ready),
      .i_skid_valid (skid_valid),
      .o_adv        (adv),
      .i_area_swap  (area_swap),
      .i_area_zero  (area_zero),
      .i_area_lead  (area_lead),
      .i_recip      (recip2_r),
      .o_normal_swap(normal_swap),
      .o_grad_lead  (grad_lead),
      .o_box_swap   (box_swap),
      .o_swap       (out_swap),
      .o_zero       (out_zero),
      .o_valid      (out_valid)
  );

  // ==========================================================================
  // Area reciprocal
  // ==========================================================================

  hy_setup_recip u_recip (
      .i_clk  (i_clk),
      .i_en   (adv),
      .i_x    (carry_diff.x),
      .i_y    (carry_diff.y),
      .o_swap (area_swap),
      .o_zero (area_zero),
      .o_lead (area_lead),
      .o_recip(recip2_r)
  );

  // ==========================================================================
  // Differences, normals and gradient saturation
  // ==========================================================================

  logic signed [       DZ_W-1:0]             dz1;
  logic signed [       DZ_W-1:0]             dz2;
  logic signed [     DIFF_W-1:0]             ndx1;
  logic signed [     DIFF_W-1:0]             ndy1;
  logic signed [     DIFF_W-1:0]             ndx2;
  logic signed [     DIFF_W-1:0]             ndy2;
  logic signed [DZ_W+DIFF_W-1:0]             nx_pos;
  logic signed [DZ_W+DIFF_W-1:0]             nx_neg;
  logic signed [DZ_W+DIFF_W-1:0]             ny_pos;
  logic signed [DZ_W+DIFF_W-1:0]             ny_neg;
  logic signed [        N_W-1:0]             nx;
  logic signed [        N_W-1:0]             ny;
  logic signed [     NR_P_W-1:0]             nxr;
  logic signed [     NR_P_W-1:0]             nyr;
  logic signed [     GRAD_W-1:0]             plane_grad_x;
  logic signed [     GRAD_W-1:0]             plane_grad_y;
  logic signed [     GRAD_W-1:0]             grad_x;
  logic signed [     GRAD_W-1:0]             grad_y;
  logic signed [     DIFF_W-1:0]             rx0;
  logic signed [     DIFF_W-1:0]             ry0;
  logic        [            2:0][DIFF_W-1:0] edx;
  logic        [            2:0][DIFF_W-1:0] edy;
  logic        [            2:0][DIFF_W-1:0] erx;
  logic        [            2:0][DIFF_W-1:0] ery;

  hy_setup_terms u_terms (
      .i_clk         (i_clk),
      .i_en          (adv),
      .i_normal      (carry_normal),
      .i_grad        (carry_grad),
      .i_swap        (normal_swap),
      .i_lead        (grad_lead),
      .o_dz1         (dz1),
      .o_dz2         (dz2),
      .o_ndx1        (ndx1),
      .o_ndy1        (ndy1),
      .o_ndx2        (ndx2),
      .o_ndy2        (ndy2),
      .i_nx_pos      (nx_pos),
      .i_nx_neg      (nx_neg),
      .i_ny_pos      (ny_pos),
      .i_ny_neg      (ny_neg),
      .o_nx          (nx),
      .o_ny          (ny),
      .i_nxr         (nxr),
      .i_nyr         (nyr),
      .o_plane_grad_x(plane_grad_x),
      .o_plane_grad_y(plane_grad_y),
      .o_grad_x      (grad_x),
      .o_grad_y      (grad_y),
      .o_rx0         (rx0),
      .o_ry0         (ry0),
      .o_edx         (edx),
      .o_edy         (edy),
      .o_erx         (erx),
      .o_ery         (ery)
  );

  // ==========================================================================
  // Depth normal multipliers
  // ==========================================================================

  hy_setup_mul #(
      .A_W(DZ_W),
      .B_W(DIFF_W)
  ) u_mul_nx_pos (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (dz1),
      .i_b  (ndy2),
      .o_p  (nx_pos)
  );

  hy_setup_mul #(
      .A_W(DZ_W),
      .B_W(DIFF_W)
  ) u_mul_nx_neg (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (dz2),
      .i_b  (ndy1),
      .o_p  (nx_neg)
  );

  hy_setup_mul #(
      .A_W(DZ_W),
      .B_W(DIFF_W)
  ) u_mul_ny_pos (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (dz2),
      .i_b  (ndx1),
      .o_p  (ny_pos)
  );

  hy_setup_mul #(
      .A_W(DZ_W),
      .B_W(DIFF_W)
  ) u_mul_ny_neg (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (dz1),
      .i_b  (ndx2),
      .o_p  (ny_neg)
  );

  // ==========================================================================
  // Gradient multipliers
  // ==========================================================================

  hy_setup_mul #(
      .A_W(N_W),
      .B_W(RECIP_W + 1)
  ) u_mul_gx (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (nx),
      .i_b  ($signed({1'b0, recip2_r})),
      .o_p  (nxr)
  );

  hy_setup_mul #(
      .A_W(N_W),
      .B_W(RECIP_W + 1)
  ) u_mul_gy (
      .i_clk(i_clk),
      .i_en (adv),
      .i_a  (ny),
      .i_b  ($signed({1'b0, recip2_r})),
      .o_p  (nyr)
  );

  // ==========================================================================
  // Edge multipliers
  // ==========================================================================

  logic [2:0][2*DIFF_W-1:0] edge_a;
  logic [2:0][2*DIFF_W-1:0] edge_b;

  for (genvar k = 0; k < 3; k++) begin : g_edge_mul
    hy_setup_mul #(
        .A_W(DIFF_W),
        .B_W(DIFF_W)
    ) u_mul_ea (
        .i_clk(i_clk),
        .i_en (adv),
        .i_a  (edx[k]),
        .i_b  (ery[k]),
        .o_p  (edge_a[k])
    );

    hy_setup_mul #(
        .A_W(DIFF_W),
        .B_W(DIFF_W)
    ) u_mul_eb (
        .i_clk(i_clk),
        .i_en (adv),
        .i_a  (edy[k]),
        .i_b  (erx[k]),
        .o_p  (edge_b[k])
    );
  end

  // ==========================================================================
  // Plane, steps, box clip, output and skid
  // ==========================================================================

  hy_setup_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (adv),
      .i_width       (i_desc.width),
      .i_height      (i_desc.height),
      .i_box_carry   (carry_box),
      .i_carry       (carry_out),
      .i_box_swap    (box_swap),
      .i_swap        (out_swap),
      .i_plane_grad_x(plane_grad_x),
      .i_plane_grad_y(plane_grad_y),
      .i_rx0         (rx0),
      .i_ry0         (ry0),
      .i_zero        (out_zero),
      .i_edge_a      (edge_a),
      .i_edge_b      (edge_b),
      .i_grad_x      (grad_x),
      .i_grad_y      (grad_y),
      .i_valid       (out_valid),
      .o_skid_valid  (skid_valid),
      .o_setup_valid (o_setup_valid),
      .i_setup_ready (i_setup_ready),
      .o_setup       (o_setup)
  );

endmodule
