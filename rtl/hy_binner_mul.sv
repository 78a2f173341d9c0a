// ============================================================================
// hy_binner_mul.sv : two-stage signed multiplier
// ============================================================================

module hy_binner_mul #(
    parameter  int A_W  = 22,
    parameter  int B_W  = 22,
    localparam int LO_W = B_W / 2,
    localparam int HI_W = B_W - LO_W,
    localparam int P_W  = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_en,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  // B is split into a signed upper half and an unsigned lower half, so each
  // partial product fits one stage at the target clock.
  logic signed [A_W+HI_W-1:0] part_hi_r;
  logic signed [  A_W+LO_W:0] part_lo_r;
  logic signed [    HI_W-1:0] b_hi;
  logic signed [      LO_W:0] b_lo;

  assign b_hi = i_b[B_W-1:LO_W];
  assign b_lo = $signed({1'b0, i_b[LO_W-1:0]});

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      part_hi_r <= i_a * b_hi;
      part_lo_r <= i_a * b_lo;
    end
  end

  // --------------------------------------------------------------------------
  // Sum
  // --------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_p <= (P_W'(part_hi_r) <<< LO_W) + P_W'(part_lo_r);
    end
  end

`ifndef SYNTHESIS
  // The split product matches the full one once two operands have passed
  logic signed [P_W-1:0] full1_r;
  logic signed [P_W-1:0] full2_r;
  logic        [    1:0] primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= '0;
    end else if (i_en && primed_r != 2'd2) begin
      primed_r <= primed_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      full1_r <= P_W'(i_a) * P_W'(i_b);
      full2_r <= full1_r;
    end
  end

  property p_product;
    @(posedge i_clk) disable iff (!i_rst_n) (primed_r == 2'd2) |-> (o_p == full2_r);
  endproperty
  assert property (p_product);
`endif

endmodule
