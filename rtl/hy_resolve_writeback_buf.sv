// ============================================================================
// hy_resolve_writeback_buf.sv : resolved tile buffer and row drain
// ============================================================================

// Every square of the tile has a fixed slot and a full bit. The resolve
// writes a square only into an empty slot, and the drain empties a band of
// four pixel rows once it has read the band's last row, so the resolve of
// the next tile may start while this one drains.
module hy_resolve_writeback_buf
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wide,
    input logic [31:0] i_stride,

    input  logic                         i_square_valid,
    input  logic          [SQUARE_W-1:0] i_square_x,
    input  logic          [SQUARE_W-1:0] i_square_y,
    input  hy_tm_square_t                i_square,
    output wb_full_t                     o_full,
    output logic                         o_write_busy,

    input  logic    i_job_valid,
    output logic    o_job_ready,
    input  wb_job_t i_job,
    input  logic    i_tile_read_done,

    output logic    o_seg_valid,
    input  logic    i_seg_ready,
    output wb_seg_t o_seg,

    output logic     o_beat_valid,
    input  logic     i_beat_ready,
    output wb_beat_t o_beat,

    output logic o_empty
);

  localparam int BEAT_FIFO = 4;
  localparam int BEAT_CNT_W = $clog2(BEAT_FIFO + 1);
  localparam int BAND_W = TILE_LOG2 - 2;
  localparam int COL_W = $clog2(TILE_ROW_BEATS);
  localparam int BEAT_PX_W = $clog2(BEAT_PX);

  typedef logic [SQUARE_PX-1:0][31:0] wb_word_t;

  // ==========================================================================
  // Resolve writes
  // ==========================================================================

  // Quad member j covers pixels (2 j[0], 2 j[1]) to (2 j[0] + 1, 2 j[1] + 1)
  // of the square, and its pixel p sits at (p[0], p[1]) within the quad
  wb_square_t                resolved;
  logic                      write_r;
  logic       [SQUARE_W-1:0] write_x_r;
  logic       [SQUARE_W-1:0] write_y_r;
  wb_square_t                write_data_r;

  always_comb begin
    for (int py = 0; py < SQUARE_PX; py++) begin
      for (int px = 0; px < SQUARE_PX; px++) begin
        resolved[py][px] =
            box(i_wide, i_square[(py&2)|(px>>1)][SAMPLES*(2*(py&1)+(px&1))+:SAMPLES]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= i_square_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_square_valid) begin
      write_x_r    <= i_square_x;
      write_y_r    <= i_square_y;
      write_data_r <= resolved;
    end
  end

  assign o_write_busy = write_r;

  // ==========================================================================
  // Drain sequencing
  // ==========================================================================

  wb_full_t                    full_r;
  logic                        job_valid;
  logic                        job_pop;
  wb_job_t                     job;
  logic                        active_r;
  logic     [     TILE_LOG2:0] row_r;
  logic     [  ROW_BEAT_W-1:0] beat_r;
  logic                        seg_sent_r;
  logic     [      AXI_AW-1:0] row_addr_r;
  logic     [      BAND_W-1:0] band;
  logic     [SQUARES_SIDE-1:0] cols_in;
  logic                        band_ready;
  logic     [  ROW_BEAT_W-1:0] row_beats;
  logic                        rows_left;
  logic                        seg_fire;
  logic                        row_seg;
  logic                        mark;
  logic                        read;
  logic                        read_last;
  logic                        band_end;
  logic     [  BEAT_CNT_W-1:0] beat_count;
  logic                        read_pend_r;
  logic     [             1:0] released_r;

  hy_fifo #(
      .WIDTH($bits(wb_job_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign band = row_r[TILE_LOG2-1:2];

  always_comb begin
    for (int c = 0; c < SQUARES_SIDE; c++) begin
      cols_in[c] = (LIMIT_W'(c * SQUARE_PX) < job.limit_x);
    end
  end

  assign band_ready = ((full_r[band] | ~cols_in) == '1);
  assign row_beats = ROW_BEAT_W'((job.limit_x + LIMIT_W'(BEAT_PX - 1)) >> BEAT_PX_W);
  assign rows_left = active_r && (LIMIT_W'(row_r) < job.limit_y);

  // A row's segment leaves once its band is whole, and its beats follow
  assign row_seg = rows_left && !seg_sent_r && band_ready;
  assign mark = active_r && !rows_left && (released_r != '0);
  assign read     = rows_left && (seg_sent_r || (row_seg && i_seg_ready))
                    && (beat_count + BEAT_CNT_W'(read_pend_r) < BEAT_CNT_W'(BEAT_FIFO));
  assign read_last = read && (beat_r == row_beats - 1'b1);
  assign band_end = (row_r[1:0] == 2'd3) || (LIMIT_W'(row_r) + 1'b1 == job.limit_y);
  assign job_pop = mark && i_seg_ready;

  always_comb begin
    o_seg       = '0;
    o_seg_valid = row_seg || mark;
    if (mark) begin
      o_seg.burst.marker = 1'b1;
    end else begin
      o_seg.addr           = row_addr_r;
      o_seg.burst.src      = SRC_BUFFER;
      o_seg.burst.to_color = 1'b1;
      o_seg.burst.beats    = BEATS_W'(row_beats);
      o_seg.burst.x0       = RT_DIM_W'({job.tile.x, TILE_LOG2'(0)});
      o_seg.burst.y        = RT_DIM_W'({job.tile.y, TILE_LOG2'(0)}) + RT_DIM_W'(row_r);
    end
  end

  assign seg_fire = o_seg_valid && i_seg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      row_r      <= '0;
      beat_r     <= '0;
      seg_sent_r <= 1'b0;
      released_r <= '0;
    end else begin
      released_r <= released_r + 2'(i_tile_read_done) - 2'(job_pop);
      if (!active_r) begin
        active_r   <= job_valid;
        row_r      <= '0;
        beat_r     <= '0;
        seg_sent_r <= 1'b0;
      end else if (job_pop) begin
        active_r <= 1'b0;
      end else if (read_last) begin
        row_r      <= row_r + 1'b1;
        beat_r     <= '0;
        seg_sent_r <= 1'b0;
      end else begin
        beat_r     <= beat_r + ROW_BEAT_W'(read);
        seg_sent_r <= seg_sent_r || (row_seg && seg_fire);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      row_addr_r <= job.color_addr;
    end else if (read_last) begin
      row_addr_r <= row_addr_r + AXI_AW'(i_stride);
    end
  end

  // ==========================================================================
  // Full bits
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      if (read_last && band_end) begin
        full_r[band] <= full_r[band] & ~cols_in;
      end
      if (write_r) begin
        full_r[write_y_r][write_x_r] <= 1'b1;
      end
    end
  end

  assign o_full = full_r;

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Bank [phase][column] holds pixel rows whose low two bits are phase, and
  // the word at that column of each beat
  logic     [SQUARE_PX-1:0][WB_COLS-1:0] bank_wr;
  logic     [SQUARE_PX-1:0][WB_COLS-1:0] bank_rd;
  wb_word_t [SQUARE_PX-1:0][WB_COLS-1:0] bank_rd_data;
  logic     [    WB_AW-1:0]              wr_addr;
  logic     [    WB_AW-1:0]              rd_addr;
  logic     [          1:0]              rd_phase_r;
  logic     [ SQUARE_W-1:0]              col_mask;

  assign col_mask = SQUARE_W'(WB_COLS - 1);
  assign wr_addr  = WB_AW'({write_y_r, write_x_r} >> WB_COL_W);
  assign rd_addr  = {band, COL_W'(beat_r)};

  always_comb begin
    for (int py = 0; py < SQUARE_PX; py++) begin
      for (int c = 0; c < WB_COLS; c++) begin
        bank_wr[py][c] = write_r && ((write_x_r & col_mask) == SQUARE_W'(c));
        bank_rd[py][c] = read && (row_r[1:0] == 2'(py));
      end
    end
  end

  for (genvar gy = 0; gy < SQUARE_PX; gy++) begin : g_phase
    for (genvar gc = 0; gc < WB_COLS; gc++) begin : g_col
      hy_ram_1r1w #(
          .WIDTH(WB_WORD_W),
          .DEPTH(WB_DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (bank_rd[gy][gc]),
          .i_rd_addr(rd_addr),
          .o_rd_data(bank_rd_data[gy][gc]),
          .i_wr_en  (bank_wr[gy][gc]),
          .i_wr_addr(wr_addr),
          .i_wr_data(write_data_r[gy])
      );
    end
  end

  // ==========================================================================
  // Beats
  // ==========================================================================

  logic     [AXI_STRBW-1:0] strb;
  logic     [AXI_STRBW-1:0] strb_r;
  wb_beat_t                 beat;

  always_comb begin
    for (int w = 0; w < AXI_WORDS; w++) begin
      strb[4*w+:4] = {4{(LIMIT_W'({beat_r, BEAT_PX_W'(0)}) + LIMIT_W'(w) < job.limit_x)}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pend_r <= 1'b0;
    end else begin
      read_pend_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      strb_r     <= strb;
      rd_phase_r <= row_r[1:0];
    end
  end

  always_comb begin
    beat.data = bank_rd_data[rd_phase_r];
    beat.strb = strb_r;
  end

  hy_fifo #(
      .WIDTH($bits(wb_beat_t)),
      .DEPTH(BEAT_FIFO)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pend_r),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (beat),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count(beat_count)
  );

  assign o_empty = !job_valid && !active_r && (beat_count == '0) && !read_pend_r && !write_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A square is written only into an empty slot
  property p_write_empty_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_square_valid |-> !full_r[i_square_y][i_square_x]
                         && !(write_r && write_x_r == i_square_x && write_y_r == i_square_y);
  endproperty
  assert property (p_write_empty_slot);

  property p_beat_room;
    @(posedge i_clk) disable iff (!i_rst_n) read_pend_r |-> beat_count < BEAT_CNT_W'(BEAT_FIFO);
  endproperty
  assert property (p_beat_room);

  property p_empty_clean;
    @(posedge i_clk) disable iff (!i_rst_n) o_empty |-> full_r == '0;
  endproperty
  assert property (p_empty_clean);

  // A band is read only while every in-target square of it is full
  property p_read_full;
    @(posedge i_clk) disable iff (!i_rst_n) read |-> band_ready;
  endproperty
  assert property (p_read_full);

  property p_released_range;
    @(posedge i_clk) disable iff (!i_rst_n) released_r != 2'd3;
  endproperty
  assert property (p_released_range);

  property p_job_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_job_valid && !o_job_ready) |=> i_job_valid && (i_job == $past(
        i_job
    ));
  endproperty
  assert property (p_job_hold);

  property p_seg_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_seg_valid && !i_seg_ready) |=> o_seg_valid && (o_seg == $past(
        o_seg
    ));
  endproperty
  assert property (p_seg_hold);

  property p_beat_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_beat_valid && !i_beat_ready) |=> o_beat_valid && (o_beat == $past(
        o_beat
    ));
  endproperty
  assert property (p_beat_hold);
`endif

endmodule
