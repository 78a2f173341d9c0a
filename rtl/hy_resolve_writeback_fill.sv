// ============================================================================
// hy_resolve_writeback_fill.sv : clear color and depth writes of empty tiles
// ============================================================================

module hy_resolve_writeback_fill
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input hy_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic           i_clear_valid,
    output logic           o_clear_ready,
    input  hy_clear_tile_t i_clear,

    output logic    o_seg_valid,
    input  logic    i_seg_ready,
    output wb_seg_t o_seg,
    output logic    o_idle
);

  localparam int FILL_DS_N = TILE_BEATS / MAX_BEATS;
  localparam int FILL_DS_W = $clog2(FILL_DS_N + 1);

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_SETUP,
    FILL_COLOR,
    FILL_DS,
    FILL_MARK
  } fill_state_e;

  // ==========================================================================
  // Job and tile addresses
  // ==========================================================================

  fill_state_e                 state_r;
  hy_tile_t                    tile_r;
  logic                        store_ds_r;
  logic                        job;
  logic                        base_done;
  logic        [   AXI_AW-1:0] color_tile;
  logic        [   AXI_AW-1:0] ds_tile;
  logic        [  LIMIT_W-1:0] limit_y;
  logic        [   AXI_AW-1:0] addr_r;
  logic        [  TILE_LOG2:0] row_r;
  logic        [FILL_DS_W-1:0] ds_r;
  logic                        seg_fire;

  assign o_clear_ready = (state_r == FILL_IDLE);
  assign job           = i_clear_valid && o_clear_ready;

  always_ff @(posedge i_clk) begin
    if (job) begin
      tile_r     <= i_clear.tile;
      store_ds_r <= i_clear.store_ds;
    end
  end

  hy_resolve_writeback_tile_base u_tile_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_surface   (surface_fields(i_desc)),
      .i_start     (job),
      .i_tile      (i_clear.tile),
      .o_done      (base_done),
      .o_color_addr(color_tile),
      .o_ds_addr   (ds_tile),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_spill_addr(),
      .o_limit_x   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_limit_y   (limit_y)
  );

  // ==========================================================================
  // Segments
  // ==========================================================================

  always_comb begin
    o_seg       = '0;
    o_seg_valid = 1'b0;
    case (state_r)
      FILL_COLOR: begin
        o_seg_valid          = (LIMIT_W'(row_r) < limit_y);
        o_seg.addr           = addr_r;
        o_seg.burst.src      = SRC_FILL_COLOR;
        o_seg.burst.to_color = 1'b1;
        o_seg.burst.beats    = BEATS_W'(FILL_BEATS);
        o_seg.burst.x0       = RT_DIM_W'({tile_r.x, TILE_LOG2'(0)});
        o_seg.burst.y        = RT_DIM_W'({tile_r.y, TILE_LOG2'(0)}) + RT_DIM_W'(row_r);
      end
      FILL_DS: begin
        o_seg_valid       = (ds_r != FILL_DS_W'(FILL_DS_N));
        o_seg.addr        = addr_r;
        o_seg.burst.src   = SRC_FILL_DS;
        o_seg.burst.beats = BEATS_W'(MAX_BEATS);
      end
      FILL_MARK: begin
        o_seg_valid        = 1'b1;
        o_seg.burst.marker = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign seg_fire = o_seg_valid && i_seg_ready;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FILL_IDLE;
      row_r   <= '0;
      ds_r    <= '0;
    end else begin
      case (state_r)
        FILL_IDLE: begin
          if (job) begin
            state_r <= FILL_SETUP;
          end
        end
        FILL_SETUP: begin
          row_r <= '0;
          ds_r  <= '0;
          if (base_done) begin
            state_r <= FILL_COLOR;
          end
        end
        FILL_COLOR: begin
          if (seg_fire) begin
            row_r <= row_r + 1'b1;
          end else if (!o_seg_valid) begin
            state_r <= store_ds_r ? FILL_DS : FILL_MARK;
          end
        end
        FILL_DS: begin
          if (seg_fire) begin
            ds_r <= ds_r + 1'b1;
          end else if (!o_seg_valid) begin
            state_r <= FILL_MARK;
          end
        end
        default: begin
          if (seg_fire) begin
            state_r <= FILL_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FILL_SETUP) begin
      addr_r <= color_tile;
    end else if (state_r == FILL_COLOR) begin
      if (seg_fire) begin
        addr_r <= addr_r + AXI_AW'(i_desc.color_stride);
      end else if (!o_seg_valid) begin
        addr_r <= ds_tile;
      end
    end else if (state_r == FILL_DS && seg_fire) begin
      addr_r <= addr_r + AXI_AW'(MAX_BEATS * BEAT_BYTES);
    end
  end

  assign o_idle = (state_r == FILL_IDLE);

`ifndef SYNTHESIS
  property p_clear_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid && !o_clear_ready) |=> i_clear_valid && (i_clear == $past(
        i_clear
    ));
  endproperty
  assert property (p_clear_hold);

  property p_seg_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_seg_valid && !i_seg_ready) |=> o_seg_valid && (o_seg == $past(
        o_seg
    ));
  endproperty
  assert property (p_seg_hold);
`endif

endmodule
