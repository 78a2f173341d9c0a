// ============================================================================
// hy_resolve_writeback_buf.sv : resolved tile buffer and row drain
// ============================================================================

// Every square of a tile has a fixed slot and a full bit in each of the
// WB_TILES slot sets, and tiles take the sets in turn. The resolve writes a
// square only into an empty slot, and the drain empties the squares of a run
// once it has read the run's last row, so the resolve of a later tile may
// start in the set being drained.
module hy_resolve_writeback_buf
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
#(
    parameter int BEAT_FIFO = 8
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wide,
    input logic [31:0] i_stride,

    input  logic           [         3:0] i_col_rd_data_valid,
    input  hy_tm_square_t                 i_col_rd_data,
    input  logic                          i_square_valid,
    input  logic                          i_square_set,
    input  logic           [SQUARE_W-1:0] i_square_x,
    input  logic           [SQUARE_W-1:0] i_square_y,
    output wb_full_tiles_t                o_full,
    output logic                          o_write_busy,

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

    output wb_banks_t                              o_bank_wr,
    output logic      [WB_RAM_AW-1:0]              o_bank_wr_addr,
    output wb_word_t  [SQUARE_PX-1:0]              o_bank_wr_data,
    output wb_banks_t                              o_bank_rd,
    output logic      [WB_RAM_AW-1:0]              o_bank_rd_addr,
    input  wb_word_t  [SQUARE_PX-1:0][WB_COLS-1:0] i_bank_rd_data,

    output logic o_empty
);

  localparam int BEAT_CNT_W = $clog2(BEAT_FIFO + 1);
  localparam int BAND_W = TILE_LOG2 - 2;
  localparam int COL_W = $clog2(TILE_ROW_BEATS);
  localparam int BEAT_PX_W = $clog2(BEAT_PX);
  localparam int JOBS = WB_TILES + 1;
  localparam int JOB_CNT_W = $clog2(JOBS + 1);

  // ==========================================================================
  // Resolve writes
  // ==========================================================================

  // Each member of a square read is filtered in the clock it returns and held
  // until the read completes. Members of spill rows pass here too and are
  // overwritten by the next square's.
  wb_quad_px_t [         3:0] member_px;
  wb_quad_px_t [         3:0] held_px_r;
  wb_quad_px_t [         3:0] square_px;
  wb_square_t                 resolved;
  logic                       write_r;
  logic                       write_set_r;
  logic        [SQUARE_W-1:0] write_x_r;
  logic        [SQUARE_W-1:0] write_y_r;
  wb_square_t                 write_data_r;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      for (int p = 0; p < 4; p++) begin
        member_px[j][p] = box(i_wide, i_col_rd_data[j][SAMPLES*p+:SAMPLES]);
      end
      square_px[j] = i_col_rd_data_valid[j] ? member_px[j] : held_px_r[j];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      if (i_col_rd_data_valid[j]) begin
        held_px_r[j] <= member_px[j];
      end
    end
  end

  // Quad member j covers pixels (2 j[0], 2 j[1]) to (2 j[0] + 1, 2 j[1] + 1)
  // of the square, and its pixel p sits at (p[0], p[1]) within the quad
  always_comb begin
    for (int py = 0; py < SQUARE_PX; py++) begin
      for (int px = 0; px < SQUARE_PX; px++) begin
        resolved[py][px] = square_px[(py&2)|(px>>1)][2*(py&1)+(px&1)];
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
      write_set_r  <= i_square_set;
      write_x_r    <= i_square_x;
      write_y_r    <= i_square_y;
      write_data_r <= resolved;
    end
  end

  assign o_write_busy = write_r;

  // ==========================================================================
  // Drain sequencing
  // ==========================================================================

  // The writer drains a band of four pixel rows at a time, one burst per
  // row. A band whose remaining squares are all full goes first, as whole
  // rows. Otherwise the first run of full beat columns of the lowest band
  // with one goes, so that little of a tile is left when its last block
  // resolves and the next tile needs the slots.
  localparam int GROUPS = TILE_ROW_BEATS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int FILL_W = $clog2(SQUARES_SIDE + 1);

  typedef logic [SQUARES_SIDE-1:0] band_mask_t;
  typedef logic [GROUPS-1:0] group_mask_t;

  wb_full_tiles_t                                full_r;
  logic                                          set_r;
  logic                                          job_valid;
  logic                                          job_pop;
  wb_job_t                                       job;
  logic                                          active_r;
  logic           [      FILL_W-1:0]             fill_r;
  logic                                          filled;
  logic           [      AXI_AW-1:0]             fill_addr_r;
  logic           [SQUARES_SIDE-1:0][AXI_AW-1:0] band_addr_r;
  band_mask_t     [SQUARES_SIDE-1:0]             drained_r;
  band_mask_t     [SQUARES_SIDE-1:0]             need;
  group_mask_t    [SQUARES_SIDE-1:0]             group_need;
  group_mask_t    [SQUARES_SIDE-1:0]             group_ready;
  group_mask_t    [SQUARES_SIDE-1:0]             run;
  band_mask_t     [SQUARES_SIDE-1:0]             run_squares;
  logic           [SQUARES_SIDE-1:0]             band_whole;
  logic           [SQUARES_SIDE-1:0]             band_any;
  logic           [SQUARES_SIDE-1:0]             bands_in;
  logic                                          band_active_r;
  logic           [      BAND_W-1:0]             band_r;
  logic           [             1:0]             sub_r;
  logic           [     GROUP_W-1:0]             first_r;
  logic           [  ROW_BEAT_W-1:0]             run_beats_r;
  band_mask_t                                    run_squares_r;
  logic           [      BAND_W-1:0]             next_band;
  logic           [     GROUP_W-1:0]             next_first;
  logic           [  ROW_BEAT_W-1:0]             next_beats;
  logic                                          band_start;
  logic           [   TILE_LOG2-1:0]             row;
  logic           [  ROW_BEAT_W-1:0]             beat_r;
  logic           [  ROW_BEAT_W-1:0]             column;
  logic                                          seg_sent_r;
  logic           [      AXI_AW-1:0]             row_addr_r;
  logic           [SQUARES_SIDE-1:0]             cols_in;
  logic                                          seg_fire;
  logic                                          row_seg;
  logic                                          mark;
  logic                                          read;
  logic                                          read_last;
  logic                                          band_end;
  logic           [  BEAT_CNT_W-1:0]             beat_count;
  logic                                          read_pend_r;
  logic           [   JOB_CNT_W-1:0]             released_r;
  logic           [   JOB_CNT_W-1:0]             job_count;

  hy_fifo #(
      .WIDTH($bits(wb_job_t)),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(job_count)
  );

  assign filled = active_r && (fill_r == FILL_W'(SQUARES_SIDE));
  assign row    = {band_r, sub_r};
  assign column = ROW_BEAT_W'(first_r) + beat_r;

  always_comb begin
    for (int c = 0; c < SQUARES_SIDE; c++) begin
      cols_in[c]  = (LIMIT_W'(c * SQUARE_PX) < job.limit_x);
      bands_in[c] = (LIMIT_W'(c * SQUARE_PX) < job.limit_y);
    end
  end

  // Squares still to drain and the beat columns ready to go. The band being
  // drained is not offered again until its run is done.
  always_comb begin
    for (int b = 0; b < SQUARES_SIDE; b++) begin
      need[b] = (bands_in[b] ? cols_in : '0) & ~drained_r[b];
      for (int g = 0; g < GROUPS; g++) begin
        logic [WB_COLS-1:0] group;
        logic [WB_COLS-1:0] group_full;
        group = need[b][g*WB_COLS+:WB_COLS];
        group_full = full_r[set_r][b][g*WB_COLS+:WB_COLS];
        group_need[b][g] = (group != '0);
        group_ready[b][g] = filled && !(band_active_r && band_r == BAND_W'(b))
                            && (group != '0) && ((group & ~group_full) == '0);
      end
    end
  end

  // First run of ready beat columns in each band
  always_comb begin
    for (int b = 0; b < SQUARES_SIDE; b++) begin
      logic started;
      logic stopped;
      started = 1'b0;
      stopped = 1'b0;
      run[b]  = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_ready[b][g] && !stopped) begin
          run[b][g] = 1'b1;
          started   = 1'b1;
        end else if (started) begin
          stopped = 1'b1;
        end
      end
      for (int c = 0; c < SQUARES_SIDE; c++) begin
        run_squares[b][c] = run[b][c/WB_COLS] && need[b][c];
      end
      band_any[b]   = (run[b] != '0);
      band_whole[b] = band_any[b] && ((group_need[b] & ~run[b]) == '0);
    end
  end

  always_comb begin
    next_band = '0;
    for (int b = SQUARES_SIDE - 1; b >= 0; b--) begin
      if (band_any[b]) begin
        next_band = BAND_W'(b);
      end
    end
    for (int b = SQUARES_SIDE - 1; b >= 0; b--) begin
      if (band_whole[b]) begin
        next_band = BAND_W'(b);
      end
    end
  end

  always_comb begin
    next_first = '0;
    next_beats = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (run[next_band][g]) begin
        next_first = GROUP_W'(g);
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      next_beats += ROW_BEAT_W'(run[next_band][g]);
    end
  end

  // A row's segment leaves first, and its beats follow
  assign row_seg = band_active_r && !seg_sent_r;
  assign read     = band_active_r && (seg_sent_r || (row_seg && i_seg_ready))
                    && (beat_count + BEAT_CNT_W'(read_pend_r) < BEAT_CNT_W'(BEAT_FIFO));
  assign read_last = read && (beat_r == run_beats_r - 1'b1);
  assign band_end = (sub_r == 2'd3) || (LIMIT_W'(row) + 1'b1 == job.limit_y);
  assign band_start = (band_any != '0) && (!band_active_r || (read_last && band_end));
  assign mark = filled && !band_active_r && (need == '0) && (released_r != '0);
  assign job_pop = mark && i_seg_ready;

  always_comb begin
    o_seg       = '0;
    o_seg_valid = row_seg || mark;
    if (mark) begin
      o_seg.burst.marker = 1'b1;
    end else begin
      o_seg.addr = row_addr_r + (AXI_AW'(first_r) << AXI_SIZE);
      o_seg.burst.src = SRC_BUFFER;
      o_seg.burst.to_color = 1'b1;
      o_seg.burst.beats = BEATS_W'(run_beats_r);
      o_seg.burst.x0 = RT_DIM_W'({job.tile.x, TILE_LOG2'(0)}) + RT_DIM_W'({first_r, BEAT_PX_W'(0)});
      o_seg.burst.y = RT_DIM_W'({job.tile.y, TILE_LOG2'(0)}) + RT_DIM_W'(row);
    end
  end

  assign seg_fire = o_seg_valid && i_seg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      fill_r        <= '0;
      drained_r     <= '0;
      band_active_r <= 1'b0;
      sub_r         <= '0;
      beat_r        <= '0;
      seg_sent_r    <= 1'b0;
      released_r    <= '0;
      set_r         <= 1'b0;
    end else begin
      released_r <= released_r + JOB_CNT_W'(i_tile_read_done) - JOB_CNT_W'(job_pop);
      if (job_pop && WB_TILES > 1) begin
        set_r <= !set_r;
      end

      // Band base addresses, one per clock after the job starts
      if (!active_r) begin
        active_r  <= job_valid;
        fill_r    <= '0;
        drained_r <= '0;
      end else if (job_pop) begin
        active_r <= 1'b0;
      end else if (!filled) begin
        fill_r <= fill_r + 1'b1;
      end

      // Rows of the current run
      if (band_start) begin
        band_active_r <= 1'b1;
        sub_r         <= '0;
        beat_r        <= '0;
        seg_sent_r    <= 1'b0;
      end else if (read_last && band_end) begin
        band_active_r <= 1'b0;
      end else if (read_last) begin
        sub_r      <= sub_r + 1'b1;
        beat_r     <= '0;
        seg_sent_r <= 1'b0;
      end else begin
        beat_r     <= beat_r + ROW_BEAT_W'(read);
        seg_sent_r <= seg_sent_r || (row_seg && seg_fire);
      end
      if (active_r && read_last && band_end) begin
        drained_r[band_r] <= drained_r[band_r] | run_squares_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_r) begin
      fill_addr_r <= job.color_addr;
    end else if (!filled) begin
      band_addr_r[fill_r[BAND_W-1:0]] <= fill_addr_r;
      fill_addr_r <= fill_addr_r + (AXI_AW'(i_stride) << 2);
    end
    if (band_start) begin
      band_r        <= next_band;
      row_addr_r    <= band_addr_r[next_band];
      run_squares_r <= run_squares[next_band];
      first_r       <= next_first;
      run_beats_r   <= next_beats;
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
        full_r[set_r][band_r] <= full_r[set_r][band_r] & ~run_squares_r;
      end
      if (write_r) begin
        full_r[write_set_r][write_y_r][write_x_r] <= 1'b1;
      end
    end
  end

  assign o_full = full_r;

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [         1:0] rd_phase_r;
  logic [SQUARE_W-1:0] col_mask;

  assign col_mask       = SQUARE_W'(WB_COLS - 1);
  assign o_bank_wr_addr = WB_RAM_AW'({write_set_r, WB_AW'({write_y_r, write_x_r} >> WB_COL_W)});
  assign o_bank_rd_addr = WB_RAM_AW'({set_r, band_r, COL_W'(column)});
  assign o_bank_wr_data = write_data_r;

  always_comb begin
    for (int py = 0; py < SQUARE_PX; py++) begin
      for (int c = 0; c < WB_COLS; c++) begin
        o_bank_wr[py][c] = write_r && ((write_x_r & col_mask) == SQUARE_W'(c));
        o_bank_rd[py][c] = read && (sub_r == 2'(py));
      end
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
      strb[4*w+:4] = {4{(LIMIT_W'({column, BEAT_PX_W'(0)}) + LIMIT_W'(w) < job.limit_x)}};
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
      rd_phase_r <= sub_r;
    end
  end

  always_comb begin
    beat.data = i_bank_rd_data[rd_phase_r];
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
      i_square_valid |-> !full_r[i_square_set][i_square_y][i_square_x]
                         && !(write_r && write_set_r == i_square_set
                              && write_x_r == i_square_x && write_y_r == i_square_y);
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

  // A run is read only while every square of it is full, and once
  property p_read_full;
    @(posedge i_clk) disable iff (!i_rst_n) read |-> (run_squares_r & ~full_r[set_r][band_r]) == '0;
  endproperty
  assert property (p_read_full);

  property p_run_once;
    @(posedge i_clk) disable iff (!i_rst_n)
      band_start |-> (run_squares[next_band] & drained_r[next_band]) == '0
                     && run_squares[next_band] != '0;
  endproperty
  assert property (p_run_once);

  property p_run_inside_row;
    @(posedge i_clk) disable iff (!i_rst_n) read |-> column < ROW_BEAT_W'(TILE_ROW_BEATS);
  endproperty
  assert property (p_run_inside_row);

  // A tile is queued before its readout starts
  property p_released_queued;
    @(posedge i_clk) disable iff (!i_rst_n) released_r <= job_count;
  endproperty
  assert property (p_released_queued);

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
