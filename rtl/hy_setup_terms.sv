// ============================================================================
// hy_setup_terms.sv : setup differences, depth normals and gradient saturation
// ============================================================================

module hy_setup_terms
  import hy_pkg::*;
  import hy_setup_pkg::*;
#(
    localparam int DZ_W   = DEPTH_W + 1,
    localparam int N_W    = DZ_W + DIFF_W + 1,
    localparam int NR_P_W = N_W + RECIP_W + 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_en,
    input  hy_setup_carry_t                               i_normal,
    input  hy_setup_carry_t                               i_grad,
    input  logic                                          i_swap,
    input  logic            [            5:0]             i_lead,
    output logic signed     [       DZ_W-1:0]             o_dz1,
    output logic signed     [       DZ_W-1:0]             o_dz2,
    output logic signed     [     DIFF_W-1:0]             o_ndx1,
    output logic signed     [     DIFF_W-1:0]             o_ndy1,
    output logic signed     [     DIFF_W-1:0]             o_ndx2,
    output logic signed     [     DIFF_W-1:0]             o_ndy2,
    input  logic signed     [DZ_W+DIFF_W-1:0]             i_nx_pos,
    input  logic signed     [DZ_W+DIFF_W-1:0]             i_nx_neg,
    input  logic signed     [DZ_W+DIFF_W-1:0]             i_ny_pos,
    input  logic signed     [DZ_W+DIFF_W-1:0]             i_ny_neg,
    output logic signed     [        N_W-1:0]             o_nx,
    output logic signed     [        N_W-1:0]             o_ny,
    input  logic signed     [     NR_P_W-1:0]             i_nxr,
    input  logic signed     [     NR_P_W-1:0]             i_nyr,
    output logic signed     [     GRAD_W-1:0]             o_plane_grad_x,
    output logic signed     [     GRAD_W-1:0]             o_plane_grad_y,
    output logic signed     [     GRAD_W-1:0]             o_grad_x,
    output logic signed     [     GRAD_W-1:0]             o_grad_y,
    output logic signed     [     DIFF_W-1:0]             o_rx0,
    output logic signed     [     DIFF_W-1:0]             o_ry0,
    output logic            [            2:0][DIFF_W-1:0] o_edx,
    output logic            [            2:0][DIFF_W-1:0] o_edy,
    output logic            [            2:0][DIFF_W-1:0] o_erx,
    output logic            [            2:0][DIFF_W-1:0] o_ery
);

  // The normals read the vertices and the edges also the tile
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_carry_t carry_normal;
  hy_setup_carry_t carry_grad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign carry_normal = i_normal;
  assign carry_grad   = i_grad;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic signed [DIFF_W-1:0] vdiff(logic [VTX_W-1:0] b, logic [VTX_W-1:0] a);
    return $signed({1'b0, b}) - $signed({1'b0, a});
  endfunction

  function automatic logic signed [DZ_W-1:0] zdiff(logic [DEPTH_W-1:0] b, logic [DEPTH_W-1:0] a);
    return $signed({1'b0, b}) - $signed({1'b0, a});
  endfunction

  function automatic logic [VTX_W-1:0] tile_origin(logic [TILE_COORD_W-1:0] t);
    return VTX_W'({t, {(TILE_LOG2 + COORD_FRAC) {1'b0}}});
  endfunction

  // ==========================================================================
  // Depth normals
  // ==========================================================================

  logic signed [  DZ_W-1:0] dz1_r;
  logic signed [  DZ_W-1:0] dz2_r;
  logic signed [DIFF_W-1:0] ndx1_r;
  logic signed [DIFF_W-1:0] ndy1_r;
  logic signed [DIFF_W-1:0] ndx2_r;
  logic signed [DIFF_W-1:0] ndy2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dz1_r  <= zdiff(carry_normal.z[1], carry_normal.z[0]);
      dz2_r  <= zdiff(carry_normal.z[2], carry_normal.z[0]);
      ndx1_r <= vdiff(carry_normal.x[1], carry_normal.x[0]);
      ndy1_r <= vdiff(carry_normal.y[1], carry_normal.y[0]);
      ndx2_r <= vdiff(carry_normal.x[2], carry_normal.x[0]);
      ndy2_r <= vdiff(carry_normal.y[2], carry_normal.y[0]);
    end
  end

  assign o_dz1  = dz1_r;
  assign o_dz2  = dz2_r;
  assign o_ndx1 = ndx1_r;
  assign o_ndy1 = ndy1_r;
  assign o_ndx2 = ndx2_r;
  assign o_ndy2 = ndy2_r;

  // Swapping v1 and v2 negates both normals
  logic signed [N_W-1:0] nx_r;
  logic signed [N_W-1:0] ny_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      nx_r <= i_swap ? N_W'(i_nx_neg) - N_W'(i_nx_pos) : N_W'(i_nx_pos) - N_W'(i_nx_neg);
      ny_r <= i_swap ? N_W'(i_ny_neg) - N_W'(i_ny_pos) : N_W'(i_ny_pos) - N_W'(i_ny_neg);
    end
  end

  assign o_nx = nx_r;
  assign o_ny = ny_r;

  // ==========================================================================
  // Gradients
  // ==========================================================================

  localparam logic signed [GRAD_W-1:0] GRAD_MAX = GRAD_W'((64'sd1 <<< (GRAD_W - 1)) - 1);

  function automatic logic signed [GRAD_W-1:0] grad_sat(logic signed [NR_P_W-1:0] prod,
                                                        logic [5:0] shift);
    logic signed [NR_P_W-1:0] scaled;
    scaled = prod >>> (shift + 6'd8);
    if (scaled > NR_P_W'(GRAD_MAX)) begin
      return GRAD_MAX;
    end else if (scaled < -NR_P_W'(GRAD_MAX)) begin
      return -GRAD_MAX;
    end
    return scaled[GRAD_W-1:0];
  endfunction

  logic signed [GRAD_W-1:0] grad_x_r[STAGES];
  logic signed [GRAD_W-1:0] grad_y_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      grad_x_r[ST_GRAD] <= grad_sat(i_nxr, i_lead);
      grad_y_r[ST_GRAD] <= grad_sat(i_nyr, i_lead);
      for (int s = ST_GRAD + 1; s < STAGES; s++) begin
        grad_x_r[s] <= grad_x_r[s-1];
        grad_y_r[s] <= grad_y_r[s-1];
      end
    end
  end

  assign o_plane_grad_x = grad_x_r[ST_GRAD];
  assign o_plane_grad_y = grad_y_r[ST_GRAD];
  assign o_grad_x       = grad_x_r[ST_GPROD];
  assign o_grad_y       = grad_y_r[ST_GPROD];

  // ==========================================================================
  // Plane at the tile origin
  // ==========================================================================

  logic signed [DIFF_W-1:0] rx0_r;
  logic signed [DIFF_W-1:0] ry0_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rx0_r <= vdiff(tile_origin(carry_grad.info.tile.x), carry_grad.x[0]);
      ry0_r <= vdiff(tile_origin(carry_grad.info.tile.y), carry_grad.y[0]);
    end
  end

  assign o_rx0 = rx0_r;
  assign o_ry0 = ry0_r;

  // ==========================================================================
  // Edges at the tile origin
  // ==========================================================================

  // The edges start in the stage of the gradients
  logic signed [DIFF_W-1:0] edx_r[3];
  logic signed [DIFF_W-1:0] edy_r[3];
  logic signed [DIFF_W-1:0] erx_r[3];
  logic signed [DIFF_W-1:0] ery_r[3];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int k = 0; k < 3; k++) begin
        edx_r[k] <= vdiff(carry_grad.x[(k+1)%3], carry_grad.x[k]);
        edy_r[k] <= vdiff(carry_grad.y[(k+1)%3], carry_grad.y[k]);
        erx_r[k] <= vdiff(tile_origin(carry_grad.info.tile.x), carry_grad.x[k]);
        ery_r[k] <= vdiff(tile_origin(carry_grad.info.tile.y), carry_grad.y[k]);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      o_edx[k] = edx_r[k];
      o_edy[k] = edy_r[k];
      o_erx[k] = erx_r[k];
      o_ery[k] = ery_r[k];
    end
  end

endmodule
