// ============================================================================
// hy_binner_walk.sv : candidate window walk and corner test
// ============================================================================

module hy_binner_walk
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_valid,
    output logic         o_ready,
    input  hy_bin_desc_t i_desc,

    output logic        o_valid,
    input  logic        i_ready,
    output hy_bin_win_t o_win,

    output logic o_busy
);

  typedef logic signed [EDGE_W-1:0] edge_t;
  typedef logic [POS_W-1:0] pos_t;

  logic advance1;
  logic advance2;
  logic valid1_r;
  logic valid2_r;

  assign advance2 = !valid2_r || i_ready;
  assign advance1 = !valid1_r || advance2;

  // ==========================================================================
  // Window sequencer
  // ==========================================================================

  // A box up to two columns wide is walked in 2x2 windows down the rows,
  // a wider one in 4x1 windows along each row, so that the positions of
  // every window come out in row-major order.
  logic               busy_r;
  // The start row is taken from the input when the descriptor is loaded
  /* verilator lint_off UNUSEDSIGNAL */
  hy_bin_desc_t       desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               wide_r;
  logic               first_r;
  pos_t               col_r;
  pos_t               row_r;
  edge_t        [2:0] colacc_r;
  edge_t        [2:0] rowacc_r;

  logic               load;
  logic               issue;
  logic               last_window_r;
  logic               wrap_row_r;
  logic               load_wide;
  logic         [1:0] load_end;
  logic         [1:0] issue_end;

  // Row wrap and last window of a window position, as {last, wrap}
  function automatic logic [1:0] window_end(pos_t col, pos_t row, pos_t c1, pos_t r1, logic wide);
    logic wrap;
    wrap = wide && (col + POS_W'(4) > c1);
    return {wide ? (wrap && (row == r1)) : (row + POS_W'(2) > r1), wrap};
  endfunction

  // The end flags of the next window are registered with its position,
  // because o_ready reaches the stream port through the setup
  always_comb begin
    load_wide = (i_desc.c1 - i_desc.c0) > POS_W'(1);
    load_end  = window_end(i_desc.c0, i_desc.r0, i_desc.c1, i_desc.r1, load_wide);
    if (!wide_r) begin
      issue_end = window_end(col_r, row_r + POS_W'(2), desc_r.c1, desc_r.r1, wide_r);
    end else if (wrap_row_r) begin
      issue_end = window_end(desc_r.c0, row_r + 1'b1, desc_r.c1, desc_r.r1, wide_r);
    end else begin
      issue_end = window_end(col_r + POS_W'(4), row_r, desc_r.c1, desc_r.r1, wide_r);
    end
  end

  assign load    = i_valid && o_ready;
  assign issue   = busy_r && advance1;
  assign o_ready = !busy_r || (issue && last_window_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      last_window_r <= 1'b0;
      wrap_row_r    <= 1'b0;
    end else if (load) begin
      busy_r                      <= 1'b1;
      {last_window_r, wrap_row_r} <= load_end;
    end else if (issue) begin
      busy_r                      <= !last_window_r;
      {last_window_r, wrap_row_r} <= issue_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      desc_r  <= i_desc;
      wide_r  <= load_wide;
      first_r <= 1'b1;
      col_r   <= i_desc.c0;
      row_r   <= i_desc.r0;
      for (int e = 0; e < 3; e++) begin
        colacc_r[e] <= i_desc.edges[e].colacc0;
        rowacc_r[e] <= i_desc.edges[e].rowacc0;
      end
    end else if (issue) begin
      first_r <= 1'b0;
      if (!wide_r) begin
        row_r <= row_r + POS_W'(2);
        for (int e = 0; e < 3; e++) begin
          rowacc_r[e] <= rowacc_r[e] + (hy_bin_step_value(desc_r.edges[e].rowstep) <<< 1);
        end
      end else if (wrap_row_r) begin
        col_r <= desc_r.c0;
        row_r <= row_r + 1'b1;
        for (int e = 0; e < 3; e++) begin
          colacc_r[e] <= desc_r.edges[e].colacc0;
          rowacc_r[e] <= rowacc_r[e] + hy_bin_step_value(desc_r.edges[e].rowstep);
        end
      end else begin
        col_r <= col_r + POS_W'(4);
        for (int e = 0; e < 3; e++) begin
          colacc_r[e] <= colacc_r[e] + (hy_bin_step_value(desc_r.edges[e].colstep) <<< 2);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window positions and partial edge terms
  // --------------------------------------------------------------------------

  pos_t  [3:0]      pos_col;
  pos_t  [3:0]      pos_row;
  logic  [3:0]      pos_ok;
  edge_t [2:0][3:0] xterm0;
  edge_t [2:0][1:0] yterm0;

  function automatic edge_t col_offset(hy_bin_step_t step, hy_bin_step_t step3, int i);
    case (i)
      0:       return '0;
      1:       return hy_bin_step_value(step);
      2:       return hy_bin_step_value(step) <<< 1;
      default: return hy_bin_step_value(step3);
    endcase
  endfunction

  always_comb begin
    pos_t col;
    pos_t row;
    logic clip;
    for (int p = 0; p < 4; p++) begin
      pos_col[p] = col_r + (wide_r ? POS_W'(p) : POS_W'(p % 2));
      pos_row[p] = row_r + (wide_r ? '0 : POS_W'(p / 2));
      col = pos_col[p];
      row = pos_row[p];
      pos_ok[p] = (col <= desc_r.c1) && (row <= desc_r.r1);
    end

    for (int e = 0; e < 3; e++) begin
      for (int i = 0; i < 4; i++) begin
        clip = (col_r + POS_W'(i) == desc_r.clast);
        xterm0[e][i] = colacc_r[e] + col_offset(desc_r.edges[e].colstep, desc_r.edges[e].colstep3, i
            ) + (clip ? desc_r.edges[e].coffc : desc_r.edges[e].coff);
      end
      for (int j = 0; j < 2; j++) begin
        clip = (row_r + POS_W'(j) == desc_r.rlast);
        yterm0[e][j] = rowacc_r[e] + (j == 1 ? hy_bin_step_value(desc_r.edges[e].rowstep) : '0) +
            (clip ? desc_r.edges[e].ybasec : desc_r.edges[e].ybase);
      end
    end
  end

  // ==========================================================================
  // Stage 1: edge terms
  // ==========================================================================

  hy_record_t            rec1_r;
  logic                  first1_r;
  logic                  last1_r;
  logic                  group1_r;
  logic                  wide1_r;
  logic       [3:0]      window_mask1_r;
  logic       [3:0]      pos_ok1_r;
  pos_t       [3:0]      pos_col1_r;
  pos_t       [3:0]      pos_row1_r;
  edge_t      [2:0][3:0] xterm1_r;
  edge_t      [2:0][1:0] yterm1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else if (advance1) begin
      valid1_r <= busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance1) begin
      rec1_r         <= desc_r.rec;
      first1_r       <= first_r;
      last1_r        <= last_window_r;
      group1_r       <= desc_r.group;
      wide1_r        <= wide_r;
      window_mask1_r <= desc_r.window_mask;
      pos_ok1_r      <= pos_ok;
      pos_col1_r     <= pos_col;
      pos_row1_r     <= pos_row;
      xterm1_r       <= xterm0;
      yterm1_r       <= yterm0;
    end
  end

  // --------------------------------------------------------------------------
  // Corner values and hits
  // --------------------------------------------------------------------------

  logic [3:0] hit1;

  always_comb begin
    edge_t value;
    logic  all_in;
    for (int p = 0; p < 4; p++) begin
      all_in = 1'b1;
      for (int e = 0; e < 3; e++) begin
        value  = xterm1_r[e][wide1_r?p : p%2] + yterm1_r[e][wide1_r?0 : p/2];
        all_in = all_in && !value[EDGE_W-1];
      end
      hit1[p] = pos_ok1_r[p] && all_in && window_mask1_r[p];
    end
  end

  // ==========================================================================
  // Stage 2: window result
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else if (advance2) begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance2) begin
      o_win.rec       <= rec1_r;
      o_win.tri_first <= first1_r;
      o_win.tri_last  <= last1_r;
      o_win.group     <= group1_r;
      o_win.hit       <= hit1;
      for (int p = 0; p < 4; p++) begin
        if (group1_r) begin
          o_win.index[p] <= TILE_IDX_W'({
            pos_row1_r[p][GROUP_COORD_W-1:0], pos_col1_r[p][GROUP_COORD_W-1:0]
          });
        end else begin
          o_win.index[p] <= {pos_row1_r[p][TILE_COORD_W-1:0], pos_col1_r[p][TILE_COORD_W-1:0]};
        end
      end
    end
  end

  assign o_valid = valid2_r;
  assign o_busy  = busy_r || valid1_r || valid2_r;

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> $stable(
        o_win
    );
  endproperty
  assert property (p_out_stable);

  // Hits stay inside the render target
  property p_hit_in_box;
    @(posedge i_clk) disable iff (!i_rst_n) valid1_r |-> ((hit1 & ~pos_ok1_r) == '0);
  endproperty
  assert property (p_hit_in_box);

  property p_window_end;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> ({last_window_r, wrap_row_r} == window_end(
        col_r, row_r, desc_r.c1, desc_r.r1, wide_r
    ));
  endproperty
  assert property (p_window_end);

  property p_walk_in_box;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (col_r <= desc_r.c1) && (row_r <= desc_r.r1);
  endproperty
  assert property (p_walk_in_box);
`endif

endmodule
