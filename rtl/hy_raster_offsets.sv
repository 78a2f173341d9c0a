// ============================================================================
// hy_raster_offsets.sv : sample offsets from the quad corner
// ============================================================================

module hy_raster_offsets
  import hy_pkg::*;
#(
    parameter int IN_W  = 26,
    parameter int OUT_W = 33
) (
    input  logic signed [ IN_W-1:0] i_slope_x,
    input  logic signed [ IN_W-1:0] i_slope_y,
    output logic signed [OUT_W-1:0] o_offset [4][SAMPLES]
);

  // Slope times the position of sample s of pixel p, in sixteenths of a
  // pixel. The sample terms are shared by the four pixels.
  logic signed [OUT_W-1:0] slope_x;
  logic signed [OUT_W-1:0] slope_y;
  logic signed [OUT_W-1:0] pixel   [4];

  assign slope_x  = OUT_W'(i_slope_x);
  assign slope_y  = OUT_W'(i_slope_y);
  assign pixel[0] = '0;
  assign pixel[1] = slope_x <<< 4;
  assign pixel[2] = slope_y <<< 4;
  assign pixel[3] = (slope_x + slope_y) <<< 4;

  always_comb begin
    for (int s = 0; s < SAMPLES; s++) begin
      logic signed [OUT_W-1:0] sample;
      sample = slope_x * $signed(OUT_W'(SAMPLE_X[s])) + slope_y * $signed(OUT_W'(SAMPLE_Y[s]));
      for (int p = 0; p < 4; p++) begin
        o_offset[p][s] = sample + pixel[p];
      end
    end
  end

endmodule
