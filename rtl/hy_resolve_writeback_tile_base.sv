// ============================================================================
// hy_resolve_writeback_tile_base.sv : per-tile surface addresses
// ============================================================================

// The row and tile index products are formed by shift and add over the eight
// bits of the tile row, so the result is ready ten clocks after the start.
module hy_resolve_writeback_tile_base
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  wb_surface_t               i_surface,
    input  logic                      i_start,
    input  hy_tile_t                  i_tile,
    output logic                      o_done,
    output logic        [ AXI_AW-1:0] o_color_addr,
    output logic        [ AXI_AW-1:0] o_ds_addr,
    output logic        [ AXI_AW-1:0] o_spill_addr,
    output logic        [LIMIT_W-1:0] o_limit_x,
    output logic        [LIMIT_W-1:0] o_limit_y
);

  localparam int IDX_W = 2 * TILE_COORD_W + 1;
  localparam int STEP_W = 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_MUL,
    ST_SUM,
    ST_ADDR
  } state_e;

  state_e                      state_r;
  logic     [      STEP_W-1:0] step_r;
  hy_tile_t                    tile_r;
  logic     [TILE_COORD_W-1:0] mult_r;
  logic     [      AXI_AW-1:0] stride_r;
  logic     [       IDX_W-1:0] tiles_x_r;
  logic     [      AXI_AW-1:0] row_acc_r;
  logic     [       IDX_W-1:0] idx_acc_r;
  logic     [       IDX_W-1:0] tiles_x;

  assign tiles_x = (IDX_W'(i_surface.width) + IDX_W'(TILE_PX - 1)) >> TILE_LOG2;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_MUL;
            step_r  <= '0;
          end
        end
        ST_MUL: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(TILE_COORD_W - 1)) begin
            state_r <= ST_SUM;
          end
        end
        ST_SUM: begin
          state_r <= ST_ADDR;
        end
        default: begin
          state_r <= ST_IDLE;
          o_done  <= 1'b1;
        end
      endcase
    end
  end

  // ==========================================================================
  // Products
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      tile_r    <= i_tile;
      mult_r    <= i_tile.y;
      stride_r  <= AXI_AW'(i_surface.color_stride);
      tiles_x_r <= tiles_x;
      row_acc_r <= '0;
      idx_acc_r <= '0;
    end else if (state_r == ST_MUL) begin
      if (mult_r[0]) begin
        row_acc_r <= row_acc_r + stride_r;
        idx_acc_r <= idx_acc_r + tiles_x_r;
      end
      mult_r    <= mult_r >> 1;
      stride_r  <= stride_r << 1;
      tiles_x_r <= tiles_x_r << 1;
    end
  end

  // ==========================================================================
  // Addresses and limits
  // ==========================================================================

  function automatic logic [LIMIT_W-1:0] limit(logic [RT_DIM_W-1:0] size,
                                               logic [TILE_COORD_W-1:0] coord);
    logic [RT_DIM_W:0] origin;
    logic [RT_DIM_W:0] left;
    origin = (RT_DIM_W + 1)'(coord) << TILE_LOG2;
    left   = {1'b0, size} - origin;
    if ({1'b0, size} <= origin) begin
      return '0;
    end
    return (left >= (RT_DIM_W + 1)'(TILE_PX)) ? LIMIT_W'(TILE_PX) : LIMIT_W'(left);
  endfunction

  logic [IDX_W-1:0] tile_index_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM) begin
      o_color_addr <= i_surface.color_base + (row_acc_r << TILE_LOG2);
      tile_index_r <= idx_acc_r + IDX_W'(tile_r.x);
      o_limit_x    <= limit(i_surface.width, tile_r.x);
      o_limit_y    <= limit(i_surface.height, tile_r.y);
    end else if (state_r == ST_ADDR) begin
      o_color_addr <= o_color_addr + (AXI_AW'(tile_r.x) << (TILE_LOG2 + 2));
      o_ds_addr    <= i_surface.ds_base + (AXI_AW'(tile_index_r) << TILE_BYTES_LOG2);
      o_spill_addr <= i_surface.spill_base + (AXI_AW'(tile_index_r) << TILE_BYTES_LOG2);
    end
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE;
  endproperty
  assert property (p_start_idle);
`endif

endmodule
