// ============================================================================
// hy_resolve_writeback_reload.sv : reload of spilled tiles
// ============================================================================

// The tile's depth-stencil words are read first, then its color words. Beats
// come back in request order on the one ID, so a running quad count tells
// where each beat belongs. A beat with an error response is replaced by the
// clear value of its surface.
module hy_resolve_writeback_reload
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_desc_t      i_desc,
    input  logic          i_tile_start_valid,
    input  hy_tile_info_t i_tile_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_reload_done,

    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output hy_axi_a_t o_ar,
    input  logic      i_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_axi_r_t i_r,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        o_col_wr_valid,
    input  logic        i_col_wr_ready,
    output hy_tm_addr_t o_col_wr_addr,
    output hy_tm_data_t o_col_wr_data,
    output logic        o_ds_wr_valid,
    input  logic        i_ds_wr_ready,
    output hy_tm_addr_t o_ds_wr_addr,
    output hy_tm_data_t o_ds_wr_data,

    output logic o_err,
    output logic o_idle
);

  // Reads of two beats each into 64 beats of data space, so that a reload
  // keeps up to 32 reads in flight, as many as the tile scheduler tracks,
  // and the two fill the master's 64 reads when memory answers late.
  localparam int RD_BEATS = 2;
  localparam int RBUF = 64;
  localparam int RBUF_W = $clog2(RBUF + 1);
  localparam int ALL_BEATS = 2 * TILE_BEATS;
  localparam int ALL_W = $clog2(ALL_BEATS + 1);
  localparam int QCOUNT_W = QUAD_IDX_W + 2;
  localparam int QBEAT_W = (QUAD_BEATS > 1) ? $clog2(QUAD_BEATS) : 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN
  } state_e;

  // ==========================================================================
  // Request queue and tile addresses
  // ==========================================================================

  logic                                    req_valid;
  logic                                    req_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  hy_tile_info_t                           req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [$clog2(TILE_BUFS+1)-1:0] req_count;

  hy_fifo #(
      .WIDTH($bits(hy_tile_info_t)),
      .DEPTH(TILE_BUFS)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tile_start_valid && i_tile_start.op.reload),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (i_tile_start),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req),
      .o_count(req_count)
  );

  state_e              state_r;
  logic                base_done;
  logic   [AXI_AW-1:0] ds_addr;
  logic   [AXI_AW-1:0] spill_addr;
  logic   [ BUF_W-1:0] buf_r;
  logic                all_written;

  assign req_pop = (state_r == ST_IDLE) && req_valid;

  hy_resolve_writeback_tile_base u_tile_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_surface   (surface_fields(i_desc)),
      .i_start     (req_pop),
      .i_tile      (req.tile),
      .o_done      (base_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_color_addr(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_ds_addr   (ds_addr),
      .o_spill_addr(spill_addr),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_limit_x   (),
      .o_limit_y   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      o_reload_done <= 1'b0;
    end else begin
      o_reload_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (req_valid) begin
            state_r <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (base_done) begin
            state_r <= ST_RUN;
          end
        end
        default: begin
          if (all_written) begin
            state_r       <= ST_IDLE;
            o_reload_done <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_pop) begin
      buf_r <= req.buf_id;
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  logic [  ALL_W-1:0] beats_left_r;
  logic [ AXI_AW-1:0] rd_addr_r;
  logic [ RBUF_W-1:0] reserved_r;
  logic [       12:0] room_4k;
  logic [  ALL_W-1:0] to_surface_end;
  logic [BEATS_W-1:0] burst_beats;
  logic               ar_valid_r;
  logic               ar_load;
  logic               ar_fire;
  logic               rbuf_pop;

  assign room_4k = beats_to_4k(rd_addr_r);
  assign to_surface_end = (beats_left_r > ALL_W'(TILE_BEATS)) ? beats_left_r - ALL_W'(TILE_BEATS)
                                                              : beats_left_r;

  always_comb begin
    burst_beats = BEATS_W'(RD_BEATS);
    if (room_4k < 13'(burst_beats)) begin
      burst_beats = BEATS_W'(room_4k);
    end
    if (to_surface_end < ALL_W'(burst_beats)) begin
      burst_beats = BEATS_W'(to_surface_end);
    end
  end

  assign ar_fire = ar_valid_r && i_ar_ready;
  assign ar_load = (state_r == ST_RUN) && (beats_left_r != '0) && (!ar_valid_r || ar_fire)
                   && (reserved_r + RBUF_W'(burst_beats) <= RBUF_W'(RBUF));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r   <= 1'b0;
      beats_left_r <= '0;
      reserved_r   <= '0;
    end else begin
      if (base_done) begin
        beats_left_r <= ALL_W'(ALL_BEATS);
      end else if (ar_load) begin
        beats_left_r <= beats_left_r - ALL_W'(burst_beats);
      end
      if (ar_load) begin
        ar_valid_r <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_r <= 1'b0;
      end
      reserved_r <= reserved_r + (ar_load ? RBUF_W'(burst_beats) : '0) - RBUF_W'(rbuf_pop);
    end
  end

  // The color surface starts where the depth-stencil beats run out
  always_ff @(posedge i_clk) begin
    if (base_done) begin
      rd_addr_r <= ds_addr;
    end else if (ar_load) begin
      if (beats_left_r == ALL_W'(TILE_BEATS) + ALL_W'(burst_beats)) begin
        rd_addr_r <= spill_addr;
      end else begin
        rd_addr_r <= rd_addr_r + (AXI_AW'(burst_beats) << AXI_SIZE);
      end
    end
    if (ar_load) begin
      o_ar.addr <= rd_addr_r;
      o_ar.len  <= 8'(burst_beats - 1'b1);
    end
  end

  assign o_ar_valid = ar_valid_r;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic              rbuf_valid;
  logic [  AXI_DW:0] rbuf_data;
  logic              rbuf_ready;
  logic [RBUF_W-1:0] rbuf_count;

  hy_fifo #(
      .WIDTH(AXI_DW + 1),
      .DEPTH(RBUF)
  ) u_rbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid),
      .o_ready(rbuf_ready),
      .i_data ({i_r.resp[1], i_r.data}),
      .o_valid(rbuf_valid),
      .i_ready(rbuf_pop),
      .o_data (rbuf_data),
      .o_count(rbuf_count)
  );

  // ==========================================================================
  // Quad assembly and tile memory writes
  // ==========================================================================

  logic [ QBEAT_W-1:0]       qbeat_r;
  logic [QCOUNT_W-1:0]       quad_r;
  logic                      quad_full_r;
  logic [        15:0][31:0] quad_data_r;
  logic                      to_depth;
  logic                      wr_fire;
  logic [        31:0]       clear_word;

  assign to_depth   = !quad_r[QUAD_IDX_W];
  assign clear_word = to_depth ? {i_desc.clear_stencil, i_desc.clear_depth} : i_desc.clear_color;
  assign rbuf_pop   = rbuf_valid && !quad_full_r;
  assign wr_fire    = quad_full_r && (to_depth ? i_ds_wr_ready : i_col_wr_ready);
  assign all_written = (state_r == ST_RUN) && (quad_r == QCOUNT_W'(2 * QUADS_PER_TILE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qbeat_r     <= '0;
      quad_r      <= '0;
      quad_full_r <= 1'b0;
    end else begin
      if (base_done) begin
        quad_r <= '0;
      end else if (wr_fire) begin
        quad_r <= quad_r + 1'b1;
      end
      if (rbuf_pop) begin
        qbeat_r <= (qbeat_r == QBEAT_W'(QUAD_BEATS - 1)) ? '0 : qbeat_r + 1'b1;
      end
      if (rbuf_pop && qbeat_r == QBEAT_W'(QUAD_BEATS - 1)) begin
        quad_full_r <= 1'b1;
      end else if (wr_fire) begin
        quad_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rbuf_pop) begin
      for (int w = 0; w < AXI_WORDS; w++) begin
        quad_data_r[AXI_WORDS*qbeat_r+w] <= rbuf_data[AXI_DW] ? clear_word : rbuf_data[32*w+:32];
      end
    end
  end

  assign o_ds_wr_valid       = quad_full_r && to_depth;
  assign o_col_wr_valid      = quad_full_r && !to_depth;
  assign o_ds_wr_addr.buf_id = buf_r;
  assign o_ds_wr_addr.quad   = quad_r[QUAD_IDX_W-1:0];
  assign o_col_wr_addr       = o_ds_wr_addr;
  assign o_ds_wr_data        = quad_data_r;
  assign o_col_wr_data       = quad_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= 1'b0;
    end else begin
      o_err <= i_r_valid && i_r.resp[1];
    end
  end

  assign o_idle = (state_r == ST_IDLE) && (req_count == '0);

`ifndef SYNTHESIS
  property p_ar_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> o_ar_valid && (o_ar == $past(
        o_ar
    ));
  endproperty
  assert property (p_ar_hold);

  property p_r_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> rbuf_ready;
  endproperty
  assert property (p_r_room);

  property p_r_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) rbuf_count <= reserved_r;
  endproperty
  assert property (p_r_reserved);

  property p_ar_no_4k_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> ({1'b0, o_ar.addr[11:0]} + ((13'(o_ar.len) + 13'd1) << AXI_SIZE)) <= 13'd4096;
  endproperty
  assert property (p_ar_no_4k_cross);

  property p_req_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tile_start_valid && i_tile_start.op.reload) |-> req_count < $bits(
        req_count
    )'(TILE_BUFS);
  endproperty
  assert property (p_req_room);

  property p_ds_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_ds_wr_valid && !i_ds_wr_ready) |=> o_ds_wr_valid && (o_ds_wr_addr == $past(
        o_ds_wr_addr
    ));
  endproperty
  assert property (p_ds_wr_hold);

  property p_col_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_col_wr_valid && !i_col_wr_ready) |=> o_col_wr_valid
                                             && (o_col_wr_addr == $past(
        o_col_wr_addr
    ));
  endproperty
  assert property (p_col_wr_hold);
`endif

endmodule
