// ============================================================================
// hy_raster_eval.sv : sub-block coverage and quad depth bases
// ============================================================================

module hy_raster_eval
  import hy_pkg::*;
  import hy_setup_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_blk_valid,
    output logic                         o_blk_ready,
    input  hy_rblock_t                   i_blk,
    // Each stage reads the fields it needs from the triangle's slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_setup_t  [  TRI_SLOTS-1:0] i_table,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_piece_valid,
    input  logic                         i_piece_ready,
    output hy_rpiece_t                   o_piece,
    output logic                         o_int_dec_valid,
    output logic       [      BUF_W-1:0] o_int_dec_buf,
    output logic       [BLOCK_IDX_W-1:0] o_int_dec_blk
);

  localparam int TM_W = STEP_W + QUAD_W + 2;
  localparam int GQ_W = GRAD_W + QUAD_W + 1;
  localparam int OFF_W = STEP_W + 7;
  localparam int SUM_W = EDGE_W + 2;
  localparam int COLS = 4;

  localparam logic signed [EDGE_SAT_W-1:0] EDGE_CLAMP = EDGE_SAT_W'(64'sd1 <<< 33);
  localparam logic signed [ZQ_W-1:0] ZQ_MAX = ZQ_W'((64'sd1 <<< (ZQ_W - 1)) - 1);
  localparam logic signed [ZQ_W-1:0] ZQ_MIN = ZQ_W'(-(64'sd1 <<< (ZQ_W - 1)));

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [QUAD_W-1:0]      qx0;
    logic [QUAD_W-1:0]      qy0;
    logic                   marker;
    logic                   blk_end;
    logic                   tri_end;
    logic [BLOCK_IDX_W-1:0] blk;
  } piece_pos_t;

  logic adv;

  assign adv = i_piece_ready;

  // ==========================================================================
  // Piece walk
  // ==========================================================================

  logic             p0_valid_r;
  hy_rblock_t       p0_r;
  logic       [3:0] p0_rem_r;
  logic             p0_half_r;
  logic       [1:0] sub;
  logic             marker;
  logic             sub_done;
  logic             blk_done;
  piece_pos_t       piece_pos;

  always_comb begin
    sub = 2'd0;
    for (int q = 3; q >= 0; q--) begin
      if (p0_rem_r[q]) begin
        sub = 2'(q);
      end
    end
  end

  assign marker = (p0_r.sub_mask == '0);
  assign sub_done = (HALVES == 1) || p0_half_r;
  assign blk_done = marker || (sub_done && ((p0_rem_r & ~(4'b0001 << sub)) == '0));

  assign o_blk_ready = i_rst_n && (!p0_valid_r || (adv && blk_done));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_valid_r <= 1'b0;
    end else if (o_blk_ready) begin
      p0_valid_r <= i_blk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_blk_ready) begin
      p0_r      <= i_blk;
      p0_rem_r  <= i_blk.sub_mask;
      p0_half_r <= 1'b0;
    end else if (adv && p0_valid_r) begin
      if (sub_done) begin
        p0_rem_r[sub] <= 1'b0;
      end
      p0_half_r <= !sub_done;
    end
  end

  always_comb begin
    piece_pos.slot    = p0_r.slot;
    piece_pos.qx0     = {p0_r.bx, sub[0], 1'b0};
    piece_pos.qy0     = {p0_r.by, sub[1], (HALVES == 2) ? p0_half_r : 1'b0};
    piece_pos.marker  = marker;
    piece_pos.blk_end = blk_done && !marker;
    piece_pos.tri_end = blk_done && p0_r.tri_end;
    piece_pos.blk     = {p0_r.by, p0_r.bx};
  end

  // ==========================================================================
  // Stage 1, piece origin
  // ==========================================================================

  logic       e1_valid_r;
  piece_pos_t e1_r;
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_t  tri_e1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else if (adv) begin
      e1_valid_r <= p0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      e1_r <= piece_pos;
    end
  end

  assign tri_e1 = i_table[e1_r.slot];

  // ==========================================================================
  // Stage 2, origin products and sample offsets
  // ==========================================================================

  logic                    e2_valid_r;
  piece_pos_t              e2_r;
  logic signed [ TM_W-1:0] e2_tm_r    [3];
  logic signed [ GQ_W-1:0] e2_gxq_r;
  logic signed [ GQ_W-1:0] e2_gyq_r;
  logic signed [OFF_W-1:0] e2_ox_r    [3] [      COLS][SAMPLES];
  logic signed [OFF_W-1:0] e2_oy_r    [3] [PIECE_ROWS][SAMPLES];
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_t               tri_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else if (adv) begin
      e2_valid_r <= e1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      e2_r     <= e1_r;
      e2_gxq_r <= GQ_W'($signed(tri_e1.grad_x)) * GQ_W'($signed({1'b0, e1_r.qx0}));
      e2_gyq_r <= GQ_W'($signed(tri_e1.grad_y)) * GQ_W'($signed({1'b0, e1_r.qy0}));
      for (int k = 0; k < 3; k++) begin
        e2_tm_r[k] <= TM_W'($signed(
            tri_e1.step_x[k]
        )) * TM_W'($signed(
            {1'b0, e1_r.qx0}
        )) + TM_W'($signed(
            tri_e1.step_y[k]
        )) * TM_W'($signed(
            {1'b0, e1_r.qy0}
        ));
        for (int s = 0; s < SAMPLES; s++) begin
          for (int c = 0; c < COLS; c++) begin
            e2_ox_r[k][c][s] <= OFF_W'($signed(tri_e1.step_x[k])) *
                OFF_W'(16 * c + int'(SAMPLE_X[s]));
          end
          for (int r = 0; r < PIECE_ROWS; r++) begin
            e2_oy_r[k][r][s] <= OFF_W'($signed(tri_e1.step_y[k])) *
                OFF_W'(16 * r + int'(SAMPLE_Y[s]));
          end
        end
      end
    end
  end

  assign tri_e2 = i_table[e2_r.slot];

  // ==========================================================================
  // Stage 3, piece origin values
  // ==========================================================================

  // The edge value is clamped to +-2^33 because no sample of a piece lies
  // more than 2^32 away from its origin, so the sign of every sample holds.
  logic                         e3_valid_r;
  piece_pos_t                   e3_r;
  logic signed [EDGE_SAT_W-1:0] e3_es_r    [3];
  logic signed [  ZPLANE_W-1:0] e3_zp_r;
  logic signed [     OFF_W-1:0] e3_ox_r    [3] [      COLS][SAMPLES];
  logic signed [     OFF_W-1:0] e3_oy_r    [3] [PIECE_ROWS][SAMPLES];
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_t                    tri_e3;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_valid_r <= 1'b0;
    end else if (adv) begin
      e3_valid_r <= e2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      e3_r    <= e2_r;
      e3_ox_r <= e2_ox_r;
      e3_oy_r <= e2_oy_r;
      for (int k = 0; k < 3; k++) begin
        logic signed [SUM_W-1:0] origin;
        origin = SUM_W'($signed(tri_e2.edge_origin[k])) + (SUM_W'(e2_tm_r[k]) <<< 5);
        if (origin > SUM_W'(EDGE_CLAMP)) begin
          e3_es_r[k] <= EDGE_CLAMP;
        end else if (origin < -SUM_W'(EDGE_CLAMP)) begin
          e3_es_r[k] <= -EDGE_CLAMP;
        end else begin
          e3_es_r[k] <= origin[EDGE_SAT_W-1:0];
        end
      end
      e3_zp_r <= $signed(tri_e2.z_origin) + ((ZPLANE_W'(e2_gxq_r) + ZPLANE_W'(e2_gyq_r)) <<< 9);
    end
  end

  assign tri_e3 = i_table[e3_r.slot];

  // ==========================================================================
  // Stage 4, row values and quad bases
  // ==========================================================================

  logic                         e4_valid_r;
  piece_pos_t                   e4_r;
  logic signed [EDGE_SAT_W-1:0] e4_row_r   [          3] [PIECE_ROWS][SAMPLES];
  logic signed [     OFF_W-1:0] e4_ox_r    [          3] [      COLS][SAMPLES];
  logic signed [      ZQ_W-1:0] e4_zq_r    [PIECE_QUADS];
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_t                    tri_e4;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e4_valid_r <= 1'b0;
    end else if (adv) begin
      e4_valid_r <= e3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      e4_r    <= e3_r;
      e4_ox_r <= e3_ox_r;
      for (int k = 0; k < 3; k++) begin
        for (int r = 0; r < PIECE_ROWS; r++) begin
          for (int s = 0; s < SAMPLES; s++) begin
            e4_row_r[k][r][s] <= e3_es_r[k] + EDGE_SAT_W'(e3_oy_r[k][r][s]);
          end
        end
      end
      for (int q = 0; q < PIECE_QUADS; q++) begin
        logic signed [ZPLANE_W-1:0] base;
        base = e3_zp_r;
        if (q % 2 == 1) begin
          base = base + (ZPLANE_W'($signed(tri_e3.grad_x)) <<< 9);
        end
        if (q / 2 == 1) begin
          base = base + (ZPLANE_W'($signed(tri_e3.grad_y)) <<< 9);
        end
        if (base > ZPLANE_W'(ZQ_MAX)) begin
          e4_zq_r[q] <= ZQ_MAX;
        end else if (base < ZPLANE_W'(ZQ_MIN)) begin
          e4_zq_r[q] <= ZQ_MIN;
        end else begin
          e4_zq_r[q] <= base[ZQ_W-1:0];
        end
      end
    end
  end

  assign tri_e4 = i_table[e4_r.slot];

  // ==========================================================================
  // Stage 5, sample coverage
  // ==========================================================================

  logic                   e5_valid_r;
  piece_pos_t             e5_r;
  hy_cov_t                e5_cov_r   [PIECE_QUADS];
  logic signed [ZQ_W-1:0] e5_zq_r    [PIECE_QUADS];
  hy_cov_t                cov        [PIECE_QUADS];
  /* verilator lint_off UNUSEDSIGNAL */
  hy_setup_t              tri_e5;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int q = 0; q < PIECE_QUADS; q++) begin
      for (int p = 0; p < 4; p++) begin
        logic [TILE_LOG2-1:0] px;
        logic [TILE_LOG2-1:0] py;
        logic                 pixel_in;
        /* verilator lint_off UNUSEDSIGNAL */
        int                   col;
        int                   row;
        /* verilator lint_on UNUSEDSIGNAL */
        col = 2 * (q % 2) + (p % 2);
        row = 2 * (q / 2) + (p / 2);
        px = TILE_LOG2'({e4_r.qx0, 1'b0}) + TILE_LOG2'(col);
        py = TILE_LOG2'({e4_r.qy0, 1'b0}) + TILE_LOG2'(row);
        pixel_in = !e4_r.marker && (px >= tri_e4.px_min) && (px <= tri_e4.px_max) &&
                   (py >= tri_e4.py_min) && (py <= tri_e4.py_max);
        for (int s = 0; s < SAMPLES; s++) begin
          cov[q][4*p+s] = pixel_in;
          for (int k = 0; k < 3; k++) begin
            logic signed [EDGE_SAT_W-1:0] value;
            value = e4_row_r[k][row][s] + EDGE_SAT_W'(e4_ox_r[k][col][s]);
            if (value[EDGE_SAT_W-1]) begin
              cov[q][4*p+s] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e5_valid_r <= 1'b0;
    end else if (adv) begin
      e5_valid_r <= e4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      e5_r     <= e4_r;
      e5_cov_r <= cov;
      e5_zq_r  <= e4_zq_r;
    end
  end

  assign tri_e5 = i_table[e5_r.slot];

  // ==========================================================================
  // Piece out
  // ==========================================================================

  // A block that ends without a covered quad returns its pending count here
  logic                   blk_had_r;
  logic                   any_quad;
  logic [PIECE_QUADS-1:0] quad_mask;

  always_comb begin
    for (int q = 0; q < PIECE_QUADS; q++) begin
      quad_mask[q] = (e5_cov_r[q] != '0);
    end
  end

  assign any_quad = (quad_mask != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_had_r <= 1'b0;
    end else if (adv && e5_valid_r) begin
      blk_had_r <= !e5_r.blk_end && (blk_had_r || any_quad);
    end
  end

  always_comb begin
    for (int q = 0; q < PIECE_QUADS; q++) begin
      o_piece.quad[q].qx  = e5_r.qx0 + QUAD_W'(q % 2);
      o_piece.quad[q].qy  = e5_r.qy0 + QUAD_W'(q / 2);
      o_piece.quad[q].cov = e5_cov_r[q];
      o_piece.quad[q].zq  = e5_zq_r[q];
    end
    o_piece.quad_mask = quad_mask;
    o_piece.blk_end   = e5_r.blk_end && (blk_had_r || any_quad);
    o_piece.tri_end   = e5_r.tri_end;
  end

  assign o_piece_valid   = e5_valid_r && (any_quad || e5_r.tri_end || o_piece.blk_end);
  assign o_int_dec_valid = adv && e5_valid_r && e5_r.blk_end && !blk_had_r && !any_quad;
  assign o_int_dec_buf   = tri_e5.info.buf_id;
  assign o_int_dec_blk   = e5_r.blk;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_piece_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_piece_valid && !i_piece_ready) |=> (o_piece_valid && $stable(
        o_piece
    ));
  endproperty
  assert property (p_piece_hold);

  property p_marker_empty;
    @(posedge i_clk) disable iff (!i_rst_n) (e5_valid_r && e5_r.marker) |-> !any_quad;
  endproperty
  assert property (p_marker_empty);
`endif

endmodule
