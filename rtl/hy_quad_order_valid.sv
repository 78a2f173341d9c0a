// ============================================================================
// hy_quad_order_valid.sv : scoreboard valid bit per pixel
// ============================================================================

module hy_quad_order_valid
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registered quads, read in the link stage and set at its end
    input  logic [LANES-1:0]                 i_set_valid,
    input  logic [LANES-1:0][ RAM_BUF_W-1:0] i_reg_ram,
    input  logic [LANES-1:0][QUAD_IDX_W-1:0] i_reg_quad,
    input  logic [LANES-1:0][           3:0] i_set_pixels,
    output logic [LANES-1:0][           3:0] o_read_pixels,

    // Retiring quads, pixels with no successor
    input logic [LANES-1:0]                 i_clear_valid,
    input logic [LANES-1:0][ RAM_BUF_W-1:0] i_clear_ram,
    input logic [LANES-1:0][QUAD_IDX_W-1:0] i_clear_quad,
    input logic [LANES-1:0][           3:0] i_clear_pixels
);

  logic [TILE_RAMS-1:0][QUADS_PER_TILE-1:0][3:0] valid_r;
  logic [TILE_RAMS-1:0][QUADS_PER_TILE-1:0][3:0] valid_nxt;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_read_pixels[l] = valid_r[i_reg_ram[l]][i_reg_quad[l]];
    end
  end

  // Retirement clears first and registration sets after it, so a pixel
  // that registers in the clock its predecessor retires stays valid.
  always_comb begin
    valid_nxt = valid_r;
    for (int r = 0; r < LANES; r++) begin
      if (i_clear_valid[r]) begin
        for (int p = 0; p < 4; p++) begin
          if (i_clear_pixels[r][p]) begin
            valid_nxt[i_clear_ram[r]][i_clear_quad[r]][p] = 1'b0;
          end
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (i_set_valid[l]) begin
        for (int p = 0; p < 4; p++) begin
          if (i_set_pixels[l][p]) begin
            valid_nxt[i_reg_ram[l]][i_reg_quad[l]][p] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A retirement clears only pixels that are still valid
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int r = 0; r < LANES; r++) begin
        if (i_clear_valid[r]) begin
          assert ((valid_r[i_clear_ram[r]][i_clear_quad[r]] & i_clear_pixels[r]) == i_clear_pixels[r])
          else $error("hy_quad_order_valid: clear of a pixel that is not valid");
        end
      end
    end
  end
`endif

endmodule
