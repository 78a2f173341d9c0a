// ============================================================================
// hy_setup_recip.sv : reciprocal of the doubled triangle area
// ============================================================================

module hy_setup_recip
  import hy_pkg::*;
  import hy_setup_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_en,
    input  logic [        2:0][VTX_W-1:0] i_x,
    input  logic [        2:0][VTX_W-1:0] i_y,
    output logic                          o_swap,
    output logic                          o_zero,
    output logic [        5:0]            o_lead,
    output logic [RECIP_W-1:0]            o_recip
);

  localparam int AREA_W = 2 * DIFF_W + 1;
  localparam int MR_W = 25;

  // Outputs belong to the item in stage ST_ABS (o_swap, o_zero), ST_NORM
  // (o_lead) and ST_R2 (o_recip) of the setup stage plan
  logic [23:0] mant_r  [STAGES];
  logic [23:0] recip0_r[STAGES];
  logic [23:0] recip1_r[STAGES];

  function automatic logic signed [DIFF_W-1:0] vdiff(logic [VTX_W-1:0] b, logic [VTX_W-1:0] a);
    return $signed({1'b0, b}) - $signed({1'b0, a});
  endfunction

  // ==========================================================================
  // Area
  // ==========================================================================

  logic signed [DIFF_W-1:0] dx1_r;
  logic signed [DIFF_W-1:0] dy1_r;
  logic signed [DIFF_W-1:0] dx2_r;
  logic signed [DIFF_W-1:0] dy2_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dx1_r <= vdiff(i_x[1], i_x[0]);
      dy1_r <= vdiff(i_y[1], i_y[0]);
      dx2_r <= vdiff(i_x[2], i_x[0]);
      dy2_r <= vdiff(i_y[2], i_y[0]);
    end
  end

  logic signed [2*DIFF_W-1:0] area_pos;
  logic signed [2*DIFF_W-1:0] area_neg;

  hy_setup_mul #(
      .A_W(DIFF_W),
      .B_W(DIFF_W)
  ) u_mul_area_pos (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (dx1_r),
      .i_b  (dy2_r),
      .o_p  (area_pos)
  );

  hy_setup_mul #(
      .A_W(DIFF_W),
      .B_W(DIFF_W)
  ) u_mul_area_neg (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (dx2_r),
      .i_b  (dy1_r),
      .o_p  (area_neg)
  );

  // Both differences are formed so the sign picks one without a negate
  logic signed [AREA_W-1:0] area_fwd;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [AREA_W-1:0] area_rev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [AREA_W-2:0] area_abs_r;

  assign area_fwd = AREA_W'(area_pos) - AREA_W'(area_neg);
  assign area_rev = AREA_W'(area_neg) - AREA_W'(area_pos);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      area_abs_r <= area_fwd[AREA_W-1] ? area_rev[AREA_W-2:0] : area_fwd[AREA_W-2:0];
      o_swap     <= area_fwd[AREA_W-1];
      o_zero     <= (area_fwd == '0);
    end
  end

  // ==========================================================================
  // Seed
  // ==========================================================================

  logic [       5:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AREA_W-2:0] area_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      23:0] mant;
  logic [      23:0] seed;

  always_comb begin
    lead = '0;
    for (int b = 0; b < AREA_W - 1; b++) begin
      if (area_abs_r[b]) begin
        lead = 6'(b);
      end
    end
  end

  assign area_norm = area_abs_r << (6'(AREA_W - 2) - lead);
  assign mant      = area_norm[AREA_W-2-:24];

  hy_setup_seed u_seed (
      .i_index(mant[22:17]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_lead            <= lead;
      mant_r[ST_NORM]   <= mant;
      recip0_r[ST_NORM] <= seed;
      for (int s = ST_NORM + 1; s <= ST_R1; s++) begin
        mant_r[s] <= mant_r[s-1];
      end
      for (int s = ST_NORM + 1; s <= ST_RT1; s++) begin
        recip0_r[s] <= recip0_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Newton-Raphson steps
  // ==========================================================================

  // Each step is T = (M*R) >> 23, then R = (R*2^25 - R*T) >> 24. T can
  // pass 2^24 slightly, so it is carried as a 26-bit signed operand.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*MR_W-1:0] mr1;
  logic signed [2*MR_W-1:0] mr2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  2*MR_W:0] rt1;
  logic signed [  2*MR_W:0] rt2;
  logic signed [    MR_W:0] t1;
  logic signed [    MR_W:0] t2;

  hy_setup_mul #(
      .A_W(MR_W),
      .B_W(MR_W)
  ) u_mul_mr1 (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, mant_r[ST_NORM]})),
      .i_b  ($signed({1'b0, recip0_r[ST_NORM]})),
      .o_p  (mr1)
  );

  assign t1 = $signed({1'b0, mr1[23+:MR_W]});

  hy_setup_mul #(
      .A_W(MR_W),
      .B_W(MR_W + 1)
  ) u_mul_rt1 (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, recip0_r[ST_T1]})),
      .i_b  (t1),
      .o_p  (rt1)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RECIP_W:0] nr_update(logic [23:0] r, logic signed [2*MR_W:0] rt);
    logic signed [2*MR_W+1:0] scaled;
    scaled = $signed({2'b0, r, 25'b0}) - (2 * MR_W + 2)'(rt);
    return scaled[24+:RECIP_W+1];
  endfunction

  logic [RECIP_W:0] recip1_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIP_W:0] recip2_full;

  assign recip1_full = nr_update(recip0_r[ST_RT1], rt1);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      recip1_r[ST_R1] <= recip1_full[23:0];
      for (int s = ST_R1 + 1; s <= ST_RT2; s++) begin
        recip1_r[s] <= recip1_r[s-1];
      end
    end
  end

  hy_setup_mul #(
      .A_W(MR_W),
      .B_W(MR_W)
  ) u_mul_mr2 (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, mant_r[ST_R1]})),
      .i_b  ($signed({1'b0, recip1_r[ST_R1]})),
      .o_p  (mr2)
  );

  assign t2 = $signed({1'b0, mr2[23+:MR_W]});

  hy_setup_mul #(
      .A_W(MR_W),
      .B_W(MR_W + 1)
  ) u_mul_rt2 (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, recip1_r[ST_T2]})),
      .i_b  (t2),
      .o_p  (rt2)
  );

  assign recip2_full = nr_update(recip1_r[ST_RT2], rt2);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_recip <= (recip2_full > (RECIP_W + 1)'(1 << 24)) ? RECIP_W'(1 << 24)
                                                         : recip2_full[RECIP_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The stage plan leaves three stages per multiply
  initial begin
    assert (ST_NORM == ST_ABS + 1 && ST_T1 == ST_NORM + 3 && ST_RT1 == ST_T1 + 3 &&
            ST_R1 == ST_RT1 + 1 && ST_T2 == ST_R1 + 3 && ST_RT2 == ST_T2 + 3 &&
            ST_R2 == ST_RT2 + 1 && ST_ABS == ST_DIFF + 4)
    else $fatal(1, "hy_setup_recip: stage plan does not match the multiplier latency");
  end

  property p_lead_is_top_bit;
    @(posedge i_clk) (area_abs_r != '0) |-> (area_abs_r >> lead) == 1;
  endproperty
  assert property (p_lead_is_top_bit);
`endif

endmodule
